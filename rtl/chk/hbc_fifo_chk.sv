// Occupancy, handshake and order assertions of one flop FIFO.
module hbc_fifo_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [CNT_W-1:0] count
);

  logic push_fire;
  logic pop_fire;
  logic push_taken;
  logic pop_taken;
  logic [CNT_W-1:0] used_q;
  logic [PTR_W-1:0] tail;  // first free model entry after this cycle's pop
  logic [WIDTH-1:0] model_q[DEPTH];  // entry 0 is the head

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign push_taken = push_fire && (used_q != CNT_W'(DEPTH));
  assign pop_taken  = pop_fire && (used_q != '0);

  // REFERENCE QUEUE
  // The model shifts toward its head on every pop, so it shares no pointer logic with the FIFO.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + CNT_W'(push_taken) - CNT_W'(pop_taken);
    end
  end

  assign tail = PTR_W'(used_q - CNT_W'(pop_taken));

  always_ff @(posedge clk) begin
    if (pop_taken) begin
      for (int unsigned e = 0; e + 1 < DEPTH; e++) begin
        model_q[e] <= model_q[e+1];
      end
    end
    if (push_taken) begin
      model_q[tail] <= push_data;
    end
  end

  // FLAGS AND COUNT
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == used_q);

  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (used_q != CNT_W'(DEPTH)));

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (used_q != '0));

  // ORDER
  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && (used_q != '0) |-> (pop_data == model_q[0]));

  // PUSH HANDSHAKE
  // A push refused by a full queue is offered again unchanged. The AXI queues have this from the
  // host, and a user that ignores push_ready must never push into a full queue, because the push
  // would be lost.
  a_push_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && !push_ready |=> push_valid && (push_data == $past(
      push_data
  )));

endmodule

bind hbc_fifo hbc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) chk (.*);
