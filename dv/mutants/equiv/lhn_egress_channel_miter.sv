// Egress channel against its copy with one planted fault, both from reset
module lhn_egress_channel_miter #(
    parameter int SOURCES       = 3,
    parameter int WIDTH         = 2,
    parameter int CREDITS       = 2,
    parameter int MESSAGE_BEATS = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [SOURCES-1:0]              src_valid,
    input logic [SOURCES-1:0][WIDTH-1:0]   src_message,
    input logic                            credit_return
);
  logic [SOURCES-1:0] ready_a, ready_b;
  logic               valid_a, valid_b;
  logic [WIDTH-1:0]   message_a, message_b;
  logic               init_q = 1'b1;

  lhn_egress_channel #(.SOURCES(SOURCES), .WIDTH(WIDTH), .CREDITS(CREDITS),
      .MESSAGE_BEATS(MESSAGE_BEATS)) u_a (
      .clk(clk), .rst_n(rst_n), .src_valid(src_valid), .src_ready(ready_a),
      .src_message(src_message), .out_valid(valid_a), .out_message(message_a),
      .credit_return(credit_return));

  lhn_egress_channel_mutant #(.SOURCES(SOURCES), .WIDTH(WIDTH), .CREDITS(CREDITS),
      .MESSAGE_BEATS(MESSAGE_BEATS)) u_b (
      .clk(clk), .rst_n(rst_n), .src_valid(src_valid), .src_ready(ready_b),
      .src_message(src_message), .out_valid(valid_b), .out_message(message_b),
      .credit_return(credit_return));

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q && rst_n) begin
      assert (ready_a == ready_b && valid_a == valid_b &&
              (!valid_a || message_a == message_b));
    end
  end
endmodule
