// Writeback engine of the atomic line cache. It runs one job at a time, an eviction
// first, then the scratch row, then requested flushes. A job waits until its row has
// no queued operation, reads the whole row from the data store and copies it, with its
// beat poison, into the cleared line buffer of the tracker that writes it to memory.
// Once that tracker reports the write taken, the row is dropped.

module lhn_alc_writeback
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    // eviction asked for by the install engine, and the scratch line it installed
    input  logic      evict_request,
    input  alc_slot_t evict_slot,
    input  trk_t      install_trk,
    input  logic      scratch_install,
    input  line_t     install_line,
    output logic      engine_idle,
    output logic      engine_read_done,

    // slot and row state
    input logic  [         ALC_LINES-1:0]            flush_pending,
    input trk_t                                      flush_trk    [ALC_LINES],
    input line_t                                     slot_line    [ALC_LINES],
    input logic  [$clog2(TRACKERS+1)-1:0]            row_count    [     ROWS],
    input logic  [              ROWS-1:0][BEATS-1:0] row_poison,

    // job start and drop
    output logic                     evict_start,
    output logic                     flush_start,
    output logic  [$clog2(ROWS)-1:0] job_start_row,
    output line_t                    job_start_line,
    output logic                     flush_drop,
    output logic                     evict_drop,
    output logic                     scratch_drop,
    output logic  [$clog2(ROWS)-1:0] job_row,
    output line_t                    job_line,

    // whole-row read of the data store
    output logic                   line_rd_valid,
    input  word_t [LINE_WORDS-1:0] rd_data,
    input  logic  [LINE_WORDS-1:0] rd_uncorrectable,

    // copy into the writing tracker's line buffer
    output logic     alc_lb_clear_valid,
    output owner_t   alc_lb_clear_line,
    output logic     alc_lb_copy_valid,
    input  logic     lb_alc_copy_ready,
    output lb_copy_t alc_lb_copy,

    // writing tracker
    output logic  alc_trk_flush_valid,
    output trk_t  alc_trk_flush_trk,
    output line_t alc_trk_flush_line,
    input  logic  trk_alc_flushed_valid,
    input  trk_t  trk_alc_flushed_trk,

    // rows dropped from the hazard unit's tags
    output alc_tag_vec_t alc_haz_drop
);

  localparam int ROW_W = $clog2(ROWS);
  localparam logic [ROW_W-1:0] SCRATCH_ROW = ROW_W'(ALC_LINES);
  localparam int BEAT_WORDS = LINE_WORDS / BEATS;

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

  engine_state_e                  engine_state_q;
  job_kind_e                      job_kind_q;
  logic          [     ROW_W-1:0] job_row_q;
  trk_t                           job_trk_q;
  line_t                          job_line_q;
  word_t         [LINE_WORDS-1:0] job_data_q;
  logic          [     BEATS-1:0] job_poison_q;
  logic                           scratch_job_q;
  trk_t                           scratch_trk_q;
  line_t                          scratch_line_q;
  logic                           job_start;
  job_kind_e                      job_start_kind;
  trk_t                           job_start_trk;

  // Writeback jobs: an eviction first, then the scratch row, then requested flushes
  logic                           flush_found;
  logic          [ ALC_LINES-1:0] flush_onehot;
  alc_slot_t                      flush_index;

  lhn_ffs #(
      .N(ALC_LINES)
  ) u_flush_ffs (
      .in    (flush_pending),
      .found (flush_found),
      .onehot(flush_onehot),
      .index (flush_index)
  );

  always_comb begin
    job_start      = 1'b0;
    job_start_kind = JOB_FLUSH;
    job_start_row  = ROW_W'(flush_index);
    job_start_trk  = flush_trk[flush_index];
    job_start_line = slot_line[flush_index];
    if (engine_state_q == ENGINE_IDLE) begin
      if (evict_request) begin
        job_start      = 1'b1;
        job_start_kind = JOB_EVICT;
        job_start_row  = ROW_W'(evict_slot);
        job_start_trk  = install_trk;
        job_start_line = slot_line[evict_slot];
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
    if (scratch_install) begin
      scratch_trk_q  <= install_trk;
      scratch_line_q <= install_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_job_q <= 1'b0;
    end else if (scratch_install || (job_start && job_start_kind == JOB_SCRATCH)) begin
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
      job_row_drained = row_count[job_row_q] == '0;
      job_row_poison  = row_poison[job_row_q];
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

  // Job events for the slot state
  assign engine_idle  = engine_state_q == ENGINE_IDLE;
  assign evict_start  = job_start && job_start_kind == JOB_EVICT;
  assign flush_start  = job_start && job_start_kind == JOB_FLUSH;
  assign flush_drop   = engine_state_q == ENGINE_DROP && job_kind_q == JOB_FLUSH;
  assign evict_drop   = engine_state_q == ENGINE_DROP && job_kind_q == JOB_EVICT;
  assign scratch_drop = engine_state_q == ENGINE_DROP && job_kind_q == JOB_SCRATCH;
  assign job_row      = job_row_q;
  assign job_line     = job_line_q;

  // The one-hot form of the pick is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pick;
  assign unused_pick = ^flush_onehot;
  // verilator lint_on UNUSEDSIGNAL

endmodule
