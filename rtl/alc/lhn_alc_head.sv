// Operand of head atomics, taken from the beats on their way into the line buffers.
// Every tracker keeps the 64-bit word its atomic works on, with snoop bytes winning
// over memory bytes as in the line buffer. One candidate register holds the operand
// of the head atomic expected to finish gathering next. We load it when that
// atomic's last memory beat or last snoop answer is applied, so the operation can
// enter the ALU in the cycle its tracker learns that the line is complete. A tracker
// that misses the candidate asks again once its gathering is done. After the
// operation the word holds its result until the install puts it into the line.

module lhn_alc_head
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input logic                   ing_alloc_valid,
    input trk_t                   ing_alloc_id,
    input logic [LINE_WORD_W-1:0] ing_alloc_word,

    // beats applied in the line buffers, and the beat poison and full dirty masks of
    // each tracker line
    input logic                                lb_alc_din_valid,
    input din_t                                lb_alc_din,
    input logic                                lb_alc_rbeat_valid,
    input lb_rbeat_t                           lb_alc_rbeat,
    input logic      [BEATS-1:0][TRACKERS-1:0] lb_alc_poison,
    input logic      [BEATS-1:0][TRACKERS-1:0] lb_alc_dirty_full,

    // dataless snoop answers at the port
    input logic   srsp_fire,
    input owner_t srsp_owner,

    // tracker state and events
    input trk_vec_t trk_alc_gather,
    input trk_vec_t trk_alc_snoop_wait,
    input trk_vec_t trk_alc_read_wait,
    input trk_vec_t trk_alc_read_last,
    input trk_vec_t trk_alc_exec_req,
    input trk_vec_t trk_alc_line_poison,
    input logic     snp_done_valid,
    input owner_t   snp_done_owner,
    input logic     snp_done_lost,
    input logic     rd_done_valid,
    input owner_t   rd_done_owner,
    input logic     rd_done_error,

    // candidate
    input  logic  load_allowed,
    input  logic  fire,
    output logic  load,
    output trk_t  load_trk,
    output logic  cand_valid,
    output trk_t  cand_trk,
    output word_t cand_word,
    output logic  cand_ready,
    output logic  cand_poison,
    output logic  fallback_waiting,

    // results, kept in the tracker's word until its line is installed
    input  logic                    result_valid,
    input  trk_t                    result_trk,
    input  logic                    result_write,
    input  word_t                   result_word,
    input  trk_t                    install_trk,
    output logic                    install_result_ready,
    output logic                    install_result_write,
    output logic  [LINE_WORD_W-1:0] install_result_index,
    output word_t                   install_result_word
);

  localparam int WORD_BYTES = 8;
  localparam int LANE_W = LINE_WORD_W - 1;

  typedef logic [WORD_BYTES-1:0] byte_mask_t;

  // dirty bytes win, memory fills the rest
  function automatic word_t merge_word(word_t held, byte_mask_t dirty, logic din_apply,
                                       byte_mask_t din_mask, word_t din_word, logic rbeat_apply,
                                       word_t rbeat_word);
    word_t merged;
    merged = held;
    for (int index = 0; index < WORD_BYTES; index++) begin
      if (din_apply && din_mask[index]) begin
        merged[index*8+:8] = din_word[index*8+:8];
      end else if (rbeat_apply && !dirty[index]) begin
        merged[index*8+:8] = rbeat_word[index*8+:8];
      end
    end
    return merged;
  endfunction

  // Per-tracker words
  word_t                        word_q         [TRACKERS];
  byte_mask_t                   dirty_q        [TRACKERS];
  logic       [LINE_WORD_W-1:0] index_q        [TRACKERS];
  trk_vec_t                     result_q;
  trk_vec_t                     result_write_q;

  // Beat sources, reduced to the word of their tracker
  logic                         din_tracker;
  trk_t                         din_trk;
  logic       [LINE_WORD_W-1:0] din_index;
  logic                         din_hit;
  word_t                        din_word;
  byte_mask_t                   din_mask;
  logic                         rbeat_tracker;
  trk_t                         rbeat_trk;
  logic       [LINE_WORD_W-1:0] rbeat_index;
  logic                         rbeat_hit;
  word_t                        rbeat_word;

  assign din_tracker = lb_alc_din.owner < OWNER_W'(TRACKERS);
  assign din_trk = trk_t'(lb_alc_din.owner);
  assign din_index = index_q[din_trk];
  assign din_hit = lb_alc_din_valid && din_tracker && lb_alc_din.beat == din_index[LANE_W];
  assign din_word = lb_alc_din.data[din_index[LANE_W-1:0]*64+:64];
  assign din_mask = din_hit ? lb_alc_din.mask[din_index[LANE_W-1:0]*WORD_BYTES+:WORD_BYTES] : '0;

  assign rbeat_tracker = lb_alc_rbeat.owner < OWNER_W'(TRACKERS);
  assign rbeat_trk = trk_t'(lb_alc_rbeat.owner);
  assign rbeat_index = index_q[rbeat_trk];
  assign rbeat_hit     = lb_alc_rbeat_valid && rbeat_tracker &&
      lb_alc_rbeat.beat == rbeat_index[LANE_W];
  assign rbeat_word = lb_alc_rbeat.data[rbeat_index[LANE_W-1:0]*64+:64];

  // Registered allocation
  // The allocation decision settles late in the ingress cycle, so the words are
  // cleared one cycle after it. A tracker sees no beat and no result in that cycle,
  // because its memory read and snoops leave only after its directory lookup.
  logic                   alloc_valid_q;
  trk_t                   alloc_trk_q;
  logic [LINE_WORD_W-1:0] alloc_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= ing_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_alloc_valid) begin
      alloc_trk_q  <= ing_alloc_id;
      alloc_word_q <= ing_alloc_word;
    end
  end

  // A beat landing before the registered allocation belongs to the previous owner.
  // Once the operation is done the word holds its result, and no beat can follow it.
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_word
    logic alloc_here;
    logic din_here;
    logic rbeat_here;
    logic result_here;

    assign alloc_here  = alloc_valid_q && alloc_trk_q == trk_t'(trk);
    assign din_here    = din_hit && din_trk == trk_t'(trk);
    assign rbeat_here  = rbeat_hit && rbeat_trk == trk_t'(trk);
    assign result_here = result_valid && result_trk == trk_t'(trk);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dirty_q[trk]        <= '0;
        result_q[trk]       <= 1'b0;
        result_write_q[trk] <= 1'b0;
      end else begin
        if (alloc_here || din_here) begin
          dirty_q[trk] <= alloc_here ? '0 : dirty_q[trk] | din_mask;
        end
        if (alloc_here || result_here) begin
          result_q[trk]       <= result_here;
          result_write_q[trk] <= result_here && result_write;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        index_q[trk] <= alloc_word_q;
      end else if (result_here) begin
        word_q[trk] <= result_word;
      end else if (din_here || rbeat_here) begin
        word_q[trk] <= merge_word(word_q[trk], dirty_q[trk], din_here, din_mask, din_word,
                                  rbeat_here, rbeat_word);
      end
    end
  end

  // Result of the line being installed
  assign install_result_ready = result_q[install_trk];
  assign install_result_write = result_write_q[install_trk];
  assign install_result_index = index_q[install_trk];
  assign install_result_word  = word_q[install_trk];

  // Dataless answers are registered like the snoop unit's
  logic   srsp_valid_q;
  owner_t srsp_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_valid_q <= 1'b0;
    end else begin
      srsp_valid_q <= srsp_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (srsp_fire) begin
      srsp_owner_q <= srsp_owner;
    end
  end

  // Candidate loads
  // The last memory beat of a tracker with its answers in, or a snoop answer to a
  // tracker with its memory data in, loads at once. Others wait for their tracker's
  // request, which comes once its gathering is done.
  logic     mem_last;
  logic     din_last;
  logic     srsp_tracker;
  trk_t     srsp_trk;
  logic     srsp_last;
  trk_vec_t fallback_req;
  logic     fallback_found;
  trk_vec_t fallback_onehot;
  trk_t     fallback_index;
  logic     replaceable;
  trk_vec_t cand_onehot_q;

  assign mem_last = lb_alc_rbeat_valid && rbeat_tracker && lb_alc_rbeat.beat &&
      trk_alc_gather[rbeat_trk] &&
      !trk_alc_snoop_wait[rbeat_trk] && trk_alc_read_last[rbeat_trk];

  assign din_last = lb_alc_din_valid && din_tracker && lb_alc_din.beat &&
      trk_alc_gather[din_trk] && trk_alc_snoop_wait[din_trk] && !trk_alc_read_wait[din_trk];

  assign srsp_tracker = srsp_owner_q < OWNER_W'(TRACKERS);
  assign srsp_trk = trk_t'(srsp_owner_q);
  assign srsp_last = srsp_valid_q && srsp_tracker && trk_alc_gather[srsp_trk] &&
      trk_alc_snoop_wait[srsp_trk] && !trk_alc_read_wait[srsp_trk];

  assign fallback_req = trk_alc_exec_req & ~(cand_valid ? cand_onehot_q : '0);

  lhn_ffs #(
      .N(TRACKERS)
  ) u_fallback_ffs (
      .in    (fallback_req),
      .found (fallback_found),
      .onehot(fallback_onehot),
      .index (fallback_index)
  );

  // A candidate still waiting for its last answer may be replaced
  assign replaceable = !cand_valid || !cand_ready || fire;
  assign load = load_allowed && replaceable &&
      (mem_last || din_last || srsp_last || fallback_found);
  assign load_trk = mem_last ? rbeat_trk : din_last ? din_trk : srsp_last ? srsp_trk :
      fallback_index;
  assign fallback_waiting = fallback_found && !(load && !mem_last && !din_last && !srsp_last);

  // Candidate register
  // It follows the beats of its tracker like the per-tracker words do.
  byte_mask_t                   cand_dirty_q;
  logic       [LINE_WORD_W-1:0] cand_index_q;
  logic                         load_din;
  logic                         load_rbeat;
  word_t                        load_word;
  byte_mask_t                   load_dirty;
  logic                         keep_din;
  logic                         keep_rbeat;
  word_t                        keep_word;
  byte_mask_t                   keep_dirty;

  // The word is merged both for the tracker being loaded and for the candidate
  // kept, so the load, which waits for the fire decision, only picks at the end.
  assign load_din = din_hit && din_trk == load_trk;
  assign load_rbeat = rbeat_hit && rbeat_trk == load_trk;
  assign load_word = merge_word(
      word_q[load_trk], dirty_q[load_trk], load_din, din_mask, din_word, load_rbeat, rbeat_word
  );
  assign load_dirty = dirty_q[load_trk] | (load_din ? din_mask : '0);

  assign keep_din = din_hit && din_trk == cand_trk;
  assign keep_rbeat = rbeat_hit && rbeat_trk == cand_trk;
  assign keep_word = merge_word(
      cand_word, cand_dirty_q, keep_din, din_mask, din_word, keep_rbeat, rbeat_word
  );
  assign keep_dirty = cand_dirty_q | (keep_din ? din_mask : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else if (load || fire || (cand_valid && !trk_alc_gather[cand_trk])) begin
      cand_valid <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cand_trk      <= load_trk;
      cand_onehot_q <= trk_vec_t'(1) << load_trk;
      cand_index_q  <= index_q[load_trk];
    end
    if (load || keep_din || keep_rbeat) begin
      cand_word    <= load ? load_word : keep_word;
      cand_dirty_q <= load ? load_dirty : keep_dirty;
    end
  end

  // Readiness and poison
  logic read_now;

  assign read_now = rd_done_valid && rd_done_owner == OWNER_W'(cand_trk);

  // The candidate's tracker flags are picked with its one-hot copy while the done
  // events are compared with its index, so a done event passes a single compare on
  // its way to the fire decision.
  logic snoop_now;
  logic cand_gather;
  logic cand_snoop_wait;
  logic cand_read_wait;
  logic cand_read_last;

  assign snoop_now = snp_done_valid && snp_done_owner == OWNER_W'(cand_trk);
  assign cand_gather = |(cand_onehot_q & trk_alc_gather);
  assign cand_snoop_wait = |(cand_onehot_q & trk_alc_snoop_wait);
  assign cand_read_wait = |(cand_onehot_q & trk_alc_read_wait);
  assign cand_read_last = |(cand_onehot_q & trk_alc_read_last);

  // A lost recall poisons the line in its tracker one cycle after the done event, so a
  // lost done does not make the candidate ready.
  assign cand_ready = cand_valid && cand_gather &&
      (!cand_snoop_wait || (snoop_now && !snp_done_lost)) &&
      (!cand_read_wait || (cand_read_last && read_now));

  // The line buffer takes a read error with the read's done event, in the cycle the
  // operation may fire, so the error is added here. It poisons the operand's beat
  // only while memory still supplies a byte of that beat.
  assign cand_poison = lb_alc_poison[cand_index_q[LANE_W]][cand_trk] ||
      trk_alc_line_poison[cand_trk] ||
      (read_now && rd_done_error && !lb_alc_dirty_full[cand_index_q[LANE_W]][cand_trk]);

  // Only the beat, mask and data of a data-in beat take part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{lb_alc_din.kind, lb_alc_din.src, lb_alc_din.attempt,
                           lb_alc_din.poison, lb_alc_rbeat.poison, fallback_onehot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
