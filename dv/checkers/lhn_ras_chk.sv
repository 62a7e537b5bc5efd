// RAS unit rules: the APB handshake, saturating counters, the count of released CompAck
// waits, the interrupt level, the quarantine mask, the scrub request handshake, and the
// reduction counters and error log.

// verilator lint_off UNUSEDSIGNAL
module lhn_ras_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,

    input logic [IRQ_BITS-1:0] irq_status_q,
    input logic [IRQ_BITS-1:0] irq_enable_q,
    input logic [IRQ_BITS-1:0] irq_set_r2,
    input logic [COUNT_W-1:0] counter_q[COUNTERS],
    input logic [COUNTERS-1:0] counter_clear,
    input release_count_t trk_ras_release_count,

    input logic       snp_ras_quarantine_valid,
    input agent_vec_t snp_ras_quarantine,
    input agent_vec_t ras_quarantine,

    input logic ras_dir_scrub_valid,
    input set_t ras_dir_scrub_set,
    input logic dir_ras_scrub_ready,

    // sync unit
    input logic                             ras_sync_cancel_valid,
    input logic                             sync_ras_cancel_ready,
    input logic                             ras_sync_cancel_all,
    input lhn_sync_pkg::word_addr_t         ras_sync_cancel_addr,
    input logic                [SYNC_COUNTERS-1:0] sync_strobe,
    input logic                [SYNC_COUNTERS-1:0] sync_counter_clear,
    input logic                [      COUNT_W-1:0] sync_counter_q     [SYNC_COUNTERS],

    // line reductions
    input logic                              trk_ras_reduce_err_valid,
    input reduce_err_t                       trk_ras_reduce_err,
    input logic                              alc_ras_reduce_err_valid,
    input reduce_err_t                       alc_ras_reduce_err,
    input logic                              alc_ras_reduce_done,
    input logic        [REDUCE_COUNTERS-1:0] reduce_counter_clear,
    input logic        [        COUNT_W-1:0] reduce_counter_q       [REDUCE_COUNTERS],
    input logic                              reduce_log_clear,
    input logic                              reduce_overflow_clear,
    input logic                              reduce_log_valid_q,
    input logic                              reduce_log_overflow_q,
    input reduce_err_t                       reduce_log_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam logic [COUNT_W-1:0] SATURATED = '1;

  // APB
  apb_ready_always :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready)
  else $error("ras: PREADY low");

  apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable)
  else $error("ras: PSLVERR outside an access phase");

  apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> $past(
      apb_psel && !apb_penable
  ))
  else $error("ras: access phase without a setup phase");

  apb_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pwrite |-> !$isunknown(
      {apb_prdata, apb_pslverr}
  ))
  else $error("ras: read data unknown");

  // Interrupt
  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("ras: irq %0d with status %h and enable %h", irq, irq_status_q, irq_enable_q);

  irq_cause_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_set_r2 != '0) |=> (irq_status_q & $past(
      irq_set_r2
  )) == $past(
      irq_set_r2
  ))
  else $error("ras: interrupt cause did not set its status bit");

  // Counters move up and stop at all ones, except on a clear
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter
    logic [COUNT_W-1:0] value;
    logic               clear;
    logic [COUNT_W-1:0] value_prev_q;
    logic               clear_prev_q;

    assign value = counter_q[counter];
    assign clear = counter_clear[counter];

    always_ff @(posedge clk) begin
      value_prev_q <= value;
      clear_prev_q <= clear;
    end

    counter_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_prev_q |-> value >= value_prev_q)
    else $error("ras: counter %0d went down without a clear", counter);

    counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
      !clear_prev_q && value_prev_q == SATURATED |-> value == SATURATED)
    else $error("ras: counter %0d wrapped", counter);
  end

  // The release counter adds the tracker's count two cycles later
  localparam int RELEASE = int'(CNT_QUARANTINE_RELEASE);

  release_count_t     release_q             [2];
  logic [COUNT_W-1:0] release_value_prev_q;
  logic               release_clear_prev_q;
  logic [  COUNT_W:0] release_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q[0] <= '0;
      release_q[1] <= '0;
    end else begin
      release_q[0] <= trk_ras_release_count;
      release_q[1] <= release_q[0];
    end
  end

  always_ff @(posedge clk) begin
    release_value_prev_q <= counter_q[RELEASE];
    release_clear_prev_q <= counter_clear[RELEASE];
  end

  assign release_sum = {1'b0, release_value_prev_q} + (COUNT_W + 1)'(release_q[1]);

  release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_q[RELEASE] == (release_clear_prev_q ? COUNT_W'(release_q[1]) :
                           release_sum[COUNT_W] ? SATURATED : release_sum[COUNT_W-1:0]))
  else $error("ras: release counter %0d, expected %0d more than %0d", counter_q[RELEASE],
              release_q[1], release_value_prev_q);

  // Quarantine mask grows only by a quarantine from the snoop unit
  quarantine_from_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) (ras_quarantine & ~$past(
      ras_quarantine
  )) == '0 || $past(
      snp_ras_quarantine_valid
  ) && (ras_quarantine & ~$past(
      ras_quarantine
  ) & ~$past(
      snp_ras_quarantine
  )) == '0)
  else $error("ras: agent quarantined without a snoop timeout");

  // Scrub request
  lhn_handshake_chk #(
      .WIDTH($bits(set_t))
  ) scrub_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ras_dir_scrub_valid),
      .ready(dir_ras_scrub_ready),
      .data (ras_dir_scrub_set)
  );

  // Sync cancel command
  lhn_handshake_chk #(
      .WIDTH(1 + $bits(lhn_sync_pkg::word_addr_t))
  ) cancel_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ras_sync_cancel_valid),
      .ready(sync_ras_cancel_ready),
      .data ({ras_sync_cancel_all, ras_sync_cancel_addr})
  );

  // Sync counters add their strobe, saturate, and restart from it on a clear
  for (genvar counter = 0; counter < SYNC_COUNTERS; counter++) begin : gen_sync_counter
    logic [COUNT_W-1:0] value_prev_q;
    logic               clear_prev_q;
    logic               strobe_prev_q;

    always_ff @(posedge clk) begin
      value_prev_q  <= sync_counter_q[counter];
      clear_prev_q  <= sync_counter_clear[counter];
      strobe_prev_q <= sync_strobe[counter];
    end

    sync_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      !$past(!rst_n) |-> sync_counter_q[counter] ==
        (clear_prev_q ? COUNT_W'(strobe_prev_q) :
         value_prev_q == SATURATED ? SATURATED : value_prev_q + COUNT_W'(strobe_prev_q)))
    else $error("ras: sync counter %0d holds %0d after %0d", SYNC_COUNTER_FIRST + counter,
                sync_counter_q[counter], value_prev_q);
  end

  // Reduction strobes
  reduce_strobes_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({trk_ras_reduce_err_valid, alc_ras_reduce_err_valid, alc_ras_reduce_done}))
  else $error("ras: reduction strobe unknown");

  reduce_trk_record_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ras_reduce_err_valid |-> !$isunknown(trk_ras_reduce_err))
  else $error("ras: tracker reduction error record unknown");

  reduce_alc_record_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_ras_reduce_err_valid |-> !$isunknown(alc_ras_reduce_err))
  else $error("ras: line cache reduction error record unknown");

  // Reduction counters take their strobes two cycles later, since the unit registers
  // them first. Each error port adds one, so the error counter can move by two.
  logic [1:0] reduce_step_q[2][REDUCE_COUNTERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_step_q <= '{default: '0};
    end else begin
      reduce_step_q[0][REDUCE_CNT_DONE]  <= 2'(alc_ras_reduce_done);
      reduce_step_q[0][REDUCE_CNT_ERROR] <= 2'(trk_ras_reduce_err_valid) +
          2'(alc_ras_reduce_err_valid);
      reduce_step_q[1] <= reduce_step_q[0];
    end
  end

  for (genvar counter = 0; counter < REDUCE_COUNTERS; counter++) begin : gen_reduce_counter
    logic [COUNT_W-1:0] value;
    logic               clear;
    logic [COUNT_W-1:0] value_prev_q;
    logic               clear_prev_q;
    logic [  COUNT_W:0] sum;

    assign value = reduce_counter_q[counter];
    assign clear = reduce_counter_clear[counter];

    always_ff @(posedge clk) begin
      value_prev_q <= value;
      clear_prev_q <= clear;
    end

    assign sum = {1'b0, value_prev_q} + (COUNT_W + 1)'(reduce_step_q[1][counter]);

    reduce_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      !$past(!rst_n) |-> value ==
        (clear_prev_q ? COUNT_W'(reduce_step_q[1][counter]) :
         sum[COUNT_W] ? SATURATED : sum[COUNT_W-1:0]))
    else $error("ras: reduction counter %0d holds %0d after %0d", REDUCE_COUNTER_FIRST + counter,
                value, value_prev_q);

    reduce_counter_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
      !$past(!rst_n) && !clear_prev_q |-> value >= value_prev_q)
    else $error("ras: reduction counter %0d went down without a clear",
                REDUCE_COUNTER_FIRST + counter);

    reduce_counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
      !$past(!rst_n) && !clear_prev_q && value_prev_q == SATURATED |-> value == SATURATED)
    else $error("ras: reduction counter %0d wrapped", REDUCE_COUNTER_FIRST + counter);
  end

  // Reduction error log
  // The records seen one cycle late line up with the unit's registered copy.
  logic        reduce_trk_prev_q;
  logic        reduce_alc_prev_q;
  reduce_err_t reduce_trk_record_prev_q;
  reduce_err_t reduce_alc_record_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_trk_prev_q <= 1'b0;
      reduce_alc_prev_q <= 1'b0;
    end else begin
      reduce_trk_prev_q <= trk_ras_reduce_err_valid;
      reduce_alc_prev_q <= alc_ras_reduce_err_valid;
    end
  end

  always_ff @(posedge clk) begin
    reduce_trk_record_prev_q <= trk_ras_reduce_err;
    reduce_alc_record_prev_q <= alc_ras_reduce_err;
  end

  reduce_log_holds_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    reduce_log_valid_q && !reduce_log_clear |=> reduce_log_valid_q && $stable(reduce_log_q))
  else $error("ras: reduction log replaced its first error");

  reduce_log_takes_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!reduce_log_valid_q || reduce_log_clear) && reduce_trk_prev_q |=>
      reduce_log_valid_q && reduce_log_q == $past(reduce_trk_record_prev_q))
  else $error("ras: reduction log missed the tracker's error");

  reduce_log_takes_line_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!reduce_log_valid_q || reduce_log_clear) && !reduce_trk_prev_q && reduce_alc_prev_q |=>
      reduce_log_valid_q && reduce_log_q == $past(reduce_alc_record_prev_q))
  else $error("ras: reduction log missed the line cache's error");

  reduce_log_rises_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!reduce_log_valid_q || reduce_log_clear) && !reduce_trk_prev_q && !reduce_alc_prev_q |=>
      !reduce_log_valid_q)
  else $error("ras: reduction log set without an error");

  reduce_overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    reduce_trk_prev_q && reduce_alc_prev_q ||
      reduce_log_valid_q && !reduce_log_clear && (reduce_trk_prev_q || reduce_alc_prev_q)
      |=> reduce_log_overflow_q)
  else $error("ras: reduction error lost without setting overflow");

  reduce_overflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reduce_log_overflow_q ##1 reduce_log_overflow_q |-> $past(
      reduce_trk_prev_q || reduce_alc_prev_q
  ))
  else $error("ras: reduction overflow set without an error");

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL
