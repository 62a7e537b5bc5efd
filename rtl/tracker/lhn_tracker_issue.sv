// Round-robin issue from the tracker entries into one registered valid/ready port.
// The output register keeps valid and payload stable until ready, and it is
// refilled in the cycle it drains, so the port can take one transfer per cycle.
module lhn_tracker_issue #(
    parameter int N     = 64,
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic [N-1:0]            req,
    input  logic [N-1:0][WIDTH-1:0] payload,
    output logic [N-1:0]            grant,
    // index of the entry granted in this cycle, and of the one in the output register
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_index,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] out_index,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_payload
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [      N-1:0] arb_grant;
  logic [INDEX_W-1:0] arb_index;
  logic               arb_valid;
  logic               slot_free;
  logic               load;
  logic [  WIDTH-1:0] selected;

  assign slot_free = !out_valid || out_ready;
  assign load      = arb_valid && slot_free;

  lhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (load),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  always_comb begin
    selected = '0;
    for (int index = 0; index < N; index++) begin
      selected |= arb_grant[index] ? payload[index] : '0;
    end
  end

  assign grant = load ? arb_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (slot_free) begin
      out_valid <= arb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_payload <= selected;
      out_index   <= arb_index;
    end
  end

  assign grant_index = arb_index;

endmodule
