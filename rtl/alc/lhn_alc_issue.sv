// Operation queue and ALU issue of the atomic line cache.
// Operations wait in one queue in the order they were queued, which keeps the order of
// every line. The head issues when the ALU rules allow it (I0) and its word is read
// from the data store. The word is corrected and registered in I1, while the operand
// table is read, and the operation enters the ALU in I2 (lhn_alc_alu_input). Results
// and answers are taken from the ALU by lhn_alc_result.
// A head atomic's operation comes from the candidate register and enters the ALU
// directly, in a cycle with no queue operation. It takes the ALU to itself, so no
// result is forwarded between it and the queue, and its new word is kept for the
// install instead of going to the data store.
// The hazard unit's pick settles late in its cycle, so a push waits one cycle in a
// staging register, and issues from there when the queue is empty or enters the queue.
// A sync request makes its lookup in the sync unit from the staging register, or as the
// candidate in the cycle after it is ready, and enters the ALU like an atomic. A staged
// sync request that finds no free lookup slot waits in the staging register and holds
// the hazard unit's picks until it gets one.
// A reduction at the head of the queue goes to the reduction engine instead. Queue
// operations do not issue while a reduction is in the engine, and the engine waits for
// the ALU to drain, so the two kinds never compute one word at the same time and their
// answers stay in queue order.

module lhn_alc_issue
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
  import lhn_sync_pkg::*;
  import lhn_alc_issue_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,
    input logic rst_n,

    // atomic fields, kept per tracker
    input logic ing_alloc_valid,
    input trk_t ing_alloc_id,
    input req_t ing_alloc_req,

    // queue
    input logic                    push_valid,
    input trk_t                    push_trk,
    input logic [$clog2(ROWS)-1:0] push_row,
    input  logic                    stall,
    input  line_t                   slot_line         [ALC_LINES],
    output logic                    stage_hold,
    output logic                    stage_reduce,
    output logic [$clog2(ROWS)-1:0] stage_row,

    // reduction engine
    output logic                    reduce_take_valid,
    input  logic                    reduce_take_ready,
    output trk_t                    reduce_take_trk,
    output logic [$clog2(ROWS)-1:0] reduce_take_row,
    output amo_op_e                 reduce_take_op,
    output logic                    reduce_take_size64,
    output agent_t                  reduce_take_src,
    output txn_t                    reduce_take_txn,
    input  logic                    reduce_busy,
    output logic                    scalar_idle,
    input  logic                    reduce_answer_valid,
    output logic                    reduce_answer_ready,
    input  rsp_t                    reduce_answer,

    // head atomic candidate
    input  logic  cand_valid,
    input  trk_t  cand_trk,
    input  word_t cand_word,
    input  logic  cand_ready,
    input  logic  cand_poison,
    input  logic  cand_load,
    input  trk_t  cand_load_trk,
    input  logic  fallback_waiting,
    output logic  cand_load_allowed,
    output logic  head_fire,

    // head atomic results
    output logic  head_result_valid,
    output trk_t  head_result_trk,
    output logic  head_result_write,
    output word_t head_result_word,

    // data store
    output logic                                op_rd_valid,
    output logic  [$clog2(ROWS)-1:0]            op_rd_row,
    output logic  [ LINE_WORD_W-1:0]            op_rd_word,
    input  word_t [  LINE_WORDS-1:0]            rd_data,
    input  logic  [  LINE_WORDS-1:0]            rd_correctable,
    input  logic  [  LINE_WORDS-1:0]            rd_uncorrectable,
    input  logic  [             7:0]            rd_syndrome     [LINE_WORDS],
    input  logic  [        ROWS-1:0][BEATS-1:0] row_poison,
    input  logic  [   ALC_LINES-1:0]            slot_poisoned,
    output logic                                op_wr_valid,
    output logic  [$clog2(ROWS)-1:0]            op_wr_row,
    output logic  [ LINE_WORD_W-1:0]            op_wr_word,
    output word_t                               op_wr_data,

    // ALU
    output logic        alc_alu_valid,
    output alu_op_t     alc_alu_op,
    input  logic        alu_alc_result_valid,
    input  alu_result_t alu_alc_result,

    // head atomics whose recall was lost
    input trk_vec_t recall_lost,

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
    output logic done_valid,
    output trk_t done_trk,
    output logic parked_valid,
    output trk_t parked_trk,

    // an operation has finished with its row, written or not
    output logic                    finish_valid,
    output logic [$clog2(ROWS)-1:0] finish_row,

    // SECDED result of an operation's read
    output logic                    ecc_valid,
    output logic                    ecc_uncorrectable,
    output logic [$clog2(ROWS)-1:0] ecc_row,
    output logic [ LINE_WORD_W-1:0] ecc_word,
    output logic [             7:0] ecc_syndrome,
    output trk_t                    ecc_trk
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int RSP_DEPTH = 8;
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int PENDING_W = 3;
  // A head operation keeps the ALU to itself, and the operations after it wait
  // until its result has left the forwarding window.
  localparam int HEAD_GAP = 2;

  typedef struct packed {
    trk_t                   trk;
    logic [ROW_W-1:0]       row;
    logic                   reduce;
    amo_op_e                op;
    logic                   size64;
    logic [LINE_WORD_W-1:0] word;
    logic                   upper;
  } queue_entry_t;

  // Per-tracker fields
  amo_ctl_t ctl_q     [TRACKERS];
  amo_ctl_t alloc_ctl;
  amo_ctl_t push_ctl;

  always_ff @(posedge clk) begin
    if (ing_alloc_valid) begin
      ctl_q[ing_alloc_id] <= alloc_ctl;
    end
  end

  // Queue, one entry per tracker at most, the staged push included
  logic                                  stage_valid_q;
  trk_t                                  stage_trk_q;
  logic         [             ROW_W-1:0] stage_row_q;
  queue_entry_t                          queue_push;
  queue_entry_t                          queue_head;
  logic                                  queue_valid;
  logic                                  queue_push_ready;
  logic         [$clog2(TRACKERS+1)-1:0] queue_count;
  queue_entry_t                          issue_entry;

  // Operand table
  logic         [     AMO_OPERAND_W-1:0] operand_i2;
  logic                                  issue_i0;
  logic                                  valid_i1_q;
  queue_entry_t                          entry_i1_q;

  // A sync request has no compare value, so the compare half of its entry holds its word
  // address for the candidate's lookup.
  localparam int COMPARE_LSB = 64;

  logic       [AMO_OPERAND_W-1:0] alloc_operand;
  word_addr_t                     alloc_word_addr;

  assign alloc_word_addr = ing_alloc_req.addr[ADDR_W-1:3];

  always_comb begin
    alloc_operand = ing_alloc_req.amo_operand;
    if (ing_alloc_req.op == REQ_SYNC) begin
      alloc_operand[AMO_OPERAND_W-1:COMPARE_LSB] = (AMO_OPERAND_W - COMPARE_LSB)'(alloc_word_addr);
    end
  end

  // A candidate load reads the table in a cycle with no queue operation in I1
  lhn_ram_1r1w #(
      .WIDTH (AMO_OPERAND_W),
      .DEPTH (TRACKERS),
      .RAM_ID(RAM_ID_ALC_OPERAND)
  ) u_operand_ram (
      .clk    (clk),
      .rd_en  (valid_i1_q || cand_load),
      .rd_addr(valid_i1_q ? entry_i1_q.trk : cand_load_trk),
      .rd_data(operand_i2),
      .wr_en  (ing_alloc_valid),
      .wr_addr(ing_alloc_id),
      .wr_data(alloc_operand)
  );

  assign alloc_ctl = '{
          src: ing_alloc_req.src,
          txn: ing_alloc_req.txn,
          posted: ing_alloc_req.amo_posted,
          sync: ing_alloc_req.op == REQ_SYNC,
          reduce: ing_alloc_req.op == REQ_REDUCE,
          op: ing_alloc_req.amo_op,
          size64: ing_alloc_req.amo_size64,
          word: ing_alloc_req.addr[LINE_OFFSET_W-1:3],
          upper: ing_alloc_req.addr[2]
      };

  // Staged push
  // A staged tracker was allocated at least two cycles before, so its fields are kept.
  // The hazard unit picks nothing while the stage holds. With the queue empty the
  // staged operation issues straight from the staging register, and it enters the
  // queue only when I0 does not take it.
  logic stage_leave;
  logic stage_bypass;
  logic queue_push_valid;
  logic head_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (push_valid || stage_leave) begin
      stage_valid_q <= push_valid;
    end
  end

  assign stage_leave = stage_valid_q && !stage_hold;
  assign stage_bypass = stage_leave && !queue_valid && head_taken;
  assign queue_push_valid = stage_leave && !stage_bypass;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      stage_trk_q <= push_trk;
      stage_row_q <= push_row;
    end
  end

  assign push_ctl = ctl_q[stage_trk_q];

  assign queue_push = '{
          trk: stage_trk_q,
          row: stage_row_q,
          reduce: push_ctl.reduce,
          op: push_ctl.op,
          size64: push_ctl.size64,
          word: push_ctl.word,
          upper: push_ctl.upper
      };

  lhn_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(TRACKERS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push_valid),
      .push_ready(queue_push_ready),
      .push_data (queue_push),
      .pop_valid (queue_valid),
      .pop_ready (head_taken && queue_valid),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // I0: issue rules
  logic                   fadd_i2_q;
  logic [      ROW_W-1:0] fadd_row_i2_q;
  logic [LINE_WORD_W-1:0] fadd_word_i2_q;
  logic [  PENDING_W-1:0] pending_q;
  logic [RSP_COUNT_W-1:0] rsp_count;
  logic                   result_seen_q;
  logic                   result_seen2_q;
  logic                   head_busy_q;
  logic [            1:0] head_gap_q;
  logic                   head_wanted_q;
  logic                   alu_clean;
  logic                   same_row_i1;
  logic                   same_word_i1;
  logic                   same_word_i2;
  logic                   fadd_block;
  logic                   head_block;
  logic                   rsp_block;
  logic                   cand_ready_q;
  logic                   cand_looked_q;
  logic                   cand_lookup_want;
  logic                   cand_lookup;
  logic                   cand_lookup_done;
  logic                   stage_lookup;
  logic                   lookup_open;
  word_addr_t             stage_addr;
  word_addr_t             cand_addr;

  // Oldest operation, from the queue or straight from the staging register
  assign issue_entry = queue_valid ? queue_head : queue_push;

  assign same_row_i1 = entry_i1_q.row == issue_entry.row;
  assign same_word_i1 = same_row_i1 && entry_i1_q.word == issue_entry.word;
  assign same_word_i2 = fadd_row_i2_q == issue_entry.row && fadd_word_i2_q == issue_entry.word;

  // The head enters the ALU two cycles from now. An FP add that enters one or two
  // cycles ahead of it (in I1 or I2) holds its word, and one two cycles ahead also
  // holds the result port against a one-stage operation. A one-stage operation on the
  // line of an FP add one cycle ahead would finish first, so it waits to keep the
  // line's answers in queue order.
  assign fadd_block = (valid_i1_q && entry_i1_q.op == AMO_FADD &&
                       (same_word_i1 || (same_row_i1 && issue_entry.op != AMO_FADD))) ||
      (fadd_i2_q && (same_word_i2 || issue_entry.op != AMO_FADD));

  // The queue stops for a head operation that fires now, waits for a clean ALU or
  // waits to load its operand.
  assign head_block = head_busy_q || (head_gap_q != '0) || head_fire || head_wanted_q;

  assign rsp_block = int'(rsp_count) + int'(pending_q) >= RSP_DEPTH;

  assign issue_i0 = (queue_valid || stage_leave) && !issue_entry.reduce && !reduce_busy &&
      !stall && !fadd_block && !head_block && !rsp_block;

  // Reductions
  amo_ctl_t take_ctl;

  assign reduce_take_valid = (queue_valid || stage_leave) && issue_entry.reduce;
  assign head_taken = issue_i0 || (reduce_take_valid && reduce_take_ready);
  assign take_ctl = ctl_q[issue_entry.trk];
  assign reduce_take_trk = issue_entry.trk;
  assign reduce_take_row = issue_entry.row;
  assign reduce_take_op = issue_entry.op;
  assign reduce_take_size64 = issue_entry.size64;
  assign reduce_take_src = take_ctl.src;
  assign reduce_take_txn = take_ctl.txn;
  assign scalar_idle = pending_q == '0;
  assign stage_reduce = stage_valid_q && push_ctl.reduce;
  assign stage_row = stage_row_q;

  // Head operations
  // A clean ALU has nothing in flight and no result in its forwarding window, so the
  // head operation's tag matches nothing.
  logic                         operand_fresh_q;
  logic     [AMO_OPERAND_W-1:0] head_operand_q;
  amo_ctl_t                     cand_ctl;
  amo_ctl_t                     cand_load_ctl;

  assign alu_clean = pending_q == '0 && !result_seen_q && !result_seen2_q && !head_busy_q &&
      head_gap_q == '0 && int'(rsp_count) < RSP_DEPTH;
  assign head_fire = cand_valid && cand_ready && alu_clean && cand_lookup_done;
  assign cand_load_allowed = !valid_i1_q;

  // The operand table answers a load in the next cycle, and the operand is kept
  // from then on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_fresh_q <= 1'b0;
      head_wanted_q   <= 1'b0;
    end else begin
      operand_fresh_q <= cand_load;
      head_wanted_q   <= (cand_valid && cand_ready && cand_lookup_done && !head_fire) ||
          fallback_waiting;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_fresh_q) begin
      head_operand_q <= operand_i2;
    end
  end

  // The candidate's fields are taken with its operand load, which also loads the
  // candidate register, so the ALU input sees a flop instead of a 64-entry mux.
  assign cand_load_ctl = (ing_alloc_valid && ing_alloc_id == cand_load_trk) ? alloc_ctl :
      ctl_q[cand_load_trk];

  always_ff @(posedge clk) begin
    if (cand_load) begin
      cand_ctl <= cand_load_ctl;
    end
  end

  // Sync lookups
  // A candidate looks up in the cycle after it is first seen ready, from its kept
  // operand. A ready candidate is never replaced, so it keeps its slot until it fires,
  // and it goes ahead of the staged requests, whose slots free as the queue runs. The
  // queue is not held for a candidate that waits for its lookup. Nothing looks up while
  // a cancel waits, because the cancel takes the compare only in a cycle without one.
  assign lookup_open = sync_alc_lookup_ready && !ras_sync_cancel_valid;
  assign cand_lookup_want = cand_ready_q && cand_ctl.sync && !cand_looked_q;
  assign cand_lookup = cand_lookup_want && lookup_open;
  assign cand_lookup_done = !cand_ctl.sync || cand_looked_q;
  assign stage_lookup = stage_valid_q && push_ctl.sync && lookup_open && !cand_lookup_want;
  assign stage_hold = stage_valid_q && push_ctl.sync && !stage_lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ready_q  <= 1'b0;
      cand_looked_q <= 1'b0;
    end else begin
      cand_ready_q <= cand_valid && cand_ready && !head_fire;
      if (cand_lookup || head_fire) begin
        cand_looked_q <= cand_lookup;
      end
    end
  end

  assign stage_addr = {slot_line[alc_slot_t'(stage_row_q)], push_ctl.word};
  assign cand_addr = head_operand_q[COMPARE_LSB+:WORD_ADDR_W];

  assign alc_sync_lookup_valid = cand_lookup || stage_lookup;
  assign alc_sync_lookup_trk = cand_lookup_want ? cand_trk : stage_trk_q;
  assign alc_sync_lookup_addr = cand_lookup_want ? cand_addr : stage_addr;

  assign op_rd_valid = issue_i0;
  assign op_rd_row   = issue_entry.row;
  assign op_rd_word  = issue_entry.word;

  // I1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i1_q <= 1'b0;
      fadd_i2_q  <= 1'b0;
    end else begin
      valid_i1_q <= issue_i0;
      fadd_i2_q  <= valid_i1_q && entry_i1_q.op == AMO_FADD;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_i0) begin
      entry_i1_q <= issue_entry;
    end
    if (valid_i1_q) begin
      fadd_row_i2_q  <= entry_i1_q.row;
      fadd_word_i2_q <= entry_i1_q.word;
    end
  end

  // I1 and I2
  amo_ctl_t ctl_i1;

  assign ctl_i1 = ctl_q[entry_i1_q.trk];

  lhn_alc_alu_input #(
      .ROWS(ROWS)
  ) u_alu_input (
      .clk                (clk),
      .rst_n              (rst_n),
      .valid_i1           (valid_i1_q),
      .trk_i1             (entry_i1_q.trk),
      .row_i1             (entry_i1_q.row),
      .op_i1              (entry_i1_q.op),
      .size64_i1          (entry_i1_q.size64),
      .word_i1            (entry_i1_q.word),
      .upper_i1           (entry_i1_q.upper),
      .ctl_i1             (ctl_i1),
      .cand_load          (cand_load),
      .cand_load_ctl      (cand_load_ctl),
      .cand_ctl           (cand_ctl),
      .cand_trk           (cand_trk),
      .cand_word          (cand_word),
      .cand_poison        (cand_poison),
      .head_fire          (head_fire),
      .head_operand       (head_operand_q),
      .operand_i2         (operand_i2),
      .rd_data            (rd_data),
      .rd_correctable     (rd_correctable),
      .rd_uncorrectable   (rd_uncorrectable),
      .rd_syndrome        (rd_syndrome),
      .row_poison         (row_poison),
      .slot_poisoned      (slot_poisoned),
      .ecc_valid          (ecc_valid),
      .ecc_uncorrectable  (ecc_uncorrectable),
      .ecc_row            (ecc_row),
      .ecc_word           (ecc_word),
      .ecc_syndrome       (ecc_syndrome),
      .ecc_trk            (ecc_trk),
      .alc_alu_valid      (alc_alu_valid),
      .alc_alu_op         (alc_alu_op),
      .alc_sync_exec_valid(alc_sync_exec_valid),
      .alc_sync_exec      (alc_sync_exec)
  );

  // Operations in the ALU, and the head operation's turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      result_seen_q  <= 1'b0;
      result_seen2_q <= 1'b0;
      head_busy_q    <= 1'b0;
      head_gap_q     <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(issue_i0) + PENDING_W'(head_fire) -
          PENDING_W'(alu_alc_result_valid);
      result_seen_q <= alu_alc_result_valid;
      result_seen2_q <= result_seen_q;
      if (head_fire || (head_busy_q && alu_alc_result_valid)) begin
        head_busy_q <= head_fire;
      end
      if (head_busy_q && alu_alc_result_valid) begin
        head_gap_q <= 2'(HEAD_GAP);
      end else if (head_gap_q != '0) begin
        head_gap_q <= head_gap_q - 2'd1;
      end
    end
  end

  // Write back and answers
  logic     head_result;
  logic     rsp_push_ready;
  amo_ctl_t result_ctl;

  assign result_ctl = ctl_q[trk_t'(alu_alc_result.owner)];

  lhn_alc_result #(
      .ROWS     (ROWS),
      .RSP_DEPTH(RSP_DEPTH),
      .PENDING_W(PENDING_W)
  ) u_result (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alu_alc_result_valid(alu_alc_result_valid),
      .alu_alc_result      (alu_alc_result),
      .head_busy           (head_busy_q),
      .result_ctl          (result_ctl),
      .recall_lost         (recall_lost),
      .op_wr_valid         (op_wr_valid),
      .op_wr_row           (op_wr_row),
      .op_wr_word          (op_wr_word),
      .op_wr_data          (op_wr_data),
      .finish_valid        (finish_valid),
      .finish_row          (finish_row),
      .head_result         (head_result),
      .head_result_trk     (head_result_trk),
      .head_result_write   (head_result_write),
      .head_result_word    (head_result_word),
      .reduce_answer_valid (reduce_answer_valid),
      .reduce_answer_ready (reduce_answer_ready),
      .reduce_answer       (reduce_answer),
      .pending             (pending_q),
      .alc_egr_rsp_valid   (alc_egr_rsp_valid),
      .egr_alc_rsp_ready   (egr_alc_rsp_ready),
      .alc_egr_rsp         (alc_egr_rsp),
      .rsp_count           (rsp_count),
      .rsp_push_ready      (rsp_push_ready),
      .done_valid          (done_valid),
      .done_trk            (done_trk),
      .parked_valid        (parked_valid),
      .parked_trk          (parked_trk)
  );

  assign head_result_valid = head_result;

  // Space is reserved at issue, so the bound checker watches these readies
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ready;
  assign unused_ready = ^{queue_push_ready, rsp_push_ready, queue_count, take_ctl.posted,
                          take_ctl.sync, take_ctl.reduce, take_ctl.op, take_ctl.size64,
                          take_ctl.word, take_ctl.upper, entry_i1_q.reduce, push_ctl.src,
                          push_ctl.txn, push_ctl.posted, ing_alloc_req.credit_used,
                          head_operand_q[AMO_OPERAND_W-1:COMPARE_LSB+WORD_ADDR_W]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
