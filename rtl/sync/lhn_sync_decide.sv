// Outcome of a sync request in the execute stage, from the old word, the request and
// its word's head and waiter flags. Everything here waits for the old word, so the
// compares against the request's own fields use sums taken before it arrives.

module lhn_sync_decide
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
(
    input logic           exec,
    input trk_t           trk,
    input sync_op_e       op,
    input agent_t         src,
    input barrier_count_t participants,
    input word_t          old_word,
    input logic           old_poison,
    input agent_vec_t     quarantine_q,

    // the word's waiters and the table's room
    input logic   any_waiter,
    input agent_t head_agent,
    input logic   free_found,

    output logic         park_wanted,
    output logic         park_valid,
    output agent_t       park_holder,
    output logic         handover,
    output logic         wake_all,
    output logic         poison_all,
    output logic         error_valid,
    output sync_err_e    error_cause,
    output sync_result_t result_next
);

  // Whether a count is at least a limit, as a balanced tree of per-bit compares.
  // Written as a plain compare, it is drawn as a ripple from the low bit up.
  function automatic logic at_least(barrier_count_t value, barrier_count_t limit);
    barrier_count_t above;
    barrier_count_t same;
    above = value & ~limit;
    same  = ~(value ^ limit);
    for (int width = BARRIER_COUNT_W; width > 1; width = width / 2) begin
      for (int node = 0; node < width / 2; node++) begin
        above[node] = above[2*node+1] || (same[2*node+1] && above[2*node]);
        same[node]  = same[2*node+1] && same[2*node];
      end
    end
    return above[0] || same[0];
  endfunction

  // Old word
  logic           [LOCK_HOLDER_W-1:0] holder_field;
  logic           [LOCK_HOLDER_W-1:0] src_field;
  logic                               held;
  logic                               held_by_requester;
  logic                               lock_malformed;
  logic                               barrier_malformed;
  barrier_count_t                     count;
  barrier_count_t                     count_last;
  logic                               completes;
  logic                               generation;
  logic                               requester_quarantined;
  logic                               holder_is_quarantined;

  assign holder_field = old_word[LOCK_HOLDER_W-1:0];
  assign src_field = LOCK_HOLDER_W'(src) + LOCK_HOLDER_W'(1);
  assign held = holder_field != '0;
  assign held_by_requester = holder_field == src_field;
  assign lock_malformed = old_word[63:LOCK_HOLDER_W] != '0 || int'(holder_field) > AGENTS;
  assign barrier_malformed = old_word[63:BARRIER_GENERATION+1] != '0;
  assign count = old_word[BARRIER_COUNT_W-1:0];
  assign count_last = participants - BARRIER_COUNT_W'(1);
  assign completes = count == count_last;
  assign generation = old_word[BARRIER_GENERATION];
  assign requester_quarantined = agent_marked(quarantine_q, src);
  assign holder_is_quarantined = holder_marked(quarantine_q, holder_field);

  // Outcome
  typedef enum logic [1:0] {
    ANSWER_DONE,
    ANSWER_NOT_QUEUED,
    ANSWER_ERROR,
    ANSWER_POISON
  } answer_e;

  answer_e answer_kind;

  agent_t holder;
  word_t word_next;
  logic write;

  assign holder = agent_t'(holder_field - LOCK_HOLDER_W'(1));

  always_comb begin
    park_wanted = 1'b0;
    handover    = 1'b0;
    wake_all    = 1'b0;
    poison_all  = 1'b0;
    write       = 1'b0;
    word_next   = old_word;
    answer_kind = ANSWER_ERROR;
    error_valid = 1'b0;
    error_cause = SYNC_ERR_QUARANTINED;
    park_holder = holder;

    if (!exec) begin
      answer_kind = ANSWER_ERROR;
    end else if (requester_quarantined) begin
      error_valid = 1'b1;
      error_cause = SYNC_ERR_QUARANTINED;
    end else if (old_poison) begin
      poison_all  = 1'b1;
      error_valid = 1'b1;
      error_cause = SYNC_ERR_POISON;
    end else begin
      case (op)
        SYNC_LOCK_ACQUIRE: begin
          if (lock_malformed) begin
            poison_all  = 1'b1;
            error_valid = 1'b1;
            error_cause = SYNC_ERR_MALFORMED;
          end else if (!held && !any_waiter) begin
            write       = 1'b1;
            word_next   = word_t'(src) + word_t'(1);
            answer_kind = ANSWER_DONE;
          end else if (!held) begin
            handover    = 1'b1;
            write       = 1'b1;
            word_next   = word_t'(head_agent) + word_t'(1);
            park_wanted = 1'b1;
            park_holder = head_agent;
          end else if (holder_is_quarantined) begin
            answer_kind = ANSWER_POISON;
            error_valid = 1'b1;
            error_cause = SYNC_ERR_HOLDER;
          end else begin
            park_wanted = 1'b1;
          end
        end
        SYNC_LOCK_RELEASE: begin
          if (lock_malformed) begin
            poison_all  = 1'b1;
            error_valid = 1'b1;
            error_cause = SYNC_ERR_MALFORMED;
          end else if (held && (held_by_requester || holder_is_quarantined)) begin
            handover    = any_waiter;
            write       = 1'b1;
            word_next   = any_waiter ? word_t'(head_agent) + word_t'(1) : '0;
            answer_kind = ANSWER_DONE;
          end else begin
            handover    = !held && any_waiter;
            write       = !held && any_waiter;
            word_next   = word_t'(head_agent) + word_t'(1);
            error_valid = 1'b1;
            error_cause = SYNC_ERR_RELEASE;
          end
        end
        SYNC_BARRIER_ARRIVE: begin
          if (barrier_malformed) begin
            poison_all  = 1'b1;
            error_valid = 1'b1;
            error_cause = SYNC_ERR_MALFORMED;
          end else if (participants == '0 || at_least(count, participants)) begin
            error_valid = 1'b1;
            error_cause = SYNC_ERR_BARRIER;
          end else if (completes) begin
            wake_all    = 1'b1;
            write       = 1'b1;
            word_next   = word_t'({!generation, BARRIER_COUNT_W'(0)});
            answer_kind = ANSWER_DONE;
          end else begin
            park_wanted = 1'b1;
            write       = 1'b1;
            word_next   = word_t'({generation, count + BARRIER_COUNT_W'(1)});
          end
        end
        default: begin
          error_valid = 1'b1;
          error_cause = SYNC_ERR_MALFORMED;
        end
      endcase
    end

    if (park_wanted) begin
      answer_kind = ANSWER_NOT_QUEUED;
    end
  end

  assign park_valid = park_wanted && free_found;

  // Outcome toward the line cache
  // An outcome that writes nothing carries the old word, because the ALU forwards
  // this word to the operations behind it whether or not it is written.
  always_comb begin
    result_next = '{
        trk: trk,
        answer: !park_valid,
        status: STATUS_OK,
        result: '0,
        write: write,
        word: write ? word_next : old_word
    };
    case (answer_kind)
      ANSWER_DONE: begin
        result_next.result = {1'b1, old_word[DONE_BIT-1:0]};
      end
      ANSWER_NOT_QUEUED: begin
        result_next.result = {1'b0, old_word[DONE_BIT-1:0]};
      end
      ANSWER_POISON: result_next.status = STATUS_POISON;
      default: result_next.status = STATUS_ERROR;
    endcase
  end


endmodule
