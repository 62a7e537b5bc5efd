// Wait-chain invariants of lhn_hazard. We number allocations in the order they are
// accepted and check every chain link against that order.

module lhn_hazard_chk
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    // width of a chain link, as in the hazard unit
    localparam int VICTIM_W = $bits(victim_t),
    localparam int LINK_W = (TRK_W > VICTIM_W) ? ((TRK_W > BLOCK_W) ? TRK_W : BLOCK_W) :
        ((VICTIM_W > BLOCK_W) ? VICTIM_W : BLOCK_W)
) (

    input logic     clk,
    input logic     rst_n,
    input logic     ing_alloc_valid,
    input trk_t     ing_alloc_id,
    input line_t    ing_alloc_req_line,
    input trk_vec_t trk_haz_retire,
    input trk_vec_t haz_trk_head,
    input alc_tag_t [ALC_TAGS-1:0] alc_haz_tags,
    input logic     alc_haz_ready,
    input logic     haz_alc_enqueue_valid,
    input logic     haz_alc_flush_valid,
    input trk_t     haz_alc_trk,
    input alc_slot_t haz_alc_slot,
    input trk_vec_t install_leave,
    input trk_vec_t queued_q,
    input trk_vec_t check_q,
    input trk_vec_t alc_wait_q,
    input trk_vec_t atomic_q,
    input trk_vec_t reduce_q,
    input trk_vec_t granted_q,
    input trk_vec_t grant_pick,
    input trk_vec_t grant_step,
    input trk_vec_t cache_open,
    input trk_vec_t prev_onehot_q  [TRACKERS],
    input trk_vec_t trk_haz_reduce_ready,
    input trk_vec_t active_q,
    input trk_vec_t tail_q,
    input trk_vec_t waiting_q,
    input line_t    line_q         [TRACKERS],
    input logic [LINK_W-1:0] prev_q [TRACKERS],

    // victim entries
    input logic        vic_haz_alloc_valid,
    input victim_t     vic_haz_alloc_index,
    input victim_vec_t vic_haz_retire,
    input victim_vec_t victim_active_q,
    input victim_vec_t victim_tail_q,
    input line_t       victim_line_q    [VICTIMS],
    input trk_vec_t    behind_victim_q,

    // line blocks
    input logic        trk_haz_pass_valid,
    input block_t      trk_haz_pass_block,
    input block_vec_t  trk_haz_block_release,
    input block_vec_t  block_active_q,
    input block_vec_t  block_tail_q,
    input line_t       block_line_q     [LINE_BLOCKS],
    input trk_vec_t    behind_block_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  trk_vec_t heads;
  trk_vec_t alloc_onehot;

  // A tracker at the front of its line that is still being checked against the line
  // cache, waits for a line cache drop or has just moved into the op queue is no head,
  // nor is a granted reduction that waits at the front for its operand.
  assign heads        = active_q & ~waiting_q & ~check_q & ~alc_wait_q & ~queued_q &
      ~(reduce_q & granted_q);
  assign alloc_onehot = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;

  // Trackers that left their chain for the line cache queue and have not retired
  trk_vec_t left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
    end else begin
      left_q <= (left_q | queued_q | install_leave) & ~trk_haz_retire;
    end
  end

  // Acceptance numbers
  longint unsigned sequence_q;
  longint unsigned accepted_q   [TRACKERS];
  trk_vec_t        head_given_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= 0;
    end else if (ing_alloc_valid) begin
      sequence_q <= sequence_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_alloc_valid) begin
      accepted_q[ing_alloc_id] <= sequence_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_given_q <= '0;
    end else begin
      head_given_q <= (head_given_q | haz_trk_head) & ~alloc_onehot;
    end
  end

  // Line checks, one pass over the trackers
  logic two_heads;
  logic two_tails;
  logic two_successors;
  logic bad_link;

  function automatic logic [3:0] chain_faults();
    int   heads_on_line        [  line_t];
    int   tails_on_line        [  line_t];
    int   successors           [TRACKERS];
    int   victim_successors    [VICTIMS];
    int   block_successors     [LINE_BLOCKS];
    logic found_two_heads;
    logic found_two_tails;
    logic found_two_successors;
    logic found_bad_link;
    found_two_heads      = 1'b0;
    found_two_tails      = 1'b0;
    found_two_successors = 1'b0;
    found_bad_link       = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) successors[entry] = 0;
    for (int entry = 0; entry < VICTIMS; entry++) victim_successors[entry] = 0;
    // an active line block is the head of its line, and its tail when nothing waits
    for (int entry = 0; entry < LINE_BLOCKS; entry++) begin
      block_successors[entry] = 0;
      if (block_active_q[entry]) begin
        if (heads_on_line.exists(block_line_q[entry])) found_two_heads = 1'b1;
        heads_on_line[block_line_q[entry]] = 1;
        if (block_tail_q[entry]) begin
          if (tails_on_line.exists(block_line_q[entry])) found_two_tails = 1'b1;
          tails_on_line[block_line_q[entry]] = 1;
        end
      end
    end
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (heads[entry]) begin
        if (heads_on_line.exists(line_q[entry])) found_two_heads = 1'b1;
        heads_on_line[line_q[entry]] = 1;
      end
      if (active_q[entry] && tail_q[entry]) begin
        if (tails_on_line.exists(line_q[entry])) found_two_tails = 1'b1;
        tails_on_line[line_q[entry]] = 1;
      end
      if (active_q[entry] && waiting_q[entry] && behind_block_q[entry]) begin
        if (!block_active_q[block_t'(prev_q[entry])] ||
            block_line_q[block_t'(prev_q[entry])] != line_q[entry]) begin
          found_bad_link = 1'b1;
        end
        if (block_successors[block_t'(prev_q[entry])] != 0) found_two_successors = 1'b1;
        block_successors[block_t'(prev_q[entry])] = 1;
      end else if (active_q[entry] && waiting_q[entry] && behind_victim_q[entry]) begin
        if (!victim_active_q[victim_t'(prev_q[entry])] ||
            victim_line_q[victim_t'(prev_q[entry])] != line_q[entry]) begin
          found_bad_link = 1'b1;
        end
        if (victim_successors[victim_t'(prev_q[entry])] != 0) found_two_successors = 1'b1;
        victim_successors[victim_t'(prev_q[entry])] = 1;
      end else if (active_q[entry] && waiting_q[entry]) begin
        trk_t prev;
        prev = trk_t'(prev_q[entry]);
        if (!active_q[prev] || line_q[prev] != line_q[entry] ||
            accepted_q[prev] >= accepted_q[entry]) begin
          found_bad_link = 1'b1;
        end
        if (successors[prev] != 0) found_two_successors = 1'b1;
        successors[prev] = 1;
      end
    end
    return {found_two_heads, found_two_tails, found_two_successors, found_bad_link};
  endfunction

  always_comb begin
    {two_heads, two_tails, two_successors, bad_link} = chain_faults();
  end

  one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_heads)
  else $error("hazard: two heads on one line");

  one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_tails)
  else $error("hazard: two tails on one line");

  one_successor :
  assert property (@(posedge clk) disable iff (!rst_n) !two_successors)
  else $error("hazard: two trackers linked behind one predecessor");

  chain_in_acceptance_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_link)
  else $error("hazard: a waiting tracker has no older active predecessor on its line");

  // Retire and allocation
  retire_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_haz_retire & ~heads & ~left_q) == '0)
  else $error("hazard: retire %0h of a tracker that is not a head", trk_haz_retire & ~heads);

  retire_after_head_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_haz_retire & ~head_given_q & ~left_q) == '0)
  else $error("hazard: retire before the head pulse");

  // Line cache actions
  line_t picked_line;

  assign picked_line = alloc_onehot[haz_alc_trk] ? ing_alloc_req_line : line_q[haz_alc_trk];

  one_cache_action :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(haz_alc_enqueue_valid && haz_alc_flush_valid))
  else $error("hazard: enqueue and flush in one cycle");

  cache_action_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (haz_alc_enqueue_valid || haz_alc_flush_valid) |-> alc_haz_ready)
  else $error("hazard: line cache action while the cache is not ready");

  enqueue_only_atomics :
  assert property (@(posedge clk) disable iff (!rst_n)
    haz_alc_enqueue_valid |-> atomic_q[haz_alc_trk])
  else $error("hazard: tracker %0d queued but is no atomic", haz_alc_trk);

  enqueue_reduce_granted_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    haz_alc_enqueue_valid && reduce_q[haz_alc_trk] |->
      granted_q[haz_alc_trk] && trk_haz_reduce_ready[haz_alc_trk] && !waiting_q[haz_alc_trk])
  else $error("hazard: reduction %0d queued without its DBID and operand", haz_alc_trk);

  flush_only_others :
  assert property (@(posedge clk) disable iff (!rst_n)
    haz_alc_flush_valid |-> !atomic_q[haz_alc_trk])
  else $error("hazard: atomic tracker %0d asked for a flush", haz_alc_trk);

  cache_action_on_cached_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    (haz_alc_enqueue_valid || haz_alc_flush_valid) |->
      alc_haz_tags[haz_alc_slot].valid && !alc_haz_tags[haz_alc_slot].flushing &&
      alc_haz_tags[haz_alc_slot].line == picked_line)
  else $error("hazard: line cache action on slot %0d, which does not hold the line",
              haz_alc_slot);

  flush_of_unpoisoned_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    haz_alc_flush_valid |-> !alc_haz_tags[haz_alc_slot].poisoned)
  else $error("hazard: flush of poisoned slot %0d", haz_alc_slot);

  // DBID grants
  trk_vec_t grant_new;
  trk_vec_t grant_behind_plain;
  trk_vec_t grant_out_of_order;

  assign grant_new = grant_pick | grant_step;

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_grant_order
    assign grant_behind_plain[entry] = grant_step[entry] &&
        |(prev_onehot_q[entry] & ~(atomic_q & granted_q));
    assign grant_out_of_order[entry] = active_q[entry] && waiting_q[entry] &&
        granted_q[entry] && !(|(prev_onehot_q[entry] & granted_q));
  end

  grant_only_waiting_reduction_or_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_pick & ~(reduce_q & active_q)) == '0 &&
    (grant_step & ~(atomic_q & active_q & waiting_q)) == '0)
  else $error("hazard: grant %0h to a tracker that may not take one", grant_new);

  grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_new & granted_q) == '0)
  else $error("hazard: second grant %0h", grant_new & granted_q);

  grant_on_open_line :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_new & ~cache_open) == '0)
  else $error("hazard: grant %0h on a line that is not open", grant_new & ~cache_open);

  no_grant_past_plain :
  assert property (@(posedge clk) disable iff (!rst_n) grant_behind_plain == '0)
  else $error("hazard: grant %0h past a request without its grant", grant_behind_plain);

  grants_in_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n) grant_out_of_order == '0)
  else $error("hazard: granted %0h behind a tracker without its grant", grant_out_of_order);

  // The tag compare ORs its hits without priority, so a line may sit in one tag only
  logic line_in_two_tags;

  always_comb begin
    line_in_two_tags = 1'b0;
    for (int first = 0; first < ALC_TAGS; first++) begin
      for (int second = first + 1; second < ALC_TAGS; second++) begin
        if (alc_haz_tags[first].valid && alc_haz_tags[second].valid &&
            alc_haz_tags[first].line == alc_haz_tags[second].line) begin
          line_in_two_tags = 1'b1;
        end
      end
    end
  end

  one_tag_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_in_two_tags)
  else $error("hazard: one line in two line cache tags");

  queued_left_chain :
  assert property (@(posedge clk) disable iff (!rst_n) (queued_q & ~active_q) == '0)
  else $error("hazard: queue move of a tracker outside any chain");

  alloc_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_alloc_valid |-> !active_q[ing_alloc_id] && !trk_haz_retire[ing_alloc_id])
  else $error("hazard: allocation of active tracker %0d", ing_alloc_id);

  // Victim entries
  victim_alloc_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_haz_alloc_valid |-> !victim_active_q[vic_haz_alloc_index])
  else $error("hazard: victim entry %0d moved in while active", vic_haz_alloc_index);

  victim_retire_of_active :
  assert property (@(posedge clk) disable iff (!rst_n) (vic_haz_retire & ~victim_active_q) == '0)
  else $error("hazard: retire %0h of an idle victim entry", vic_haz_retire & ~victim_active_q);

  // Line blocks
  block_pass_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_haz_pass_valid |-> !block_active_q[trk_haz_pass_block] && (trk_haz_retire != '0))
  else $error("hazard: line passed to line block %0d, which is active", trk_haz_pass_block);

  block_release_of_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_haz_block_release & ~block_active_q) == '0)
  else $error("hazard: release %0h of an idle line block", trk_haz_block_release & ~block_active_q);

  // Head pulses
  head_pulse_to_head :
  assert property (@(posedge clk) disable iff (!rst_n) (haz_trk_head & ~heads) == '0)
  else $error("hazard: head pulse %0h to a tracker that is not a head", haz_trk_head & ~heads);

  head_pulse_once :
  assert property (@(posedge clk) disable iff (!rst_n) (haz_trk_head & head_given_q) == '0)
  else $error("hazard: second head pulse %0h", haz_trk_head & head_given_q);

  every_head_pulsed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (heads & ~(head_given_q | haz_trk_head)) == '0)
  else $error("hazard: head %0h never pulsed", heads & ~(head_given_q | haz_trk_head));

endmodule
