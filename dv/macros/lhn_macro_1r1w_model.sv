// Simulation model of a platform register-file macro with one read and one
// write port

module lhn_macro_1r1w_model #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  // A mask bit of 1 writes that bit.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // The output is unknown after an idle cycle, and a read that meets a write
  // of its own address is a collision with an unknown result.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && raddr_in == waddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always @(posedge rclk) begin
    if (ren_in && wen_in) begin
      read_write_collision :
      assert (raddr_in != waddr_in)
      else $error("%m: read and write of address %0d in one cycle", raddr_in);
    end
  end

endmodule
