// Atomic line cache: 16 lines owned by the home, on which atomics run without a
// directory lookup. A head atomic executes from an operand taken from the beats as they
// arrive. Its merged line is then read from the line buffer, with the new word put in
// its place, and installed in a free slot, or in the pseudo-LRU slot among those with
// no queued operation after that line has been written back. The writeback engine
// copies a line into the line buffer of the tracker that writes it to memory: the
// installing tracker for an eviction, the waiting request for a flush, the operation
// that found an uncorrectable RAM error for a drop. A line with a poisoned beat, or one
// that finds every slot busy, goes to a scratch row instead and is written back at
// once. Line reductions run in their own engine beside the ALU, and pin their line from
// their DBID until they leave the queue. A pinned line that finds an uncorrectable
// error is held poisoned in its slot until its last pin ends, and then dropped.

module lhn_alc
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
  import lhn_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input logic ing_alloc_valid,
    input trk_t ing_alloc_id,
    input req_t ing_alloc_req,

    // hazard unit
    output alc_tag_t     [ ALC_TAGS-1:0] alc_haz_tags,
    output alc_tag_vec_t                 alc_haz_drop,
    output logic                         alc_haz_ready,
    input  logic                         haz_alc_enqueue_valid,
    input  logic                         haz_alc_flush_valid,
    input  trk_t                         haz_alc_trk,
    input  alc_slot_t                    haz_alc_slot,
    input  logic         [ALC_LINES-1:0] haz_alc_slot_busy,
    input  logic         [ALC_LINES-1:0] haz_alc_slot_pinned,
    input  trk_vec_t                     trk_alc_reduce_void,
    output logic                         alc_haz_queued_valid,
    output trk_t                         alc_haz_queued_trk,

    // head atomics
    input  trk_vec_t trk_alc_gather,
    input  trk_vec_t trk_alc_snoop_wait,
    input  trk_vec_t trk_alc_read_wait,
    input  trk_vec_t trk_alc_read_last,
    input  trk_vec_t trk_alc_exec_req,
    input  trk_vec_t trk_alc_line_poison,
    input  trk_vec_t trk_alc_recall_lost,
    input  logic     snp_trk_done_valid,
    input  owner_t   snp_trk_done_owner,
    input  logic     snp_trk_done_lost,
    input  logic     axi_trk_rd_done_valid,
    input  owner_t   axi_trk_rd_done_owner,
    input  logic     axi_trk_rd_done_error,
    input  logic     srsp_fire,
    input  owner_t   srsp_owner,
    output logic     alc_trk_exec_valid,
    output trk_t     alc_trk_exec_trk,
    output logic     alc_trk_hold_valid,
    output trk_t     alc_trk_hold_trk,

    // trackers
    input  logic         trk_alc_install_valid,
    output logic         alc_trk_install_ready,
    input  alc_install_t trk_alc_install,
    output logic         alc_trk_installed_valid,
    output trk_t         alc_trk_installed_trk,
    output logic         alc_trk_installed_writeback,
    output logic         alc_trk_flush_valid,
    output trk_t         alc_trk_flush_trk,
    output line_t        alc_trk_flush_line,
    input  logic         trk_alc_flushed_valid,
    input  trk_t         trk_alc_flushed_trk,
    output logic         alc_trk_done_valid,
    output trk_t         alc_trk_done_trk,
    output logic         alc_trk_parked_valid,
    output trk_t         alc_trk_parked_trk,

    // line buffers
    output logic                                 alc_lb_read_valid,
    input  logic                                 lb_alc_read_ready,
    output owner_t                               alc_lb_read_line,
    input  logic                                 lb_alc_read_valid,
    input  beat_data_t [BEATS-1:0]               lb_alc_read_data,
    input  beat_mask_t [BEATS-1:0]               lb_alc_read_mask,
    input  logic       [BEATS-1:0]               lb_alc_read_poison,
    output logic                                 alc_lb_clear_valid,
    output owner_t                               alc_lb_clear_line,
    output logic                                 alc_lb_copy_valid,
    input  logic                                 lb_alc_copy_ready,
    output lb_copy_t                             alc_lb_copy,
    input  logic                                 lb_alc_din_valid,
    input  din_t                                 lb_alc_din,
    input  logic                                 lb_alc_rbeat_valid,
    input  lb_rbeat_t                            lb_alc_rbeat,
    input  logic       [BEATS-1:0][TRACKERS-1:0] lb_alc_poison,
    input  logic       [BEATS-1:0][TRACKERS-1:0] lb_alc_dirty_full,

    // ALU
    output logic        alc_alu_valid,
    output alu_op_t     alc_alu_op,
    input  logic        alu_alc_result_valid,
    input  alu_result_t alu_alc_result,

    // sync unit
    output logic       alc_sync_lookup_valid,
    output trk_t       alc_sync_lookup_trk,
    output word_addr_t alc_sync_lookup_addr,
    input  logic       sync_alc_lookup_ready,
    input  logic       ras_sync_cancel_valid,
    output logic       alc_sync_exec_valid,
    output sync_exec_t alc_sync_exec,

    // answers
    output logic alc_egr_rsp_valid,
    input  logic egr_alc_rsp_ready,
    output rsp_t alc_egr_rsp,

    // error events
    output logic       alc_ras_evt_valid,
    output evt_t       alc_ras_evt,
    output evt_count_t alc_ras_evt_count,

    // reductions
    output logic        alc_ras_reduce_err_valid,
    output reduce_err_t alc_ras_reduce_err,
    output logic        alc_ras_reduce_done
);

  localparam int ROWS = ALC_LINES + 1;
  localparam int ROW_W = $clog2(ROWS);
  localparam int COUNT_W = $clog2(TRACKERS + 1);

  // Slots
  logic      [  ALC_LINES-1:0]            slot_valid_q;
  logic      [  ALC_LINES-1:0]            slot_flushing_q;
  line_t                                  slot_line_q          [ ALC_LINES];
  logic      [  ALC_LINES-1:0]            flush_pending_q;
  trk_t                                   flush_trk_q          [ ALC_LINES];
  logic      [       ROWS-1:0][BEATS-1:0] row_poison_q;
  logic      [    COUNT_W-1:0]            row_count_q          [      ROWS];
  logic                                   evict_valid_q;
  logic      [  ALC_LINES-1:0]            slot_poisoned_q;
  logic      [  ALC_LINES-1:0]            slot_pinned;

  // Install
  logic                                   install_placing;
  logic                                   install_push;
  trk_t                                   install_trk;
  line_t                                  install_line;
  logic      [      ROW_W-1:0]            install_row;
  logic      [      BEATS-1:0]            install_poison;
  logic                                   scratch_install;
  logic      [ LINE_WORDS-1:0]            line_wr_mask;
  word_t     [ LINE_WORDS-1:0]            line_wr_data;
  logic                                   evict_request;
  alc_slot_t                              evict_slot;

  // Writeback engine
  logic                                   engine_idle;
  logic                                   engine_read_done;
  logic                                   evict_start;
  logic                                   flush_start;
  logic      [      ROW_W-1:0]            job_start_row;
  line_t                                  job_start_line;
  logic                                   flush_drop;
  logic                                   evict_drop;
  logic                                   scratch_drop;
  logic      [      ROW_W-1:0]            job_row;
  line_t                                  job_line;

  // Head atomic results
  logic                                   head_result_valid;
  trk_t                                   head_result_trk;
  logic                                   head_result_write;
  word_t                                  head_result_word;
  logic                                   install_result_ready;
  logic                                   install_result_write;
  logic      [LINE_WORD_W-1:0]            install_result_index;
  word_t                                  install_result_word;

  // Data store
  logic                                   line_rd_valid;
  logic      [ LINE_WORDS-1:0]            line_wr_done;
  word_t     [ LINE_WORDS-1:0]            rd_data;
  logic      [ LINE_WORDS-1:0]            rd_correctable;
  logic      [ LINE_WORDS-1:0]            rd_uncorrectable;
  logic      [            7:0]            rd_syndrome          [LINE_WORDS];
  logic                                   op_rd_valid;
  logic      [      ROW_W-1:0]            op_rd_row;
  logic      [LINE_WORD_W-1:0]            op_rd_word;
  logic                                   op_wr_valid;
  logic      [      ROW_W-1:0]            op_wr_row;
  logic      [LINE_WORD_W-1:0]            op_wr_word;
  word_t                                  op_wr_data;

  // Reductions
  logic                                   stage_reduce;
  logic      [      ROW_W-1:0]            stage_row;
  logic                                   reduce_take_valid;
  logic                                   reduce_take_ready;
  trk_t                                   reduce_take_trk;
  logic      [      ROW_W-1:0]            reduce_take_row;
  amo_op_e                                reduce_take_op;
  logic                                   reduce_take_size64;
  agent_t                                 reduce_take_src;
  txn_t                                   reduce_take_txn;
  logic                                   reduce_busy;
  logic                                   scalar_idle;
  logic                                   reduce_answer_valid;
  logic                                   reduce_answer_ready;
  rsp_t                                   reduce_answer;
  logic                                   reduce_finish_valid;
  logic      [      ROW_W-1:0]            reduce_finish_row;
  trk_t                                   reduce_finish_trk;
  logic                                   reduce_rd_valid;
  logic      [      ROW_W-1:0]            reduce_rd_row;
  logic                                   reduce_wr_valid;
  logic      [      ROW_W-1:0]            reduce_wr_row;
  word_t     [ LINE_WORDS-1:0]            reduce_wr_data;
  logic                                   wb_line_rd_valid;
  logic      [      ROW_W-1:0]            line_rd_row;

  // Issue
  logic                                   stage_hold;
  logic                                   push_valid;
  trk_t                                   push_trk;
  logic      [      ROW_W-1:0]            push_row;
  logic                                   finish_valid;
  logic      [      ROW_W-1:0]            finish_row;
  logic                                   ecc_valid;
  logic                                   ecc_uncorrectable;
  logic      [      ROW_W-1:0]            ecc_row;
  logic      [LINE_WORD_W-1:0]            ecc_word;
  logic      [            7:0]            ecc_syndrome;
  trk_t                                   ecc_trk;

  // The install takes the cycle in which its slot becomes valid. While an install picks
  // its slot the slot states must hold still, so no new operation or flush can reach a
  // victim. A staged sync request that waits for its lookup holds the pick as well.
  assign alc_haz_ready = !install_push && !install_placing && !stage_hold;

  // Queue pushes. The installing atomic has already executed, so only the hazard
  // unit pushes.
  assign push_valid    = haz_alc_enqueue_valid;
  assign push_trk      = haz_alc_trk;
  assign push_row      = ROW_W'(haz_alc_slot);

  // Line buffer reads: the install goes first, and the operand read of a reduction takes
  // the port when the install does not want it. A read the line buffer refused keeps the
  // port until it is taken, so the request never changes under a waiting valid. Both
  // are answered two cycles later.
  logic   install_lb_read_valid;
  owner_t install_lb_read_line;
  logic   install_lb_return;
  logic   reduce_lb_read_valid;
  owner_t reduce_lb_read_line;
  logic   reduce_lb_read_ready;
  logic   reduce_lb_return;
  logic   reduce_lb_r1_q;
  logic   reduce_lb_r2_q;
  logic   reduce_lb_waiting_q;
  logic   reduce_lb_first;
  logic   install_lb_ready;

  assign reduce_lb_first = reduce_lb_waiting_q || !install_lb_read_valid;
  assign alc_lb_read_valid = install_lb_read_valid || reduce_lb_read_valid;
  // The line is picked without the reduction's valid, which comes late from the queue
  // head. With neither read valid the line is unused.
  assign alc_lb_read_line = reduce_lb_first ? reduce_lb_read_line : install_lb_read_line;
  assign reduce_lb_read_ready = lb_alc_read_ready && reduce_lb_first;
  assign install_lb_ready = lb_alc_read_ready && !(reduce_lb_waiting_q && reduce_lb_read_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_lb_r1_q      <= 1'b0;
      reduce_lb_r2_q      <= 1'b0;
      reduce_lb_waiting_q <= 1'b0;
    end else begin
      reduce_lb_waiting_q <= reduce_lb_read_valid && reduce_lb_first && !lb_alc_read_ready;
      reduce_lb_r1_q <= reduce_lb_read_valid && reduce_lb_read_ready;
      reduce_lb_r2_q <= reduce_lb_r1_q;
    end
  end

  assign install_lb_return = lb_alc_read_valid && !reduce_lb_r2_q;
  assign reduce_lb_return  = lb_alc_read_valid && reduce_lb_r2_q;

  // The writeback engine's whole-line read goes ahead of a reduction's
  assign line_rd_valid = wb_line_rd_valid || reduce_rd_valid;
  assign line_rd_row   = wb_line_rd_valid ? job_row : reduce_rd_row;

  // Install and writeback engines
  lhn_alc_install #(
      .ROWS(ROWS)
  ) u_install (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .trk_alc_install_valid      (trk_alc_install_valid),
      .alc_trk_install_ready      (alc_trk_install_ready),
      .trk_alc_install            (trk_alc_install),
      .alc_trk_installed_valid    (alc_trk_installed_valid),
      .alc_trk_installed_trk      (alc_trk_installed_trk),
      .alc_trk_installed_writeback(alc_trk_installed_writeback),
      .alc_lb_read_valid          (install_lb_read_valid),
      .lb_alc_read_ready          (install_lb_ready),
      .alc_lb_read_line           (install_lb_read_line),
      .lb_alc_read_valid          (install_lb_return),
      .lb_alc_read_data           (lb_alc_read_data),
      .lb_alc_read_poison         (lb_alc_read_poison),
      .install_result_ready       (install_result_ready),
      .install_result_write       (install_result_write),
      .install_result_index       (install_result_index),
      .install_result_word        (install_result_word),
      .slot_valid                 (slot_valid_q),
      .slot_flushing              (slot_flushing_q),
      .flush_pending              (flush_pending_q),
      .evict_valid                (evict_valid_q),
      .row_count                  (row_count_q),
      .haz_alc_slot_busy          (haz_alc_slot_busy),
      .slot_pinned                (slot_pinned),
      .slot_poisoned              (slot_poisoned_q),
      .haz_alc_enqueue_valid      (haz_alc_enqueue_valid),
      .haz_alc_slot               (haz_alc_slot),
      .engine_idle                (engine_idle),
      .engine_read_done           (engine_read_done),
      .job_row                    (job_row),
      .scratch_drop               (scratch_drop),
      .evict_request              (evict_request),
      .evict_slot                 (evict_slot),
      .install_placing            (install_placing),
      .install_push               (install_push),
      .install_trk                (install_trk),
      .install_line               (install_line),
      .install_row                (install_row),
      .install_poison             (install_poison),
      .scratch_install            (scratch_install),
      .line_wr_mask               (line_wr_mask),
      .line_wr_data               (line_wr_data),
      .line_wr_done               (line_wr_done),
      .alc_haz_queued_valid       (alc_haz_queued_valid),
      .alc_haz_queued_trk         (alc_haz_queued_trk)
  );

  lhn_alc_writeback #(
      .ROWS(ROWS)
  ) u_writeback (
      .clk                  (clk),
      .rst_n                (rst_n),
      .evict_request        (evict_request),
      .evict_slot           (evict_slot),
      .install_trk          (install_trk),
      .scratch_install      (scratch_install),
      .install_line         (install_line),
      .engine_idle          (engine_idle),
      .engine_read_done     (engine_read_done),
      .flush_pending        (flush_pending_q),
      .flush_trk            (flush_trk_q),
      .slot_line            (slot_line_q),
      .row_count            (row_count_q),
      .row_poison           (row_poison_q),
      .evict_start          (evict_start),
      .flush_start          (flush_start),
      .job_start_row        (job_start_row),
      .job_start_line       (job_start_line),
      .flush_drop           (flush_drop),
      .evict_drop           (evict_drop),
      .scratch_drop         (scratch_drop),
      .job_row              (job_row),
      .job_line             (job_line),
      .line_rd_valid        (wb_line_rd_valid),
      .rd_data              (rd_data),
      .rd_uncorrectable     (rd_uncorrectable),
      .alc_lb_clear_valid   (alc_lb_clear_valid),
      .alc_lb_clear_line    (alc_lb_clear_line),
      .alc_lb_copy_valid    (alc_lb_copy_valid),
      .lb_alc_copy_ready    (lb_alc_copy_ready),
      .alc_lb_copy          (alc_lb_copy),
      .alc_trk_flush_valid  (alc_trk_flush_valid),
      .alc_trk_flush_trk    (alc_trk_flush_trk),
      .alc_trk_flush_line   (alc_trk_flush_line),
      .trk_alc_flushed_valid(trk_alc_flushed_valid),
      .trk_alc_flushed_trk  (trk_alc_flushed_trk),
      .alc_haz_drop         (alc_haz_drop)
  );

  // Slot state and pins
  logic             reduce_read_m1_q;
  logic [ROW_W-1:0] reduce_row_m1_q;
  logic             reduce_uncorrectable;

  assign reduce_uncorrectable = reduce_read_m1_q && (|rd_uncorrectable);

  lhn_alc_slots #(
      .ROWS(ROWS)
  ) u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alc_haz_tags         (alc_haz_tags),
      .haz_alc_enqueue_valid(haz_alc_enqueue_valid),
      .haz_alc_flush_valid  (haz_alc_flush_valid),
      .haz_alc_trk          (haz_alc_trk),
      .haz_alc_slot         (haz_alc_slot),
      .haz_alc_slot_pinned  (haz_alc_slot_pinned),
      .install_push         (install_push),
      .install_row          (install_row),
      .install_line         (install_line),
      .install_poison       (install_poison),
      .evict_start          (evict_start),
      .flush_start          (flush_start),
      .job_start_row        (job_start_row),
      .job_start_line       (job_start_line),
      .flush_drop           (flush_drop),
      .evict_drop           (evict_drop),
      .job_row              (job_row),
      .stage_reduce         (stage_reduce),
      .stage_row            (stage_row),
      .finish_valid         (finish_valid),
      .finish_row           (finish_row),
      .reduce_finish_valid  (reduce_finish_valid),
      .reduce_finish_row    (reduce_finish_row),
      .reduce_finish_trk    (reduce_finish_trk),
      .ecc_valid            (ecc_valid),
      .ecc_uncorrectable    (ecc_uncorrectable),
      .ecc_row              (ecc_row),
      .ecc_word             (ecc_word),
      .ecc_trk              (ecc_trk),
      .reduce_error_valid   (reduce_uncorrectable),
      .reduce_error_row     (reduce_row_m1_q),
      .rd_uncorrectable     (rd_uncorrectable),
      .slot_valid           (slot_valid_q),
      .slot_flushing        (slot_flushing_q),
      .slot_line            (slot_line_q),
      .flush_pending        (flush_pending_q),
      .flush_trk            (flush_trk_q),
      .row_poison           (row_poison_q),
      .row_count            (row_count_q),
      .evict_valid          (evict_valid_q),
      .slot_poisoned        (slot_poisoned_q),
      .slot_pinned          (slot_pinned),
      .alc_trk_hold_valid   (alc_trk_hold_valid),
      .alc_trk_hold_trk     (alc_trk_hold_trk)
  );

  // Data store and issue
  lhn_alc_data #(
      .ROWS(ROWS)
  ) u_data (
      .clk             (clk),
      .op_rd_valid     (op_rd_valid),
      .op_rd_row       (op_rd_row),
      .op_rd_word      (op_rd_word),
      .op_wr_valid     (op_wr_valid),
      .op_wr_row       (op_wr_row),
      .op_wr_word      (op_wr_word),
      .op_wr_data      (op_wr_data),
      .reduce_wr_valid (reduce_wr_valid),
      .reduce_wr_row   (reduce_wr_row),
      .reduce_wr_data  (reduce_wr_data),
      .line_rd_valid   (line_rd_valid),
      .line_rd_row     (line_rd_row),
      .line_wr_mask    (line_wr_mask),
      .line_wr_row     (install_row),
      .line_wr_data    (line_wr_data),
      .line_wr_done    (line_wr_done),
      .rd_data         (rd_data),
      .rd_correctable  (rd_correctable),
      .rd_uncorrectable(rd_uncorrectable),
      .rd_syndrome     (rd_syndrome)
  );

  // Head atomics
  logic  cand_load;
  trk_t  cand_load_trk;
  logic  cand_valid;
  trk_t  cand_trk;
  word_t cand_word;
  logic  cand_ready;
  logic  cand_poison;
  logic  fallback_waiting;
  logic  cand_load_allowed;
  logic  head_fire;

  lhn_alc_head u_head (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_alloc_valid     (ing_alloc_valid),
      .ing_alloc_id        (ing_alloc_id),
      .ing_alloc_word      (ing_alloc_req.addr[LINE_OFFSET_W-1:3]),
      .lb_alc_din_valid    (lb_alc_din_valid),
      .lb_alc_din          (lb_alc_din),
      .lb_alc_rbeat_valid  (lb_alc_rbeat_valid),
      .lb_alc_rbeat        (lb_alc_rbeat),
      .lb_alc_poison       (lb_alc_poison),
      .lb_alc_dirty_full   (lb_alc_dirty_full),
      .srsp_fire           (srsp_fire),
      .srsp_owner          (srsp_owner),
      .trk_alc_gather      (trk_alc_gather),
      .trk_alc_snoop_wait  (trk_alc_snoop_wait),
      .trk_alc_read_wait   (trk_alc_read_wait),
      .trk_alc_read_last   (trk_alc_read_last),
      .trk_alc_exec_req    (trk_alc_exec_req),
      .trk_alc_line_poison (trk_alc_line_poison),
      .snp_done_valid      (snp_trk_done_valid),
      .snp_done_owner      (snp_trk_done_owner),
      .snp_done_lost       (snp_trk_done_lost),
      .rd_done_valid       (axi_trk_rd_done_valid),
      .rd_done_owner       (axi_trk_rd_done_owner),
      .rd_done_error       (axi_trk_rd_done_error),
      .load_allowed        (cand_load_allowed),
      .fire                (head_fire),
      .load                (cand_load),
      .load_trk            (cand_load_trk),
      .cand_valid          (cand_valid),
      .cand_trk            (cand_trk),
      .cand_word           (cand_word),
      .cand_ready          (cand_ready),
      .cand_poison         (cand_poison),
      .fallback_waiting    (fallback_waiting),
      .result_valid        (head_result_valid),
      .result_trk          (head_result_trk),
      .result_write        (head_result_write),
      .result_word         (head_result_word),
      .install_trk         (install_trk),
      .install_result_ready(install_result_ready),
      .install_result_write(install_result_write),
      .install_result_index(install_result_index),
      .install_result_word (install_result_word)
  );

  assign alc_trk_exec_valid = head_fire;
  assign alc_trk_exec_trk   = cand_trk;

  lhn_alc_issue #(
      .ROWS(ROWS)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_alloc_valid     (ing_alloc_valid),
      .ing_alloc_id        (ing_alloc_id),
      .ing_alloc_req       (ing_alloc_req),
      .push_valid          (push_valid),
      .push_trk            (push_trk),
      .push_row            (push_row),
      .stall               (line_rd_valid),
      .slot_line           (slot_line_q),
      .stage_hold          (stage_hold),
      .stage_reduce        (stage_reduce),
      .stage_row           (stage_row),
      .reduce_take_valid   (reduce_take_valid),
      .reduce_take_ready   (reduce_take_ready),
      .reduce_take_trk     (reduce_take_trk),
      .reduce_take_row     (reduce_take_row),
      .reduce_take_op      (reduce_take_op),
      .reduce_take_size64  (reduce_take_size64),
      .reduce_take_src     (reduce_take_src),
      .reduce_take_txn     (reduce_take_txn),
      .reduce_busy         (reduce_busy),
      .scalar_idle         (scalar_idle),
      .reduce_answer_valid (reduce_answer_valid),
      .reduce_answer_ready (reduce_answer_ready),
      .reduce_answer       (reduce_answer),
      .cand_valid          (cand_valid),
      .cand_trk            (cand_trk),
      .cand_word           (cand_word),
      .cand_ready          (cand_ready),
      .cand_poison         (cand_poison),
      .cand_load           (cand_load),
      .cand_load_trk       (cand_load_trk),
      .fallback_waiting    (fallback_waiting),
      .cand_load_allowed   (cand_load_allowed),
      .head_fire           (head_fire),
      .head_result_valid   (head_result_valid),
      .head_result_trk     (head_result_trk),
      .head_result_write   (head_result_write),
      .head_result_word    (head_result_word),
      .op_rd_valid         (op_rd_valid),
      .op_rd_row           (op_rd_row),
      .op_rd_word          (op_rd_word),
      .rd_data             (rd_data),
      .rd_correctable      (rd_correctable),
      .rd_uncorrectable    (rd_uncorrectable),
      .rd_syndrome         (rd_syndrome),
      .row_poison          (row_poison_q),
      .slot_poisoned       (slot_poisoned_q),
      .op_wr_valid         (op_wr_valid),
      .op_wr_row           (op_wr_row),
      .op_wr_word          (op_wr_word),
      .op_wr_data          (op_wr_data),
      .alc_alu_valid       (alc_alu_valid),
      .alc_alu_op          (alc_alu_op),
      .alu_alc_result_valid(alu_alc_result_valid),
      .alu_alc_result      (alu_alc_result),
      .recall_lost         (trk_alc_recall_lost),
      .alc_sync_lookup_valid(alc_sync_lookup_valid),
      .alc_sync_lookup_trk (alc_sync_lookup_trk),
      .alc_sync_lookup_addr(alc_sync_lookup_addr),
      .sync_alc_lookup_ready(sync_alc_lookup_ready),
      .ras_sync_cancel_valid(ras_sync_cancel_valid),
      .alc_sync_exec_valid (alc_sync_exec_valid),
      .alc_sync_exec       (alc_sync_exec),
      .alc_egr_rsp_valid   (alc_egr_rsp_valid),
      .egr_alc_rsp_ready   (egr_alc_rsp_ready),
      .alc_egr_rsp         (alc_egr_rsp),
      .done_valid          (alc_trk_done_valid),
      .done_trk            (alc_trk_done_trk),
      .parked_valid        (alc_trk_parked_valid),
      .parked_trk          (alc_trk_parked_trk),
      .finish_valid        (finish_valid),
      .finish_row          (finish_row),
      .ecc_valid           (ecc_valid),
      .ecc_uncorrectable   (ecc_uncorrectable),
      .ecc_row             (ecc_row),
      .ecc_word            (ecc_word),
      .ecc_syndrome        (ecc_syndrome),
      .ecc_trk             (ecc_trk)
  );

  // Reductions
  logic          alc_lanes_valid;
  lanes_op_t     alc_lanes_op;
  logic          lanes_alc_result_valid;
  lanes_result_t lanes_alc_result;
  logic          lanes_alc_short_block;

  lhn_alc_reduce u_reduce (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .take_valid              (reduce_take_valid),
      .take_ready              (reduce_take_ready),
      .take_trk                (reduce_take_trk),
      .take_row                (reduce_take_row),
      .take_op                 (reduce_take_op),
      .take_size64             (reduce_take_size64),
      .take_src                (reduce_take_src),
      .take_txn                (reduce_take_txn),
      .trk_alc_reduce_void     (trk_alc_reduce_void),
      .busy                    (reduce_busy),
      .scalar_idle             (scalar_idle),
      .scalar_finish           (finish_valid),
      .chain_break             (op_rd_valid || install_push),
      .slot_line               (slot_line_q),
      .row_poison              (row_poison_q),
      .slot_poisoned           (slot_poisoned_q),
      .lb_read_valid           (reduce_lb_read_valid),
      .lb_read_ready           (reduce_lb_read_ready),
      .lb_read_line            (reduce_lb_read_line),
      .lb_read_return          (reduce_lb_return),
      .lb_read_data            (lb_alc_read_data),
      .lb_read_mask            (lb_alc_read_mask),
      .lb_read_poison          (lb_alc_read_poison),
      .line_rd_valid           (reduce_rd_valid),
      .line_rd_row             (reduce_rd_row),
      .line_rd_blocked         (wb_line_rd_valid),
      .rd_data                 (rd_data),
      .rd_uncorrectable        (rd_uncorrectable),
      .line_wr_valid           (reduce_wr_valid),
      .line_wr_row             (reduce_wr_row),
      .line_wr_data            (reduce_wr_data),
      .alc_lanes_valid         (alc_lanes_valid),
      .alc_lanes_op            (alc_lanes_op),
      .lanes_alc_result_valid  (lanes_alc_result_valid),
      .lanes_alc_result        (lanes_alc_result),
      .lanes_alc_short_block   (lanes_alc_short_block),
      .answer_valid            (reduce_answer_valid),
      .answer_ready            (reduce_answer_ready),
      .answer                  (reduce_answer),
      .finish_valid            (reduce_finish_valid),
      .finish_row              (reduce_finish_row),
      .finish_trk              (reduce_finish_trk),
      .alc_ras_reduce_err_valid(alc_ras_reduce_err_valid),
      .alc_ras_reduce_err      (alc_ras_reduce_err),
      .alc_ras_reduce_done     (alc_ras_reduce_done)
  );

  lhn_amo_lanes u_lanes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alc_lanes_valid       (alc_lanes_valid),
      .alc_lanes_op          (alc_lanes_op),
      .lanes_alc_result_valid(lanes_alc_result_valid),
      .lanes_alc_result      (lanes_alc_result),
      .lanes_alc_short_block (lanes_alc_short_block)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_read_m1_q <= 1'b0;
    end else begin
      reduce_read_m1_q <= reduce_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reduce_rd_valid) begin
      reduce_row_m1_q <= reduce_rd_row;
    end
  end

  // Error events, from an operation's read or a line read of a writeback or reduction
  logic                  line_read_m1_q;
  logic [LINE_WORDS-1:0] line_correctable;
  logic [LINE_WORDS-1:0] line_uncorrectable;
  logic                  line_ecc;
  logic                  evt_correctable;
  logic                  evt_uncorrectable;
  evt_t                  evt_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_read_m1_q <= 1'b0;
    end else begin
      line_read_m1_q <= line_rd_valid;
    end
  end

  assign line_correctable   = line_read_m1_q ? rd_correctable : '0;
  assign line_uncorrectable = line_read_m1_q ? rd_uncorrectable : '0;
  assign line_ecc           = |{line_correctable, line_uncorrectable};
  assign evt_correctable    = (ecc_valid && !ecc_uncorrectable) || (|line_correctable);
  assign evt_uncorrectable  = (ecc_valid && ecc_uncorrectable) || (|line_uncorrectable);

  always_comb begin
    evt_next      = '0;
    evt_next.kind = evt_uncorrectable ? EVT_ALC_UNCORRECTABLE : EVT_ALC_CORRECTABLE;
    // The log's line index is the slot
    if (ecc_valid) begin
      evt_next.owner    = OWNER_W'(ecc_row);
      evt_next.way      = WAY_W'(ecc_row);
      evt_next.syndrome = ecc_syndrome;
      evt_next.detail   = 2'(ecc_row >> ALC_SLOT_W);
    end else begin
      evt_next.owner = OWNER_W'(reduce_read_m1_q ? reduce_row_m1_q : job_row);
      evt_next.way   = WAY_W'(reduce_read_m1_q ? reduce_row_m1_q : job_row);
      evt_next.line  = reduce_read_m1_q ? slot_line_q[alc_slot_t'(reduce_row_m1_q)] : job_line;
      for (int word = LINE_WORDS - 1; word >= 0; word--) begin
        if (line_correctable[word] || line_uncorrectable[word]) begin
          evt_next.syndrome = rd_syndrome[word];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_ras_evt_valid <= 1'b0;
      alc_ras_evt_count <= '0;
    end else begin
      alc_ras_evt_valid <= ecc_valid || line_ecc;
      alc_ras_evt_count <= '0;
      alc_ras_evt_count[EVT_ALC_CORRECTABLE] <= evt_correctable;
      alc_ras_evt_count[EVT_ALC_UNCORRECTABLE] <= evt_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (ecc_valid || line_ecc) begin
      alc_ras_evt <= evt_next;
    end
  end

  // Only the slot bits of the error row are needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pick;
  assign unused_pick = ^ecc_row;
  // verilator lint_on UNUSEDSIGNAL

endmodule
