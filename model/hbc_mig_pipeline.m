const
  NUM_BUCKETS : 2;
  NUM_OFFSETS : 2;
  NUM_LINES   : 4;   -- NUM_BUCKETS * NUM_OFFSETS
  WINDOW      : 2;
  HOST_INPUTS : 5;   -- idle, or a write to one of the lines
  HOST_LIMIT  : 3;   -- host writes in the pipeline, enough to stall stage 4

type
  line_t    : 0..NUM_LINES-1;
  bucket_t  : 0..NUM_BUCKETS-1;
  offset_t  : 0..NUM_OFFSETS-1;
  ptr_t     : 0..NUM_OFFSETS;
  slot_t    : 0..WINDOW-1;
  count_t   : 0..WINDOW;
  host_in_t : 0..HOST_INPUTS-1;
  loc_t     : enum { OLD, NEW };
  kind_t    : enum { RD, WR };
  choice_t  : enum { GO_OLD, GO_NEW, HOLD };
  phase_t   : enum { IDLE, RUN, SELECT, SWAP, TAIL1, TAIL2 };
  slot_st_t : enum { S_FREE, S_FENCE, S_RD_REQ, S_RD_SENT, S_RD_ADM, S_WR_REQ, S_WR_SENT, S_DONE };
  ghost_t   : enum { UNTOUCHED, STARTED, COPIED };

  -- one pipeline register; fields of an empty register are cleared
  req_t : record
    valid   : boolean;
    kind    : kind_t;
    line    : line_t;
    cur     : loc_t;     -- entries read in stage 3
    stg     : loc_t;
    staging : boolean;   -- migration pipeline only
    loc     : loc_t;     -- chosen in stage 4
    epoch   : boolean;   -- stamped at stage 4 exit
    slot    : slot_t;
  end;

  state_t : record
    -- host pipeline: stage 3, stage 4, output register, router input
    h3 : req_t;
    h4 : req_t;
    h5 : req_t;
    hrt : req_t;
    -- migration pipeline and its two router channels
    eng_out : req_t;
    m3 : req_t;
    m4 : req_t;
    m5 : req_t;
    mrd : req_t;
    mwr : req_t;
    -- engine
    phase      : phase_t;
    started    : boolean;
    bucket     : bucket_t;
    done       : array [bucket_t] of boolean;
    ptr        : ptr_t;
    next_off   : ptr_t;
    hold_valid : boolean;
    hold_top   : offset_t;
    epoch      : boolean;
    fence_busy : boolean;
    slot_state : array [slot_t] of slot_st_t;
    -- current table of the region; the staging table is NEW throughout
    cur_loc    : array [bucket_t] of loc_t;
    -- what has happened to each line, for the checks
    ghost      : array [line_t] of ghost_t;
    copy_read_in : array [line_t] of boolean;
  end;

var
  st : state_t;

-- HELPERS

function line_bucket(l : line_t) : bucket_t;
begin
  return l / NUM_OFFSETS;
end;

function line_offset(l : line_t) : offset_t;
begin
  return l % NUM_OFFSETS;
end;

function mig_active(s : state_t) : boolean;
begin
  return s.phase != IDLE;
end;

-- stage 4 rule against this cycle's registered migration state
function choose(s : state_t; r : req_t) : choice_t;
var b : bucket_t;
var o : offset_t;
var use : loc_t;
begin
  b := line_bucket(r.line);
  o := line_offset(r.line);
  use := r.cur;
  if mig_active(s) then
    if s.done[b] | (b = s.bucket & o < s.ptr) then
      use := r.stg;
    elsif b = s.bucket & s.hold_valid & s.ptr <= o & o <= s.hold_top then
      return HOLD;
    endif;
  endif;
  if use = OLD then return GO_OLD; else return GO_NEW; endif;
end;

function busy_epoch(s : state_t; e : boolean) : boolean;
begin
  return (s.h5.valid & s.h5.epoch = e) | (s.hrt.valid & s.hrt.epoch = e)
       | (s.m5.valid & s.m5.epoch = e) | (s.mrd.valid & s.mrd.epoch = e)
       | (s.mwr.valid & s.mwr.epoch = e);
end;

function slot_line(s : state_t; k : slot_t) : line_t;
var o : offset_t;
begin
  o := s.ptr + ((k + WINDOW - (s.ptr % WINDOW)) % WINDOW);
  return s.bucket * NUM_OFFSETS + o;
end;

function host_count(s : state_t) : 0..4;
begin
  return (s.h3.valid ? 1 : 0) + (s.h4.valid ? 1 : 0) + (s.h5.valid ? 1 : 0) + (s.hrt.valid ? 1 : 0);
end;

function in_flight(s : state_t) : count_t;
begin
  return s.next_off - s.ptr;
end;

-- the entries stage 3 reads this cycle
procedure table_read(s : state_t; var r : req_t);
begin
  r.cur := s.cur_loc[line_bucket(r.line)];
  r.stg := NEW;
end;

procedure check_host_choice(s : state_t; r : req_t; c : choice_t);
begin
  if c = GO_OLD & s.ghost[r.line] != UNTOUCHED then
    error "request chose the old location after its line was started";
  endif;
  if c = GO_NEW & s.ghost[r.line] != COPIED then
    error "request chose the new location before its copy write was admitted";
  endif;
end;

procedure check_admission(s : state_t; r : req_t);
begin
  if r.loc = OLD & s.copy_read_in[r.line] then
    if r.kind = WR then
      error "host write landed at the old location after its line's copy read";
    else
      error "host read landed at the old location after its line's copy read";
    endif;
  endif;
end;

startstate "reset"
begin
  clear st;
  st.phase := IDLE;
  for b : bucket_t do st.cur_loc[b] := OLD; endfor;
  for k : slot_t do st.slot_state[k] := S_FREE; endfor;
  for l : line_t do st.ghost[l] := UNTOUCHED; endfor;
end;

-- CLOCK
-- Up to HOST_LIMIT host writes are in the host pipeline (host_in 1 to 4 picks
-- the line). adm_h and adm_m admit the router's host and migration inputs, ret
-- returns copy data, and tok gives a rate token or starts the migration.

ruleset host_in : host_in_t; adm_h : boolean; adm_m : boolean; ret : boolean; tok : boolean do
  rule "cycle"
    true
  ==>
  var old : state_t;
  var c : choice_t;
  var hrt_free : boolean;
  var h5_free : boolean;
  var h4_free : boolean;
  var mrd_free : boolean;
  var mwr_free : boolean;
  var m5_free : boolean;
  var m4_free : boolean;
  var m3_free : boolean;
  var out_taken : boolean;
  var retired : count_t;
  var stop : boolean;
  var found : boolean;
  var k : slot_t;
  var started_line : boolean;
  begin
    old := st;

    -- HOST ROUTER INPUT
    hrt_free := !old.hrt.valid | adm_h;
    if old.hrt.valid & adm_h then
      check_admission(old, old.hrt);
      clear st.hrt;
    endif;

    -- HOST OUTPUT REGISTER
    h5_free := !old.h5.valid | hrt_free;
    if old.h5.valid & hrt_free then
      st.hrt := old.h5;
      clear st.h5;
    endif;

    -- HOST STAGE 4
    h4_free := !old.h4.valid;
    if old.h4.valid then
      c := choose(old, old.h4);
      if c != HOLD & h5_free then
        check_host_choice(old, old.h4, c);
        st.h5 := old.h4;
        st.h5.loc := (c = GO_OLD) ? OLD : NEW;
        st.h5.epoch := old.epoch;
        st.h5.cur := OLD;
        st.h5.stg := OLD;
        clear st.h4;
        h4_free := true;
      else
        table_read(old, st.h4);
      endif;
    endif;

    -- HOST STAGE 3
    if old.h3.valid & h4_free then
      st.h4 := old.h3;
      table_read(old, st.h4);
      clear st.h3;
    endif;

    -- HOST INPUT
    if host_in != 0 & !st.h3.valid & host_count(old) < HOST_LIMIT then
      clear st.h3;
      st.h3.valid := true;
      st.h3.kind := WR;
      st.h3.line := host_in - 1;
    endif;

    -- MIGRATION ROUTER CHANNELS
    mrd_free := !old.mrd.valid | adm_m;
    if old.mrd.valid & adm_m then
      st.copy_read_in[old.mrd.line] := true;
      if old.slot_state[old.mrd.slot] != S_RD_SENT then error "copy read admitted for an idle slot"; endif;
      st.slot_state[old.mrd.slot] := S_RD_ADM;
      clear st.mrd;
    endif;
    mwr_free := !old.mwr.valid | adm_m;
    if old.mwr.valid & adm_m then
      if old.slot_state[old.mwr.slot] != S_WR_SENT then error "copy write admitted for an idle slot"; endif;
      st.slot_state[old.mwr.slot] := S_DONE;
      st.ghost[old.mwr.line] := COPIED;
      clear st.mwr;
    endif;

    -- MIGRATION OUTPUT REGISTER
    m5_free := !old.m5.valid;
    if old.m5.valid then
      if old.m5.kind = RD & mrd_free then
        st.mrd := old.m5;
        clear st.m5;
        m5_free := true;
      elsif old.m5.kind = WR & mwr_free then
        st.mwr := old.m5;
        clear st.m5;
        m5_free := true;
      endif;
    endif;

    -- MIGRATION STAGE 4
    m4_free := !old.m4.valid | m5_free;
    if old.m4.valid & m5_free then
      st.m5 := old.m4;
      st.m5.loc := old.m4.staging ? old.m4.stg : old.m4.cur;
      st.m5.epoch := old.epoch;
      clear st.m4;
    elsif old.m4.valid then
      table_read(old, st.m4);
    endif;

    -- MIGRATION STAGE 3
    m3_free := !old.m3.valid | m4_free;
    if old.m3.valid & m4_free then
      st.m4 := old.m3;
      table_read(old, st.m4);
      clear st.m3;
    endif;

    -- ENGINE REQUEST REGISTER
    out_taken := old.eng_out.valid & m3_free;
    if out_taken then
      st.m3 := old.eng_out;
      clear st.eng_out;
    endif;
    if !old.eng_out.valid | out_taken then
      found := false;
      for j : 0..WINDOW-1 do
        k := (old.ptr + j) % WINDOW;
        if !found & old.slot_state[k] = S_WR_REQ then
          found := true;
          clear st.eng_out;
          st.eng_out.valid := true;
          st.eng_out.kind := WR;
          st.eng_out.staging := true;
          st.eng_out.line := slot_line(old, k);
          st.eng_out.slot := k;
          st.slot_state[k] := S_WR_SENT;
        endif;
      endfor;
      for j : 0..WINDOW-1 do
        k := (old.ptr + j) % WINDOW;
        if !found & old.slot_state[k] = S_RD_REQ then
          found := true;
          clear st.eng_out;
          st.eng_out.valid := true;
          st.eng_out.kind := RD;
          st.eng_out.staging := false;
          st.eng_out.line := slot_line(old, k);
          st.eng_out.slot := k;
          st.slot_state[k] := S_RD_SENT;
        endif;
      endfor;
    endif;

    -- COPY DATA RETURN
    if ret then
      found := false;
      for j : 0..WINDOW-1 do
        k := (old.ptr + j) % WINDOW;
        if !found & old.slot_state[k] = S_RD_ADM then
          found := true;
          st.slot_state[k] := S_WR_REQ;
        endif;
      endfor;
    endif;

    -- FENCE
    if old.fence_busy & !busy_epoch(old, !old.epoch) then
      k := old.hold_top % WINDOW;
      if old.slot_state[k] != S_FENCE then error "fence finished for a slot not waiting on it"; endif;
      st.slot_state[k] := S_RD_REQ;
      st.fence_busy := false;
    endif;

    -- ENGINE PHASES
    switch old.phase
      case IDLE:
        if tok & !old.started then
          st.phase := RUN;
          st.started := true;
          st.bucket := 0;
          for b : bucket_t do st.done[b] := false; endfor;
          st.ptr := 0;
          st.next_off := 0;
          st.hold_valid := false;
          st.hold_top := 0;
        endif;

      case RUN:
        -- retire in order from the front
        retired := 0;
        stop := false;
        for j : 0..WINDOW-1 do
          k := (old.ptr + j) % WINDOW;
          if !stop & j < in_flight(old) & old.slot_state[k] = S_DONE then
            retired := retired + 1;
            st.slot_state[k] := S_FREE;
          else
            stop := true;
          endif;
        endfor;
        st.ptr := old.ptr + retired;

        -- start a line: extend the hold and flip the epoch together
        started_line := tok & old.next_off < NUM_OFFSETS & in_flight(old) < WINDOW & !old.fence_busy;
        if started_line then
          if busy_epoch(old, !old.epoch) then error "epoch flipped before the previous fence finished"; endif;
          k := old.next_off % WINDOW;
          if old.slot_state[k] != S_FREE then error "line started on a busy slot"; endif;
          st.slot_state[k] := S_FENCE;
          st.hold_top := old.next_off;
          st.next_off := old.next_off + 1;
          st.epoch := !old.epoch;
          st.fence_busy := true;
          st.ghost[old.bucket * NUM_OFFSETS + old.next_off] := STARTED;
        endif;
        st.hold_valid := st.next_off - st.ptr > 0;

        if st.ptr = NUM_OFFSETS then
          st.done[old.bucket] := true;
          st.phase := SELECT;
        endif;

      case SELECT:
        found := false;
        for b : bucket_t do
          if !found & !old.done[b] then
            found := true;
            st.bucket := b;
          endif;
        endfor;
        if found then
          st.ptr := 0;
          st.next_off := 0;
          st.hold_top := 0;
          st.phase := RUN;
        else
          st.phase := SWAP;
        endif;

      case SWAP:
        -- the register block copies staging into current at this edge
        for b : bucket_t do st.cur_loc[b] := NEW; endfor;
        st.phase := TAIL1;

      case TAIL1:
        st.phase := TAIL2;

      case TAIL2:
        st.phase := IDLE;
        st.bucket := 0;
        st.ptr := 0;
        st.next_off := 0;
        for b : bucket_t do st.done[b] := false; endfor;
    endswitch;
  end;
end;

-- PROPERTIES

invariant "window bound"
  st.next_off - st.ptr <= WINDOW;

invariant "hold covers every started line"
  st.phase = RUN -> (st.hold_valid = (st.next_off > st.ptr)
                     & (st.hold_valid -> st.hold_top + 1 = st.next_off));

invariant "idle engine holds nothing"
  st.phase = IDLE -> (!st.hold_valid & !st.fence_busy);

liveness "migration finishes"
  st.started & st.phase = IDLE;
