// Checker for the barrier and queue-lock unit: every parked waiter answered exactly
// once, a word's waiters woken in park order, the head flags and lookup slots kept
// exact against the table, and the wake queue's order and handshake.

module lhn_sync_chk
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

    // ports
    input logic       alc_sync_lookup_valid,
    input trk_t       alc_sync_lookup_trk,
    input logic       sync_alc_lookup_ready,
    input logic       alc_sync_exec_valid,
    input sync_exec_t alc_sync_exec,
    input logic       ras_sync_cancel_valid,
    input logic       ras_sync_cancel_all,
    input word_addr_t ras_sync_cancel_addr,
    input logic       sync_ras_cancel_ready,
    input logic       sync_egr_rsp_valid,
    input logic       egr_sync_rsp_ready,
    input rsp_t       sync_egr_rsp,

    // execute stage
    input logic                     exec_found,
    input logic                     park_valid,
    input logic       [ENTRY_W-1:0] park_entry,
    input word_addr_t               park_addr,
    input logic       [WAITERS-1:0] ready_done,
    input logic       [WAITERS-1:0] ready_cancel,
    input logic       [WAITERS-1:0] ready_quarantine,
    input logic       [WAITERS-1:0] ready_poison,
    input agent_vec_t               quarantine_q,
    input logic                     park_wanted,
    input logic                     free_found,

    // table and wake queue
    input logic        [    WAITERS-1:0]              waiting_q,
    input logic        [    WAITERS-1:0]              ready_q,
    input sync_entry_t                                entry_fields  [WAITERS],
    input logic        [    WAITERS-1:0]              entry_older   [WAITERS],
    input logic        [    WAITERS-1:0]              entry_ahead   [WAITERS],
    input logic        [    WAITERS-1:0]              entry_head,
    input logic        [    WAITERS-1:0]              live,
    input logic                                       pop_valid,
    input logic        [    ENTRY_W-1:0]              pop_entry,
    input logic        [OCCUPANCY_W-1:0]              occupancy_q,
    input logic        [    LOOKUPS-1:0]              slot_valid_q,
    input trk_t                                       slot_trk_q    [LOOKUPS],
    input word_addr_t                                 slot_addr_q   [LOOKUPS],
    input logic        [    LOOKUPS-1:0][WAITERS-1:0] slot_match_q,
    input logic        [    LOOKUPS-1:0]              slot_same_q   [LOOKUPS],
    input logic                                       cancel_valid_q,
    input logic                                       cancel_all_q,
    input logic        [    WAITERS-1:0]              cancel_match_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  logic [WAITERS-1:0] taken;
  logic [WAITERS-1:0] ready_any;
  logic [WAITERS-1:0] park_onehot;
  logic [WAITERS-1:0] pop_onehot;

  assign taken       = waiting_q | ready_q;
  assign ready_any   = ready_done | ready_cancel | ready_quarantine | ready_poison;
  assign park_onehot = park_valid ? WAITERS'(1) << park_entry : '0;
  assign pop_onehot  = pop_valid ? WAITERS'(1) << pop_entry : '0;

  // Wake queue handshake
  lhn_handshake_chk #(
      .WIDTH($bits(rsp_t))
  ) u_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sync_egr_rsp_valid),
      .ready(egr_sync_rsp_ready),
      .data (sync_egr_rsp)
  );

  // Port rules of the line cache
  lookup_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_sync_lookup_valid |-> sync_alc_lookup_ready)
  else $error("sync: lookup staged with every slot busy");

  // A malformed sync request is answered by the line cache and never executes here
  known_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    alc_sync_exec_valid |-> alc_sync_exec.op != SYNC_OP_RESERVED)
  else $error("sync: reserved operation executed");

  execute_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) alc_sync_exec_valid |-> exec_found)
  else $error("sync: request executed without a lookup");

  logic [LOOKUPS-1:0] same_trk;

  always_comb begin
    for (int slot = 0; slot < LOOKUPS; slot++) begin
      same_trk[slot] = slot_valid_q[slot] && slot_trk_q[slot] == alc_sync_lookup_trk;
    end
  end

  one_lookup_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) alc_sync_lookup_valid |-> same_trk == '0)
  else $error("sync: tracker %0d looked up twice", $sampled(alc_sync_lookup_trk));

  // Every parked waiter answered exactly once. We keep our own set of owed answers.
  logic [WAITERS-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~pop_onehot) | park_onehot;
    end
  end

  park_into_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid |-> !owed_q[park_entry])
  else $error("sync: park over entry %0d, which still owes an answer", $sampled(park_entry));

  answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> owed_q[pop_entry])
  else $error("sync: answer for entry %0d, which owes none", $sampled(pop_entry));

  taken_iff_owed :
  assert property (@(posedge clk) disable iff (!rst_n) taken == owed_q)
  else $error("sync: taken entries %h, owed answers %h", $sampled(taken), $sampled(owed_q));

  waiting_or_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting_q & ready_q) == '0)
  else $error("sync: entry both waiting and ready");

  ready_from_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_any & ~waiting_q) == '0)
  else $error("sync: answer made ready for an entry that does not wait");

  one_cause_each :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((ready_done & ready_cancel) | (ready_done & ready_quarantine) |
     (ready_done & ready_poison) | (ready_cancel & ready_quarantine) |
     (ready_cancel & ready_poison) | (ready_quarantine & ready_poison)) == '0)
  else $error("sync: answer made ready with two causes");

  answer_of_offered_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_egr_rsp_valid |-> ready_q[pop_entry] &&
      sync_egr_rsp.dest == entry_fields[pop_entry].src &&
      sync_egr_rsp.txn == entry_fields[pop_entry].txn)
  else $error("sync: offered answer does not match entry %0d", $sampled(pop_entry));

  occupancy_counts_taken :
  assert property (@(posedge clk) disable iff (!rst_n) int'(occupancy_q) == $countones(taken))
  else
    $error(
        "sync: occupancy %0d with %0d entries taken",
        $sampled(
            occupancy_q
        ),
        $countones(
            $sampled(taken)
        )
    );

  // An answer still offered from the cycle before
  logic rsp_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_held_q <= 1'b0;
    end else begin
      rsp_held_q <= sync_egr_rsp_valid && !egr_sync_rsp_ready;
    end
  end

  // Park order. Our own order is a park sequence number per entry.
  longint park_seq_q;
  longint entry_seq_q[WAITERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_seq_q <= 0;
    end else if (park_valid) begin
      park_seq_q <= park_seq_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (park_valid) begin
      entry_seq_q[park_entry] <= park_seq_q;
    end
  end

  logic age_broken;
  logic ahead_broken;
  logic head_broken;
  logic wake_overtakes;
  logic done_before_older;
  logic offer_overtakes;

  always_comb begin
    age_broken        = 1'b0;
    ahead_broken      = 1'b0;
    head_broken       = 1'b0;
    wake_overtakes    = 1'b0;
    done_before_older = 1'b0;
    offer_overtakes   = 1'b0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      logic first_of_word;
      first_of_word = live[entry];
      for (int other = 0; other < WAITERS; other++) begin
        if (taken[entry] && taken[other] && other != entry &&
            entry_older[entry][other] != (entry_seq_q[other] < entry_seq_q[entry])) begin
          age_broken = 1'b1;
        end
        // an entry's column is clear while it is free, and the entries ahead of a
        // waiter in its word are the older waiters of that word
        if (taken[entry] && !taken[other] && (entry_older[entry][other] || entry_ahead[entry][other])) begin
          ahead_broken = 1'b1;
        end
        if (taken[entry] && waiting_q[other] &&
            entry_ahead[entry][other] != (other != entry &&
                                          entry_seq_q[other] < entry_seq_q[entry] &&
                                          entry_fields[other].addr == entry_fields[entry].addr)) begin
          ahead_broken = 1'b1;
        end
        if (live[other] && other != entry && entry_seq_q[other] < entry_seq_q[entry] &&
            entry_fields[other].addr == entry_fields[entry].addr) begin
          first_of_word = 1'b0;
        end
        // a new offer is the oldest answer ready
        if (sync_egr_rsp_valid && !rsp_held_q && pop_entry == ENTRY_W'(entry) && ready_q[other] &&
            other != entry && entry_seq_q[other] < entry_seq_q[entry]) begin
          offer_overtakes = 1'b1;
        end
        // a waiter woken with done while an older waiter of its word still waits
        if (ready_done[entry] && waiting_q[other] && !ready_any[other] &&
            entry_fields[other].addr == entry_fields[entry].addr &&
            entry_seq_q[other] < entry_seq_q[entry]) begin
          wake_overtakes = 1'b1;
        end
        // a word's waiters are younger than its done answers, and the offered done
        // answer is the oldest of its word
        if (ready_q[entry] && entry_fields[entry].cause == WAKE_DONE && waiting_q[other] &&
            entry_fields[other].addr == entry_fields[entry].addr &&
            entry_seq_q[other] < entry_seq_q[entry]) begin
          done_before_older = 1'b1;
        end
        if (sync_egr_rsp_valid && pop_entry == ENTRY_W'(entry) && ready_q[other] && other != entry &&
            entry_fields[entry].cause == WAKE_DONE && entry_fields[other].cause == WAKE_DONE &&
            entry_fields[other].addr == entry_fields[entry].addr &&
            entry_seq_q[other] < entry_seq_q[entry]) begin
          done_before_older = 1'b1;
        end
      end
      if (entry_head[entry] != first_of_word) begin
        head_broken = 1'b1;
      end
    end
  end

  age_matches_park_order :
  assert property (@(posedge clk) disable iff (!rst_n) !age_broken)
  else $error("sync: age matrix out of park order");

  ahead_matches_park_order :
  assert property (@(posedge clk) disable iff (!rst_n) !ahead_broken)
  else $error("sync: word order matrix out of park order");

  head_is_first_of_word :
  assert property (@(posedge clk) disable iff (!rst_n) !head_broken)
  else $error("sync: head flags %h do not mark the first waiter of each word", $sampled(entry_head));

  woken_in_park_order :
  assert property (@(posedge clk) disable iff (!rst_n) !wake_overtakes)
  else $error("sync: waiter woken ahead of an older waiter of its word");

  answered_in_park_order :
  assert property (@(posedge clk) disable iff (!rst_n) !done_before_older)
  else $error("sync: done answer sent ahead of an older one of its word");

  oldest_offered_first :
  assert property (@(posedge clk) disable iff (!rst_n) !offer_overtakes)
  else $error("sync: wake answer of entry %0d offered ahead of an older one", $sampled(pop_entry));

  idle_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_egr_rsp_valid |-> ready_q == '0)
  else $error("sync: wake queue idle with answers ready");

  not_queued_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) park_wanted && !free_found |-> taken == '1)
  else $error("sync: request not queued with a free entry");

  // A handover never picks a waiter quarantined by the mask of the cycle before, which
  // is the one the head flags were kept with. A quarantine in the mask of this cycle
  // is within the two-cycle window of the request.
  agent_vec_t quarantine_before_q;
  logic       done_quarantined;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_before_q <= '0;
    end else begin
      quarantine_before_q <= quarantine_q;
    end
  end

  always_comb begin
    done_quarantined = 1'b0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      if (ready_done[entry] && agent_in(quarantine_before_q, entry_fields[entry].src)) begin
        done_quarantined = 1'b1;
      end
    end
  end

  no_done_to_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) !done_quarantined)
  else $error("sync: quarantined waiter woken with done");

  // Lookup slots and the cancel compare agree with the table as it is now
  word_addr_t cancel_addr_q;

  always_ff @(posedge clk) begin
    if (ras_sync_cancel_valid && sync_ras_cancel_ready) begin
      cancel_addr_q <= ras_sync_cancel_addr;
    end
  end

  logic slot_stale;

  always_comb begin
    slot_stale = 1'b0;
    for (int entry = 0; entry < WAITERS; entry++) begin
      for (int slot = 0; slot < LOOKUPS; slot++) begin
        if (slot_valid_q[slot] && taken[entry] &&
            slot_match_q[slot][entry] != (entry_fields[entry].addr == slot_addr_q[slot])) begin
          slot_stale = 1'b1;
        end
      end
      if (cancel_valid_q && !cancel_all_q && taken[entry] &&
          cancel_match_q[entry] != (entry_fields[entry].addr == cancel_addr_q)) begin
        slot_stale = 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < LOOKUPS; slot++) begin : gen_slot_pairs
    for (genvar other = 0; other < LOOKUPS; other++) begin : gen_other
      if (slot != other) begin : gen_pair
        slots_compared :
        assert property (@(posedge clk) disable iff (!rst_n)
          slot_valid_q[slot] && slot_valid_q[other] |->
            slot_same_q[slot][other] == (slot_addr_q[slot] == slot_addr_q[other]))
        else $error("sync: lookup slots %0d and %0d disagree on their word", slot, other);
      end
    end
  end

  lookup_matches_table :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_stale)
  else $error("sync: a lookup slot disagrees with the table");

  park_on_slot_word :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid |=> entry_fields[$past(
      park_entry
  )].addr == $past(
      park_addr
  ))
  else $error("sync: parked entry holds another address");

  // verilator lint_on SYNCASYNCNET

  // Only the cancel's mode matters for the compare check
  // verilator lint_off UNUSEDSIGNAL
  logic unused_cancel;
  assign unused_cancel = ras_sync_cancel_all;
  // verilator lint_on UNUSEDSIGNAL

endmodule
