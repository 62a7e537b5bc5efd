// FIFO occupancy, flags and ordering. We keep a shadow copy of the queue, so
// every lhn_fifo in a simulation also checks that it pops what was pushed, in
// order.

module lhn_fifo_chk #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Flags and count
  flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_valid, push_ready, pop_valid, pop_ready, count}
  ))
  else $error("fifo: control unknown");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("fifo: count %0d above depth %0d", $sampled(count), DEPTH);

  ready_iff_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (int'(count) != DEPTH))
  else $error("fifo: push_ready %0b with count %0d", $sampled(push_ready), $sampled(count));

  valid_iff_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0))
  else $error("fifo: pop_valid %0b with count %0d", $sampled(pop_valid), $sampled(count));

  int count_next;

  assign count_next = int'(count) + int'(push_fire) - int'(pop_fire);

  count_follows_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> int'(count) == $past(count_next))
  else $error("fifo: count %0d does not follow push and pop", $sampled(count));

  // Shadow queue
  logic [WIDTH-1:0] shadow_q      [DEPTH];
  int               shadow_head_q;
  int               shadow_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= 0;
      shadow_tail_q <= 0;
    end else begin
      if (push_fire) begin
        shadow_tail_q <= (shadow_tail_q == DEPTH - 1) ? 0 : shadow_tail_q + 1;
      end
      if (pop_fire) begin
        shadow_head_q <= (shadow_head_q == DEPTH - 1) ? 0 : shadow_head_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      shadow_q[shadow_tail_q] <= push_data;
    end
  end

  pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data === shadow_q[shadow_head_q])
  else
    $error("fifo: popped %0h, expected %0h", $sampled(pop_data), $sampled(shadow_q[shadow_head_q]));

  // Pop side keeps its offer until taken
  lhn_handshake_chk #(
      .WIDTH(WIDTH)
  ) pop_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pop_valid),
      .ready(pop_ready),
      .data (pop_data)
  );

  // verilator lint_on SYNCASYNCNET

endmodule
