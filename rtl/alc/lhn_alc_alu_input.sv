// ALU input of the line cache's queue operations and head atomics. A queue operation's
// word is read from the data store in I0, corrected and registered in I1, and enters
// the ALU in I2 with its operand from the operand table. A head atomic enters straight
// from the candidate register in a cycle with nothing in I2.

module lhn_alc_alu_input
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
  import lhn_sync_pkg::*;
  import lhn_alc_issue_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    // operation in I1
    input logic                    valid_i1,
    input trk_t                    trk_i1,
    input logic [$clog2(ROWS)-1:0] row_i1,
    input amo_op_e                 op_i1,
    input logic                    size64_i1,
    input logic [ LINE_WORD_W-1:0] word_i1,
    input logic                    upper_i1,
    input amo_ctl_t                ctl_i1,

    // head atomic
    input logic                     cand_load,
    input amo_ctl_t                 cand_load_ctl,
    input amo_ctl_t                 cand_ctl,
    input trk_t                     cand_trk,
    input word_t                    cand_word,
    input logic                     cand_poison,
    input logic                     head_fire,
    input logic [AMO_OPERAND_W-1:0] head_operand,

    // operand table, answering the read of I1 or of a candidate load
    input logic [AMO_OPERAND_W-1:0] operand_i2,

    // data store
    input word_t [  LINE_WORDS-1:0]            rd_data,
    input logic  [  LINE_WORDS-1:0]            rd_correctable,
    input logic  [  LINE_WORDS-1:0]            rd_uncorrectable,
    input logic  [             7:0]            rd_syndrome     [LINE_WORDS],
    input logic  [        ROWS-1:0][BEATS-1:0] row_poison,
    input logic  [   ALC_LINES-1:0]            slot_poisoned,

    // SECDED result of an operation's read
    output logic                    ecc_valid,
    output logic                    ecc_uncorrectable,
    output logic [$clog2(ROWS)-1:0] ecc_row,
    output logic [ LINE_WORD_W-1:0] ecc_word,
    output logic [             7:0] ecc_syndrome,
    output trk_t                    ecc_trk,

    // ALU and sync unit
    output logic       alc_alu_valid,
    output alu_op_t    alc_alu_op,
    output logic       alc_sync_exec_valid,
    output sync_exec_t alc_sync_exec
);

  // I1: correction
  word_t             old_word_i1;
  logic              old_poison_i1;
  logic  [BEATS-1:0] row_poison_i1;
  logic              row_held_i1;

  // The row index type reaches past the scratch row, so the read is bounded. A line
  // held poisoned for its pins poisons every word.
  always_comb begin
    row_poison_i1 = '0;
    row_held_i1 = 1'b0;
    if ({1'b0, row_i1} <= ($clog2(ROWS) + 1)'(ROWS - 1)) begin
      row_poison_i1 = row_poison[row_i1];
    end
    if ({1'b0, row_i1} < ($clog2(ROWS) + 1)'(ALC_LINES)) begin
      row_held_i1 = slot_poisoned[alc_slot_t'(row_i1)];
    end
  end

  assign old_word_i1 = rd_data[word_i1];
  assign old_poison_i1 = rd_uncorrectable[word_i1] || row_held_i1 ||
      row_poison_i1[word_i1[LINE_WORD_W-1]];

  assign ecc_valid = valid_i1 && (rd_correctable[word_i1] || rd_uncorrectable[word_i1]);
  assign ecc_uncorrectable = rd_uncorrectable[word_i1];
  assign ecc_row = row_i1;
  assign ecc_word = word_i1;
  assign ecc_syndrome = rd_syndrome[word_i1];
  assign ecc_trk = trk_i1;

  // The corrected word is registered before the ALU, because SECDED and the ALU
  // together do not fit in one cycle.
  logic  valid_i2_q;
  trk_t  trk_i2_q;
  word_t old_word_i2_q;
  logic  old_poison_i2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i2_q <= 1'b0;
    end else begin
      valid_i2_q <= valid_i1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i1) begin
      trk_i2_q        <= trk_i1;
      old_word_i2_q   <= old_word_i1;
      old_poison_i2_q <= old_poison_i1;
    end
  end

  // I2: into the ALU
  // The ALU input is picked with the I2 valid, a flop, so the late fire decision only
  // reaches the valid. The fields that steer the ALU's own selects (opcode, lane and
  // tag) and the operand source are picked a cycle early into registers of their own,
  // because the I2 valid fans out to every field. The candidate never loads while an
  // operation is in I1, so these registers follow the candidate whenever I1 is empty.
  logic                         op_table_i2_q;
  logic                         op_sync_i2_q;
  agent_t                       op_src_i2_q;
  txn_t                         op_txn_i2_q;
  amo_op_e                      op_code_i2_q;
  logic                         op_size64_i2_q;
  logic                         op_upper_i2_q;
  alu_tag_t                     op_tag_i2_q;
  logic     [AMO_OPERAND_W-1:0] alu_operand_i2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_table_i2_q <= 1'b0;
    end else begin
      op_table_i2_q <= valid_i1 || cand_load;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i1) begin
      op_code_i2_q   <= op_i1;
      op_size64_i2_q <= size64_i1;
      op_upper_i2_q  <= upper_i1;
      op_tag_i2_q    <= {row_i1[ALC_SLOT_W-1:0], word_i1};
      op_sync_i2_q   <= ctl_i1.sync;
      op_src_i2_q    <= ctl_i1.src;
      op_txn_i2_q    <= ctl_i1.txn;
    end else if (cand_load) begin
      op_code_i2_q   <= cand_load_ctl.op;
      op_size64_i2_q <= cand_load_ctl.size64;
      op_upper_i2_q  <= cand_load_ctl.upper;
      op_tag_i2_q    <= '0;
      op_sync_i2_q   <= cand_load_ctl.sync;
      op_src_i2_q    <= cand_load_ctl.src;
      op_txn_i2_q    <= cand_load_ctl.txn;
    end else begin
      op_code_i2_q   <= cand_ctl.op;
      op_size64_i2_q <= cand_ctl.size64;
      op_upper_i2_q  <= cand_ctl.upper;
      op_tag_i2_q    <= '0;
      op_sync_i2_q   <= cand_ctl.sync;
      op_src_i2_q    <= cand_ctl.src;
      op_txn_i2_q    <= cand_ctl.txn;
    end
  end

  assign alu_operand_i2 = op_table_i2_q ? operand_i2 : head_operand;
  assign alc_alu_valid  = valid_i2_q || head_fire;

  always_comb begin
    alc_alu_op = '{
        owner: valid_i2_q ? OWNER_W'(trk_i2_q) : OWNER_W'(cand_trk),
        tag: op_tag_i2_q,
        sync: op_sync_i2_q,
        op: op_code_i2_q,
        size64: op_size64_i2_q,
        upper: op_upper_i2_q,
        operand: alu_operand_i2[63:0],
        compare: alu_operand_i2[127:64],
        old: valid_i2_q ? old_word_i2_q : cand_word,
        old_poison: valid_i2_q ? old_poison_i2_q : cand_poison
    };
  end

  // The sync unit decides a sync request's outcome beside the ALU
  assign alc_sync_exec_valid = alc_alu_valid && op_sync_i2_q;
  assign alc_sync_exec = '{
          trk: trk_t'(alc_alu_op.owner),
          op: sync_op_e'(op_code_i2_q[1:0]),
          src: op_src_i2_q,
          txn: op_txn_i2_q,
          participants: alu_operand_i2[BARRIER_COUNT_W-1:0]
      };

  // Only the fields that steer the ALU are taken from the control words
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i1.posted, ctl_i1.op, ctl_i1.size64, ctl_i1.word, ctl_i1.upper,
                        ctl_i1.reduce, cand_ctl.posted, cand_ctl.word, cand_ctl.reduce,
                        cand_load_ctl.posted, cand_load_ctl.word, cand_load_ctl.reduce,
                        op_code_i2_q[3:2]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
