const
  NUM_BUCKETS : 2;
  NUM_OFFSETS : 2;
  NUM_LINES   : 4;   -- NUM_BUCKETS * NUM_OFFSETS
  WINDOW      : 2;
  MAX_WRITES  : 2;
  MAX_READS   : 1;
  HOST_LIMIT  : 2;   -- host requests in flight
  MAP_DEPTH   : 2;
  TRANSIT_MAX : 4;
  QUEUE_MAX   : 2;
  MAX_RESETS  : 1;

type
  line_t    : 0..NUM_LINES-1;
  bucket_t  : 0..NUM_BUCKETS-1;
  offset_t  : 0..NUM_OFFSETS-1;
  ptr_t     : 0..NUM_OFFSETS;
  slot_t    : 0..WINDOW-1;
  count_w_t : 0..WINDOW;
  wid_t     : 0..MAX_WRITES;   -- write id, 0 is the contents before any write
  loc_t     : enum { OLD, NEW };
  choice_t  : enum { GO_OLD, GO_NEW, HOLD };
  kind_t    : enum { HOST_RD, HOST_WR, COPY_RD, COPY_WR };
  chan_t    : enum { CH_HRD, CH_HWR, CH_MRD, CH_MWR };
  slot_st_t : enum { S_FREE, S_FENCE, S_READ_WAIT, S_WRITE_WAIT, S_DONE };

  -- a request between the host and stage 4 of its map pipeline
  map_ent_t : record
    line  : line_t;
    value : wid_t;             -- write id, or for a read the lowest id it may return
  end;

  map_fifo_t : record
    count : 0..MAP_DEPTH;
    ent   : array [0..MAP_DEPTH-1] of map_ent_t;
  end;

  -- a request that left stage 4 and is not yet admitted to its PC queue
  transit_t : record
    kind  : kind_t;
    chan  : chan_t;
    line  : line_t;
    loc   : loc_t;
    epoch : boolean;
    value : wid_t;
    known : boolean;
    slot  : slot_t;
  end;

  queue_ent_t : record
    kind  : kind_t;
    value : wid_t;
    known : boolean;
    slot  : slot_t;
  end;

  queue_t : record
    count : 0..QUEUE_MAX;
    ent   : array [0..QUEUE_MAX-1] of queue_ent_t;
  end;

  ret_msg_t : record
    valid : boolean;
    value : wid_t;
    known : boolean;
  end;

var
  -- HOST
  map_rd      : map_fifo_t;
  map_wr      : map_fifo_t;
  host_busy   : 0..HOST_LIMIT;
  writes      : wid_t;
  reads       : 0..MAX_READS;
  write_line  : array [wid_t] of line_t;
  admitted    : array [wid_t] of boolean;
  write_floor : wid_t;                    -- writes at or below this id were lost to a reset

  -- ROUTERS AND PC QUEUES
  transit_cnt : 0..TRANSIT_MAX;
  transit     : array [0..TRANSIT_MAX-1] of transit_t;
  queue       : array [line_t] of array [loc_t] of queue_t;
  mem         : array [line_t] of array [loc_t] of wid_t;
  mem_known   : array [line_t] of array [loc_t] of boolean;
  copy_read_in : array [line_t] of boolean;  -- copy read admitted in this migration

  -- ENGINE
  active      : boolean;
  started     : boolean;
  bucket      : bucket_t;
  done        : array [bucket_t] of boolean;
  ptr         : ptr_t;
  next_off    : ptr_t;
  hold_valid  : boolean;
  hold_top    : offset_t;
  epoch       : boolean;
  fence_busy  : boolean;
  slot_state  : array [slot_t] of slot_st_t;
  slot_value  : array [slot_t] of wid_t;
  slot_known  : array [slot_t] of boolean;
  ret_msg     : array [slot_t] of ret_msg_t;
  adm_msg     : array [slot_t] of boolean;
  cur_loc     : array [bucket_t] of loc_t;  -- current table, the staging table is NEW throughout
  resets      : 0..MAX_RESETS;

-- HELPERS

function line_bucket(l : line_t) : bucket_t;
begin
  return l / NUM_OFFSETS;
end;

function line_offset(l : line_t) : offset_t;
begin
  return l % NUM_OFFSETS;
end;

function choose(l : line_t) : choice_t;
var b : bucket_t;
var o : offset_t;
begin
  b := line_bucket(l);
  o := line_offset(l);
  if !active then
    if cur_loc[b] = OLD then return GO_OLD; else return GO_NEW; endif;
  endif;
  if done[b] then return GO_NEW; endif;
  if b = bucket & o < ptr then return GO_NEW; endif;
  if b = bucket & hold_valid & ptr <= o & o <= hold_top then return HOLD; endif;
  if cur_loc[b] = OLD then return GO_OLD; else return GO_NEW; endif;
end;

-- lowest write id a read issued now may return: the latest write to l whose B has been sent
function completed(l : line_t) : wid_t;
var best : wid_t;
var stop : boolean;
begin
  best := 0;
  stop := false;
  for w : wid_t do
    if w > write_floor & w <= writes & !stop then
      if admitted[w] then
        if write_line[w] = l then best := w; endif;
      else
        stop := true;
      endif;
    endif;
  endfor;
  return best;
end;

function last_write(l : line_t) : wid_t;
var best : wid_t;
begin
  best := 0;
  for w : wid_t do
    if w > write_floor & w <= writes & write_line[w] = l then best := w; endif;
  endfor;
  return best;
end;

function line_copied(l : line_t) : boolean;
var b : bucket_t;
begin
  b := line_bucket(l);
  if !active then return cur_loc[b] = NEW; endif;
  return done[b] | (b = bucket & line_offset(l) < ptr);
end;

procedure push_transit(k : kind_t; c : chan_t; l : line_t; where : loc_t; v : wid_t; kn : boolean; s : slot_t);
begin
  if transit_cnt = TRANSIT_MAX then error "transit overflow"; endif;
  transit[transit_cnt].kind  := k;
  transit[transit_cnt].chan  := c;
  transit[transit_cnt].line  := l;
  transit[transit_cnt].loc   := where;
  transit[transit_cnt].epoch := epoch;
  transit[transit_cnt].value := v;
  transit[transit_cnt].known := kn;
  transit[transit_cnt].slot  := s;
  transit_cnt := transit_cnt + 1;
end;

procedure drop_transit(i : 0..TRANSIT_MAX-1);
begin
  for j : 0..TRANSIT_MAX-2 do
    if j >= i & j + 1 < transit_cnt then transit[j] := transit[j + 1]; endif;
  endfor;
  transit_cnt := transit_cnt - 1;
  clear transit[transit_cnt];
end;

procedure pop_map(var f : map_fifo_t);
begin
  for j : 0..MAP_DEPTH-2 do
    if j + 1 < f.count then f.ent[j] := f.ent[j + 1]; endif;
  endfor;
  f.count := f.count - 1;
  clear f.ent[f.count];
end;

procedure pop_queue(var q : queue_t);
begin
  for j : 0..QUEUE_MAX-2 do
    if j + 1 < q.count then q.ent[j] := q.ent[j + 1]; endif;
  endfor;
  q.count := q.count - 1;
  clear q.ent[q.count];
end;

procedure engine_idle();
begin
  active := false;
  bucket := 0;
  ptr := 0;
  next_off := 0;
  hold_valid := false;
  hold_top := 0;
  fence_busy := false;
  for b : bucket_t do done[b] := false; endfor;
  for s : slot_t do
    slot_state[s] := S_FREE;
    slot_value[s] := 0;
    slot_known[s] := false;
  endfor;
end;

procedure full_reset();
begin
  clear map_rd;
  clear map_wr;
  host_busy := 0;
  for w : wid_t do admitted[w] := false; endfor;
  write_floor := writes;
  transit_cnt := 0;
  clear transit;
  clear queue;
  for l : line_t do
    copy_read_in[l] := false;
    for c : loc_t do
      mem[l][c] := 0;
      mem_known[l][c] := false;
    endfor;
  endfor;
  engine_idle();
  epoch := false;
  started := false;
  clear ret_msg;
  for s : slot_t do adm_msg[s] := false; endfor;
  for b : bucket_t do cur_loc[b] := OLD; endfor;
end;

startstate "reset"
begin
  writes := 0;
  reads := 0;
  resets := 0;
  clear write_line;
  full_reset();
  write_floor := 0;
  for l : line_t do
    for c : loc_t do mem_known[l][c] := true; endfor;
  endfor;
end;

-- HOST

ruleset l : line_t do
  rule "host read issue"
    reads < MAX_READS & host_busy < HOST_LIMIT & map_rd.count < MAP_DEPTH
  ==>
  begin
    map_rd.ent[map_rd.count].line := l;
    map_rd.ent[map_rd.count].value := completed(l);
    map_rd.count := map_rd.count + 1;
    reads := reads + 1;
    host_busy := host_busy + 1;
  end;

  rule "host write issue"
    writes < MAX_WRITES & host_busy < HOST_LIMIT & map_wr.count < MAP_DEPTH
  ==>
  begin
    writes := writes + 1;
    write_line[writes] := l;
    map_wr.ent[map_wr.count].line := l;
    map_wr.ent[map_wr.count].value := writes;
    map_wr.count := map_wr.count + 1;
    host_busy := host_busy + 1;
  end;
end;

-- STAGE 4 CHOICE

rule "read stage 4"
  map_rd.count > 0 & choose(map_rd.ent[0].line) != HOLD & transit_cnt < TRANSIT_MAX
==>
var c : choice_t;
begin
  c := choose(map_rd.ent[0].line);
  if c = GO_OLD then
    push_transit(HOST_RD, CH_HRD, map_rd.ent[0].line, OLD, map_rd.ent[0].value, true, 0);
  else
    push_transit(HOST_RD, CH_HRD, map_rd.ent[0].line, NEW, map_rd.ent[0].value, true, 0);
  endif;
  pop_map(map_rd);
end;

rule "write stage 4"
  map_wr.count > 0 & choose(map_wr.ent[0].line) != HOLD & transit_cnt < TRANSIT_MAX
==>
var c : choice_t;
begin
  c := choose(map_wr.ent[0].line);
  if c = GO_OLD then
    push_transit(HOST_WR, CH_HWR, map_wr.ent[0].line, OLD, map_wr.ent[0].value, true, 0);
  else
    push_transit(HOST_WR, CH_HWR, map_wr.ent[0].line, NEW, map_wr.ent[0].value, true, 0);
  endif;
  pop_map(map_wr);
end;

-- ROUTER ADMISSION

ruleset i : 0..TRANSIT_MAX-1 do
  rule "admit"
    i < transit_cnt
    & queue[transit[i].line][transit[i].loc].count < QUEUE_MAX
    & !(exists j : 0..TRANSIT_MAX-1 do
          j < i & transit[j].chan = transit[i].chan & transit[j].line = transit[i].line
          & transit[j].loc = transit[i].loc
        endexists)
  ==>
  var t : transit_t;
  var n : 0..QUEUE_MAX;
  begin
    t := transit[i];
    n := queue[t.line][t.loc].count;
    queue[t.line][t.loc].ent[n].kind := t.kind;
    queue[t.line][t.loc].ent[n].value := t.value;
    queue[t.line][t.loc].ent[n].known := t.known;
    queue[t.line][t.loc].ent[n].slot := t.slot;
    queue[t.line][t.loc].count := n + 1;
    drop_transit(i);

    switch t.kind
      case HOST_WR:
        if t.loc = OLD & copy_read_in[t.line] then
          error "host write admitted at the old location after its copy read";
        endif;
        admitted[t.value] := true;
        host_busy := host_busy - 1;
      case HOST_RD:
        if t.loc = OLD & copy_read_in[t.line] then
          error "host read admitted at the old location after its copy read";
        endif;
      case COPY_RD:
        copy_read_in[t.line] := true;
      case COPY_WR:
        if adm_msg[t.slot] then error "second admission notice for one slot"; endif;
        adm_msg[t.slot] := true;
    endswitch;
  end;
end;

-- PC QUEUE EXECUTION

ruleset l : line_t; c : loc_t do
  rule "execute"
    queue[l][c].count > 0
  ==>
  var e : queue_ent_t;
  var lo : wid_t;
  var hi : wid_t;
  begin
    e := queue[l][c].ent[0];
    pop_queue(queue[l][c]);
    switch e.kind
      case HOST_WR:
        mem[l][c] := e.value;
        mem_known[l][c] := true;
      case COPY_WR:
        mem[l][c] := e.value;
        mem_known[l][c] := e.known;
      case HOST_RD:
        lo := e.value;
        hi := last_write(l);
        if lo > 0 & !mem_known[l][c] then error "read returned undefined data after a write"; endif;
        if mem_known[l][c] & (mem[l][c] < lo | mem[l][c] > hi) then
          error "read returned data outside the allowed window";
        endif;
        if mem_known[l][c] & mem[l][c] > write_floor & write_line[mem[l][c]] != l then
          error "read returned another line";
        endif;
        host_busy := host_busy - 1;
      case COPY_RD:
        if ret_msg[e.slot].valid then error "second copy data for one slot"; endif;
        ret_msg[e.slot].valid := true;
        ret_msg[e.slot].value := mem[l][c];
        ret_msg[e.slot].known := mem_known[l][c];
    endswitch;
  end;
end;

-- ENGINE

rule "migration start"
  !active & !started
==>
begin
  engine_idle();
  active := true;
  started := true;
  for l : line_t do copy_read_in[l] := false; endfor;
end;

rule "line start"
  active & next_off < NUM_OFFSETS & next_off - ptr < WINDOW & !fence_busy
==>
var s : slot_t;
begin
  s := next_off % WINDOW;
  if slot_state[s] != S_FREE then error "line started on a busy slot"; endif;
  slot_state[s] := S_FENCE;
  hold_top := next_off;
  hold_valid := true;
  epoch := !epoch;
  fence_busy := true;
  next_off := next_off + 1;
end;

rule "fence done"
  fence_busy
  & !(exists i : 0..TRANSIT_MAX-1 do i < transit_cnt & transit[i].epoch != epoch endexists)
==>
var s : slot_t;
var l : line_t;
begin
  s := hold_top % WINDOW;
  if slot_state[s] != S_FENCE then error "fence finished for a slot not waiting on it"; endif;
  l := bucket * NUM_OFFSETS + hold_top;
  push_transit(COPY_RD, CH_MRD, l, cur_loc[bucket], 0, true, s);
  slot_state[s] := S_READ_WAIT;
  fence_busy := false;
end;

ruleset s : slot_t do
  rule "copy data"
    ret_msg[s].valid
  ==>
  var o : offset_t;
  begin
    if slot_state[s] != S_READ_WAIT then error "copy data for a slot not waiting on a read"; endif;
    o := (ptr + ((s + WINDOW - (ptr % WINDOW)) % WINDOW));
    push_transit(COPY_WR, CH_MWR, bucket * NUM_OFFSETS + o, NEW, ret_msg[s].value, ret_msg[s].known, s);
    slot_value[s] := ret_msg[s].value;
    slot_known[s] := ret_msg[s].known;
    slot_state[s] := S_WRITE_WAIT;
    clear ret_msg[s];
  end;

  rule "copy admitted"
    adm_msg[s]
  ==>
  begin
    if slot_state[s] != S_WRITE_WAIT then error "admission for a slot not waiting on a write"; endif;
    slot_state[s] := S_DONE;
    adm_msg[s] := false;
  end;
end;

rule "retire"
  active & ptr < next_off & slot_state[ptr % WINDOW] = S_DONE
==>
var nb : bucket_t;
var found : boolean;
begin
  slot_state[ptr % WINDOW] := S_FREE;
  ptr := ptr + 1;
  if ptr = next_off then hold_valid := false; endif;
  if ptr = NUM_OFFSETS then
    done[bucket] := true;
    found := false;
    nb := 0;
    for b : bucket_t do
      if !done[b] & !found then found := true; nb := b; endif;
    endfor;
    if found then
      bucket := nb;
      ptr := 0;
      next_off := 0;
    else
      for b : bucket_t do cur_loc[b] := NEW; endfor;
      engine_idle();
    endif;
  endif;
end;

-- RESET

rule "reset"
  resets < MAX_RESETS
==>
begin
  resets := resets + 1;
  full_reset();
end;

-- PROPERTIES

invariant "window bound"
  next_off - ptr <= WINDOW;

invariant "idle engine holds nothing"
  !active -> (!hold_valid & !fence_busy & forall s : slot_t do slot_state[s] = S_FREE endforall);

invariant "a copied line has one home"
  forall l : line_t do
    line_copied(l) ->
      (!(exists i : 0..TRANSIT_MAX-1 do
           i < transit_cnt & transit[i].line = l & transit[i].loc = OLD
           & (transit[i].kind = HOST_WR | transit[i].kind = HOST_RD)
         endexists)
       & !(exists j : 0..QUEUE_MAX-1 do
             j < queue[l][OLD].count & queue[l][OLD].ent[j].kind = HOST_WR
           endexists))
  endforall;

invariant "no write lost when quiet"
  (transit_cnt = 0 & map_rd.count = 0 & map_wr.count = 0 & !active
   & forall l : line_t do queue[l][OLD].count = 0 & queue[l][NEW].count = 0 endforall)
  -> forall l : line_t do
       last_write(l) > 0 ->
         (mem_known[l][cur_loc[line_bucket(l)]] & mem[l][cur_loc[line_bucket(l)]] = last_write(l))
     endforall;

liveness "everything drains"
  transit_cnt = 0 & map_rd.count = 0 & map_wr.count = 0 & !active & host_busy = 0
  & forall s : slot_t do !ret_msg[s].valid & !adm_msg[s] endforall
  & forall l : line_t do queue[l][OLD].count = 0 & queue[l][NEW].count = 0 endforall;
