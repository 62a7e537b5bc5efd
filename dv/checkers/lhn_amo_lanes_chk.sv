// Result timing and issue rules of lhn_amo_lanes. We keep our own record of every
// issued op for as long as the FP add takes.

module lhn_amo_lanes_chk
  import lhn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          alc_lanes_valid,
    input lanes_op_t     alc_lanes_op,
    input logic          lanes_alc_result_valid,
    input lanes_result_t lanes_alc_result,
    input logic          lanes_alc_short_block
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam int ONE_STAGE_LATENCY = 2;
  localparam int FADD_LATENCY = 4;
  localparam int HALF_WORDS = LANES / 2;

  typedef struct packed {
    logic             valid;
    logic             fadd;
    trk_t             trk;
    alc_slot_t        slot;
    logic             beat;
    logic             half;
    logic             last;
    logic [LANES-1:0] writes;
  } issued_t;

  // Issued ops, index 1 issued one cycle ago
  issued_t issued_q[1:FADD_LATENCY];
  issued_t issued_now;
  issued_t finishing;

  function automatic logic [LANES-1:0] written_words(lanes_op_t op);
    if (op.op == AMO_FADD && !op.size64) begin
      return op.half ? LANES'({HALF_WORDS{1'b1}}) << HALF_WORDS : LANES'({HALF_WORDS{1'b1}});
    end
    return '1;
  endfunction

  always_comb begin
    issued_now        = '0;
    issued_now.valid  = alc_lanes_valid;
    issued_now.fadd   = alc_lanes_op.op == AMO_FADD;
    issued_now.trk    = alc_lanes_op.trk;
    issued_now.slot   = alc_lanes_op.slot;
    issued_now.beat   = alc_lanes_op.beat;
    issued_now.half   = alc_lanes_op.half;
    issued_now.last   = alc_lanes_op.last;
    issued_now.writes = written_words(alc_lanes_op);
  end

  always_comb begin
    finishing = '0;
    if (issued_q[ONE_STAGE_LATENCY].valid && !issued_q[ONE_STAGE_LATENCY].fadd) begin
      finishing = issued_q[ONE_STAGE_LATENCY];
    end
    if (issued_q[FADD_LATENCY].valid && issued_q[FADD_LATENCY].fadd) begin
      finishing = issued_q[FADD_LATENCY];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int depth = 1; depth <= FADD_LATENCY; depth++) issued_q[depth] <= '0;
    end else begin
      issued_q[1] <= issued_now;
      for (int depth = 2; depth <= FADD_LATENCY; depth++) issued_q[depth] <= issued_q[depth-1];
    end
  end

  // Result timing
  result_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_alc_result_valid == finishing.valid)
  else
    $error(
        "amo_lanes: result valid %b, expected %b",
        $sampled(
            lanes_alc_result_valid
        ),
        $sampled(
            finishing.valid
        )
    );

  result_of_issued_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    lanes_alc_result_valid |-> lanes_alc_result.trk == finishing.trk &&
        lanes_alc_result.slot == finishing.slot && lanes_alc_result.beat == finishing.beat &&
        lanes_alc_result.half == finishing.half && lanes_alc_result.last == finishing.last)
  else
    $error(
        "amo_lanes: result for trk %0h slot %0h beat %0d, expected %0h %0h %0d",
        lanes_alc_result.trk,
        lanes_alc_result.slot,
        lanes_alc_result.beat,
        finishing.trk,
        finishing.slot,
        finishing.beat
    );

  word_valid_of_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    lanes_alc_result_valid |-> lanes_alc_result.word_valid == finishing.writes)
  else
    $error(
        "amo_lanes: word valid %b for slot %0h, expected %b",
        lanes_alc_result.word_valid,
        lanes_alc_result.slot,
        finishing.writes
    );

  // Short block
  // The flag is set exactly when an FP add result is due where a one-stage op issued
  // now would finish.
  logic block_due;

  assign block_due = issued_q[FADD_LATENCY-ONE_STAGE_LATENCY].valid &&
      issued_q[FADD_LATENCY-ONE_STAGE_LATENCY].fadd;

  short_block_exact :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_alc_short_block == block_due)
  else
    $error(
        "amo_lanes: short block %b, expected %b",
        $sampled(
            lanes_alc_short_block
        ),
        $sampled(
            block_due
        )
    );

  // Issue rules that the line cache must keep
  no_result_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_lanes_valid && alc_lanes_op.op != AMO_FADD |-> !block_due)
  else $error("amo_lanes: one-stage op issued in a blocked cycle");

  reduction_code_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_lanes_valid |-> alc_lanes_op.op inside {AMO_ADD, AMO_AND, AMO_OR, AMO_XOR, AMO_SMIN,
        AMO_SMAX, AMO_UMIN, AMO_UMAX, AMO_FADD, AMO_FMIN, AMO_FMAX})
  else $error("amo_lanes: op code %0d is not a reduction", alc_lanes_op.op);

  wide_element_select_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_lanes_valid && alc_lanes_op.size64 |->
        (alc_lanes_op.select & LANE_ELEMS'({LANES{2'b01}})) ==
        ((alc_lanes_op.select >> 1) & LANE_ELEMS'({LANES{2'b01}})))
  else $error("amo_lanes: 64-bit element with different selects on its halves");

  // An op must not read a word that an FP add still computes in its first two stages
  logic [LANES-1:0] words_in_adder;

  always_comb begin
    words_in_adder = '0;
    for (int depth = 1; depth < FADD_LATENCY - 1; depth++) begin
      if (issued_q[depth].valid && issued_q[depth].fadd &&
          issued_q[depth].slot == alc_lanes_op.slot && issued_q[depth].beat == alc_lanes_op.beat) begin
        words_in_adder = words_in_adder | issued_q[depth].writes;
      end
    end
  end

  no_read_behind_fp_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_lanes_valid |-> (words_in_adder & written_words(
      alc_lanes_op
  )) == '0)
  else
    $error(
        "amo_lanes: op on slot %0h beat %0d while an FP add on its words is in flight",
        alc_lanes_op.slot,
        alc_lanes_op.beat
    );

endmodule
