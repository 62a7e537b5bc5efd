// Sync unit against its copy with one planted fault, both from reset, at two entries.
// The line cache never executes a sync request in the cycle after a reset, because no
// request is accepted before the directory's initialization ends, so the miter keeps
// execution out of that cycle.
module lhn_sync_miter
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
#(
    parameter int WAITERS = 2,
    parameter int LOOKUPS = 2,
    localparam int OCCUPANCY_W = $clog2(WAITERS + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       alc_sync_lookup_valid,
    input trk_t       alc_sync_lookup_trk,
    input word_addr_t alc_sync_lookup_addr,
    input logic       alc_sync_exec_valid,
    input sync_exec_t alc_sync_exec,
    input word_t      alu_sync_old_word,
    input logic       alu_sync_old_poison,
    input logic       egr_sync_rsp_ready,
    input agent_vec_t ras_sync_quarantine,
    input logic       ras_sync_cancel_valid,
    input logic       ras_sync_cancel_all,
    input word_addr_t ras_sync_cancel_addr,
    input logic       ras_sync_high_water_clear
);
  typedef struct packed {
    logic                   lookup_ready;
    logic                   result_valid;
    sync_result_t           result;
    logic                   rsp_valid;
    rsp_t                   rsp;
    logic                   cancel_ready;
    sync_evt_t              evt;
    logic                   err_valid;
    sync_err_t              err;
    logic [OCCUPANCY_W-1:0] occupancy;
    logic [OCCUPANCY_W-1:0] high_water;
  } sync_out_t;

  sync_out_t out_a;
  sync_out_t out_b;
  logic      init_q = 1'b1;
  logic      reset_q;

  lhn_sync #(
      .WAITERS(WAITERS),
      .LOOKUPS(LOOKUPS)
  ) u_a (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alc_sync_lookup_valid    (alc_sync_lookup_valid),
      .alc_sync_lookup_trk      (alc_sync_lookup_trk),
      .alc_sync_lookup_addr     (alc_sync_lookup_addr),
      .sync_alc_lookup_ready    (out_a.lookup_ready),
      .alc_sync_exec_valid      (alc_sync_exec_valid),
      .alc_sync_exec            (alc_sync_exec),
      .alu_sync_old_word        (alu_sync_old_word),
      .alu_sync_old_poison      (alu_sync_old_poison),
      .sync_alc_result_valid    (out_a.result_valid),
      .sync_alc_result          (out_a.result),
      .sync_egr_rsp_valid       (out_a.rsp_valid),
      .egr_sync_rsp_ready       (egr_sync_rsp_ready),
      .sync_egr_rsp             (out_a.rsp),
      .ras_sync_quarantine      (ras_sync_quarantine),
      .ras_sync_cancel_valid    (ras_sync_cancel_valid),
      .ras_sync_cancel_all      (ras_sync_cancel_all),
      .ras_sync_cancel_addr     (ras_sync_cancel_addr),
      .sync_ras_cancel_ready    (out_a.cancel_ready),
      .ras_sync_high_water_clear(ras_sync_high_water_clear),
      .sync_ras_evt             (out_a.evt),
      .sync_ras_err_valid       (out_a.err_valid),
      .sync_ras_err             (out_a.err),
      .sync_ras_occupancy       (out_a.occupancy),
      .sync_ras_high_water      (out_a.high_water)
  );

  lhn_sync_mutant #(
      .WAITERS(WAITERS),
      .LOOKUPS(LOOKUPS)
  ) u_b (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alc_sync_lookup_valid    (alc_sync_lookup_valid),
      .alc_sync_lookup_trk      (alc_sync_lookup_trk),
      .alc_sync_lookup_addr     (alc_sync_lookup_addr),
      .sync_alc_lookup_ready    (out_b.lookup_ready),
      .alc_sync_exec_valid      (alc_sync_exec_valid),
      .alc_sync_exec            (alc_sync_exec),
      .alu_sync_old_word        (alu_sync_old_word),
      .alu_sync_old_poison      (alu_sync_old_poison),
      .sync_alc_result_valid    (out_b.result_valid),
      .sync_alc_result          (out_b.result),
      .sync_egr_rsp_valid       (out_b.rsp_valid),
      .egr_sync_rsp_ready       (egr_sync_rsp_ready),
      .sync_egr_rsp             (out_b.rsp),
      .ras_sync_quarantine      (ras_sync_quarantine),
      .ras_sync_cancel_valid    (ras_sync_cancel_valid),
      .ras_sync_cancel_all      (ras_sync_cancel_all),
      .ras_sync_cancel_addr     (ras_sync_cancel_addr),
      .sync_ras_cancel_ready    (out_b.cancel_ready),
      .ras_sync_high_water_clear(ras_sync_high_water_clear),
      .sync_ras_evt             (out_b.evt),
      .sync_ras_err_valid       (out_b.err_valid),
      .sync_ras_err             (out_b.err),
      .sync_ras_occupancy       (out_b.occupancy),
      .sync_ras_high_water      (out_b.high_water)
  );

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    reset_q <= !rst_n;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (reset_q) assume (!alc_sync_exec_valid);
    if (!init_q && rst_n) begin
      assert (out_a.lookup_ready == out_b.lookup_ready &&
              out_a.result_valid == out_b.result_valid &&
              (!out_a.result_valid || out_a.result == out_b.result) &&
              out_a.rsp_valid == out_b.rsp_valid &&
              (!out_a.rsp_valid || out_a.rsp == out_b.rsp) &&
              out_a.cancel_ready == out_b.cancel_ready && out_a.evt == out_b.evt &&
              out_a.err_valid == out_b.err_valid &&
              (!out_a.err_valid || out_a.err == out_b.err) &&
              out_a.occupancy == out_b.occupancy && out_a.high_water == out_b.high_water);
    end
  end
endmodule
