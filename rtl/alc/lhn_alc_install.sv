// Install engine of the atomic line cache. It reads the merged line of an executed
// head atomic from the line buffer, puts the atomic's new word in its place and picks
// a row: a free slot, the pseudo-LRU idle slot once the writeback engine has taken
// its line, or the scratch row for a poisoned line or when no slot can be had. A clean
// line goes into a free slot in the cycle its read returns, and other lines are written
// later. Words that lost the RAM write port to an operation are retried. A head
// reduction installs its line as it is, and waits for a slot instead of the scratch row.

module lhn_alc_install
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    // install requests from the trackers
    input  logic         trk_alc_install_valid,
    output logic         alc_trk_install_ready,
    input  alc_install_t trk_alc_install,
    output logic         alc_trk_installed_valid,
    output trk_t         alc_trk_installed_trk,
    output logic         alc_trk_installed_writeback,

    // merged line from the line buffer
    output logic                   alc_lb_read_valid,
    input  logic                   lb_alc_read_ready,
    output owner_t                 alc_lb_read_line,
    input  logic                   lb_alc_read_valid,
    input  beat_data_t [BEATS-1:0] lb_alc_read_data,
    input  logic       [BEATS-1:0] lb_alc_read_poison,

    // result of the installing atomic
    input logic                    install_result_ready,
    input logic                    install_result_write,
    input logic  [LINE_WORD_W-1:0] install_result_index,
    input word_t                   install_result_word,

    // slot and row state
    input logic      [         ALC_LINES-1:0] slot_valid,
    input logic      [         ALC_LINES-1:0] slot_flushing,
    input logic      [         ALC_LINES-1:0] flush_pending,
    input logic                               evict_valid,
    input logic      [$clog2(TRACKERS+1)-1:0] row_count            [ROWS],
    input logic      [         ALC_LINES-1:0] haz_alc_slot_busy,
    input logic      [         ALC_LINES-1:0] slot_pinned,
    input logic      [         ALC_LINES-1:0] slot_poisoned,
    input logic                               haz_alc_enqueue_valid,
    input alc_slot_t                          haz_alc_slot,

    // writeback engine
    input  logic                         engine_idle,
    input  logic                         engine_read_done,
    input  logic      [$clog2(ROWS)-1:0] job_row,
    input  logic                         scratch_drop,
    output logic                         evict_request,
    output alc_slot_t                    evict_slot,

    // installed line
    output logic                     install_placing,
    output logic                     install_push,
    output trk_t                     install_trk,
    output line_t                    install_line,
    output logic  [$clog2(ROWS)-1:0] install_row,
    output logic  [       BEATS-1:0] install_poison,
    output logic                     scratch_install,

    // data store writes
    output logic  [LINE_WORDS-1:0] line_wr_mask,
    output word_t [LINE_WORDS-1:0] line_wr_data,
    input  logic  [LINE_WORDS-1:0] line_wr_done,

    // the head leaves its chain once its line is cached
    output logic alc_haz_queued_valid,
    output trk_t alc_haz_queued_trk
);

  localparam int ROW_W = $clog2(ROWS);
  localparam logic [ROW_W-1:0] SCRATCH_ROW = ROW_W'(ALC_LINES);
  localparam int BEAT_WORDS = LINE_WORDS / BEATS;

  typedef enum logic [3:0] {
    INSTALL_IDLE   = 4'd0,
    INSTALL_READ   = 4'd1,
    INSTALL_WAIT   = 4'd2,
    INSTALL_PLACE  = 4'd3,
    INSTALL_CLAIM  = 4'd4,
    INSTALL_EVICT  = 4'd5,
    INSTALL_WRITE  = 4'd6,
    INSTALL_DONE   = 4'd7,
    INSTALL_RESULT = 4'd8,
    INSTALL_HUNT   = 4'd9
  } install_state_e;

  install_state_e                      install_state_q;
  alc_install_t                        install_q;
  word_t              [LINE_WORDS-1:0] install_data_q;
  logic               [     BEATS-1:0] install_poison_q;
  logic               [     ROW_W-1:0] install_row_q;
  logic               [LINE_WORDS-1:0] install_left_q;
  logic                                install_writeback_q;
  logic                                early_free_q;
  logic                                scratch_taken_q;
  lhn_dir_pkg::plru_t                  plru_q;

  assign install_push = install_state_q == INSTALL_DONE;

  // Install requests
  assign alc_trk_install_ready = install_state_q == INSTALL_IDLE;

  // Placement
  logic               [ALC_LINES-1:0] slot_free;
  logic               [ALC_LINES-1:0] slot_idle;
  logic                               free_found;
  logic               [ALC_LINES-1:0] free_onehot;
  alc_slot_t                          free_index;
  logic                               victim_found;
  alc_slot_t                          victim_index;
  lhn_dir_pkg::plru_t                 plru_next;
  logic                               plru_touch;
  alc_slot_t                          plru_touch_slot;
  logic                               install_poisoned;

  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_slot_state
    assign slot_free[slot] = !slot_valid[slot] && !flush_pending[slot] &&
        !(evict_valid && job_row == ROW_W'(slot));
    assign slot_idle[slot] = slot_valid[slot] && !slot_flushing[slot] &&
        !flush_pending[slot] && row_count[slot] == '0 && !haz_alc_slot_busy[slot] &&
        !slot_pinned[slot] && !slot_poisoned[slot];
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

  // A head reduction has no result of its own
  logic result_ready;

  assign result_ready = install_q.reduce || install_result_ready;

  // Line as read, with the atomic's new word in its place
  // The head unit keeps a result until its tracker is allocated again, which is after
  // the install, so the word is put into the held line in any state. Only the read
  // replaces the line, and it takes the word as well.
  logic                   result_put;
  word_t [LINE_WORDS-1:0] read_line;

  assign result_put = install_result_ready && install_result_write && !install_q.reduce;

  always_comb begin
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        read_line[beat*BEAT_WORDS+word] = lb_alc_read_data[beat][word*64+:64];
      end
    end
    if (result_put) begin
      read_line[install_result_index] = install_result_word;
    end
  end

  // Install sequence
  // A clean reduction line that finds no slot waits in HUNT, where the hazard unit is
  // not held, so the reductions that pin every slot can still reach the queue and end
  // their pins.
  logic place_scratch;
  logic place_free;
  logic place_evict;
  logic place_hunt;

  assign place_scratch = (install_poisoned || (!free_found && !victim_found && !install_q.reduce))
      && !scratch_taken_q;
  assign place_hunt = !install_poisoned && !free_found && !victim_found && install_q.reduce;
  assign place_free = !install_poisoned && free_found;
  assign place_evict = !install_poisoned && !free_found && victim_found && engine_idle;

  // A clean line with its result in is written into a free slot as its read arrives.
  // Nothing but this engine makes a slot valid, and nothing takes a free slot away, so
  // the slot is picked while the read is in flight and needs no hold of the hazard unit.
  logic read_clean;
  logic place_early;
  logic early_written;

  assign read_clean  = lb_alc_read_poison == '0 && !install_q.poison;
  assign place_early = lb_alc_read_valid && result_ready && read_clean && early_free_q &&
      install_state_q == INSTALL_WAIT;
  assign early_written = line_wr_done == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_free_q <= 1'b0;
    end else begin
      early_free_q <= free_found;
    end
  end

  // Eviction claim
  // The victim chosen in PLACE is registered and handed to the writeback engine in
  // CLAIM, so the hazard unit's busy slots and the pLRU pick stay off the engine's
  // job registers. The hazard unit is held in both cycles. A request allocated in
  // PLACE is not counted busy, and it finds the line evicting when it checks after
  // CLAIM, as in the allocation cycle of a single-cycle claim. If the engine took
  // another job in PLACE, or the slot is no longer idle, the install places again.
  alc_slot_t claim_slot;
  logic      claim_ok;

  assign claim_slot = alc_slot_t'(install_row_q);
  assign claim_ok = engine_idle && slot_valid[claim_slot] && !slot_flushing[claim_slot] &&
      !flush_pending[claim_slot] && row_count[ROW_W'(claim_slot)] == '0 &&
      !slot_pinned[claim_slot] && !slot_poisoned[claim_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_state_q <= INSTALL_IDLE;
    end else begin
      case (install_state_q)
        INSTALL_IDLE: begin
          if (trk_alc_install_valid) begin
            install_state_q <= lb_alc_read_ready ? INSTALL_WAIT : INSTALL_READ;
          end
        end
        INSTALL_READ: if (lb_alc_read_ready) install_state_q <= INSTALL_WAIT;
        INSTALL_WAIT: begin
          if (place_early) begin
            install_state_q <= early_written ? INSTALL_DONE : INSTALL_WRITE;
          end else if (lb_alc_read_valid) begin
            install_state_q <= result_ready ? INSTALL_PLACE : INSTALL_RESULT;
          end
        end
        INSTALL_RESULT: if (result_ready) install_state_q <= INSTALL_PLACE;
        INSTALL_PLACE: begin
          if (place_free || place_scratch) begin
            install_state_q <= INSTALL_WRITE;
          end else if (place_evict) begin
            install_state_q <= INSTALL_CLAIM;
          end else if (place_hunt) begin
            install_state_q <= INSTALL_HUNT;
          end
        end
        INSTALL_HUNT: if (free_found || victim_found) install_state_q <= INSTALL_PLACE;
        INSTALL_CLAIM: install_state_q <= claim_ok ? INSTALL_EVICT : INSTALL_PLACE;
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
      install_data_q <= read_line;
      for (int beat = 0; beat < BEATS; beat++) begin
        install_poison_q[beat] <= lb_alc_read_poison[beat] || install_q.poison;
      end
    end else if (result_put) begin
      install_data_q[install_result_index] <= install_result_word;
    end
    if (install_state_q == INSTALL_PLACE) begin
      install_row_q <= place_free ? ROW_W'(free_index) : place_evict ? ROW_W'(victim_index) :
          SCRATCH_ROW;
    end else if (install_state_q == INSTALL_IDLE || install_state_q == INSTALL_READ ||
                 (install_state_q == INSTALL_WAIT && !lb_alc_read_valid)) begin
      install_row_q <= ROW_W'(free_index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_left_q <= '0;
    end else if (install_state_q == INSTALL_WRITE || install_state_q == INSTALL_WAIT) begin
      install_left_q <= (install_state_q == INSTALL_WAIT ? '1 : install_left_q) & ~line_wr_done;
    end else if (install_state_q == INSTALL_PLACE) begin
      install_left_q <= '1;
    end
  end

  // The line buffer is read from the request itself, and again from READ if it was busy
  assign alc_lb_read_valid = install_state_q == INSTALL_READ ||
      (install_state_q == INSTALL_IDLE && trk_alc_install_valid);
  assign alc_lb_read_line = install_state_q == INSTALL_IDLE ? OWNER_W'(trk_alc_install.trk) :
      OWNER_W'(install_q.trk);

  // The installing head leaves its chain a cycle after its slot becomes valid, so the
  // atomic it wakes already finds the line cached. A scratch line is not cached, and
  // its head stays in the chain and retires as usual. A head reduction stays in its
  // chain until it joins the queue with its operand.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_haz_queued_valid <= 1'b0;
    end else begin
      alc_haz_queued_valid <= install_push && install_row_q != SCRATCH_ROW && !install_q.reduce;
    end
  end

  always_ff @(posedge clk) begin
    if (install_push) begin
      alc_haz_queued_trk <= install_q.trk;
    end
  end
  assign alc_trk_installed_valid = install_push;
  assign alc_trk_installed_trk = install_q.trk;
  assign alc_trk_installed_writeback = install_writeback_q;

  // A line placed anywhere but a free slot is written to memory, the scratch line or the
  // victim. The flag is kept in a register of its own because the tracker decides the
  // DBID from it in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_writeback_q <= 1'b0;
    end else if (install_state_q == INSTALL_PLACE || install_state_q == INSTALL_WAIT) begin
      install_writeback_q <= install_state_q == INSTALL_PLACE && !place_free;
    end
  end

  // The scratch row is taken from its install until its writeback has been taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_taken_q <= 1'b0;
    end else if ((install_state_q == INSTALL_PLACE && place_scratch && !place_free) ||
                 scratch_drop) begin
      scratch_taken_q <= install_state_q == INSTALL_PLACE && place_scratch && !place_free;
    end
  end

  // Eviction of the victim slot by the writeback engine
  assign evict_request   = install_state_q == INSTALL_CLAIM && claim_ok;
  assign evict_slot      = claim_slot;

  // Installed line
  assign install_placing = install_state_q == INSTALL_PLACE || install_state_q == INSTALL_CLAIM;
  assign install_trk     = install_q.trk;
  assign install_line    = install_q.line;
  assign install_row     = install_row_q;
  assign install_poison  = install_poison_q;
  assign scratch_install = install_push && install_row_q == SCRATCH_ROW;
  assign line_wr_mask    = install_state_q == INSTALL_WRITE ? install_left_q :
      place_early ? '1 : '0;
  assign line_wr_data    = install_state_q == INSTALL_WAIT ? read_line : install_data_q;

  // The one-hot form of the pick is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pick;
  assign unused_pick = ^free_onehot;
  // verilator lint_on UNUSEDSIGNAL

endmodule
