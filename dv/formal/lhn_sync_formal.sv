// Proof harness for the barrier and queue-lock unit at four table entries

module lhn_sync_formal
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_sync_pkg::*;
#(
    parameter int WAITERS   = 4,
    parameter int LOOKUPS   = 2,
    // Requests use the word addresses 0 to 2**ADDR_BITS-1
    parameter int ADDR_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                       lookup_valid,
    input trk_t                       lookup_trk,
    input logic       [ADDR_BITS-1:0] lookup_addr,
    input logic                       exec_valid,
    input sync_exec_t                 exec_request,
    input word_t                      old_word,
    input logic                       old_poison,
    input logic                       rsp_ready,
    input agent_vec_t                 quarantine,
    input logic                       cancel_valid,
    input logic                       cancel_all,
    input logic       [ADDR_BITS-1:0] cancel_addr,
    input logic                       high_water_clear
);

  localparam int ENTRY_W = $clog2(WAITERS);
  localparam int OCCUPANCY_W = $clog2(WAITERS + 1);

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  logic                           lookup_ready;
  logic                           cancel_ready;
  logic                           result_valid;
  sync_result_t                   result;
  logic                           rsp_valid;
  rsp_t                           rsp;
  sync_evt_t                      evt;
  logic                           err_valid;
  sync_err_t                      err;
  logic         [OCCUPANCY_W-1:0] occupancy;
  logic         [OCCUPANCY_W-1:0] high_water;

  lhn_sync #(
      .WAITERS(WAITERS),
      .LOOKUPS(LOOKUPS)
  ) u_sync (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alc_sync_lookup_valid    (lookup_valid),
      .alc_sync_lookup_trk      (lookup_trk),
      .alc_sync_lookup_addr     (word_addr_t'(lookup_addr)),
      .sync_alc_lookup_ready    (lookup_ready),
      .alc_sync_exec_valid      (exec_valid),
      .alc_sync_exec            (exec_request),
      .alu_sync_old_word        (old_word),
      .alu_sync_old_poison      (old_poison),
      .sync_alc_result_valid    (result_valid),
      .sync_alc_result          (result),
      .sync_egr_rsp_valid       (rsp_valid),
      .egr_sync_rsp_ready       (rsp_ready),
      .sync_egr_rsp             (rsp),
      .ras_sync_quarantine      (quarantine),
      .ras_sync_cancel_valid    (cancel_valid),
      .ras_sync_cancel_all      (cancel_all),
      .ras_sync_cancel_addr     (word_addr_t'(cancel_addr)),
      .sync_ras_cancel_ready    (cancel_ready),
      .ras_sync_high_water_clear(high_water_clear),
      .sync_ras_evt             (evt),
      .sync_ras_err_valid       (err_valid),
      .sync_ras_err             (err),
      .sync_ras_occupancy       (occupancy),
      .sync_ras_high_water      (high_water)
  );

  // The line cache looks up once per request, while a slot is free, and executes a
  // request only after its lookup.
  trk_vec_t looked_up_q;
  trk_vec_t lookup_onehot;
  trk_vec_t exec_onehot;

  assign lookup_onehot = lookup_valid ? trk_vec_t'(1) << lookup_trk : '0;
  assign exec_onehot   = exec_valid ? trk_vec_t'(1) << exec_request.trk : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      looked_up_q <= '0;
    end else begin
      looked_up_q <= (looked_up_q & ~exec_onehot) | lookup_onehot;
    end
  end

  always_comb begin
    assume (!lookup_valid || (lookup_ready && !looked_up_q[lookup_trk]));
    assume (!exec_valid || looked_up_q[exec_request.trk]);
  end

  // Owed answers and our own park order
  logic [WAITERS-1:0] owed_q;
  logic [WAITERS-1:0] older_q     [WAITERS];
  logic [WAITERS-1:0] park_onehot;
  logic [WAITERS-1:0] pop_onehot;

  assign park_onehot = u_sync.park_valid ? WAITERS'(1) << u_sync.park_entry : '0;
  assign pop_onehot  = u_sync.pop_valid ? WAITERS'(1) << u_sync.pop_entry : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~pop_onehot) | park_onehot;
    end
  end

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_order
    always_ff @(posedge clk) begin
      if (park_onehot[entry]) begin
        older_q[entry] <= owed_q;
      end else if (u_sync.park_valid) begin
        older_q[entry][u_sync.park_entry] <= 1'b0;
      end
    end
  end

  // Table as the unit holds it
  logic        [WAITERS-1:0] waiting;
  logic        [WAITERS-1:0] ready;
  logic        [WAITERS-1:0] taken;
  logic        [WAITERS-1:0] ready_any;
  sync_entry_t               fields    [WAITERS];

  assign waiting = u_sync.entry_waiting;
  assign ready = u_sync.entry_ready;
  assign taken = waiting | ready;
  assign ready_any = u_sync.ready_done | u_sync.ready_cancel | u_sync.ready_quarantine |
      u_sync.ready_poison;

  for (genvar entry = 0; entry < WAITERS; entry++) begin : gen_fields
    assign fields[entry] = u_sync.entry_fields[entry];
  end

  // Quarantine mask of the cycle before, which the head flags were kept with, and
  // whether the wake queue's answer is a new offer
  agent_vec_t quarantine_before_q;
  logic       rsp_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_before_q <= '0;
    end else begin
      quarantine_before_q <= u_sync.quarantine_q;
    end
  end

  // Properties
  logic order_broken;
  logic age_broken;
  logic ahead_broken;
  logic head_broken;
  logic offer_overtakes;
  logic wake_overtakes;
  logic done_before_older;
  logic done_quarantined;
  logic slot_stale;
  logic slot_lost;
  logic count_broken;

  always_comb begin
    order_broken      = 1'b0;
    age_broken        = 1'b0;
    wake_overtakes    = 1'b0;
    done_before_older = 1'b0;
    done_quarantined  = 1'b0;
    slot_stale        = 1'b0;
    slot_lost         = 1'b0;
    ahead_broken      = 1'b0;
    head_broken       = 1'b0;
    offer_overtakes   = 1'b0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      logic first_of_word;
      first_of_word = u_sync.live[entry];
      if (u_sync.ready_done[entry] && agent_in(quarantine_before_q, fields[entry].src)) begin
        done_quarantined = 1'b1;
      end
      if (owed_q[entry] && u_sync.entry_older[entry][entry]) begin
        age_broken = 1'b1;
      end
      for (int other = 0; other < WAITERS; other++) begin
        if (owed_q[entry] && owed_q[other] && other != entry) begin
          if (older_q[entry][other] == older_q[other][entry]) begin
            order_broken = 1'b1;
          end
          if (u_sync.entry_older[entry][other] != older_q[entry][other]) begin
            age_broken = 1'b1;
          end
          for (int third = 0; third < WAITERS; third++) begin
            if (owed_q[third] && older_q[entry][other] && older_q[other][third] &&
                !older_q[entry][third]) begin
              order_broken = 1'b1;
            end
          end
        end
        // An entry's columns are clear while it is free, the entries ahead of a
        // waiter in its word are the older waiters of that word, and the head of a
        // word is its first waiter that is not removed.
        if (owed_q[entry] && !owed_q[other] &&
            (u_sync.entry_older[entry][other] || u_sync.entry_ahead[entry][other])) begin
          ahead_broken = 1'b1;
        end
        if (owed_q[entry] && waiting[other] && u_sync.entry_ahead[entry][other] !=
            (other != entry && older_q[entry][other] &&
             fields[other].addr == fields[entry].addr)) begin
          ahead_broken = 1'b1;
        end
        if (u_sync.live[other] && other != entry && older_q[entry][other] &&
            fields[other].addr == fields[entry].addr) begin
          first_of_word = 1'b0;
        end
        if (rsp_new && u_sync.pop_entry == ENTRY_W'(entry) && ready[other] && other != entry &&
            older_q[entry][other]) begin
          offer_overtakes = 1'b1;
        end
        if (u_sync.ready_done[entry] && waiting[other] && !ready_any[other] &&
            fields[other].addr == fields[entry].addr && older_q[entry][other]) begin
          wake_overtakes = 1'b1;
        end
        // A word's waiters are younger than its done answers, and the offered done
        // answer is the oldest of its word.
        if (ready[entry] && fields[entry].cause == WAKE_DONE && waiting[other] &&
            fields[other].addr == fields[entry].addr && older_q[entry][other]) begin
          done_before_older = 1'b1;
        end
        if (rsp_valid && u_sync.pop_entry == ENTRY_W'(entry) && ready[other] &&
            other != entry && fields[entry].cause == WAKE_DONE &&
            fields[other].cause == WAKE_DONE && fields[other].addr == fields[entry].addr &&
            older_q[entry][other]) begin
          done_before_older = 1'b1;
        end
      end
      if (u_sync.entry_head[entry] != first_of_word) begin
        head_broken = 1'b1;
      end
      for (int slot = 0; slot < LOOKUPS; slot++) begin
        if (u_sync.u_lookup.slot_valid_q[slot] && taken[entry] &&
            u_sync.u_lookup.slot_match_q[slot][entry] !=
            (fields[entry].addr == u_sync.u_lookup.slot_addr_q[slot])) begin
          slot_stale = 1'b1;
        end
      end
    end
    for (int trk = 0; trk < TRACKERS; trk++) begin
      logic held;
      held = 1'b0;
      for (int slot = 0; slot < LOOKUPS; slot++) begin
        if (u_sync.u_lookup.slot_valid_q[slot] && u_sync.u_lookup.slot_trk_q[slot] == trk_t'(trk))
        begin
          if (held || !looked_up_q[trk]) begin
            slot_lost = 1'b1;
          end
          held = 1'b1;
        end
      end
      if (looked_up_q[trk] && !held) begin
        slot_lost = 1'b1;
      end
    end
  end

  // Cancel compare, checked against the address it was given
  logic [ADDR_BITS-1:0] cancel_addr_q;
  logic                 cancel_stale;

  always_ff @(posedge clk) begin
    if (cancel_valid && cancel_ready) begin
      cancel_addr_q <= cancel_addr;
    end
  end

  always_comb begin
    cancel_stale = 1'b0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      if (u_sync.u_lookup.cancel_valid_q && !u_sync.u_lookup.cancel_all_q && taken[entry] &&
          u_sync.u_lookup.cancel_match_q[entry] !=
          (fields[entry].addr == word_addr_t'(cancel_addr_q))) begin
        cancel_stale = 1'b1;
      end
    end
  end

  assign count_broken = int'(occupancy) != $countones(taken);

  // Wake queue handshake
  logic rsp_waiting_q;
  rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_waiting_q <= 1'b0;
    end else begin
      rsp_waiting_q <= rsp_valid && !rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    rsp_q <= rsp;
  end

  assign rsp_new = rsp_valid && !rsp_waiting_q;

  // The offered entry, for the induction
  logic [WAITERS-1:0] offered;

  assign offered = u_sync.u_wake.offered;

  // The lookup slots' pairwise compares agree with their addresses
  logic slot_pair_stale;

  always_comb begin
    slot_pair_stale = 1'b0;
    for (int slot = 0; slot < LOOKUPS; slot++) begin
      for (int other = 0; other < LOOKUPS; other++) begin
        if (u_sync.u_lookup.slot_valid_q[slot] && u_sync.u_lookup.slot_valid_q[other] &&
            u_sync.u_lookup.slot_same_q[slot][other] !=
            (u_sync.u_lookup.slot_addr_q[slot] == u_sync.u_lookup.slot_addr_q[other])) begin
          slot_pair_stale = 1'b1;
        end
      end
    end
  end

  // The assertions check the current state, so induction assumes them in the steps
  // it starts from.
  always_comb begin
    if (rst_n) begin
      park_into_free_entry : assert (!u_sync.park_valid || !owed_q[u_sync.park_entry]);
      answer_owed : assert (!u_sync.pop_valid || owed_q[u_sync.pop_entry]);
      taken_iff_owed : assert (taken == owed_q);
      waiting_or_ready : assert ((waiting & ready) == '0);
      ready_from_waiting : assert ((ready_any & ~waiting) == '0);
      one_cause_each :
      assert (((u_sync.ready_done & u_sync.ready_cancel) |
               (u_sync.ready_done & u_sync.ready_quarantine) |
               (u_sync.ready_done & u_sync.ready_poison) |
               (u_sync.ready_cancel & u_sync.ready_quarantine) |
               (u_sync.ready_cancel & u_sync.ready_poison) |
               (u_sync.ready_quarantine & u_sync.ready_poison)) == '0);
      answer_of_offered_entry :
      assert (!rsp_valid || (ready[u_sync.pop_entry] &&
                             rsp.dest == fields[u_sync.pop_entry].src &&
                             rsp.txn == fields[u_sync.pop_entry].txn &&
                             u_sync.pop_cause == fields[u_sync.pop_entry].cause));
      occupancy_counts_taken : assert (!count_broken);
      park_order_total : assert (!order_broken);
      age_matches_park_order : assert (!age_broken);
      woken_in_park_order : assert (!wake_overtakes);
      answered_in_park_order : assert (!done_before_older);
      no_done_to_quarantined : assert (!done_quarantined);
      ahead_matches_park_order : assert (!ahead_broken);
      head_is_first_of_word : assert (!head_broken);
      oldest_offered_first : assert (!offer_overtakes);
      idle_only_when_empty : assert (rsp_valid || ready == '0);
      offered_one_ready :
      assert (!rsp_valid || (offered != '0 && (offered & (offered - 1'b1)) == '0 &&
                             (offered & ~ready) == '0));
      not_queued_only_when_full : assert (!u_sync.park_wanted || u_sync.free_found || taken == '1);
      lookup_matches_table : assert (!slot_stale && !cancel_stale && !slot_pair_stale);
      lookup_kept : assert (!slot_lost);
      rsp_held : assert (!rsp_waiting_q || (rsp_valid && rsp == rsp_q));
    end
  end

  // Outcomes reachable in the harness
  always_comb begin
    if (rst_n) begin
      park_reached : cover (u_sync.park_valid);
      handover_reached : cover (u_sync.handover && u_sync.holder_write != '0);
      table_full_reached : cover (u_sync.park_wanted && !u_sync.free_found);
      barrier_wakes_two : cover (u_sync.wake_all && $countones(u_sync.waiters) >= 2);
      cancel_reached : cover (u_sync.cancel_hit != '0);
      holder_poison_reached : cover (u_sync.quarantine_poison != '0);
      word_poison_reached : cover (u_sync.poison_all && u_sync.waiters != '0);
      done_answer_taken : cover (u_sync.pop_valid && u_sync.pop_cause == WAKE_DONE);
    end
  end

  // Outputs that no property reads
  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{result_valid, result, evt, err_valid, err, high_water};
  // verilator lint_on UNUSEDSIGNAL

endmodule
