// Barrier and queue-lock unit, beside the ALU, for both the head-atomic path and the
// line cache's operation queue. A sync request compares its word with the table in the
// staging cycle (or at a head request's candidate load) and keeps the compare in a
// lookup slot, so the line cache stages one only while a slot is free. In the execute
// stage it takes the old word from the ALU, decides its outcome and makes every table
// write of that cycle, and the outcome goes back a cycle later with the ALU result.
// Parked waiters are answered through the wake queue.

module lhn_sync
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
#(
    parameter int WAITERS = SYNC_WAITERS,
    parameter int LOOKUPS = SYNC_LOOKUPS,
    localparam int ENTRY_W = $clog2(WAITERS),
    localparam int OCCUPANCY_W = $clog2(WAITERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // staging cycle, or a head request's candidate load
    input  logic       alc_sync_lookup_valid,
    input  trk_t       alc_sync_lookup_trk,
    input  word_addr_t alc_sync_lookup_addr,
    output logic       sync_alc_lookup_ready,

    // execute stage, beside the ALU
    input logic       alc_sync_exec_valid,
    input sync_exec_t alc_sync_exec,
    input word_t      alu_sync_old_word,
    input logic       alu_sync_old_poison,

    // outcome, one cycle after the execute stage
    output logic         sync_alc_result_valid,
    output sync_result_t sync_alc_result,

    // wake queue
    output logic sync_egr_rsp_valid,
    input  logic egr_sync_rsp_ready,
    output rsp_t sync_egr_rsp,

    // registers and quarantine
    input  agent_vec_t ras_sync_quarantine,
    input  logic       ras_sync_cancel_valid,
    input  logic       ras_sync_cancel_all,
    input  word_addr_t ras_sync_cancel_addr,
    output logic       sync_ras_cancel_ready,
    input  logic       ras_sync_high_water_clear,

    // counters, log and occupancy
    output sync_evt_t                   sync_ras_evt,
    output logic                        sync_ras_err_valid,
    output sync_err_t                   sync_ras_err,
    output logic      [OCCUPANCY_W-1:0] sync_ras_occupancy,
    output logic      [OCCUPANCY_W-1:0] sync_ras_high_water
);

  // Table and wake queue
  logic                      park_valid;
  logic        [ENTRY_W-1:0] park_entry;
  sync_entry_t               park_fields;
  logic        [WAITERS-1:0] ready_done;
  logic        [WAITERS-1:0] ready_cancel;
  logic        [WAITERS-1:0] ready_quarantine;
  logic        [WAITERS-1:0] ready_poison;
  logic        [WAITERS-1:0] holder_write;
  agent_t                    head_agent;
  logic                      pop_valid;
  logic        [ENTRY_W-1:0] pop_entry;
  wake_cause_e               pop_cause;
  logic        [WAITERS-1:0] entry_waiting;
  logic        [WAITERS-1:0] entry_ready;
  sync_entry_t               entry_fields     [WAITERS];
  logic        [WAITERS-1:0] entry_older      [WAITERS];
  word_addr_t                entry_addr       [WAITERS];

  lhn_sync_table #(
      .WAITERS(WAITERS)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .park_valid      (park_valid),
      .park_entry      (park_entry),
      .park_fields     (park_fields),
      .ready_done      (ready_done),
      .ready_cancel    (ready_cancel),
      .ready_quarantine(ready_quarantine),
      .ready_poison    (ready_poison),
      .holder_write    (holder_write),
      .holder_agent    (head_agent),
      .pop_valid       (pop_valid),
      .pop_entry       (pop_entry),
      .entry_waiting   (entry_waiting),
      .entry_ready     (entry_ready),
      .entry_fields    (entry_fields),
      .entry_older     (entry_older)
  );

  lhn_sync_wake #(
      .WAITERS(WAITERS)
  ) u_wake (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_ready       (entry_ready),
      .entry_fields      (entry_fields),
      .entry_older       (entry_older),
      .sync_egr_rsp_valid(sync_egr_rsp_valid),
      .egr_sync_rsp_ready(egr_sync_rsp_ready),
      .sync_egr_rsp      (sync_egr_rsp),
      .pop_valid         (pop_valid),
      .pop_entry         (pop_entry),
      .pop_cause         (pop_cause)
  );

  // Lookup slots
  logic                     exec_found;
  word_addr_t               exec_addr;
  logic       [WAITERS-1:0] exec_match;
  logic                     cancel_apply;
  logic                     cancel_apply_all;
  logic       [WAITERS-1:0] cancel_match;

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_entry_addr
    assign entry_addr[entry] = entry_fields[entry].addr;
  end

  lhn_sync_lookup #(
      .WAITERS(WAITERS),
      .LOOKUPS(LOOKUPS)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid    (alc_sync_lookup_valid),
      .lookup_trk      (alc_sync_lookup_trk),
      .lookup_addr     (alc_sync_lookup_addr),
      .lookup_ready    (sync_alc_lookup_ready),
      .cancel_valid    (ras_sync_cancel_valid),
      .cancel_all      (ras_sync_cancel_all),
      .cancel_addr     (ras_sync_cancel_addr),
      .cancel_ready    (sync_ras_cancel_ready),
      .entry_addr      (entry_addr),
      .park_valid      (park_valid),
      .park_entry      (park_entry),
      .park_addr       (exec_addr),
      .exec_valid      (alc_sync_exec_valid),
      .exec_trk        (alc_sync_exec.trk),
      .exec_found      (exec_found),
      .exec_addr       (exec_addr),
      .exec_match      (exec_match),
      .cancel_apply    (cancel_apply),
      .cancel_apply_all(cancel_apply_all),
      .cancel_match    (cancel_match)
  );

  // Quarantine mask, taken a cycle late because it comes from the register block
  agent_vec_t quarantine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_q <= '0;
    end else begin
      quarantine_q <= ras_sync_quarantine;
    end
  end

  // Waiters removed this cycle ahead of the executing request
  logic [WAITERS-1:0] own_quarantined;
  logic [WAITERS-1:0] holder_quarantined;
  logic [WAITERS-1:0] quarantine_error;
  logic [WAITERS-1:0] quarantine_poison;
  logic [WAITERS-1:0] cancel_hit;
  logic [WAITERS-1:0] live;

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_removal
    assign own_quarantined[entry] = agent_in(quarantine_q, entry_fields[entry].src);
    assign holder_quarantined[entry] = entry_fields[entry].lock && agent_in(
        quarantine_q, entry_fields[entry].holder
    );
  end

  assign quarantine_error = entry_waiting & own_quarantined;
  assign quarantine_poison = entry_waiting & ~own_quarantined & holder_quarantined;
  assign cancel_hit = cancel_apply ?
      entry_waiting & ~quarantine_error & ~quarantine_poison &
      (cancel_apply_all ? '1 : cancel_match) : '0;
  assign live = entry_waiting & ~quarantine_error & ~quarantine_poison & ~cancel_hit;

  // Reduce to the word's waiters, its head and a free entry. These come from flops
  // only, so they settle while the old word is still on its way from the cache.
  logic [WAITERS-1:0] waiters;
  logic [WAITERS-1:0] head;
  logic               any_waiter;
  logic [WAITERS-1:0] taken;
  logic               free_found;

  assign waiters    = exec_found ? live & exec_match : '0;
  assign any_waiter = waiters != '0;
  assign taken      = entry_waiting | entry_ready;

  always_comb begin
    head_agent = '0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      head[entry] = waiters[entry] && (entry_older[entry] & waiters) == '0;
      head_agent |= head[entry] ? entry_fields[entry].src : '0;
    end
  end

  always_comb begin
    free_found = 1'b0;
    park_entry = '0;
    for (int entry = WAITERS - 1; entry >= 0; entry--) begin
      if (!taken[entry]) begin
        free_found = 1'b1;
        park_entry = ENTRY_W'(entry);
      end
    end
  end

  // Old word
  logic           [LOCK_HOLDER_W-1:0] holder_field;
  agent_t                             holder;
  logic                               held;
  logic                               lock_malformed;
  logic                               barrier_malformed;
  barrier_count_t                     count;
  barrier_count_t                     count_next;
  logic                               generation;
  logic                               requester_quarantined;
  logic                               holder_is_quarantined;

  assign holder_field = alu_sync_old_word[LOCK_HOLDER_W-1:0];
  assign holder = agent_t'(holder_field - LOCK_HOLDER_W'(1));
  assign held = holder_field != '0;
  assign lock_malformed = alu_sync_old_word[63:LOCK_HOLDER_W] != '0 || int'(holder_field) > AGENTS;
  assign barrier_malformed = alu_sync_old_word[63:BARRIER_GENERATION+1] != '0;
  assign count = alu_sync_old_word[BARRIER_COUNT_W-1:0];
  assign count_next = count + BARRIER_COUNT_W'(1);
  assign generation = alu_sync_old_word[BARRIER_GENERATION];
  assign requester_quarantined = agent_in(quarantine_q, alc_sync_exec.src);
  assign holder_is_quarantined = agent_in(quarantine_q, holder);

  // Outcome
  typedef enum logic [1:0] {
    ANSWER_DONE,
    ANSWER_NOT_QUEUED,
    ANSWER_ERROR,
    ANSWER_POISON
  } answer_e;

  logic      exec;
  logic      park_wanted;
  logic      handover;
  logic      wake_all;
  logic      poison_all;
  logic      write;
  word_t     word_next;
  answer_e   answer_kind;
  logic      answer_now;
  logic      error_valid;
  sync_err_e error_cause;
  agent_t    park_holder;

  assign exec = alc_sync_exec_valid && exec_found;

  always_comb begin
    park_wanted = 1'b0;
    handover    = 1'b0;
    wake_all    = 1'b0;
    poison_all  = 1'b0;
    write       = 1'b0;
    word_next   = alu_sync_old_word;
    answer_kind = ANSWER_ERROR;
    error_valid = 1'b0;
    error_cause = SYNC_ERR_QUARANTINED;
    park_holder = holder;

    if (!exec) begin
      answer_kind = ANSWER_ERROR;
    end else if (requester_quarantined) begin
      error_valid = 1'b1;
      error_cause = SYNC_ERR_QUARANTINED;
    end else if (alu_sync_old_poison) begin
      poison_all  = 1'b1;
      error_valid = 1'b1;
      error_cause = SYNC_ERR_POISON;
    end else begin
      case (alc_sync_exec.op)
        SYNC_LOCK_ACQUIRE: begin
          if (lock_malformed) begin
            poison_all  = 1'b1;
            error_valid = 1'b1;
            error_cause = SYNC_ERR_MALFORMED;
          end else if (!held && !any_waiter) begin
            write       = 1'b1;
            word_next   = word_t'(alc_sync_exec.src) + word_t'(1);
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
          end else if (held && (holder == alc_sync_exec.src || holder_is_quarantined)) begin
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
          end else if (alc_sync_exec.participants == '0 || count >= alc_sync_exec.participants) begin
            error_valid = 1'b1;
            error_cause = SYNC_ERR_BARRIER;
          end else if (count_next == alc_sync_exec.participants) begin
            wake_all    = 1'b1;
            write       = 1'b1;
            word_next   = word_t'({!generation, BARRIER_COUNT_W'(0)});
            answer_kind = ANSWER_DONE;
          end else begin
            park_wanted = 1'b1;
            write       = 1'b1;
            word_next   = word_t'({generation, count_next});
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
  assign answer_now = !park_valid;

  // Table writes
  assign ready_done = handover ? head : (wake_all ? waiters : '0);
  assign ready_poison = quarantine_poison | (poison_all ? waiters : '0);
  assign ready_quarantine = quarantine_error;
  assign ready_cancel = cancel_hit;
  assign holder_write = handover ? waiters & ~head : '0;

  assign park_fields = '{
          addr: exec_addr,
          src: alc_sync_exec.src,
          txn: alc_sync_exec.txn,
          lock: alc_sync_exec.op != SYNC_BARRIER_ARRIVE,
          holder: park_holder,
          word: alu_sync_old_word[PARK_WORD_W-1:0],
          cause: WAKE_DONE
      };

  // Outcome toward the line cache, in step with the ALU result
  sync_result_t result_next;

  always_comb begin
    result_next = '{
        trk: alc_sync_exec.trk,
        answer: answer_now,
        status: STATUS_OK,
        result: '0,
        write: write,
        word: word_next
    };
    case (answer_kind)
      ANSWER_DONE: begin
        result_next.result = {1'b1, alu_sync_old_word[DONE_BIT-1:0]};
      end
      ANSWER_NOT_QUEUED: begin
        result_next.result = {1'b0, alu_sync_old_word[DONE_BIT-1:0]};
      end
      ANSWER_POISON: result_next.status = STATUS_POISON;
      default: result_next.status = STATUS_ERROR;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_alc_result_valid <= 1'b0;
    end else begin
      sync_alc_result_valid <= alc_sync_exec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alc_sync_exec_valid) begin
      sync_alc_result <= result_next;
    end
  end

  // Counters and log
  sync_evt_t evt_next;
  logic      pop_counted;

  assign pop_counted = pop_valid;

  always_comb begin
    evt_next = '{
        park: park_valid,
        wake: pop_counted && pop_cause == WAKE_DONE,
        not_queued: park_wanted && !free_found,
        release_error: error_valid && error_cause == SYNC_ERR_RELEASE,
        cancel: pop_counted && pop_cause == WAKE_CANCEL,
        quarantine: pop_counted && pop_cause == WAKE_QUARANTINE,
        poison: pop_counted && pop_cause == WAKE_POISON
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_ras_evt       <= '0;
      sync_ras_err_valid <= 1'b0;
    end else begin
      sync_ras_evt       <= evt_next;
      sync_ras_err_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) begin
      sync_ras_err <= '{
          cause: error_cause,
          agent: alc_sync_exec.src,
          txn: alc_sync_exec.txn,
          addr: exec_addr
      };
    end
  end

  // Occupancy and high-water mark
  logic [OCCUPANCY_W-1:0] occupancy_q;
  logic [OCCUPANCY_W-1:0] occupancy_next;
  logic [OCCUPANCY_W-1:0] high_water_q;

  assign occupancy_next = occupancy_q + OCCUPANCY_W'(park_valid) - OCCUPANCY_W'(pop_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q  <= '0;
      high_water_q <= '0;
    end else begin
      if (park_valid || pop_valid) begin
        occupancy_q <= occupancy_next;
      end
      if (ras_sync_high_water_clear || occupancy_next > high_water_q) begin
        high_water_q <= occupancy_next;
      end
    end
  end

  assign sync_ras_occupancy  = occupancy_q;
  assign sync_ras_high_water = high_water_q;

endmodule
