// Barrier and queue-lock unit, beside the ALU, for both the head-atomic path and the
// line cache's operation queue. A sync request compares its word with the table in the
// staging cycle (or at a head request's candidate load) and keeps the compare in a
// lookup slot, so the line cache stages one only while a slot is free. In the execute
// stage it takes the old word from the ALU, decides its outcome and makes every table
// write of that cycle, and the outcome goes back a cycle later with the ALU result.
// Parked waiters are answered through the wake queue.
//
// We keep one head flag per word, so the execute stage only selects its word's head
// with the registered compare. Removals by a cancel or a quarantine are found a cycle
// before they are made, and the head flags are kept for the table as it will stand
// after this cycle's removals, wakes and park.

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

  // Table
  logic                      park_valid;
  logic        [ENTRY_W-1:0] park_entry;
  sync_entry_t               park_fields;
  logic        [WAITERS-1:0] ready_done;
  logic        [WAITERS-1:0] ready_cancel;
  logic        [WAITERS-1:0] ready_quarantine;
  logic        [WAITERS-1:0] ready_poison;
  logic        [WAITERS-1:0] holder_write;
  logic                      pop_valid;
  logic        [WAITERS-1:0] pop_onehot;
  logic        [ENTRY_W-1:0] pop_entry;
  wake_cause_e               pop_cause;
  logic        [WAITERS-1:0] entry_waiting;
  logic        [WAITERS-1:0] entry_ready;
  logic        [WAITERS-1:0] entry_head;
  sync_entry_t               entry_fields     [WAITERS];
  logic        [WAITERS-1:0] entry_older      [WAITERS];
  logic        [WAITERS-1:0] entry_ahead      [WAITERS];
  word_addr_t                entry_addr       [WAITERS];
  agent_t                    entry_agent      [WAITERS];

  // Lookup slots and the executing word
  logic                      exec_found;
  word_addr_t                exec_addr;
  logic        [WAITERS-1:0] exec_match;
  logic                      any_waiter;
  agent_t                    head_agent;
  logic                      head_stays;
  logic                      one_staying;
  logic                      two_staying;
  logic                      cancel_apply;
  logic                      cancel_apply_all;
  logic        [WAITERS-1:0] cancel_match;

  // Waiters that stay after the removals
  logic        [WAITERS-1:0] staying;

  lhn_sync_table #(
      .WAITERS(WAITERS)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .park_valid      (park_valid),
      .park_entry      (park_entry),
      .park_fields     (park_fields),
      .park_same_word  (exec_match),
      .ready_done      (ready_done),
      .ready_cancel    (ready_cancel),
      .ready_quarantine(ready_quarantine),
      .ready_poison    (ready_poison),
      .holder_write    (holder_write),
      .holder_agent    (head_agent),
      .pop_onehot      (pop_onehot),
      .entry_waiting   (entry_waiting),
      .entry_ready     (entry_ready),
      .entry_fields    (entry_fields),
      .entry_older     (entry_older),
      .entry_ahead     (entry_ahead)
  );

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_entry_fields
    assign entry_addr[entry]  = entry_fields[entry].addr;
    assign entry_agent[entry] = entry_fields[entry].src;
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
      .entry_agent     (entry_agent),
      .entry_head      (entry_head),
      .entry_staying   (staying),
      .park_valid      (park_valid),
      .park_entry      (park_entry),
      .exec_valid      (alc_sync_exec_valid),
      .exec_trk        (alc_sync_exec.trk),
      .exec_found      (exec_found),
      .exec_addr       (exec_addr),
      .exec_match      (exec_match),
      .exec_any_waiter (any_waiter),
      .exec_head_agent (head_agent),
      .exec_head_stays (head_stays),
      .exec_one_staying(one_staying),
      .exec_two_staying(two_staying),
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

  // Removals. Those of the next cycle are found now from flops and registered, so
  // that this cycle's head flags can already leave them out.
  logic [WAITERS-1:0] own_quarantined;
  logic [WAITERS-1:0] holder_quarantined;
  logic [WAITERS-1:0] error_next;
  logic [WAITERS-1:0] poison_next;
  logic [WAITERS-1:0] cancel_next;
  logic [WAITERS-1:0] error_q;
  logic [WAITERS-1:0] poison_q;
  logic [WAITERS-1:0] cancel_q;
  logic [WAITERS-1:0] quarantine_error;
  logic [WAITERS-1:0] quarantine_poison;
  logic [WAITERS-1:0] cancel_hit;
  logic [WAITERS-1:0] live;

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_removal
    assign own_quarantined[entry] = agent_marked(quarantine_q, entry_fields[entry].src);
    assign holder_quarantined[entry] = entry_fields[entry].lock && agent_in(
        quarantine_q, entry_fields[entry].holder
    );
  end

  assign error_next = entry_waiting & own_quarantined;
  assign poison_next = entry_waiting & ~own_quarantined & holder_quarantined;
  assign cancel_next = cancel_apply ?
      entry_waiting & ~own_quarantined & ~holder_quarantined &
      (cancel_apply_all ? '1 : cancel_match) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q  <= '0;
      poison_q <= '0;
      cancel_q <= '0;
    end else begin
      error_q  <= error_next;
      poison_q <= poison_next;
      cancel_q <= cancel_next;
    end
  end

  // An entry answered by the execute stage in between stays as it was answered
  assign quarantine_error = error_q & entry_waiting;
  assign quarantine_poison = poison_q & entry_waiting;
  assign cancel_hit = cancel_q & entry_waiting;
  assign live = entry_waiting & ~quarantine_error & ~quarantine_poison & ~cancel_hit;
  assign staying = live & ~error_next & ~poison_next & ~cancel_next;

  // The executing word's waiters and head
  logic [WAITERS-1:0] waiters;
  logic [WAITERS-1:0] head;

  // These are read only under the outcome of an executing request, which also
  // takes the execute valid, so they leave it out.
  assign waiters = live & exec_match;
  assign head    = entry_head & exec_match;

  // Free entry. The lowest and the highest free entry are registered, and the
  // previous cycle's park and pop correct them, so one of the three is free whenever
  // the table has room.
  logic [WAITERS-1:0] taken;
  logic               free_low_found;
  logic               free_high_found;
  logic [ENTRY_W-1:0] free_low;
  logic [ENTRY_W-1:0] free_high;
  logic               free_low_found_q;
  logic               free_high_found_q;
  logic [ENTRY_W-1:0] free_low_q;
  logic [ENTRY_W-1:0] free_high_q;
  logic               park_valid_q;
  logic [ENTRY_W-1:0] park_entry_q;
  logic               pop_valid_q;
  logic [ENTRY_W-1:0] pop_entry_q;
  logic               free_low_ok;
  logic               free_high_ok;
  logic               free_found;

  assign taken = entry_waiting | entry_ready;

  always_comb begin
    free_low_found  = 1'b0;
    free_high_found = 1'b0;
    free_low        = '0;
    free_high       = '0;
    for (int entry = WAITERS - 1; entry >= 0; entry--) begin
      if (!taken[entry]) begin
        free_low_found = 1'b1;
        free_low       = ENTRY_W'(entry);
      end
    end
    for (int entry = 0; entry < WAITERS; entry++) begin
      if (!taken[entry]) begin
        free_high_found = 1'b1;
        free_high       = ENTRY_W'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_low_found_q  <= 1'b0;
      free_high_found_q <= 1'b0;
      park_valid_q      <= 1'b0;
      pop_valid_q       <= 1'b0;
    end else begin
      free_low_found_q  <= free_low_found;
      free_high_found_q <= free_high_found;
      park_valid_q      <= park_valid;
      pop_valid_q       <= pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    free_low_q   <= free_low;
    free_high_q  <= free_high;
    park_entry_q <= park_entry;
    pop_entry_q  <= pop_entry;
  end

  assign free_low_ok  = free_low_found_q && !(park_valid_q && park_entry_q == free_low_q);
  assign free_high_ok = free_high_found_q && !(park_valid_q && park_entry_q == free_high_q);
  assign free_found   = free_low_ok || free_high_ok || pop_valid_q;
  assign park_entry   = free_low_ok ? free_low_q : free_high_ok ? free_high_q : pop_entry_q;

  // Outcome
  logic         exec;
  logic         park_wanted;
  agent_t       park_holder;
  logic         handover;
  logic         wake_all;
  logic         poison_all;
  logic         error_valid;
  sync_err_e    error_cause;
  sync_result_t result_next;

  assign exec = alc_sync_exec_valid && exec_found;

  lhn_sync_decide u_decide (
      .exec        (exec),
      .trk         (alc_sync_exec.trk),
      .op          (alc_sync_exec.op),
      .src         (alc_sync_exec.src),
      .participants(alc_sync_exec.participants),
      .old_word    (alu_sync_old_word),
      .old_poison  (alu_sync_old_poison),
      .quarantine_q(quarantine_q),
      .any_waiter  (any_waiter),
      .head_agent  (head_agent),
      .free_found  (free_found),
      .park_wanted (park_wanted),
      .park_valid  (park_valid),
      .park_holder (park_holder),
      .handover    (handover),
      .wake_all    (wake_all),
      .poison_all  (poison_all),
      .error_valid (error_valid),
      .error_cause (error_cause),
      .result_next (result_next)
  );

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

  // Head flags
  logic promote;
  logic clear_word;
  logic park_head;

  assign promote    = handover && head_stays;
  assign clear_word = wake_all || poison_all;
  assign park_head  = clear_word || (promote ? !two_staying : !one_staying);

  lhn_sync_head #(
      .WAITERS(WAITERS)
  ) u_head (
      .clk        (clk),
      .rst_n      (rst_n),
      .staying    (staying),
      .entry_ahead(entry_ahead),
      .exec_match (exec_match),
      .promote    (promote),
      .clear_word (clear_word),
      .park_valid (park_valid),
      .park_entry (park_entry),
      .park_head  (park_head),
      .head       (entry_head)
  );

  // Wake queue. The head of the executing word is the only answer of the execute
  // stage that can be the oldest, so it is the only one offered in the next cycle.
  logic head_wake;

  assign head_wake = handover || ((wake_all || poison_all) && any_waiter);

  lhn_sync_wake #(
      .WAITERS(WAITERS)
  ) u_wake (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_ready       (entry_ready),
      .entry_fields      (entry_fields),
      .entry_older       (entry_older),
      .removed           (quarantine_error | quarantine_poison | cancel_hit),
      .head              (head),
      .head_wake         (head_wake),
      .sync_egr_rsp_valid(sync_egr_rsp_valid),
      .egr_sync_rsp_ready(egr_sync_rsp_ready),
      .sync_egr_rsp      (sync_egr_rsp),
      .pop_valid         (pop_valid),
      .pop_onehot        (pop_onehot),
      .pop_entry         (pop_entry),
      .pop_cause         (pop_cause)
  );

  // Outcome toward the line cache, in step with the ALU result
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

  // Occupancy and high-water mark. Both sums and the three compares are taken before
  // the park of this cycle is known, which only selects among them.
  logic [OCCUPANCY_W-1:0] occupancy_q;
  logic [OCCUPANCY_W-1:0] occupancy_kept;
  logic [OCCUPANCY_W-1:0] occupancy_parked;
  logic [OCCUPANCY_W-1:0] occupancy_next;
  logic [OCCUPANCY_W-1:0] high_water_q;
  logic                   above_kept;
  logic                   above_parked;

  assign occupancy_kept   = occupancy_q - OCCUPANCY_W'(pop_valid);
  assign occupancy_parked = occupancy_q + OCCUPANCY_W'(!pop_valid);
  assign above_kept       = occupancy_kept > high_water_q;
  assign above_parked     = occupancy_parked > high_water_q;
  assign occupancy_next   = park_valid ? occupancy_parked : occupancy_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q  <= '0;
      high_water_q <= '0;
    end else begin
      occupancy_q <= occupancy_next;
      if (ras_sync_high_water_clear || (park_valid ? above_parked : above_kept)) begin
        high_water_q <= occupancy_next;
      end
    end
  end

  assign sync_ras_occupancy  = occupancy_q;
  assign sync_ras_high_water = high_water_q;

endmodule
