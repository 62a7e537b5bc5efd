// latacunga-hn home node slice.
// Requests enter through ingress, are serialized per line by the hazard unit and
// run in the tracker table, which drives the directory pipeline, the snoop unit,
// the memory port and the line buffers. Atomics run at home in the atomic line
// cache and its ALU, with the barrier and queue-lock unit beside the ALU for sync
// requests, and the victim engine drains entries that the directory evicts. Egress
// arbitrates the three fabric output channels under credits, and the RAS unit
// collects every unit's error events behind the register port.
module lhn_top
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_ras_pkg::*;
  import lhn_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // request channel
    input  logic     req_valid,
    output logic     req_ready,
    input  req_msg_t req_msg,

    // snoop-response channel
    input  logic      srsp_valid,
    output logic      srsp_ready,
    input  srsp_msg_t srsp_msg,

    // data-in channel
    input  logic     din_valid,
    output logic     din_ready,
    input  din_msg_t din_msg,

    // response channel
    output logic     rsp_valid,
    output rsp_msg_t rsp_msg,
    input  logic     rsp_credit_return,

    // snoop channel
    output logic     snp_valid,
    output snp_msg_t snp_msg,
    input  logic     snp_credit_return,

    // data-out channel
    output logic      dout_valid,
    output dout_msg_t dout_msg,
    input  logic      dout_credit_return,

    // AXI4 memory master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wuser,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_ruser,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // APB4 register slave
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  logic rst_n_sync;

  // ingress
  logic ing_alloc_valid;
  trk_t ing_alloc_id;
  req_t ing_alloc_req;
  logic ing_egr_rsp_valid;
  logic egr_ing_rsp_ready;
  rsp_t ing_egr_rsp;
  logic ing_ras_evt_valid;
  evt_t ing_ras_evt;
  evt_count_t ing_ras_evt_count;

  // hazard
  trk_vec_t haz_trk_head;
  trk_vec_t haz_trk_queued;
  logic haz_alc_enqueue_valid;
  logic haz_alc_flush_valid;
  trk_t haz_alc_trk;
  alc_slot_t haz_alc_slot;
  logic [ALC_LINES-1:0] haz_alc_slot_busy;
  logic [ALC_LINES-1:0] haz_alc_slot_pinned;
  trk_vec_t haz_trk_reduce_grant;

  // tracker
  trk_vec_t trk_retire;
  trk_vec_t trk_haz_free;
  logic trk_haz_pass_valid;
  block_t trk_haz_pass_block;
  line_t trk_haz_pass_line;
  block_vec_t trk_haz_block_release;
  logic trk_dir_lookup_valid;
  dir_lookup_t trk_dir_lookup;
  way_vec_t trk_dir_busy_ways;
  logic trk_lb_din_accept;
  logic trk_axi_rd_valid;
  axi_req_t trk_axi_rd;
  logic trk_axi_wr_valid;
  axi_req_t trk_axi_wr;
  logic trk_lb_send_valid;
  lb_send_t trk_lb_send;
  logic [OWNERS-1:0] trk_lb_poison;
  logic [OWNERS-1:0] trk_lb_gaps;
  logic [OWNERS-1:0] trk_lb_whole;
  logic trk_egr_rsp_valid;
  rsp_t trk_egr_rsp;
  logic trk_ras_evt_valid;
  evt_t trk_ras_evt;
  logic trk_alc_install_valid;
  alc_install_t trk_alc_install;
  logic trk_alc_flushed_valid;
  trk_t trk_alc_flushed_trk;
  trk_vec_t trk_haz_reduce_granted;
  trk_vec_t trk_haz_reduce_ready;
  trk_vec_t trk_alc_reduce_void;
  logic trk_lb_clear_valid;
  owner_t trk_lb_clear_line;

  // atomic line cache and ALU
  alc_tag_t [ALC_TAGS-1:0] alc_haz_tags;
  alc_tag_vec_t alc_haz_drop;
  logic alc_haz_ready;
  logic alc_haz_queued_valid;
  trk_t alc_haz_queued_trk;
  logic alc_trk_install_ready;
  logic alc_trk_installed_valid;
  trk_t alc_trk_installed_trk;
  logic alc_trk_installed_writeback;
  logic alc_trk_flush_valid;
  trk_t alc_trk_flush_trk;
  line_t alc_trk_flush_line;
  logic alc_trk_done_valid;
  trk_t alc_trk_done_trk;
  logic alc_trk_parked_valid;
  trk_t alc_trk_parked_trk;
  logic alc_trk_exec_valid;
  trk_t alc_trk_exec_trk;
  logic alc_trk_hold_valid;
  trk_t alc_trk_hold_trk;
  trk_vec_t trk_alc_gather;
  trk_vec_t trk_alc_snoop_wait;
  trk_vec_t trk_alc_read_wait;
  trk_vec_t trk_alc_read_last;
  trk_vec_t trk_alc_exec_req;
  trk_vec_t trk_alc_line_poison;
  trk_vec_t trk_alc_recall_lost;
  logic lb_alc_din_valid;
  din_t lb_alc_din;
  logic lb_alc_rbeat_valid;
  lb_rbeat_t lb_alc_rbeat;
  logic [BEATS-1:0][TRACKERS-1:0] lb_alc_poison;
  logic [BEATS-1:0][TRACKERS-1:0] lb_alc_dirty_full;
  logic srsp_answer_fire;
  logic alc_lb_read_valid;
  owner_t alc_lb_read_line;
  logic alc_lb_clear_valid;
  owner_t alc_lb_clear_line;
  logic alc_lb_copy_valid;
  lb_copy_t alc_lb_copy;
  logic alc_alu_valid;
  alu_op_t alc_alu_op;
  logic alu_alc_result_valid;
  alu_result_t alu_alc_result;
  logic alc_egr_rsp_valid;
  rsp_t alc_egr_rsp;
  logic egr_alc_rsp_ready;
  logic alc_ras_evt_valid;
  evt_t alc_ras_evt;
  evt_count_t alc_ras_evt_count;
  beat_mask_t [BEATS-1:0] lb_alc_read_mask;
  evt_count_t trk_ras_evt_count;

  // barrier and queue-lock unit
  localparam int SYNC_OCCUPANCY_W = $clog2(SYNC_WAITERS + 1);

  logic alc_sync_lookup_valid;
  trk_t alc_sync_lookup_trk;
  word_addr_t alc_sync_lookup_addr;
  logic sync_alc_lookup_ready;
  logic alc_sync_exec_valid;
  sync_exec_t alc_sync_exec;
  word_t alu_sync_old_word;
  logic alu_sync_old_poison;
  logic sync_alc_result_valid;
  sync_result_t sync_alc_result;
  logic sync_egr_rsp_valid;
  logic egr_sync_rsp_ready;
  rsp_t sync_egr_rsp;
  logic ras_sync_cancel_valid;
  logic ras_sync_cancel_all;
  word_addr_t ras_sync_cancel_addr;
  logic sync_ras_cancel_ready;
  logic ras_sync_high_water_clear;
  sync_evt_t sync_ras_evt;
  logic sync_ras_err_valid;
  sync_err_t sync_ras_err;
  logic [SYNC_OCCUPANCY_W-1:0] sync_ras_occupancy;
  logic [SYNC_OCCUPANCY_W-1:0] sync_ras_high_water;
  release_count_t trk_ras_release_count;

  // reduction errors and done strobe toward the RAS unit
  logic trk_ras_reduce_err_valid;
  reduce_err_t trk_ras_reduce_err;
  logic alc_ras_reduce_err_valid;
  reduce_err_t alc_ras_reduce_err;
  logic alc_ras_reduce_done;

  // directory
  logic dir_init_done;
  logic dir_trk_lookup_ready;
  logic [BANKS-1:0] dir_trk_bank_free;
  set_t dir_trk_busy_set;
  logic dir_trk_result_valid;
  dir_result_t dir_trk_result;
  logic dir_snp_job_valid;
  snp_job_t dir_snp_job;
  logic dir_ras_evt_valid;
  evt_t dir_ras_evt;
  logic dir_vic_alloc_valid;
  vic_alloc_t dir_vic_alloc;
  agent_t dir_vic_alloc_agent;

  // victim engine
  victim_vec_t vic_dir_valid;
  line_t [VICTIMS-1:0] vic_dir_line;
  victim_vec_t vic_dir_free;
  logic vic_dir_waiting;
  victim_vec_t vic_dir_held;
  owner_t [VICTIMS-1:0] vic_dir_held_owner;
  logic vic_snp_job_valid;
  snp_job_t vic_snp_job;
  logic vic_lb_clear_valid;
  owner_t vic_lb_clear_line;
  victim_vec_t vic_lb_spoil;
  logic [OWNERS-1:0] lb_spoil;
  logic vic_trk_wr_ready;
  logic vic_axi_wr_valid;
  axi_req_t vic_axi_wr;
  logic vic_haz_alloc_valid;
  victim_t vic_haz_alloc_index;
  line_t vic_haz_alloc_line;
  victim_vec_t vic_haz_retire;
  logic vic_trk_wake_valid;
  set_t vic_trk_wake_set;
  logic vic_trk_grant_valid;
  trk_t vic_trk_grant_id;
  logic vic_ras_evt_valid;
  evt_t vic_ras_evt;
  evt_count_t vic_ras_evt_count;
  evt_count_t dir_ras_evt_count;

  // snoop unit
  logic snp_egr_snp_valid;
  snp_t snp_egr_snp;
  logic snp_lb_din_accept;
  logic snp_trk_done_valid;
  snp_done_t snp_trk_done;
  logic snp_trk_compack_valid;
  owner_t snp_trk_compack_owner;
  agent_t snp_trk_compack_agent;
  logic snp_ras_evt_valid;
  evt_t snp_ras_evt;
  evt_count_t snp_ras_evt_count;

  // line buffers
  logic lb_trk_send_ready;
  logic lb_trk_send_done_valid;
  owner_t lb_trk_send_done_owner;
  logic lb_egr_dout_valid;
  dout_t lb_egr_dout;
  logic lb_axi_rbeat_ready;
  logic lb_axi_rlast_skid;
  logic lb_axi_rlast_release;
  logic lb_axi_wread_ready;
  logic lb_axi_wdata_valid;
  lb_wdata_t lb_axi_wdata;
  logic lb_ras_evt_valid;
  evt_t lb_ras_evt;
  logic lb_alc_read_ready;
  logic lb_alc_read_valid;
  beat_data_t [BEATS-1:0] lb_alc_read_data;
  logic [BEATS-1:0] lb_alc_read_poison;
  logic lb_alc_copy_ready;
  evt_count_t lb_ras_evt_count;

  // memory port
  logic axi_trk_rd_ready;
  logic axi_trk_wr_ready;
  logic axi_trk_rd_done_valid;
  owner_t axi_trk_rd_done_owner;
  logic axi_trk_rd_done_error;
  logic axi_trk_wr_taken_valid;
  owner_t axi_trk_wr_taken_owner;
  logic axi_lb_rbeat_valid;
  lb_rbeat_t axi_lb_rbeat;
  logic axi_lb_wread_valid;
  lb_wread_t axi_lb_wread;
  logic axi_ras_evt_valid;
  evt_t axi_ras_evt;
  evt_count_t axi_ras_evt_count;

  // egress
  logic [RSP_SOURCES-1:0] src_egr_rsp_valid;
  logic [RSP_SOURCES-1:0] egr_src_rsp_ready;
  rsp_t [RSP_SOURCES-1:0] src_egr_rsp;
  logic egr_trk_rsp_ready;
  logic egr_snp_snp_ready;
  logic egr_lb_dout_ready;

  // RAS
  agent_vec_t ras_quarantine;
  ras_src_t [RAS_SOURCES-1:0] src_ras;
  logic snp_ras_quarantine_valid;
  agent_vec_t snp_ras_quarantine;
  snoop_timeout_t ras_snp_timeout;
  logic ras_watchdog_tick;
  logic ras_dir_scrub_valid;
  set_t ras_dir_scrub_set;
  logic dir_ras_scrub_ready;
  bcast_entry_t [BCAST_SETS-1:0] dir_ras_bcast;
  logic dir_ras_global_bcast;
  logic ras_dir_bcast_clear_valid;
  logic [BCAST_INDEX_W-1:0] ras_dir_bcast_clear_index;
  logic ras_dir_global_clear;

  // input channel fires
  logic answer_ready_q;
  logic srsp_fire;
  logic din_fire;

  lhn_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Snoop answers and data are always sinkable once the directory is initialised.
  // The ready is registered like the request ready, so all three rise together.
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      answer_ready_q <= 1'b0;
    end else begin
      answer_ready_q <= dir_init_done;
    end
  end

  assign srsp_ready = answer_ready_q;
  assign din_ready  = answer_ready_q;
  assign srsp_fire  = srsp_valid & srsp_ready;
  assign din_fire   = din_valid & din_ready;

  // Snoop answers without data, seen by the line cache for head atomics
  assign srsp_answer_fire = srsp_fire && srsp_msg.srsp.op != SRSP_COMP_ACK;

  lhn_ingress u_ingress (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_msg           (req_msg),
      .dir_ing_init_done (dir_init_done),
      .ras_ing_quarantine(ras_quarantine),
      .ras_watchdog_tick (ras_watchdog_tick),
      .trk_ing_free      (trk_retire),
      .ing_alloc_valid   (ing_alloc_valid),
      .ing_alloc_id      (ing_alloc_id),
      .ing_alloc_req     (ing_alloc_req),
      .ing_egr_rsp_valid (ing_egr_rsp_valid),
      .egr_ing_rsp_ready (egr_ing_rsp_ready),
      .ing_egr_rsp       (ing_egr_rsp),
      .ing_ras_evt_valid (ing_ras_evt_valid),
      .ing_ras_evt       (ing_ras_evt),
      .ing_ras_evt_count (ing_ras_evt_count)
  );

  lhn_hazard u_hazard (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .ing_alloc_valid(ing_alloc_valid),
      .ing_alloc_id   (ing_alloc_id),
      .ing_alloc_req  (ing_alloc_req),
      .trk_haz_retire (trk_retire),
      .haz_trk_head   (haz_trk_head),
      .trk_haz_free         (trk_haz_free),
      .trk_haz_pass_valid   (trk_haz_pass_valid),
      .trk_haz_pass_block   (trk_haz_pass_block),
      .trk_haz_pass_line    (trk_haz_pass_line),
      .trk_haz_block_release(trk_haz_block_release),
      .vic_haz_alloc_valid(vic_haz_alloc_valid),
      .vic_haz_alloc_index(vic_haz_alloc_index),
      .vic_haz_alloc_line(vic_haz_alloc_line),
      .vic_haz_retire (vic_haz_retire),
      .alc_haz_tags         (alc_haz_tags),
      .alc_haz_drop         (alc_haz_drop),
      .alc_haz_ready        (alc_haz_ready),
      .haz_alc_enqueue_valid(haz_alc_enqueue_valid),
      .haz_alc_flush_valid  (haz_alc_flush_valid),
      .haz_alc_trk          (haz_alc_trk),
      .haz_alc_slot         (haz_alc_slot),
      .alc_haz_queued_valid (alc_haz_queued_valid),
      .alc_haz_queued_trk   (alc_haz_queued_trk),
      .haz_trk_queued       (haz_trk_queued),
      .haz_alc_slot_busy    (haz_alc_slot_busy),
      .trk_haz_reduce_granted(trk_haz_reduce_granted),
      .trk_haz_reduce_ready (trk_haz_reduce_ready),
      .haz_trk_reduce_grant (haz_trk_reduce_grant),
      .haz_alc_slot_pinned  (haz_alc_slot_pinned)
  );

  lhn_tracker u_tracker (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .ing_alloc_valid       (ing_alloc_valid),
      .ing_alloc_id          (ing_alloc_id),
      .ing_alloc_req         (ing_alloc_req),
      .haz_trk_head          (haz_trk_head),
      .trk_retire            (trk_retire),
      .trk_haz_free          (trk_haz_free),
      .trk_haz_pass_valid    (trk_haz_pass_valid),
      .trk_haz_pass_block    (trk_haz_pass_block),
      .trk_haz_pass_line     (trk_haz_pass_line),
      .trk_haz_block_release (trk_haz_block_release),
      .trk_dir_lookup_valid  (trk_dir_lookup_valid),
      .dir_trk_lookup_ready  (dir_trk_lookup_ready),
      .trk_dir_lookup        (trk_dir_lookup),
      .dir_trk_bank_free     (dir_trk_bank_free),
      .dir_trk_busy_set      (dir_trk_busy_set),
      .trk_dir_busy_ways     (trk_dir_busy_ways),
      .dir_trk_result_valid  (dir_trk_result_valid),
      .dir_trk_result        (dir_trk_result),
      .vic_trk_wake_valid    (vic_trk_wake_valid),
      .vic_trk_wake_set      (vic_trk_wake_set),
      .vic_trk_grant_valid   (vic_trk_grant_valid),
      .vic_trk_grant_id      (vic_trk_grant_id),
      .vic_trk_busy          (vic_dir_valid),
      .snp_trk_done_valid    (snp_trk_done_valid),
      .snp_trk_done          (snp_trk_done),
      .snp_trk_compack_valid (snp_trk_compack_valid),
      .snp_trk_compack_owner (snp_trk_compack_owner),
      .snp_trk_compack_agent (snp_trk_compack_agent),
      .din_fire              (din_fire),
      .din_msg               (din_msg),
      .trk_lb_din_accept     (trk_lb_din_accept),
      .trk_axi_rd_valid      (trk_axi_rd_valid),
      .axi_trk_rd_ready      (axi_trk_rd_ready),
      .trk_axi_rd            (trk_axi_rd),
      .axi_trk_rd_done_valid (axi_trk_rd_done_valid),
      .axi_trk_rd_done_owner (axi_trk_rd_done_owner),
      .axi_trk_rd_done_error (axi_trk_rd_done_error),
      .trk_axi_wr_valid      (trk_axi_wr_valid),
      .axi_trk_wr_ready      (vic_trk_wr_ready),
      .trk_axi_wr            (trk_axi_wr),
      .axi_trk_wr_taken_valid(axi_trk_wr_taken_valid),
      .axi_trk_wr_taken_owner(axi_trk_wr_taken_owner),
      .trk_lb_send_valid     (trk_lb_send_valid),
      .lb_trk_send_ready     (lb_trk_send_ready),
      .trk_lb_send           (trk_lb_send),
      .trk_lb_poison         (trk_lb_poison),
      .trk_lb_gaps           (trk_lb_gaps),
      .trk_lb_whole          (trk_lb_whole),
      .lb_trk_send_done_valid(lb_trk_send_done_valid),
      .lb_trk_send_done_owner(lb_trk_send_done_owner),
      .trk_egr_rsp_valid     (trk_egr_rsp_valid),
      .egr_trk_rsp_ready     (egr_trk_rsp_ready),
      .trk_egr_rsp           (trk_egr_rsp),
      .haz_trk_queued             (haz_trk_queued),
      .trk_alc_install_valid      (trk_alc_install_valid),
      .alc_trk_install_ready      (alc_trk_install_ready),
      .trk_alc_install            (trk_alc_install),
      .alc_trk_installed_valid    (alc_trk_installed_valid),
      .alc_trk_installed_trk      (alc_trk_installed_trk),
      .alc_trk_installed_writeback(alc_trk_installed_writeback),
      .alc_trk_flush_valid        (alc_trk_flush_valid),
      .alc_trk_flush_trk          (alc_trk_flush_trk),
      .alc_trk_flush_line         (alc_trk_flush_line),
      .trk_alc_flushed_valid      (trk_alc_flushed_valid),
      .trk_alc_flushed_trk        (trk_alc_flushed_trk),
      .alc_trk_done_valid         (alc_trk_done_valid),
      .alc_trk_done_trk           (alc_trk_done_trk),
      .alc_trk_parked_valid       (alc_trk_parked_valid),
      .alc_trk_parked_trk         (alc_trk_parked_trk),
      .alc_trk_exec_valid         (alc_trk_exec_valid),
      .alc_trk_exec_trk           (alc_trk_exec_trk),
      .alc_trk_hold_valid         (alc_trk_hold_valid),
      .alc_trk_hold_trk           (alc_trk_hold_trk),
      .trk_alc_gather             (trk_alc_gather),
      .trk_alc_snoop_wait         (trk_alc_snoop_wait),
      .trk_alc_read_wait          (trk_alc_read_wait),
      .trk_alc_read_last          (trk_alc_read_last),
      .trk_alc_exec_req           (trk_alc_exec_req),
      .trk_alc_line_poison        (trk_alc_line_poison),
      .trk_alc_recall_lost        (trk_alc_recall_lost),
      .haz_trk_reduce_grant       (haz_trk_reduce_grant),
      .trk_haz_reduce_granted     (trk_haz_reduce_granted),
      .trk_haz_reduce_ready       (trk_haz_reduce_ready),
      .trk_alc_reduce_void        (trk_alc_reduce_void),
      .trk_lb_clear_valid         (trk_lb_clear_valid),
      .trk_lb_clear_line          (trk_lb_clear_line),
      .lb_trk_poison              (lb_alc_poison),
      .trk_ras_reduce_err_valid   (trk_ras_reduce_err_valid),
      .trk_ras_reduce_err         (trk_ras_reduce_err),
      .ras_trk_quarantine    (ras_quarantine),
      .ras_watchdog_tick     (ras_watchdog_tick),
      .trk_ras_evt_valid     (trk_ras_evt_valid),
      .trk_ras_evt           (trk_ras_evt),
      .trk_ras_evt_count     (trk_ras_evt_count),
      .trk_ras_release_count (trk_ras_release_count)
  );

  lhn_dir u_dir (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .dir_init_done       (dir_init_done),
      .trk_dir_lookup_valid(trk_dir_lookup_valid),
      .dir_trk_lookup_ready(dir_trk_lookup_ready),
      .trk_dir_lookup      (trk_dir_lookup),
      .dir_trk_bank_free   (dir_trk_bank_free),
      .dir_trk_busy_set    (dir_trk_busy_set),
      .trk_dir_busy_ways   (trk_dir_busy_ways),
      .vic_dir_valid       (vic_dir_valid),
      .vic_dir_line        (vic_dir_line),
      .vic_dir_free        (vic_dir_free),
      .vic_dir_waiting     (vic_dir_waiting),
      .vic_dir_held        (vic_dir_held),
      .vic_dir_held_owner  (vic_dir_held_owner),
      .dir_vic_alloc_valid (dir_vic_alloc_valid),
      .dir_vic_alloc       (dir_vic_alloc),
      .dir_vic_alloc_agent (dir_vic_alloc_agent),
      .dir_trk_result_valid(dir_trk_result_valid),
      .dir_trk_result      (dir_trk_result),
      .dir_snp_job_valid   (dir_snp_job_valid),
      .dir_snp_job         (dir_snp_job),
      .ras_dir_quarantine  (ras_quarantine),
      .dir_ras_bcast       (dir_ras_bcast),
      .dir_ras_global_bcast(dir_ras_global_bcast),
      .ras_dir_bcast_clear_valid(ras_dir_bcast_clear_valid),
      .ras_dir_bcast_clear_index(ras_dir_bcast_clear_index),
      .ras_dir_global_clear(ras_dir_global_clear),
      .ras_dir_scrub_valid (ras_dir_scrub_valid),
      .ras_dir_scrub_set   (ras_dir_scrub_set),
      .dir_ras_scrub_ready (dir_ras_scrub_ready),
      .dir_ras_evt_valid   (dir_ras_evt_valid),
      .dir_ras_evt         (dir_ras_evt),
      .dir_ras_evt_count   (dir_ras_evt_count)
  );

  lhn_snoop u_snoop (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .dir_snp_job_valid       (dir_snp_job_valid),
      .dir_snp_job             (dir_snp_job),
      .vic_snp_job_valid       (vic_snp_job_valid),
      .vic_snp_job             (vic_snp_job),
      .ras_snp_timeout         (ras_snp_timeout),
      .ras_snp_quarantine      (ras_quarantine),
      .snp_ras_quarantine_valid(snp_ras_quarantine_valid),
      .snp_ras_quarantine      (snp_ras_quarantine),
      .snp_egr_snp_valid       (snp_egr_snp_valid),
      .egr_snp_snp_ready       (egr_snp_snp_ready),
      .snp_egr_snp             (snp_egr_snp),
      .srsp_fire               (srsp_fire),
      .srsp_msg                (srsp_msg),
      .din_fire                (din_fire),
      .din_msg                 (din_msg),
      .snp_lb_din_accept       (snp_lb_din_accept),
      .snp_trk_done_valid      (snp_trk_done_valid),
      .snp_trk_done            (snp_trk_done),
      .snp_trk_compack_valid   (snp_trk_compack_valid),
      .snp_trk_compack_owner   (snp_trk_compack_owner),
      .snp_trk_compack_agent   (snp_trk_compack_agent),
      .snp_ras_evt_valid       (snp_ras_evt_valid),
      .snp_ras_evt             (snp_ras_evt),
      .snp_ras_evt_count       (snp_ras_evt_count)
  );

  // Lines given up by trackers and spoiled victim lines
  assign lb_spoil = trk_lb_poison | {vic_lb_spoil, TRACKERS'(0)};

  lhn_linebuf u_linebuf (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .ing_alloc_valid       (ing_alloc_valid),
      .ing_alloc_id          (ing_alloc_id),
      .vic_lb_clear_valid    (vic_lb_clear_valid),
      .vic_lb_clear_line     (vic_lb_clear_line),
      .trk_lb_clear_valid    (trk_lb_clear_valid),
      .trk_lb_clear_line     (trk_lb_clear_line),
      .trk_lb_poison         (lb_spoil),
      .trk_lb_gaps           (trk_lb_gaps),
      .trk_lb_whole          (trk_lb_whole),
      .din_fire              (din_fire),
      .din_msg               (din_msg),
      .snp_lb_din_accept     (snp_lb_din_accept),
      .trk_lb_din_accept     (trk_lb_din_accept),
      .axi_lb_rbeat_valid    (axi_lb_rbeat_valid),
      .lb_axi_rbeat_ready    (lb_axi_rbeat_ready),
      .axi_lb_rbeat          (axi_lb_rbeat),
      .lb_axi_rlast_skid     (lb_axi_rlast_skid),
      .lb_axi_rlast_release  (lb_axi_rlast_release),
      .axi_lb_rd_done_valid  (axi_trk_rd_done_valid),
      .axi_lb_rd_done_owner  (axi_trk_rd_done_owner),
      .axi_lb_rd_done_error  (axi_trk_rd_done_error),
      .trk_lb_send_valid     (trk_lb_send_valid),
      .lb_trk_send_ready     (lb_trk_send_ready),
      .trk_lb_send           (trk_lb_send),
      .lb_trk_send_done_valid(lb_trk_send_done_valid),
      .lb_trk_send_done_owner(lb_trk_send_done_owner),
      .lb_egr_dout_valid     (lb_egr_dout_valid),
      .egr_lb_dout_ready     (egr_lb_dout_ready),
      .lb_egr_dout           (lb_egr_dout),
      .axi_lb_wread_valid    (axi_lb_wread_valid),
      .lb_axi_wread_ready    (lb_axi_wread_ready),
      .axi_lb_wread          (axi_lb_wread),
      .lb_axi_wdata_valid    (lb_axi_wdata_valid),
      .lb_axi_wdata          (lb_axi_wdata),
      .alc_lb_read_valid     (alc_lb_read_valid),
      .lb_alc_read_ready     (lb_alc_read_ready),
      .alc_lb_read_line      (alc_lb_read_line),
      .lb_alc_read_valid     (lb_alc_read_valid),
      .lb_alc_read_data      (lb_alc_read_data),
      .lb_alc_read_mask      (lb_alc_read_mask),
      .lb_alc_read_poison    (lb_alc_read_poison),
      .alc_lb_clear_valid    (alc_lb_clear_valid),
      .alc_lb_clear_line     (alc_lb_clear_line),
      .alc_lb_copy_valid     (alc_lb_copy_valid),
      .lb_alc_copy_ready     (lb_alc_copy_ready),
      .alc_lb_copy           (alc_lb_copy),
      .lb_alc_din_valid      (lb_alc_din_valid),
      .lb_alc_din            (lb_alc_din),
      .lb_alc_rbeat_valid    (lb_alc_rbeat_valid),
      .lb_alc_rbeat          (lb_alc_rbeat),
      .lb_alc_poison         (lb_alc_poison),
      .lb_alc_dirty_full     (lb_alc_dirty_full),
      .lb_ras_evt_valid      (lb_ras_evt_valid),
      .lb_ras_evt            (lb_ras_evt),
      .lb_ras_evt_count      (lb_ras_evt_count)
  );

  lhn_axi u_axi (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .trk_axi_rd_valid      (trk_axi_rd_valid),
      .axi_trk_rd_ready      (axi_trk_rd_ready),
      .trk_axi_rd            (trk_axi_rd),
      .trk_axi_wr_valid      (vic_axi_wr_valid),
      .axi_trk_wr_ready      (axi_trk_wr_ready),
      .trk_axi_wr            (vic_axi_wr),
      .axi_trk_rd_done_valid (axi_trk_rd_done_valid),
      .axi_trk_rd_done_owner (axi_trk_rd_done_owner),
      .axi_trk_rd_done_error (axi_trk_rd_done_error),
      .axi_trk_wr_taken_valid(axi_trk_wr_taken_valid),
      .axi_trk_wr_taken_owner(axi_trk_wr_taken_owner),
      .axi_lb_rbeat_valid    (axi_lb_rbeat_valid),
      .lb_axi_rbeat_ready    (lb_axi_rbeat_ready),
      .axi_lb_rbeat          (axi_lb_rbeat),
      .lb_axi_rlast_skid     (lb_axi_rlast_skid),
      .lb_axi_rlast_release  (lb_axi_rlast_release),
      .axi_lb_wread_valid    (axi_lb_wread_valid),
      .lb_axi_wread_ready    (lb_axi_wread_ready),
      .axi_lb_wread          (axi_lb_wread),
      .lb_axi_wdata_valid    (lb_axi_wdata_valid),
      .lb_axi_wdata          (lb_axi_wdata),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wuser           (m_axi_wuser),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_ruser           (m_axi_ruser),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .axi_ras_evt_valid     (axi_ras_evt_valid),
      .axi_ras_evt           (axi_ras_evt),
      .axi_ras_evt_count     (axi_ras_evt_count)
  );

  lhn_alc u_alc (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .ing_alloc_valid            (ing_alloc_valid),
      .ing_alloc_id               (ing_alloc_id),
      .ing_alloc_req              (ing_alloc_req),
      .alc_haz_tags               (alc_haz_tags),
      .alc_haz_drop               (alc_haz_drop),
      .alc_haz_ready              (alc_haz_ready),
      .haz_alc_enqueue_valid      (haz_alc_enqueue_valid),
      .haz_alc_flush_valid        (haz_alc_flush_valid),
      .haz_alc_trk                (haz_alc_trk),
      .haz_alc_slot               (haz_alc_slot),
      .haz_alc_slot_busy          (haz_alc_slot_busy),
      .haz_alc_slot_pinned        (haz_alc_slot_pinned),
      .trk_alc_reduce_void        (trk_alc_reduce_void),
      .alc_haz_queued_valid       (alc_haz_queued_valid),
      .alc_haz_queued_trk         (alc_haz_queued_trk),
      .trk_alc_gather             (trk_alc_gather),
      .trk_alc_snoop_wait         (trk_alc_snoop_wait),
      .trk_alc_read_wait          (trk_alc_read_wait),
      .trk_alc_read_last          (trk_alc_read_last),
      .trk_alc_exec_req           (trk_alc_exec_req),
      .trk_alc_line_poison        (trk_alc_line_poison),
      .trk_alc_recall_lost        (trk_alc_recall_lost),
      .snp_trk_done_valid         (snp_trk_done_valid),
      .snp_trk_done_owner         (snp_trk_done.owner),
      .snp_trk_done_lost          (snp_trk_done.lost),
      .axi_trk_rd_done_valid      (axi_trk_rd_done_valid),
      .axi_trk_rd_done_owner      (axi_trk_rd_done_owner),
      .axi_trk_rd_done_error      (axi_trk_rd_done_error),
      .srsp_fire                  (srsp_answer_fire),
      .srsp_owner                 (srsp_msg.srsp.owner),
      .alc_trk_exec_valid         (alc_trk_exec_valid),
      .alc_trk_exec_trk           (alc_trk_exec_trk),
      .alc_trk_hold_valid         (alc_trk_hold_valid),
      .alc_trk_hold_trk           (alc_trk_hold_trk),
      .trk_alc_install_valid      (trk_alc_install_valid),
      .alc_trk_install_ready      (alc_trk_install_ready),
      .trk_alc_install            (trk_alc_install),
      .alc_trk_installed_valid    (alc_trk_installed_valid),
      .alc_trk_installed_trk      (alc_trk_installed_trk),
      .alc_trk_installed_writeback(alc_trk_installed_writeback),
      .alc_trk_flush_valid        (alc_trk_flush_valid),
      .alc_trk_flush_trk          (alc_trk_flush_trk),
      .alc_trk_flush_line         (alc_trk_flush_line),
      .trk_alc_flushed_valid      (trk_alc_flushed_valid),
      .trk_alc_flushed_trk        (trk_alc_flushed_trk),
      .alc_trk_done_valid         (alc_trk_done_valid),
      .alc_trk_done_trk           (alc_trk_done_trk),
      .alc_trk_parked_valid       (alc_trk_parked_valid),
      .alc_trk_parked_trk         (alc_trk_parked_trk),
      .alc_lb_read_valid          (alc_lb_read_valid),
      .lb_alc_read_ready          (lb_alc_read_ready),
      .alc_lb_read_line           (alc_lb_read_line),
      .lb_alc_read_valid          (lb_alc_read_valid),
      .lb_alc_read_data           (lb_alc_read_data),
      .lb_alc_read_mask           (lb_alc_read_mask),
      .lb_alc_read_poison         (lb_alc_read_poison),
      .alc_lb_clear_valid         (alc_lb_clear_valid),
      .alc_lb_clear_line          (alc_lb_clear_line),
      .alc_lb_copy_valid          (alc_lb_copy_valid),
      .lb_alc_copy_ready          (lb_alc_copy_ready),
      .alc_lb_copy                (alc_lb_copy),
      .lb_alc_din_valid           (lb_alc_din_valid),
      .lb_alc_din                 (lb_alc_din),
      .lb_alc_rbeat_valid         (lb_alc_rbeat_valid),
      .lb_alc_rbeat               (lb_alc_rbeat),
      .lb_alc_poison              (lb_alc_poison),
      .lb_alc_dirty_full          (lb_alc_dirty_full),
      .alc_alu_valid              (alc_alu_valid),
      .alc_alu_op                 (alc_alu_op),
      .alu_alc_result_valid       (alu_alc_result_valid),
      .alu_alc_result             (alu_alc_result),
      .alc_sync_lookup_valid      (alc_sync_lookup_valid),
      .alc_sync_lookup_trk        (alc_sync_lookup_trk),
      .alc_sync_lookup_addr       (alc_sync_lookup_addr),
      .sync_alc_lookup_ready      (sync_alc_lookup_ready),
      .ras_sync_cancel_valid      (ras_sync_cancel_valid),
      .alc_sync_exec_valid        (alc_sync_exec_valid),
      .alc_sync_exec              (alc_sync_exec),
      .alc_egr_rsp_valid          (alc_egr_rsp_valid),
      .egr_alc_rsp_ready          (egr_alc_rsp_ready),
      .alc_egr_rsp                (alc_egr_rsp),
      .alc_ras_evt_valid          (alc_ras_evt_valid),
      .alc_ras_evt                (alc_ras_evt),
      .alc_ras_evt_count          (alc_ras_evt_count),
      .alc_ras_reduce_err_valid   (alc_ras_reduce_err_valid),
      .alc_ras_reduce_err         (alc_ras_reduce_err),
      .alc_ras_reduce_done        (alc_ras_reduce_done)
  );

  lhn_amo_alu u_amo_alu (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .alc_alu_valid        (alc_alu_valid),
      .alc_alu_op           (alc_alu_op),
      .alu_alc_result_valid (alu_alc_result_valid),
      .alu_alc_result       (alu_alc_result),
      .alu_sync_old_word    (alu_sync_old_word),
      .alu_sync_old_poison  (alu_sync_old_poison),
      .sync_alc_result_valid(sync_alc_result_valid),
      .sync_alc_result      (sync_alc_result)
  );

  lhn_sync #(
      .WAITERS(SYNC_WAITERS)
  ) u_sync (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .alc_sync_lookup_valid    (alc_sync_lookup_valid),
      .alc_sync_lookup_trk      (alc_sync_lookup_trk),
      .alc_sync_lookup_addr     (alc_sync_lookup_addr),
      .sync_alc_lookup_ready    (sync_alc_lookup_ready),
      .alc_sync_exec_valid      (alc_sync_exec_valid),
      .alc_sync_exec            (alc_sync_exec),
      .alu_sync_old_word        (alu_sync_old_word),
      .alu_sync_old_poison      (alu_sync_old_poison),
      .sync_alc_result_valid    (sync_alc_result_valid),
      .sync_alc_result          (sync_alc_result),
      .sync_egr_rsp_valid       (sync_egr_rsp_valid),
      .egr_sync_rsp_ready       (egr_sync_rsp_ready),
      .sync_egr_rsp             (sync_egr_rsp),
      .ras_sync_quarantine      (ras_quarantine),
      .ras_sync_cancel_valid    (ras_sync_cancel_valid),
      .ras_sync_cancel_all      (ras_sync_cancel_all),
      .ras_sync_cancel_addr     (ras_sync_cancel_addr),
      .sync_ras_cancel_ready    (sync_ras_cancel_ready),
      .ras_sync_high_water_clear(ras_sync_high_water_clear),
      .sync_ras_evt             (sync_ras_evt),
      .sync_ras_err_valid       (sync_ras_err_valid),
      .sync_ras_err             (sync_ras_err),
      .sync_ras_occupancy       (sync_ras_occupancy),
      .sync_ras_high_water      (sync_ras_high_water)
  );

  lhn_victim u_victim (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .dir_vic_alloc_valid   (dir_vic_alloc_valid),
      .dir_vic_alloc         (dir_vic_alloc),
      .dir_vic_alloc_agent   (dir_vic_alloc_agent),
      .dir_trk_result_valid  (dir_trk_result_valid),
      .dir_trk_result        (dir_trk_result),
      .vic_dir_valid         (vic_dir_valid),
      .vic_dir_line          (vic_dir_line),
      .vic_dir_free          (vic_dir_free),
      .vic_dir_waiting       (vic_dir_waiting),
      .vic_dir_held          (vic_dir_held),
      .vic_dir_held_owner    (vic_dir_held_owner),
      .vic_snp_job_valid     (vic_snp_job_valid),
      .vic_snp_job           (vic_snp_job),
      .snp_trk_done_valid    (snp_trk_done_valid),
      .snp_trk_done          (snp_trk_done),
      .vic_lb_clear_valid    (vic_lb_clear_valid),
      .vic_lb_clear_line     (vic_lb_clear_line),
      .vic_lb_spoil          (vic_lb_spoil),
      .trk_axi_wr_valid      (trk_axi_wr_valid),
      .vic_trk_wr_ready      (vic_trk_wr_ready),
      .trk_axi_wr            (trk_axi_wr),
      .vic_axi_wr_valid      (vic_axi_wr_valid),
      .axi_vic_wr_ready      (axi_trk_wr_ready),
      .vic_axi_wr            (vic_axi_wr),
      .axi_trk_wr_taken_valid(axi_trk_wr_taken_valid),
      .axi_trk_wr_taken_owner(axi_trk_wr_taken_owner),
      .vic_haz_alloc_valid   (vic_haz_alloc_valid),
      .vic_haz_alloc_index   (vic_haz_alloc_index),
      .vic_haz_alloc_line    (vic_haz_alloc_line),
      .vic_haz_retire        (vic_haz_retire),
      .vic_trk_wake_valid    (vic_trk_wake_valid),
      .vic_trk_wake_set      (vic_trk_wake_set),
      .vic_trk_grant_valid   (vic_trk_grant_valid),
      .vic_trk_grant_id      (vic_trk_grant_id),
      .vic_ras_evt_valid     (vic_ras_evt_valid),
      .vic_ras_evt           (vic_ras_evt),
      .vic_ras_evt_count     (vic_ras_evt_count)
  );

  // response sources
  assign src_egr_rsp_valid[RSP_SRC_INGRESS] = ing_egr_rsp_valid;
  assign src_egr_rsp[RSP_SRC_INGRESS]       = ing_egr_rsp;
  assign egr_ing_rsp_ready                  = egr_src_rsp_ready[RSP_SRC_INGRESS];
  assign src_egr_rsp_valid[RSP_SRC_TRACKER] = trk_egr_rsp_valid;
  assign src_egr_rsp[RSP_SRC_TRACKER]       = trk_egr_rsp;
  assign egr_trk_rsp_ready                  = egr_src_rsp_ready[RSP_SRC_TRACKER];
  assign src_egr_rsp_valid[RSP_SRC_ALC]     = alc_egr_rsp_valid;
  assign src_egr_rsp[RSP_SRC_ALC]           = alc_egr_rsp;
  assign egr_alc_rsp_ready                  = egr_src_rsp_ready[RSP_SRC_ALC];
  assign src_egr_rsp_valid[RSP_SRC_SYNC]    = sync_egr_rsp_valid;
  assign src_egr_rsp[RSP_SRC_SYNC]          = sync_egr_rsp;
  assign egr_sync_rsp_ready                 = egr_src_rsp_ready[RSP_SRC_SYNC];

  lhn_egress u_egress (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .src_egr_rsp_valid (src_egr_rsp_valid),
      .egr_src_rsp_ready (egr_src_rsp_ready),
      .src_egr_rsp       (src_egr_rsp),
      .src_egr_snp_valid (snp_egr_snp_valid),
      .egr_src_snp_ready (egr_snp_snp_ready),
      .src_egr_snp       (snp_egr_snp),
      .src_egr_dout_valid(lb_egr_dout_valid),
      .egr_src_dout_ready(egr_lb_dout_ready),
      .src_egr_dout      (lb_egr_dout),
      .rsp_valid         (rsp_valid),
      .rsp_msg           (rsp_msg),
      .rsp_credit_return (rsp_credit_return),
      .snp_valid         (snp_valid),
      .snp_msg           (snp_msg),
      .snp_credit_return (snp_credit_return),
      .dout_valid        (dout_valid),
      .dout_msg          (dout_msg),
      .dout_credit_return(dout_credit_return)
  );

  // RAS event sources
  assign src_ras[RAS_SRC_INGRESS] = '{
          valid: ing_ras_evt_valid,
          evt: ing_ras_evt,
          count: ing_ras_evt_count
      };
  assign src_ras[RAS_SRC_TRACKER] = '{
          valid: trk_ras_evt_valid,
          evt: trk_ras_evt,
          count: trk_ras_evt_count
      };
  assign src_ras[RAS_SRC_DIR] = '{
          valid: dir_ras_evt_valid,
          evt: dir_ras_evt,
          count: dir_ras_evt_count
      };
  assign src_ras[RAS_SRC_SNOOP] = '{
          valid: snp_ras_evt_valid,
          evt: snp_ras_evt,
          count: snp_ras_evt_count
      };
  assign src_ras[RAS_SRC_LINEBUF] = '{
          valid: lb_ras_evt_valid,
          evt: lb_ras_evt,
          count: lb_ras_evt_count
      };
  assign src_ras[RAS_SRC_AXI] = '{
          valid: axi_ras_evt_valid,
          evt: axi_ras_evt,
          count: axi_ras_evt_count
      };
  assign src_ras[RAS_SRC_ALC] = '{
          valid: alc_ras_evt_valid,
          evt: alc_ras_evt,
          count: alc_ras_evt_count
      };
  assign src_ras[RAS_SRC_VICTIM] = '{
          valid: vic_ras_evt_valid,
          evt: vic_ras_evt,
          count: vic_ras_evt_count
      };

  lhn_ras u_ras (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .apb_paddr                (apb_paddr),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .irq                      (irq),
      .src_ras                  (src_ras),
      .trk_ras_release_count    (trk_ras_release_count),
      .snp_ras_quarantine_valid (snp_ras_quarantine_valid),
      .snp_ras_quarantine       (snp_ras_quarantine),
      .ras_quarantine           (ras_quarantine),
      .ras_snp_timeout          (ras_snp_timeout),
      .ras_watchdog_tick        (ras_watchdog_tick),
      .ras_dir_scrub_valid      (ras_dir_scrub_valid),
      .ras_dir_scrub_set        (ras_dir_scrub_set),
      .dir_ras_scrub_ready      (dir_ras_scrub_ready),
      .dir_ras_bcast            (dir_ras_bcast),
      .dir_ras_global_bcast     (dir_ras_global_bcast),
      .ras_dir_bcast_clear_valid(ras_dir_bcast_clear_valid),
      .ras_dir_bcast_clear_index(ras_dir_bcast_clear_index),
      .ras_dir_global_clear     (ras_dir_global_clear),
      .ras_sync_cancel_valid    (ras_sync_cancel_valid),
      .ras_sync_cancel_all      (ras_sync_cancel_all),
      .ras_sync_cancel_addr     (ras_sync_cancel_addr),
      .sync_ras_cancel_ready    (sync_ras_cancel_ready),
      .ras_sync_high_water_clear(ras_sync_high_water_clear),
      .sync_ras_evt             (sync_ras_evt),
      .sync_ras_err_valid       (sync_ras_err_valid),
      .sync_ras_err             (sync_ras_err),
      .sync_ras_occupancy       (sync_ras_occupancy),
      .sync_ras_high_water      (sync_ras_high_water),
      .trk_ras_reduce_err_valid (trk_ras_reduce_err_valid),
      .trk_ras_reduce_err       (trk_ras_reduce_err),
      .alc_ras_reduce_err_valid (alc_ras_reduce_err_valid),
      .alc_ras_reduce_err       (alc_ras_reduce_err),
      .alc_ras_reduce_done      (alc_ras_reduce_done)
  );

endmodule
