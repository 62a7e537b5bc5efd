// Reduction engine of the atomic line cache.
// A reduction taken from the head of the operation queue reads its operand beats and
// byte masks from its tracker's line buffer into one of three operand buffers. Once the
// ALU has drained it reads its whole line from the data store, while the operand read
// may still be on its way, issues the line into the lanes one beat per cycle (half a
// beat for an FP32 add), gathers the results in one of three line registers and writes
// the line back whole in the cycle after the last one. A reduction that follows an
// executed one on the same line takes that line register as its old line, and the
// lanes forward the results still on their way, so a hot line never waits for the
// data store.

module lhn_alc_reduce
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
  import lhn_alc_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // reductions taken from the queue
    input  logic                    take_valid,
    output logic                    take_ready,
    input  trk_t                    take_trk,
    input  logic [REDUCE_ROW_W-1:0] take_row,
    input  amo_op_e                 take_op,
    input  logic                    take_size64,
    input  agent_t                  take_src,
    input  txn_t                    take_txn,
    input  trk_vec_t                trk_alc_reduce_void,
    output logic                    busy,
    input  logic                    scalar_idle,
    input  logic                    scalar_finish,
    input  logic                    chain_break,

    // slot state
    input line_t                                slot_line    [ALC_LINES],
    input logic  [REDUCE_ROWS-1:0][   BEATS-1:0] row_poison,
    input logic  [  ALC_LINES-1:0]               slot_poisoned,

    // operand read from the line buffer, answered two cycles later
    output logic                   lb_read_valid,
    input  logic                   lb_read_ready,
    output owner_t                 lb_read_line,
    input  logic                   lb_read_return,
    input  beat_data_t [BEATS-1:0] lb_read_data,
    input  beat_mask_t [BEATS-1:0] lb_read_mask,
    input  logic       [BEATS-1:0] lb_read_poison,

    // data store
    output logic                             line_rd_valid,
    output logic  [REDUCE_ROW_W-1:0] line_rd_row,
    input  logic                             line_rd_blocked,
    input  word_t [          LINE_WORDS-1:0] rd_data,
    input  logic  [          LINE_WORDS-1:0] rd_uncorrectable,
    output logic                             line_wr_valid,
    output logic  [REDUCE_ROW_W-1:0] line_wr_row,
    output word_t [          LINE_WORDS-1:0] line_wr_data,

    // lanes
    output logic          alc_lanes_valid,
    output lanes_op_t     alc_lanes_op,
    input  logic          lanes_alc_result_valid,
    input  lanes_result_t lanes_alc_result,
    input  logic          lanes_alc_short_block,

    // Comp, in queue order
    output logic answer_valid,
    input  logic answer_ready,
    output rsp_t answer,

    // a reduction has left the engine, executed or not
    output logic                    finish_valid,
    output logic [REDUCE_ROW_W-1:0] finish_row,
    output trk_t                    finish_trk,

    // reduction events
    output logic        alc_ras_reduce_err_valid,
    output reduce_err_t alc_ras_reduce_err,
    output logic        alc_ras_reduce_done
);

  localparam int ROW_W = REDUCE_ROW_W;
  localparam int BEAT_WORDS = LINE_WORDS / BEATS;
  localparam int ACCS = 3;
  localparam int ACC_COUNT_W = $clog2(ACCS + 1);
  localparam int ANSWER_DEPTH = 4;
  localparam int ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);

  typedef logic [ACCS-1:0] acc_set_t;

  logic     start_skip;
  logic     start_exec;
  logic     issue_fire;
  logic     issue_last;
  red_ctl_t take_ctl;

  // Operand buffers
  red_ctl_t                         head_ctl;
  logic                             head_valid;
  logic                             head_ready;
  beat_data_t [BEATS-1:0]           exec_operand;
  select_t    [BEATS-1:0]           exec_select;
  logic                             exec_ready;
  logic                             exec_operand_bad;
  logic                             buffers_busy;

  assign take_ctl = '{
          trk: take_trk,
          row: take_row,
          op: take_op,
          size64: take_size64,
          src: take_src,
          txn: take_txn,
          void_end: trk_alc_reduce_void[take_trk]
      };

  lhn_alc_reduce_operand u_operand (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_valid    (take_valid),
      .take_ready    (take_ready),
      .take_ctl      (take_ctl),
      .lb_read_valid (lb_read_valid),
      .lb_read_ready (lb_read_ready),
      .lb_read_line  (lb_read_line),
      .lb_read_return(lb_read_return),
      .lb_read_data  (lb_read_data),
      .lb_read_mask  (lb_read_mask),
      .lb_read_poison(lb_read_poison),
      .head_ctl      (head_ctl),
      .head_valid    (head_valid),
      .head_ready    (head_ready),
      .head_skip     (start_skip),
      .head_start    (start_exec),
      .exec_operand  (exec_operand),
      .exec_select   (exec_select),
      .exec_ready    (exec_ready),
      .exec_poison   (exec_operand_bad),
      .exec_done     (issue_fire && issue_last),
      .any_valid     (buffers_busy)
  );

  // Line registers and their writes, with one-hot pointers
  acc_set_t                             acc_busy_q;
  acc_set_t                             acc_write_q;
  acc_set_t                             acc_poison_q;
  acc_set_t                             acc_operand_bad_q;
  red_ctl_t                             acc_ctl_q    [ACCS];
  word_t    [LINE_WORDS-1:0]            acc_line_q   [ACCS];
  acc_set_t                             acc_next_q;
  logic     [ACC_COUNT_W-1:0]           acc_count;
  logic                                 acc_any_busy;
  acc_set_t                             acc_row_busy;

  // Chain: the line register of the last reduction that executed, while the store has
  // seen no other write of its row
  logic                                 chain_valid_q;
  logic     [ROW_W-1:0]                 chain_row_q;
  acc_set_t                             chain_acc_q;

  // Execution
  typedef enum logic [1:0] {
    EXEC_IDLE  = 2'd0,
    EXEC_WAIT  = 2'd1,
    EXEC_ISSUE = 2'd2
  } exec_state_e;

  exec_state_e                          exec_state_q;
  red_ctl_t                             exec_ctl_q;
  logic                                 exec_chained_q;
  acc_set_t                             exec_chain_acc_q;
  acc_set_t                             exec_acc_q;
  logic     [1:0]                       step_q;
  word_t    [LINE_WORDS-1:0]            old_line_q;
  logic                                 read_m1_q;

  logic                                 head_poisoned;
  logic                                 head_skip;
  logic                                 head_chained;
  logic                                 exec_free;
  logic                                 answer_room;
  logic     [ANSWER_COUNT_W-1:0]        answer_count;

  always_comb begin
    acc_count = '0;
    for (int acc = 0; acc < ACCS; acc++) begin
      acc_count = acc_count + ACC_COUNT_W'(acc_busy_q[acc]);
    end
  end

  assign acc_any_busy = |acc_busy_q;

  // Line register of the next execution
  logic next_acc_open;

  assign next_acc_open = |(acc_next_q & (~acc_busy_q | acc_write_q));

  // The row index type reaches past the scratch row, which never holds a reduction
  always_comb begin
    head_poisoned = 1'b0;
    if ({1'b0, head_ctl.row} < (ROW_W + 1)'(ALC_LINES)) begin
      head_poisoned = slot_poisoned[alc_slot_t'(head_ctl.row)] || (|row_poison[head_ctl.row]);
    end
  end

  for (genvar acc = 0; acc < ACCS; acc++) begin : gen_acc_row
    assign acc_row_busy[acc] = acc_busy_q[acc] && acc_ctl_q[acc].row == head_ctl.row;
  end

  assign head_skip = head_ctl.void_end || head_poisoned;
  assign head_chained = chain_valid_q && chain_row_q == head_ctl.row;
  assign exec_free = exec_state_q == EXEC_IDLE || (issue_fire && issue_last);
  assign answer_room = int'(answer_count) + int'(acc_count) < ANSWER_DEPTH;

  // A reduction that ends without executing answers once the ones ahead have, and one
  // that executes waits for a free line register. Without a chain, the store read must
  // come after the last write of the row. A skip also waits out the row count step of
  // the last scalar operation, because the count takes one finish per cycle.
  // An execution starts while its operand read is still in flight, so the line read
  // overlaps it, and the issue waits for the operand. A skip waits for the read to
  // return, because it frees the buffer.
  assign start_skip = head_ready && head_skip && exec_free && scalar_idle && !scalar_finish &&
      !acc_any_busy && answer_room;
  assign start_exec = head_valid && !head_skip && exec_free && scalar_idle && answer_room &&
      !line_rd_blocked && next_acc_open &&
      (head_chained || acc_row_busy == '0);

  assign line_rd_valid = start_exec;
  assign line_rd_row = head_ctl.row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_state_q  <= EXEC_IDLE;
      acc_next_q    <= acc_set_t'(1);
      chain_valid_q <= 1'b0;
      read_m1_q     <= 1'b0;
      step_q        <= '0;
    end else begin
      read_m1_q <= start_exec;
      if (start_exec) begin
        exec_state_q <= head_chained ? EXEC_ISSUE : EXEC_WAIT;
        acc_next_q   <= {acc_next_q[ACCS-2:0], acc_next_q[ACCS-1]};
        step_q       <= '0;
      end else if (exec_state_q == EXEC_WAIT) begin
        exec_state_q <= EXEC_ISSUE;
      end else if (issue_fire) begin
        step_q <= step_q + 2'd1;
        if (issue_last) begin
          exec_state_q <= EXEC_IDLE;
        end
      end
      if (start_exec) begin
        chain_valid_q <= 1'b1;
      end else if (chain_break) begin
        chain_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_exec) begin
      exec_ctl_q       <= head_ctl;
      exec_chained_q   <= head_chained;
      exec_chain_acc_q <= chain_acc_q;
      exec_acc_q       <= acc_next_q;
      chain_row_q      <= head_ctl.row;
      chain_acc_q      <= acc_next_q;
    end
    if (exec_state_q == EXEC_WAIT) begin
      old_line_q <= rd_data;
    end
  end

  // Issue into the lanes
  // An FP32 add takes half a beat per step, anything else a beat. No op may read a word
  // while an FP add on it is in its first two stages, and a one-stage op waits while
  // the lanes' short block is up.
  typedef struct packed {
    logic             fadd;
    alc_slot_t        slot;
    logic             beat;
    logic [LANES-1:0] words;
  } issued_t;

  logic             issued_valid_q[2];
  issued_t          issued_q      [2];
  issued_t          issue_now;
  logic             half_steps;
  logic             step_beat;
  logic             step_half;
  logic             one_stage;
  logic             fadd_hold;
  word_t [LANES-1:0] old_beat;

  assign half_steps = exec_ctl_q.op == AMO_FADD && !exec_ctl_q.size64;
  assign step_beat  = half_steps ? step_q[1] : step_q[0];
  assign step_half  = half_steps && step_q[0];
  assign issue_last = half_steps ? step_q == 2'd3 : step_q == 2'd1;
  assign one_stage  = exec_ctl_q.op != AMO_FADD;

  always_comb begin
    issue_now.fadd  = !one_stage;
    issue_now.slot  = alc_slot_t'(exec_ctl_q.row);
    issue_now.beat  = step_beat;
    issue_now.words = !half_steps ? '1 : step_half ? 4'b1100 : 4'b0011;
  end

  always_comb begin
    fadd_hold = 1'b0;
    for (int age = 0; age < 2; age++) begin
      fadd_hold |= issued_valid_q[age] && issued_q[age].fadd &&
          issued_q[age].slot == issue_now.slot && issued_q[age].beat == issue_now.beat &&
          (issued_q[age].words & issue_now.words) != '0;
    end
  end

  assign issue_fire = exec_state_q == EXEC_ISSUE && exec_ready && !fadd_hold &&
      !(one_stage && lanes_alc_short_block);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q[0] <= 1'b0;
      issued_valid_q[1] <= 1'b0;
    end else begin
      issued_valid_q[0] <= issue_fire;
      issued_valid_q[1] <= issued_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      issued_q[0] <= issue_now;
    end
    if (issued_valid_q[0]) begin
      issued_q[1] <= issued_q[0];
    end
  end

  word_t [LINE_WORDS-1:0] chain_line;

  always_comb begin
    chain_line = '0;
    for (int acc = 0; acc < ACCS; acc++) begin
      chain_line |= acc_line_q[acc] & {($bits(chain_line)){exec_chain_acc_q[acc]}};
    end
    for (int word = 0; word < BEAT_WORDS; word++) begin
      old_beat[word] = exec_chained_q ? chain_line[int'(step_beat)*BEAT_WORDS+word] :
          old_line_q[int'(step_beat)*BEAT_WORDS+word];
    end
  end

  assign alc_lanes_valid = issue_fire;

  always_comb begin
    alc_lanes_op.trk     = exec_ctl_q.trk;
    alc_lanes_op.slot    = alc_slot_t'(exec_ctl_q.row);
    alc_lanes_op.op      = exec_ctl_q.op;
    alc_lanes_op.size64  = exec_ctl_q.size64;
    alc_lanes_op.beat    = step_beat;
    alc_lanes_op.half    = step_half;
    alc_lanes_op.last    = issue_last;
    // An operand that turned poisoned in the line buffer selects nothing, so its line
    // register still holds the old line for a chained reduction behind it
    alc_lanes_op.select  = exec_operand_bad ? '0 : exec_select[step_beat];
    alc_lanes_op.old     = old_beat;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      alc_lanes_op.operand[word] = exec_operand[step_beat][word*64+:64];
    end
  end

  // Results land in the line register of their reduction, found by tracker
  logic [ACCS-1:0] result_hit;

  for (genvar acc = 0; acc < ACCS; acc++) begin : gen_acc
    logic start_here;
    logic issue_here;
    logic write_here;

    assign result_hit[acc] = lanes_alc_result_valid && acc_busy_q[acc] &&
        !acc_write_q[acc] && acc_ctl_q[acc].trk == lanes_alc_result.trk;
    assign start_here = start_exec && acc_next_q[acc];
    assign issue_here = issue_fire && exec_acc_q[acc];
    assign write_here = acc_write_q[acc];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_busy_q[acc]  <= 1'b0;
        acc_write_q[acc] <= 1'b0;
      end else begin
        if (start_here || write_here) begin
          acc_busy_q[acc] <= start_here;
        end
        acc_write_q[acc] <= result_hit[acc] && lanes_alc_result.last;
      end
    end

    // An uncorrectable word in the line read, or a poisoned operand, spoils the result,
    // which is not written
    always_ff @(posedge clk) begin
      if (start_here) begin
        acc_ctl_q[acc]         <= head_ctl;
        acc_poison_q[acc]      <= 1'b0;
        acc_operand_bad_q[acc] <= 1'b0;
      end else begin
        if (read_m1_q && exec_acc_q[acc] && (|rd_uncorrectable)) begin
          acc_poison_q[acc] <= 1'b1;
        end
        if (issue_here && exec_operand_bad) begin
          acc_operand_bad_q[acc] <= 1'b1;
        end
      end
      if (result_hit[acc]) begin
        for (int word = 0; word < BEAT_WORDS; word++) begin
          if (lanes_alc_result.word_valid[word]) begin
            acc_line_q[acc][int'(lanes_alc_result.beat)*BEAT_WORDS+word] <=
                lanes_alc_result.word[word];
          end
        end
      end
    end
  end

  // Whole-line write in the cycle after the last result. At most one line register
  // writes in a cycle, because the lanes give one result per cycle.
  // The written line is merged into its own register with the last result, so the
  // store's check bits are encoded from a flop and not behind the line register select.
  logic                                 write_valid;
  logic     [ACCS-1:0]                  last_hit;
  logic                                 last_valid;
  word_t    [LINE_WORDS-1:0]            last_line;
  red_ctl_t                             last_ctl;
  logic                                 last_spoiled;
  logic                                 store_valid_q;
  logic     [ROW_W-1:0]                 store_row_q;
  word_t    [LINE_WORDS-1:0]            store_line_q;

  // The last result hits exactly one line register, so its fields are ORed from the
  // registers it hits.
  assign last_hit    = result_hit & {ACCS{lanes_alc_result.last}};
  assign last_valid  = |last_hit;
  assign last_spoiled = |(last_hit & (acc_poison_q | acc_operand_bad_q));

  always_comb begin
    last_line = '0;
    last_ctl  = '0;
    for (int acc = 0; acc < ACCS; acc++) begin
      last_line |= acc_line_q[acc] & {($bits(last_line)){last_hit[acc]}};
      last_ctl  |= acc_ctl_q[acc] & {($bits(red_ctl_t)){last_hit[acc]}};
    end
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (lanes_alc_result.word_valid[word]) begin
        last_line[int'(lanes_alc_result.beat)*BEAT_WORDS+word] = lanes_alc_result.word[word];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= last_valid && !last_spoiled;
    end
  end

  always_ff @(posedge clk) begin
    if (last_valid) begin
      store_row_q  <= last_ctl.row;
      store_line_q <= last_line;
    end
  end

  red_ctl_t write_ctl;

  always_comb begin
    write_valid = 1'b0;
    write_ctl   = '0;
    for (int acc = 0; acc < ACCS; acc++) begin
      if (acc_write_q[acc]) begin
        write_valid = 1'b1;
        write_ctl   = acc_ctl_q[acc];
      end
    end
  end

  assign line_wr_valid = store_valid_q;
  assign line_wr_row   = store_row_q;
  assign line_wr_data  = store_line_q;

  // Answers
  // A void reduction answers error and logs nothing, the tracker has logged it. A line
  // that is poisoned, or read with an uncorrectable word, answers poisoned, and an
  // operand that turned poisoned in the line buffer answers error. Both are logged here.
  // The lanes return the last result a fixed time after its issue, two cycles for a
  // one-stage op and four for an FP add, so the Comp is queued in the cycle before and
  // is offered with the last result. The line write in the cycle after can no longer be
  // refused. The row is released only with the write, so a flush or a drop of the line
  // reads it after the store has it.
  localparam int DUE_STEPS = 3;

  acc_set_t                 due_q    [DUE_STEPS];
  logic                     due_now;
  red_ctl_t                 due_ctl;
  logic                     due_poison;
  logic                     due_operand_bad;
  red_ctl_t                 end_ctl;
  status_e                  end_status;
  logic                     end_log;
  reduce_cause_e            end_cause;
  logic                     answer_push;
  rsp_t                     answer_in;
  logic                     answer_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int step = 0; step < DUE_STEPS; step++) begin
        due_q[step] <= '0;
      end
    end else begin
      due_q[DUE_STEPS-1] <= issue_fire && issue_last && !one_stage ? exec_acc_q : '0;
      for (int step = 0; step < DUE_STEPS - 1; step++) begin
        due_q[step] <= due_q[step+1];
      end
      if (issue_fire && issue_last && one_stage) begin
        due_q[0] <= exec_acc_q;
      end
    end
  end

  assign due_now         = |due_q[0];
  assign due_poison      = |(due_q[0] & acc_poison_q);
  assign due_operand_bad = |(due_q[0] & acc_operand_bad_q);

  always_comb begin
    due_ctl = '0;
    for (int acc = 0; acc < ACCS; acc++) begin
      due_ctl |= acc_ctl_q[acc] & {($bits(red_ctl_t)){due_q[0][acc]}};
    end
  end

  always_comb begin
    if (due_now) begin
      end_ctl    = due_ctl;
      end_status = due_poison ? STATUS_POISON : due_operand_bad ? STATUS_ERROR : STATUS_OK;
      end_log    = due_poison || due_operand_bad;
      end_cause  = due_poison ? REDUCE_CAUSE_LINE_POISON : REDUCE_CAUSE_OPERAND_POISON;
    end else begin
      end_ctl    = head_ctl;
      end_status = head_ctl.void_end ? STATUS_ERROR : STATUS_POISON;
      end_log    = !head_ctl.void_end;
      end_cause  = REDUCE_CAUSE_LINE_POISON;
    end
  end

  assign answer_push = due_now || start_skip;

  assign answer_in = '{
          op: RSP_COMP,
          dest: end_ctl.src,
          txn: end_ctl.txn,
          home_id: OWNER_W'(end_ctl.trk),
          status: end_status,
          credit_class: CLASS_READ,
          grant: GRANT_I,
          result: '0
      };

  lhn_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(answer_push),
      .push_ready(answer_push_ready),
      .push_data (answer_in),
      .pop_valid (answer_valid),
      .pop_ready (answer_ready),
      .pop_data  (answer),
      .count     (answer_count)
  );

  assign finish_valid = write_valid || start_skip;
  assign finish_row   = write_valid ? write_ctl.row : head_ctl.row;
  assign finish_trk   = write_valid ? write_ctl.trk : head_ctl.trk;

  // The engine holds the queue's scalar operations until every answer is out
  assign busy = buffers_busy || exec_state_q != EXEC_IDLE ||
      acc_any_busy || answer_valid;

  // Events
  line_t end_line;

  assign end_line = slot_line[alc_slot_t'(end_ctl.row)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_ras_reduce_err_valid <= 1'b0;
      alc_ras_reduce_done      <= 1'b0;
    end else begin
      alc_ras_reduce_err_valid <= answer_push && end_log;
      alc_ras_reduce_done      <= answer_push && end_status == STATUS_OK;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_push && end_log) begin
      alc_ras_reduce_err <= '{cause: end_cause, agent: end_ctl.src, txn: end_ctl.txn,
                              line: end_line};
    end
  end

  // Space is reserved at the start, so the bound checker watches this ready
  // verilator lint_off UNUSEDSIGNAL
  logic unused_reduce;
  assign unused_reduce = ^{answer_push_ready, lanes_alc_result.slot, lanes_alc_result.half,
                           exec_ctl_q.src, exec_ctl_q.txn, exec_ctl_q.void_end, end_ctl.op,
                           end_ctl.size64, end_ctl.void_end, write_ctl.op, write_ctl.size64,
                           write_ctl.src, write_ctl.txn, write_ctl.void_end};
  // verilator lint_on UNUSEDSIGNAL

endmodule
