// Atomic line cache: 16 lines owned by the home, on which atomics run without a
// directory lookup. A head atomic executes from an operand taken from the beats as they
// arrive. Its merged line is then read from the line buffer, with the new word put in
// its place, and installed in a free slot, or in the pseudo-LRU slot among those with
// no queued operation after that line has been written back. The writeback engine
// copies a line into the line buffer of the tracker that writes it to memory: the
// installing tracker for an eviction, the waiting request for a flush, the operation
// that found an uncorrectable RAM error for a drop. A line with a poisoned beat, or one
// that finds every slot busy, goes to a scratch row instead and is written back at
// once.

module lhn_alc
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input logic ing_alloc_valid,
    input trk_t ing_alloc_id,
    input req_t ing_alloc_req,

    // hazard unit
    output alc_tag_t     [ALC_TAGS-1:0] alc_haz_tags,
    output alc_tag_vec_t                alc_haz_drop,
    output logic                        alc_haz_ready,
    input  logic                        haz_alc_enqueue_valid,
    input  logic                        haz_alc_flush_valid,
    input  trk_t                        haz_alc_trk,
    input  alc_slot_t                   haz_alc_slot,
    input  logic         [ALC_LINES-1:0] haz_alc_slot_busy,
    output logic                        alc_haz_queued_valid,
    output trk_t                        alc_haz_queued_trk,

    // head atomics
    input  trk_vec_t trk_alc_gather,
    input  trk_vec_t trk_alc_snoop_wait,
    input  trk_vec_t trk_alc_read_wait,
    input  trk_vec_t trk_alc_read_last,
    input  trk_vec_t trk_alc_exec_req,
    input  trk_vec_t trk_alc_line_poison,
    input  logic     snp_trk_done_valid,
    input  owner_t   snp_trk_done_owner,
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

    // line buffers
    output logic                   alc_lb_read_valid,
    input  logic                   lb_alc_read_ready,
    output owner_t                 alc_lb_read_line,
    input  logic                   lb_alc_read_valid,
    input  beat_data_t [BEATS-1:0] lb_alc_read_data,
    input  logic       [BEATS-1:0] lb_alc_read_poison,
    output logic                   alc_lb_clear_valid,
    output owner_t                 alc_lb_clear_line,
    output logic                   alc_lb_copy_valid,
    input  logic                   lb_alc_copy_ready,
    output lb_copy_t               alc_lb_copy,
    input  logic                   lb_alc_din_valid,
    input  din_t                   lb_alc_din,
    input  logic                   lb_alc_rbeat_valid,
    input  lb_rbeat_t              lb_alc_rbeat,
    input  logic [BEATS-1:0][TRACKERS-1:0] lb_alc_poison,
    input  logic [BEATS-1:0][TRACKERS-1:0] lb_alc_dirty_full,

    // ALU
    output logic        alc_alu_valid,
    output alu_op_t     alc_alu_op,
    input  logic        alu_alc_result_valid,
    input  alu_result_t alu_alc_result,

    // answers
    output logic alc_egr_rsp_valid,
    input  logic egr_alc_rsp_ready,
    output rsp_t alc_egr_rsp,

    // error events
    output logic       alc_ras_evt_valid,
    output evt_t       alc_ras_evt,
    output evt_count_t alc_ras_evt_count
);

  localparam int ROWS = ALC_LINES + 1;
  localparam int ROW_W = $clog2(ROWS);
  localparam logic [ROW_W-1:0] SCRATCH_ROW = ROW_W'(ALC_LINES);
  localparam int COUNT_W = $clog2(TRACKERS + 1);
  localparam int BEAT_WORDS = LINE_WORDS / BEATS;

  typedef enum logic [2:0] {
    INSTALL_IDLE   = 3'd0,
    INSTALL_READ   = 3'd1,
    INSTALL_WAIT   = 3'd2,
    INSTALL_PLACE  = 3'd3,
    INSTALL_EVICT  = 3'd4,
    INSTALL_WRITE  = 3'd5,
    INSTALL_DONE   = 3'd6,
    INSTALL_RESULT = 3'd7
  } install_state_e;

  typedef enum logic [3:0] {
    ENGINE_IDLE    = 4'd0,
    ENGINE_DRAIN   = 4'd1,
    ENGINE_READ    = 4'd2,
    ENGINE_CAPTURE = 4'd3,
    ENGINE_BEAT0   = 4'd4,
    ENGINE_BEAT1   = 4'd5,
    ENGINE_NOTIFY  = 4'd6,
    ENGINE_WAIT    = 4'd7,
    ENGINE_DROP    = 4'd8
  } engine_state_e;

  typedef enum logic [1:0] {
    JOB_FLUSH   = 2'd0,
    JOB_EVICT   = 2'd1,
    JOB_SCRATCH = 2'd2
  } job_kind_e;

  // Slots
  logic      [ALC_LINES-1:0]                slot_valid_q;
  logic      [ALC_LINES-1:0]                slot_flushing_q;
  line_t                                    slot_line_q      [ALC_LINES];
  logic      [ALC_LINES-1:0]                flush_pending_q;
  trk_t                                     flush_trk_q      [ALC_LINES];
  logic      [     ROWS-1:0][    BEATS-1:0] row_poison_q;
  logic      [  COUNT_W-1:0]                row_count_q      [ROWS];
  logic                                     evict_valid_q;
  line_t                                    evict_line_q;
  logic                                     scratch_taken_q;
  lhn_dir_pkg::plru_t                       plru_q;

  // Install
  install_state_e                           install_state_q;
  alc_install_t                             install_q;
  word_t     [LINE_WORDS-1:0]               install_data_q;
  logic      [    BEATS-1:0]                install_poison_q;
  logic      [   ROW_W-1:0]                 install_row_q;
  logic      [LINE_WORDS-1:0]               install_left_q;
  logic                                     install_push;

  // Writeback engine
  engine_state_e                            engine_state_q;
  job_kind_e                                job_kind_q;
  logic      [   ROW_W-1:0]                 job_row_q;
  trk_t                                     job_trk_q;
  line_t                                    job_line_q;
  word_t     [LINE_WORDS-1:0]               job_data_q;
  logic      [    BEATS-1:0]                job_poison_q;
  logic                                     scratch_job_q;
  trk_t                                     scratch_trk_q;
  line_t                                    scratch_line_q;
  logic                                     victim_taken_q;
  logic                                     job_start;
  job_kind_e                                job_start_kind;
  logic      [   ROW_W-1:0]                 job_start_row;
  trk_t                                     job_start_trk;
  line_t                                    job_start_line;
  logic                                     engine_read_done;

  // Head atomic results
  logic                                     head_result_valid;
  trk_t                                     head_result_trk;
  logic                                     head_result_write;
  word_t                                    head_result_word;
  logic                                     install_result_ready;
  logic                                     install_result_write;
  logic      [LINE_WORD_W-1:0]              install_result_index;
  word_t                                    install_result_word;

  // Data store
  logic                                     line_rd_valid;
  logic      [LINE_WORDS-1:0]               line_wr_done;
  word_t     [LINE_WORDS-1:0]               rd_data;
  logic      [LINE_WORDS-1:0]               rd_correctable;
  logic      [LINE_WORDS-1:0]               rd_uncorrectable;
  logic      [          7:0]                rd_syndrome      [LINE_WORDS];
  logic                                     op_rd_valid;
  logic      [   ROW_W-1:0]                 op_rd_row;
  logic      [LINE_WORD_W-1:0]              op_rd_word;
  logic                                     op_wr_valid;
  logic      [   ROW_W-1:0]                 op_wr_row;
  logic      [LINE_WORD_W-1:0]              op_wr_word;
  word_t                                    op_wr_data;

  // Issue
  logic                                     push_valid;
  trk_t                                     push_trk;
  logic      [   ROW_W-1:0]                 push_row;
  logic                                     finish_valid;
  logic      [   ROW_W-1:0]                 finish_row;
  logic                                     ecc_valid;
  logic                                     ecc_uncorrectable;
  logic      [   ROW_W-1:0]                 ecc_row;
  logic      [LINE_WORD_W-1:0]              ecc_word;
  logic      [          7:0]                ecc_syndrome;
  trk_t                                     ecc_trk;

  // Tags seen by the hazard unit
  always_comb begin
    for (int slot = 0; slot < ALC_LINES; slot++) begin
      alc_haz_tags[slot] = '{
          valid: slot_valid_q[slot],
          flushing: slot_flushing_q[slot],
          line: slot_line_q[slot]
      };
    end
    alc_haz_tags[ALC_EVICT_TAG] = '{valid: evict_valid_q, flushing: 1'b1, line: evict_line_q};
  end

  // The install takes the cycle in which its slot becomes valid. While an install picks
  // its slot the slot states must hold still, so no new operation or flush can reach a
  // victim.
  assign alc_haz_ready = !install_push && install_state_q != INSTALL_PLACE;

  // Queue pushes. The installing atomic has already executed, so only the hazard
  // unit pushes.
  assign install_push = install_state_q == INSTALL_DONE;
  assign push_valid   = haz_alc_enqueue_valid;
  assign push_trk     = haz_alc_trk;
  assign push_row     = ROW_W'(haz_alc_slot);

  // Install requests
  assign alc_trk_install_ready = install_state_q == INSTALL_IDLE;

  // Placement
  logic [ALC_LINES-1:0] slot_free;
  logic [ALC_LINES-1:0] slot_idle;
  logic                 free_found;
  logic [ALC_LINES-1:0] free_onehot;
  alc_slot_t            free_index;
  logic                 victim_found;
  alc_slot_t            victim_index;
  lhn_dir_pkg::plru_t   plru_next;
  logic                 plru_touch;
  alc_slot_t            plru_touch_slot;
  logic                 install_poisoned;

  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_slot_state
    assign slot_free[slot] = !slot_valid_q[slot] && !flush_pending_q[slot] &&
        !(evict_valid_q && job_row_q == ROW_W'(slot));
    assign slot_idle[slot] = slot_valid_q[slot] && !slot_flushing_q[slot] &&
        !flush_pending_q[slot] && row_count_q[slot] == '0 && !haz_alc_slot_busy[slot];
  end

  lhn_ffs #(
      .N(ALC_LINES)
  ) u_free_ffs (
      .in    (slot_free),
      .found (free_found),
      .onehot(free_onehot),
      .index (free_index)
  );

  assign plru_touch = install_push ? install_row_q != SCRATCH_ROW : haz_alc_enqueue_valid;
  assign plru_touch_slot = install_push ? alc_slot_t'(install_row_q) : haz_alc_slot;

  lhn_dir_plru u_plru (
      .state     (plru_q),
      .candidates(slot_idle),
      .found     (victim_found),
      .choice    (victim_index),
      .touch     (plru_touch),
      .touch_way (plru_touch_slot),
      .state_new (plru_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_q <= '0;
    end else if (plru_touch) begin
      plru_q <= plru_next;
    end
  end

  assign install_poisoned = |install_poison_q;

  // Install sequence
  logic place_scratch;
  logic place_free;
  logic place_evict;

  assign place_scratch = (install_poisoned || (!free_found && !victim_found)) && !scratch_taken_q;
  assign place_free = !install_poisoned && free_found;
  assign place_evict = !install_poisoned && !free_found && victim_found &&
      engine_state_q == ENGINE_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_state_q <= INSTALL_IDLE;
    end else begin
      case (install_state_q)
        INSTALL_IDLE: if (trk_alc_install_valid) install_state_q <= INSTALL_READ;
        INSTALL_READ: if (lb_alc_read_ready) install_state_q <= INSTALL_WAIT;
        INSTALL_WAIT: begin
          if (lb_alc_read_valid) begin
            install_state_q <= install_result_ready ? INSTALL_PLACE : INSTALL_RESULT;
          end
        end
        INSTALL_RESULT: if (install_result_ready) install_state_q <= INSTALL_PLACE;
        INSTALL_PLACE: begin
          if (place_free || place_scratch) begin
            install_state_q <= INSTALL_WRITE;
          end else if (place_evict) begin
            install_state_q <= INSTALL_EVICT;
          end
        end
        INSTALL_EVICT: if (engine_read_done) install_state_q <= INSTALL_WRITE;
        INSTALL_WRITE: if ((install_left_q & ~line_wr_done) == '0) install_state_q <= INSTALL_DONE;
        INSTALL_DONE: install_state_q <= INSTALL_IDLE;
        default: install_state_q <= INSTALL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (install_state_q == INSTALL_IDLE && trk_alc_install_valid) begin
      install_q <= trk_alc_install;
    end
    if (install_state_q == INSTALL_WAIT && lb_alc_read_valid) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        for (int word = 0; word < BEAT_WORDS; word++) begin
          install_data_q[beat*BEAT_WORDS+word] <= lb_alc_read_data[beat][word*64+:64];
        end
        install_poison_q[beat] <= lb_alc_read_poison[beat] || install_q.poison;
      end
    end
    // The atomic's new word takes its place in the line, with the read or once the
    // result is in.
    if (((install_state_q == INSTALL_WAIT && lb_alc_read_valid) ||
         install_state_q == INSTALL_RESULT) && install_result_ready && install_result_write) begin
      install_data_q[install_result_index] <= install_result_word;
    end
    if (install_state_q == INSTALL_PLACE) begin
      install_row_q <= place_free ? ROW_W'(free_index) : place_evict ? ROW_W'(victim_index) :
          SCRATCH_ROW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_left_q <= '0;
    end else if (install_state_q == INSTALL_PLACE || install_state_q == INSTALL_WRITE) begin
      install_left_q <= install_state_q == INSTALL_PLACE ? '1 : install_left_q & ~line_wr_done;
    end
  end

  assign alc_lb_read_valid = install_state_q == INSTALL_READ;
  assign alc_lb_read_line  = OWNER_W'(install_q.trk);

  // The installing head leaves its chain a cycle after its slot becomes valid, so the
  // atomic it wakes already finds the line cached. A scratch line is not cached, and
  // its head stays in the chain and retires as usual.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_haz_queued_valid <= 1'b0;
    end else begin
      alc_haz_queued_valid <= install_push && install_row_q != SCRATCH_ROW;
    end
  end

  always_ff @(posedge clk) begin
    if (install_push) begin
      alc_haz_queued_trk <= install_q.trk;
    end
  end
  assign alc_trk_installed_valid = install_push;
  assign alc_trk_installed_trk = install_q.trk;
  assign alc_trk_installed_writeback = install_row_q == SCRATCH_ROW || victim_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_taken_q <= 1'b0;
    end else if (install_state_q == INSTALL_PLACE) begin
      victim_taken_q <= place_evict;
    end
  end

  // Writeback jobs: an eviction first, then the scratch row, then requested flushes
  logic                 flush_found;
  logic [ALC_LINES-1:0] flush_onehot;
  alc_slot_t            flush_index;

  lhn_ffs #(
      .N(ALC_LINES)
  ) u_flush_ffs (
      .in    (flush_pending_q),
      .found (flush_found),
      .onehot(flush_onehot),
      .index (flush_index)
  );

  always_comb begin
    job_start      = 1'b0;
    job_start_kind = JOB_FLUSH;
    job_start_row  = ROW_W'(flush_index);
    job_start_trk  = flush_trk_q[flush_index];
    job_start_line = slot_line_q[flush_index];
    if (engine_state_q == ENGINE_IDLE) begin
      if (install_state_q == INSTALL_PLACE && place_evict && !place_free) begin
        job_start      = 1'b1;
        job_start_kind = JOB_EVICT;
        job_start_row  = ROW_W'(victim_index);
        job_start_trk  = install_q.trk;
        job_start_line = slot_line_q[victim_index];
      end else if (scratch_job_q) begin
        job_start      = 1'b1;
        job_start_kind = JOB_SCRATCH;
        job_start_row  = SCRATCH_ROW;
        job_start_trk  = scratch_trk_q;
        job_start_line = scratch_line_q;
      end else if (flush_found) begin
        job_start = 1'b1;
      end
    end
  end

  // The scratch job is raised when the scratch line is installed
  always_ff @(posedge clk) begin
    if (install_push && install_row_q == SCRATCH_ROW) begin
      scratch_trk_q  <= install_q.trk;
      scratch_line_q <= install_q.line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_job_q <= 1'b0;
    end else if ((install_push && install_row_q == SCRATCH_ROW) ||
                 (job_start && job_start_kind == JOB_SCRATCH)) begin
      scratch_job_q <= !(job_start && job_start_kind == JOB_SCRATCH);
    end
  end

  // The row index type reaches past the scratch row, so the job's row reads are
  // bounded to keep their value out of the tools' hands.
  localparam logic [ROW_W:0] LAST_ROW_WIDE = (ROW_W + 1)'(ROWS - 1);

  logic             job_row_drained;
  logic [BEATS-1:0] job_row_poison;

  always_comb begin
    job_row_drained = 1'b1;
    job_row_poison  = '0;
    if ({1'b0, job_row_q} <= LAST_ROW_WIDE) begin
      job_row_drained = row_count_q[job_row_q] == '0;
      job_row_poison  = row_poison_q[job_row_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state_q <= ENGINE_IDLE;
    end else begin
      case (engine_state_q)
        ENGINE_IDLE: begin
          if (job_start) begin
            engine_state_q <= job_start_kind == JOB_EVICT ? ENGINE_READ : ENGINE_DRAIN;
          end
        end
        ENGINE_DRAIN: if (job_row_drained) engine_state_q <= ENGINE_READ;
        ENGINE_READ: engine_state_q <= ENGINE_CAPTURE;
        ENGINE_CAPTURE: engine_state_q <= ENGINE_BEAT0;
        ENGINE_BEAT0: if (lb_alc_copy_ready) engine_state_q <= ENGINE_BEAT1;
        ENGINE_BEAT1: if (lb_alc_copy_ready) engine_state_q <= ENGINE_NOTIFY;
        ENGINE_NOTIFY: engine_state_q <= ENGINE_WAIT;
        ENGINE_WAIT: begin
          if (trk_alc_flushed_valid && trk_alc_flushed_trk == job_trk_q) begin
            engine_state_q <= ENGINE_DROP;
          end
        end
        ENGINE_DROP: engine_state_q <= ENGINE_IDLE;
        default: engine_state_q <= ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_kind_q <= job_start_kind;
      job_row_q  <= job_start_row;
      job_trk_q  <= job_start_trk;
      job_line_q <= job_start_line;
    end
  end

  // A whole-line read takes every RAM's read port, so the issue waits a cycle
  assign line_rd_valid = engine_state_q == ENGINE_READ;
  assign engine_read_done = engine_state_q == ENGINE_CAPTURE;

  always_ff @(posedge clk) begin
    if (engine_state_q == ENGINE_CAPTURE) begin
      job_data_q <= rd_data;
      for (int beat = 0; beat < BEATS; beat++) begin
        job_poison_q[beat] <= job_row_poison[beat] ||
            (|rd_uncorrectable[beat*BEAT_WORDS+:BEAT_WORDS]);
      end
    end
  end

  // Copy into the writing tracker's line buffer, cleared while the row is read
  logic copy_beat;

  assign copy_beat = engine_state_q == ENGINE_BEAT1;
  assign alc_lb_clear_valid = engine_state_q == ENGINE_READ ||
      (engine_state_q == ENGINE_DROP && job_kind_q == JOB_FLUSH);
  assign alc_lb_clear_line = OWNER_W'(job_trk_q);
  assign alc_lb_copy_valid = engine_state_q == ENGINE_BEAT0 || engine_state_q == ENGINE_BEAT1;

  always_comb begin
    alc_lb_copy.line   = OWNER_W'(job_trk_q);
    alc_lb_copy.beat   = copy_beat;
    alc_lb_copy.poison = job_poison_q[copy_beat];
    for (int word = 0; word < BEAT_WORDS; word++) begin
      alc_lb_copy.data[word*64+:64] = job_data_q[int'(copy_beat)*BEAT_WORDS+word];
    end
  end

  assign alc_trk_flush_valid = engine_state_q == ENGINE_NOTIFY;
  assign alc_trk_flush_trk   = job_trk_q;
  assign alc_trk_flush_line  = job_line_q;

  // Drops
  always_comb begin
    alc_haz_drop = '0;
    if (engine_state_q == ENGINE_DROP) begin
      if (job_kind_q == JOB_FLUSH) begin
        alc_haz_drop[job_row_q] = 1'b1;
      end else if (job_kind_q == JOB_EVICT) begin
        alc_haz_drop[ALC_EVICT_TAG] = 1'b1;
      end
    end
  end

  // Slot state
  // An uncorrectable error found by an operation drops its line like a flush, with
  // that operation's tracker writing it, unless the line is already leaving.
  logic      evict_start;
  logic      drop_flush;
  logic      error_flush;
  alc_slot_t error_slot;

  assign evict_start = job_start && job_start_kind == JOB_EVICT;
  assign drop_flush  = engine_state_q == ENGINE_DROP && job_kind_q == JOB_FLUSH;
  assign error_slot  = alc_slot_t'(ecc_row);
  assign error_flush = ecc_valid && ecc_uncorrectable && ecc_row < ROW_W'(ALC_LINES) &&
      slot_valid_q[error_slot] && !slot_flushing_q[error_slot] &&
      !(haz_alc_flush_valid && haz_alc_slot == error_slot);

  assign alc_trk_hold_valid = error_flush;
  assign alc_trk_hold_trk   = ecc_trk;

  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_slot
    logic install_here;
    logic flush_request;
    logic evict_here;
    logic drop_here;
    logic flush_taken;

    assign install_here = install_push && install_row_q == ROW_W'(slot);
    assign flush_request = (haz_alc_flush_valid && haz_alc_slot == ALC_SLOT_W'(slot)) ||
        (error_flush && error_slot == ALC_SLOT_W'(slot));
    assign evict_here = evict_start && job_start_row == ROW_W'(slot);
    assign drop_here = drop_flush && job_row_q == ROW_W'(slot);
    assign flush_taken = job_start && job_start_kind == JOB_FLUSH &&
        job_start_row == ROW_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[slot]    <= 1'b0;
        slot_flushing_q[slot] <= 1'b0;
        flush_pending_q[slot] <= 1'b0;
      end else begin
        if (install_here || evict_here || drop_here) begin
          slot_valid_q[slot] <= install_here;
        end
        if (flush_request || drop_here) begin
          slot_flushing_q[slot] <= flush_request;
        end
        if (flush_request || flush_taken) begin
          flush_pending_q[slot] <= flush_request;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (install_here) begin
        slot_line_q[slot] <= install_q.line;
      end
      if (flush_request) begin
        flush_trk_q[slot] <= error_flush ? ecc_trk : haz_alc_trk;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_valid_q <= 1'b0;
    end else if (evict_start || (engine_state_q == ENGINE_DROP && job_kind_q == JOB_EVICT)) begin
      evict_valid_q <= evict_start;
    end
  end

  always_ff @(posedge clk) begin
    if (evict_start) begin
      evict_line_q <= job_start_line;
    end
  end

  // The scratch row is taken from its install until its writeback has been taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_taken_q <= 1'b0;
    end else if ((install_state_q == INSTALL_PLACE && place_scratch && !place_free) ||
                 (engine_state_q == ENGINE_DROP && job_kind_q == JOB_SCRATCH)) begin
      scratch_taken_q <= install_state_q == INSTALL_PLACE && place_scratch && !place_free;
    end
  end

  // Row poison and operation counts
  // Only the hazard unit's pick pushes, and it is late, so each row compares the pick's
  // slot on its own and both count steps are ready early.
  for (genvar row = 0; row < ROWS; row++) begin : gen_row
    logic               install_here;
    logic               push_here;
    logic               finish_here;
    logic               ecc_here;
    logic [COUNT_W-1:0] count_up;
    logic [COUNT_W-1:0] count_down;

    assign install_here = install_push && install_row_q == ROW_W'(row);
    assign push_here = haz_alc_enqueue_valid && ROW_W'(haz_alc_slot) == ROW_W'(row);
    assign finish_here = finish_valid && finish_row == ROW_W'(row);
    assign ecc_here = ecc_valid && ecc_uncorrectable && ecc_row == ROW_W'(row);
    assign count_up = row_count_q[row] + COUNT_W'(1);
    assign count_down = row_count_q[row] - COUNT_W'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_poison_q[row] <= '0;
        row_count_q[row]  <= '0;
      end else begin
        if (install_here) begin
          row_poison_q[row] <= install_poison_q;
        end else if (ecc_here) begin
          row_poison_q[row][ecc_word[LINE_WORD_W-1]] <= 1'b1;
        end
        if (push_here != finish_here) begin
          row_count_q[row] <= push_here ? count_up : count_down;
        end
      end
    end
  end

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
      .line_rd_valid   (line_rd_valid),
      .line_rd_row     (job_row_q),
      .line_wr_mask    (install_state_q == INSTALL_WRITE ? install_left_q : '0),
      .line_wr_row     (install_row_q),
      .line_wr_data    (install_data_q),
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
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_alloc_valid    (ing_alloc_valid),
      .ing_alloc_id       (ing_alloc_id),
      .ing_alloc_word     (ing_alloc_req.addr[LINE_OFFSET_W-1:3]),
      .lb_alc_din_valid   (lb_alc_din_valid),
      .lb_alc_din         (lb_alc_din),
      .lb_alc_rbeat_valid (lb_alc_rbeat_valid),
      .lb_alc_rbeat       (lb_alc_rbeat),
      .lb_alc_poison      (lb_alc_poison),
      .lb_alc_dirty_full  (lb_alc_dirty_full),
      .srsp_fire          (srsp_fire),
      .srsp_owner         (srsp_owner),
      .trk_alc_gather     (trk_alc_gather),
      .trk_alc_snoop_wait (trk_alc_snoop_wait),
      .trk_alc_read_wait  (trk_alc_read_wait),
      .trk_alc_read_last  (trk_alc_read_last),
      .trk_alc_exec_req   (trk_alc_exec_req),
      .trk_alc_line_poison(trk_alc_line_poison),
      .snp_done_valid     (snp_trk_done_valid),
      .snp_done_owner     (snp_trk_done_owner),
      .rd_done_valid      (axi_trk_rd_done_valid),
      .rd_done_owner      (axi_trk_rd_done_owner),
      .rd_done_error      (axi_trk_rd_done_error),
      .load_allowed       (cand_load_allowed),
      .fire               (head_fire),
      .load               (cand_load),
      .load_trk           (cand_load_trk),
      .cand_valid         (cand_valid),
      .cand_trk           (cand_trk),
      .cand_word          (cand_word),
      .cand_ready         (cand_ready),
      .cand_poison        (cand_poison),
      .fallback_waiting   (fallback_waiting),
      .result_valid       (head_result_valid),
      .result_trk         (head_result_trk),
      .result_write       (head_result_write),
      .result_word        (head_result_word),
      .install_trk        (install_q.trk),
      .install_result_ready(install_result_ready),
      .install_result_write(install_result_write),
      .install_result_index(install_result_index),
      .install_result_word(install_result_word)
  );

  assign alc_trk_exec_valid = head_fire;
  assign alc_trk_exec_trk   = cand_trk;

  lhn_alc_issue #(
      .ROWS(ROWS)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_alloc_valid  (ing_alloc_valid),
      .ing_alloc_id     (ing_alloc_id),
      .ing_alloc_req    (ing_alloc_req),
      .push_valid       (push_valid),
      .push_trk         (push_trk),
      .push_row         (push_row),
      .stall            (line_rd_valid),
      .cand_valid       (cand_valid),
      .cand_trk         (cand_trk),
      .cand_word        (cand_word),
      .cand_ready       (cand_ready),
      .cand_poison      (cand_poison),
      .cand_load        (cand_load),
      .cand_load_trk    (cand_load_trk),
      .fallback_waiting (fallback_waiting),
      .cand_load_allowed(cand_load_allowed),
      .head_fire        (head_fire),
      .head_result_valid(head_result_valid),
      .head_result_trk  (head_result_trk),
      .head_result_write(head_result_write),
      .head_result_word (head_result_word),
      .op_rd_valid      (op_rd_valid),
      .op_rd_row        (op_rd_row),
      .op_rd_word       (op_rd_word),
      .rd_data          (rd_data),
      .rd_correctable   (rd_correctable),
      .rd_uncorrectable (rd_uncorrectable),
      .rd_syndrome      (rd_syndrome),
      .row_poison       (row_poison_q),
      .op_wr_valid      (op_wr_valid),
      .op_wr_row        (op_wr_row),
      .op_wr_word       (op_wr_word),
      .op_wr_data       (op_wr_data),
      .alc_alu_valid    (alc_alu_valid),
      .alc_alu_op       (alc_alu_op),
      .alu_alc_result_valid(alu_alc_result_valid),
      .alu_alc_result   (alu_alc_result),
      .alc_egr_rsp_valid(alc_egr_rsp_valid),
      .egr_alc_rsp_ready(egr_alc_rsp_ready),
      .alc_egr_rsp      (alc_egr_rsp),
      .done_valid       (alc_trk_done_valid),
      .done_trk         (alc_trk_done_trk),
      .finish_valid     (finish_valid),
      .finish_row       (finish_row),
      .ecc_valid        (ecc_valid),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_row          (ecc_row),
      .ecc_word         (ecc_word),
      .ecc_syndrome     (ecc_syndrome),
      .ecc_trk          (ecc_trk)
  );

  // Error events, from an operation's read or a writeback's line read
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
    evt_next          = '0;
    evt_next.kind     = evt_uncorrectable ? EVT_ALC_UNCORRECTABLE : EVT_ALC_CORRECTABLE;
    // The log's line index is the slot
    if (ecc_valid) begin
      evt_next.owner    = OWNER_W'(ecc_row);
      evt_next.way      = WAY_W'(ecc_row);
      evt_next.syndrome = ecc_syndrome;
      evt_next.detail   = 2'(ecc_row >> ALC_SLOT_W);
    end else begin
      evt_next.owner = OWNER_W'(job_row_q);
      evt_next.way   = WAY_W'(job_row_q);
      evt_next.line  = job_line_q;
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

  // One-hot forms of the picks are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pick;
  assign unused_pick = ^{free_onehot, flush_onehot, ecc_row};
  // verilator lint_on UNUSEDSIGNAL

endmodule
