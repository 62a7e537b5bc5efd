// Memory-beat profile monitor of the top-level testbench (not part of the design).
// Bound into lhn_linebuf, it reports every cycle in which an AXI R beat is offered to
// the line buffers, and whether it was taken or what held it.

// verilator lint_off UNUSEDSIGNAL
module lhn_linebuf_profile
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_linebuf_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       active,
    input logic       rbeat_valid,
    input logic       rbeat_ready,
    input lb_rbeat_t  rbeat,
    input logic       din_valid,
    input din_t       din,
    input logic [BEATS-1:0] merge_busy,
    input logic [BEATS-1:0] rskid_valid
);

  import "DPI-C" function void lhn_lb_rbeat_cycle(input int state);

  // 0 taken, 1 data-in beat on the bank, 2 merge read in the bank, 3 beat 1 behind a
  // beat 0 in its skid register, 4 anything else
  int state;

  always_comb begin
    if (rbeat_ready) begin
      state = 0;
    end else if (din_valid && din.beat == rbeat.beat) begin
      state = 1;
    end else if (merge_busy[rbeat.beat]) begin
      state = 2;
    end else if (rbeat.beat && rskid_valid[0]) begin
      state = 3;
    end else begin
      state = 4;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && active && rbeat_valid) begin
      lhn_lb_rbeat_cycle(state);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lhn_linebuf lhn_linebuf_profile linebuf_profile (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (active_q),
    .rbeat_valid(axi_lb_rbeat_valid),
    .rbeat_ready(lb_axi_rbeat_ready),
    .rbeat      (axi_lb_rbeat),
    .din_valid  (din_valid_a_q),
    .din        (din_a),
    .merge_busy (merge_busy),
    .rskid_valid(rskid_valid_q)
);
