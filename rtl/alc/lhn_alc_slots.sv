// Slot state of the atomic line cache: the tags and flush state of the 16 slots, the
// line on its way out of an eviction, each row's beat poison and count of queued
// operations, and the pins of reductions. An uncorrectable RAM error on a pinned line
// holds the line poisoned in its slot, and the last pin to end asks for its flush, so
// the line is written out and dropped only once no reduction can still reach it.

module lhn_alc_slots
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    // hazard unit
    output alc_tag_t  [ ALC_TAGS-1:0] alc_haz_tags,
    input  logic                      haz_alc_enqueue_valid,
    input  logic                      haz_alc_flush_valid,
    input  trk_t                      haz_alc_trk,
    input  alc_slot_t                 haz_alc_slot,
    input  logic      [ALC_LINES-1:0] haz_alc_slot_pinned,

    // install
    input logic                    install_push,
    input logic [$clog2(ROWS)-1:0] install_row,
    input line_t                   install_line,
    input logic [       BEATS-1:0] install_poison,

    // writeback engine
    input logic                    evict_start,
    input logic                    flush_start,
    input logic [$clog2(ROWS)-1:0] job_start_row,
    input line_t                   job_start_line,
    input logic                    flush_drop,
    input logic                    evict_drop,
    input logic [$clog2(ROWS)-1:0] job_row,

    // operations and reductions
    input logic                    stage_reduce,
    input logic [$clog2(ROWS)-1:0] stage_row,
    input logic                    finish_valid,
    input logic [$clog2(ROWS)-1:0] finish_row,
    input logic                    reduce_finish_valid,
    input logic [$clog2(ROWS)-1:0] reduce_finish_row,
    input trk_t                    reduce_finish_trk,

    // uncorrectable errors, from an operation's word or a reduction's line read
    input logic                    ecc_valid,
    input logic                    ecc_uncorrectable,
    input logic [$clog2(ROWS)-1:0] ecc_row,
    input logic [ LINE_WORD_W-1:0] ecc_word,
    input trk_t                    ecc_trk,
    input logic                    reduce_error_valid,
    input logic [$clog2(ROWS)-1:0] reduce_error_row,
    input logic [  LINE_WORDS-1:0] rd_uncorrectable,

    // state
    output logic  [                   ALC_LINES-1:0]            slot_valid,
    output logic  [                   ALC_LINES-1:0]            slot_flushing,
    output line_t                                               slot_line    [ALC_LINES],
    output logic  [                   ALC_LINES-1:0]            flush_pending,
    output trk_t                                                flush_trk    [ALC_LINES],
    output logic  [                        ROWS-1:0][BEATS-1:0] row_poison,
    output logic  [$clog2(TRACKERS+1)-1:0]                      row_count    [     ROWS],
    output logic                                                evict_valid,
    output logic  [                   ALC_LINES-1:0]            slot_poisoned,
    output logic  [                   ALC_LINES-1:0]            slot_pinned,

    // a flush asked for by an error or by the last pin of a held line, and the tracker
    // that writes the line
    output logic alc_trk_hold_valid,
    output trk_t alc_trk_hold_trk
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int COUNT_W = $clog2(TRACKERS + 1);

  logic  [ALC_LINES-1:0]            slot_valid_q;
  logic  [ALC_LINES-1:0]            slot_flushing_q;
  line_t                            slot_line_q      [ALC_LINES];
  logic  [ALC_LINES-1:0]            flush_pending_q;
  trk_t                             flush_trk_q      [ALC_LINES];
  logic  [     ROWS-1:0][BEATS-1:0] row_poison_q;
  logic  [  COUNT_W-1:0]            row_count_q      [     ROWS];
  logic                             evict_valid_q;
  line_t                            evict_line_q;
  logic  [ALC_LINES-1:0]            slot_poisoned_q;
  logic  [  COUNT_W-1:0]            pin_count_q      [ALC_LINES];

  // Tags seen by the hazard unit
  always_comb begin
    for (int slot = 0; slot < ALC_LINES; slot++) begin
      alc_haz_tags[slot] = '{
          valid: slot_valid_q[slot],
          flushing: slot_flushing_q[slot],
          poisoned: slot_poisoned_q[slot],
          line: slot_line_q[slot]
      };
    end
    alc_haz_tags[ALC_EVICT_TAG] = '{
        valid: evict_valid_q,
        flushing: 1'b1,
        poisoned: 1'b0,
        line: evict_line_q
    };
  end

  // Pins: reductions granted by the hazard unit, the staged one, and those queued
  logic [ALC_LINES-1:0] stage_pin;

  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_pin
    logic               stage_here;
    logic               finish_here;
    logic [COUNT_W-1:0] count_up;
    logic [COUNT_W-1:0] count_down;

    assign stage_here = stage_reduce && stage_row == ROW_W'(slot);
    assign finish_here = reduce_finish_valid && reduce_finish_row == ROW_W'(slot);
    assign count_up = pin_count_q[slot] + COUNT_W'(1);
    assign count_down = pin_count_q[slot] - COUNT_W'(1);
    assign stage_pin[slot] = stage_here;
    assign slot_pinned[slot] = haz_alc_slot_pinned[slot] || stage_here || pin_count_q[slot] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pin_count_q[slot] <= '0;
      end else if (stage_here != finish_here) begin
        pin_count_q[slot] <= stage_here ? count_up : count_down;
      end
    end
  end

  // Slot state
  // An uncorrectable error found by an operation drops its line like a flush, with
  // that operation's tracker writing it, unless the line is already leaving. On a pinned
  // line it holds the line poisoned instead, and the last reduction to leave the line
  // writes it when its pin ends.
  logic      error_found;
  alc_slot_t error_slot;
  logic      error_flush;
  logic      last_pin_flush;
  logic      error_hold;
  alc_slot_t finish_slot;

  assign error_found = (ecc_valid && ecc_uncorrectable && ecc_row < ROW_W'(ALC_LINES)) ||
      reduce_error_valid;
  assign error_slot = reduce_error_valid ? alc_slot_t'(reduce_error_row) : alc_slot_t'(ecc_row);
  assign error_hold = error_found && slot_valid_q[error_slot] && !slot_flushing_q[error_slot] &&
      slot_pinned[error_slot];
  assign error_flush = error_found && !reduce_error_valid && slot_valid_q[error_slot] &&
      !slot_flushing_q[error_slot] && !slot_pinned[error_slot] &&
      !(haz_alc_flush_valid && haz_alc_slot == error_slot);

  assign finish_slot = alc_slot_t'(reduce_finish_row);
  assign last_pin_flush = reduce_finish_valid && slot_poisoned_q[finish_slot] &&
      !slot_flushing_q[finish_slot] && pin_count_q[finish_slot] == COUNT_W'(1) &&
      !haz_alc_slot_pinned[finish_slot] && !stage_pin[finish_slot];

  assign alc_trk_hold_valid = error_flush || last_pin_flush;
  assign alc_trk_hold_trk = error_flush ? ecc_trk : reduce_finish_trk;

  for (genvar slot = 0; slot < ALC_LINES; slot++) begin : gen_slot
    logic install_here;
    logic flush_request;
    logic evict_here;
    logic drop_here;
    logic flush_taken;

    assign install_here = install_push && install_row == ROW_W'(slot);
    assign flush_request = (haz_alc_flush_valid && haz_alc_slot == ALC_SLOT_W'(slot)) ||
        (error_flush && error_slot == ALC_SLOT_W'(slot)) ||
        (last_pin_flush && finish_slot == ALC_SLOT_W'(slot));
    assign evict_here = evict_start && job_start_row == ROW_W'(slot);
    assign drop_here = flush_drop && job_row == ROW_W'(slot);
    assign flush_taken = flush_start && job_start_row == ROW_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[slot]    <= 1'b0;
        slot_flushing_q[slot] <= 1'b0;
        flush_pending_q[slot] <= 1'b0;
        slot_poisoned_q[slot] <= 1'b0;
      end else begin
        if ((error_hold && error_slot == ALC_SLOT_W'(slot)) || install_here || drop_here) begin
          slot_poisoned_q[slot] <= !(install_here || drop_here);
        end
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
        slot_line_q[slot] <= install_line;
      end
      if (flush_request) begin
        flush_trk_q[slot] <= error_flush ? ecc_trk : last_pin_flush ? reduce_finish_trk :
            haz_alc_trk;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_valid_q <= 1'b0;
    end else if (evict_start || evict_drop) begin
      evict_valid_q <= evict_start;
    end
  end

  always_ff @(posedge clk) begin
    if (evict_start) begin
      evict_line_q <= job_start_line;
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
    logic               reduce_ecc_here;
    logic [COUNT_W-1:0] count_up;
    logic [COUNT_W-1:0] count_down;

    assign install_here = install_push && install_row == ROW_W'(row);
    assign push_here = haz_alc_enqueue_valid && ROW_W'(haz_alc_slot) == ROW_W'(row);
    assign finish_here = (finish_valid && finish_row == ROW_W'(row)) ||
        (reduce_finish_valid && reduce_finish_row == ROW_W'(row));
    assign ecc_here = ecc_valid && ecc_uncorrectable && ecc_row == ROW_W'(row);
    assign reduce_ecc_here = reduce_error_valid && reduce_error_row == ROW_W'(row);
    assign count_up = row_count_q[row] + COUNT_W'(1);
    assign count_down = row_count_q[row] - COUNT_W'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_poison_q[row] <= '0;
        row_count_q[row]  <= '0;
      end else begin
        if (install_here) begin
          row_poison_q[row] <= install_poison;
        end else if (ecc_here) begin
          row_poison_q[row][ecc_word[LINE_WORD_W-1]] <= 1'b1;
        end else if (reduce_ecc_here) begin
          for (int beat = 0; beat < BEATS; beat++) begin
            if (|rd_uncorrectable[beat*(LINE_WORDS/BEATS)+:(LINE_WORDS/BEATS)]) begin
              row_poison_q[row][beat] <= 1'b1;
            end
          end
        end
        if (push_here != finish_here) begin
          row_count_q[row] <= push_here ? count_up : count_down;
        end
      end
    end
  end

  assign slot_valid    = slot_valid_q;
  assign slot_flushing = slot_flushing_q;
  assign slot_line     = slot_line_q;
  assign flush_pending = flush_pending_q;
  assign flush_trk     = flush_trk_q;
  assign row_poison    = row_poison_q;
  assign row_count     = row_count_q;
  assign evict_valid   = evict_valid_q;
  assign slot_poisoned = slot_poisoned_q;

endmodule
