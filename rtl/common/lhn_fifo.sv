// First-word-fall-through FIFO in flops. The head entry drives pop_data
// straight from storage, and push_ready depends only on the count, so no
// combinational path crosses the FIFO. Pointers wrap at DEPTH, which need not
// be a power of two.

module lhn_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);
  localparam logic [POINTER_W:0] LAST_ENTRY_WIDE = (POINTER_W + 1)'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (DEPTH < 1) begin : gen_depth_check
    $fatal(1, "lhn_fifo needs DEPTH of at least 1");
  end

  logic                 push_fire;
  logic                 pop_fire;
  logic [  COUNT_W-1:0] count_q;
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [    WIDTH-1:0] storage_q       [DEPTH];

  assign push_ready = count_q != FULL_COUNT;
  assign pop_valid  = count_q != '0;
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_fire) begin
      write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // Storage
  for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (push_fire && (write_pointer_q == POINTER_W'(entry))) begin
        storage_q[entry] <= push_data;
      end
    end
  end

  // The pointer type reaches past the last entry when DEPTH is not a power of
  // two, so the head read is bounded to keep its value out of the tools' hands.
  // The compare is one bit wider, or it would be constant at a power-of-two
  // depth. A bounded index keeps the head path as short as the plain one, where
  // an AND-OR select over every entry was slower at full size.
  always_comb begin
    if ({1'b0, read_pointer_q} <= LAST_ENTRY_WIDE) begin
      pop_data = storage_q[read_pointer_q];
    end else begin
      pop_data = '0;
    end
  end

  assign count = count_q;

endmodule
