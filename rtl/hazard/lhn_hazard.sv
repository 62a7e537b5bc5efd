// Line hazard CAM and per-line wait chains.
// Each allocation compares its line with the tail of every active chain in the
// allocation cycle. A hit links the new tracker behind that tail and a miss makes it
// the head of a new chain. A tracker that leaves its chain, by retiring or by moving
// into the atomic line cache queue, wakes the tracker linked behind it.
// A tracker that reaches the front of its line is checked against the line cache tags
// before it gets its head pulse: an atomic on a cached line goes to the op queue, any
// other request on a cached line asks for a flush and waits for the line to be dropped.
// A victim entry is the head of its line from the cycle after the directory moves it,
// and a request that finds no tracker tail on its line but an active victim entry
// waits behind that entry until it retires.

module lhn_hazard
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     ing_alloc_valid,
    input  trk_t     ing_alloc_id,
    input  req_t     ing_alloc_req,
    input  trk_vec_t trk_haz_retire,
    output trk_vec_t haz_trk_head,

    // victim entries
    input logic        vic_haz_alloc_valid,
    input victim_t     vic_haz_alloc_index,
    input line_t       vic_haz_alloc_line,
    input victim_vec_t vic_haz_retire,

    // atomic line cache
    input  alc_tag_t     [ ALC_TAGS-1:0] alc_haz_tags,
    input  alc_tag_vec_t                 alc_haz_drop,
    input  logic                         alc_haz_ready,
    output logic                         haz_alc_enqueue_valid,
    output logic                         haz_alc_flush_valid,
    output trk_t                         haz_alc_trk,
    output alc_slot_t                    haz_alc_slot,
    input  logic                         alc_haz_queued_valid,
    input  trk_t                         alc_haz_queued_trk,
    output trk_vec_t                     haz_trk_queued,
    output logic         [ALC_LINES-1:0] haz_alc_slot_busy
);

  // Chain state per tracker
  trk_vec_t       active_q;
  trk_vec_t       tail_q;
  trk_vec_t       waiting_q;
  trk_vec_t       atomic_q;
  trk_vec_t       bypass_q;
  trk_vec_t       check_q;
  trk_vec_t       alc_wait_q;
  alc_tag_index_t wait_tag_q     [TRACKERS];
  line_t          line_q         [TRACKERS];
  trk_t           prev_q         [TRACKERS];
  trk_vec_t       head_q;
  trk_vec_t       queued_q;

  line_t          alloc_line;
  logic           alloc_atomic;
  logic           alloc_bypass;
  trk_vec_t       alloc_onehot;
  trk_vec_t       tail_match;
  logic           tail_found;
  trk_vec_t       tail_onehot;
  trk_t           tail_index;
  trk_vec_t       install_leave;
  trk_vec_t       leave;
  trk_vec_t       wake;
  trk_vec_t       drop_wake;
  trk_vec_t       candidate;
  trk_vec_t       cache_hit;
  trk_vec_t       cache_flushing;
  alc_tag_index_t cache_tag      [TRACKERS];
  trk_vec_t       cache_want;
  logic           pick_found;
  trk_vec_t       pick_onehot;
  trk_t           pick_index;
  trk_vec_t       picked;
  trk_vec_t       head_next;
  trk_vec_t       check_next;
  trk_vec_t       alc_wait_set;
  trk_vec_t       enqueue_onehot;
  trk_vec_t       atomic_entry;
  logic           chain_update;

  // Victim entries
  victim_vec_t    victim_active_q;
  victim_vec_t    victim_tail_q;
  line_t          victim_line_q          [VICTIMS];
  trk_vec_t       behind_victim_q;
  victim_vec_t    victim_alloc_onehot;
  victim_vec_t    victim_match;
  logic           victim_found;
  victim_vec_t    victim_onehot;
  victim_t        victim_index;
  logic           link;
  victim_vec_t    victim_linked;

  assign alloc_line = ing_alloc_req.addr[ADDR_W-1:LINE_OFFSET_W];
  assign alloc_atomic = amo_request_valid(ing_alloc_req);
  assign alloc_bypass = ing_alloc_req.op == REQ_ATOMIC && !alloc_atomic;
  assign alloc_onehot = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign install_leave = alc_haz_queued_valid ? trk_vec_t'(1) << alc_haz_queued_trk : '0;
  assign leave = trk_haz_retire | queued_q | install_leave;

  // Tail CAM
  // A tail that leaves its chain in this cycle ends it, so the new tracker does not
  // link behind a tracker that is leaving.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_match
    assign tail_match[entry] = active_q[entry] && tail_q[entry] && !leave[entry] &&
        (line_q[entry] == alloc_line);
  end

  lhn_ffs #(
      .N(TRACKERS)
  ) u_tail_ffs (
      .in    (tail_match),
      .found (tail_found),
      .onehot(tail_onehot),
      .index (tail_index)
  );

  // Victim CAM, used only when no tracker tail matches
  for (genvar entry = 0; entry < VICTIMS; entry++) begin : gen_victim_match
    assign victim_match[entry] = victim_active_q[entry] && victim_tail_q[entry] &&
        !vic_haz_retire[entry] && (victim_line_q[entry] == alloc_line);
  end

  lhn_ffs #(
      .N(VICTIMS)
  ) u_victim_ffs (
      .in    (victim_match),
      .found (victim_found),
      .onehot(victim_onehot),
      .index (victim_index)
  );

  assign link = tail_found || victim_found;
  assign victim_linked = (ing_alloc_valid && !tail_found) ? victim_onehot : '0;
  assign victim_alloc_onehot = vic_haz_alloc_valid ? victim_vec_t'(1) << vic_haz_alloc_index : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_active_q <= '0;
      victim_tail_q   <= '0;
    end else begin
      victim_active_q <= (victim_active_q & ~vic_haz_retire) | victim_alloc_onehot;
      victim_tail_q   <= (victim_tail_q & ~vic_haz_retire & ~victim_linked) | victim_alloc_onehot;
    end
  end

  for (genvar entry = 0; entry < VICTIMS; entry++) begin : gen_victim
    always_ff @(posedge clk) begin
      if (victim_alloc_onehot[entry]) begin
        victim_line_q[entry] <= vic_haz_alloc_line;
      end
    end
  end

  // The tag index type reaches past the scratch row, so the drop vector is widened
  // to every index value.
  logic [2**ALC_TAG_W-1:0] drop_wide;

  assign drop_wide = (2 ** ALC_TAG_W)'(alc_haz_drop);

  // Trackers that reach the front of their line this cycle
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_wake
    assign wake[entry] = active_q[entry] && waiting_q[entry] && (behind_victim_q[entry] ?
        vic_haz_retire[victim_t'(prev_q[entry])] : leave[prev_q[entry]]);
    assign drop_wake[entry] = active_q[entry] && alc_wait_q[entry] &&
        drop_wide[wait_tag_q[entry]];
  end

  assign candidate = wake | check_q | (link ? '0 : alloc_onehot);

  // Line cache CAM
  // A new tracker compares the line it brings, the others the line they hold.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_cache
    line_t        entry_line;
    logic         entry_bypass;
    alc_tag_vec_t tag_hit;

    assign entry_line = alloc_onehot[entry] ? alloc_line : line_q[entry];
    assign entry_bypass = alloc_onehot[entry] ? alloc_bypass : bypass_q[entry];
    assign atomic_entry[entry] = alloc_onehot[entry] ? alloc_atomic : atomic_q[entry];

    for (genvar tag = 0; tag < ALC_TAGS; tag++) begin : gen_tag
      assign tag_hit[tag] = alc_haz_tags[tag].valid && alc_haz_tags[tag].line == entry_line;
    end

    always_comb begin
      cache_tag[entry]      = '0;
      cache_flushing[entry] = 1'b0;
      for (int tag = 0; tag < ALC_TAGS; tag++) begin
        if (tag_hit[tag]) begin
          cache_tag[entry]      = ALC_TAG_W'(tag);
          cache_flushing[entry] = alc_haz_tags[tag].flushing;
        end
      end
    end

    assign cache_hit[entry] = |tag_hit && !entry_bypass;
  end

  // Slots with requests still on their way, which the line cache must not evict
  always_comb begin
    haz_alc_slot_busy = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if ((active_q[entry] || alloc_onehot[entry]) && cache_hit[entry] &&
          cache_tag[entry] < ALC_TAG_W'(ALC_LINES)) begin
        haz_alc_slot_busy[cache_tag[entry][ALC_SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  // One line cache action per cycle, the others try again next cycle
  assign cache_want = candidate & cache_hit & ~cache_flushing;

  lhn_ffs #(
      .N(TRACKERS)
  ) u_pick_ffs (
      .in    (cache_want),
      .found (pick_found),
      .onehot(pick_onehot),
      .index (pick_index)
  );

  assign picked = alc_haz_ready ? pick_onehot : '0;
  assign head_next = candidate & ~cache_hit;
  assign check_next = (cache_want & ~picked) | drop_wake;
  assign alc_wait_set = (candidate & cache_hit & cache_flushing) | (picked & ~atomic_entry);
  assign enqueue_onehot = picked & atomic_entry;

  assign haz_alc_enqueue_valid = pick_found && alc_haz_ready && atomic_entry[pick_index];
  assign haz_alc_flush_valid = pick_found && alc_haz_ready && !atomic_entry[pick_index];
  assign haz_alc_trk = pick_index;
  assign haz_alc_slot = alc_slot_t'(cache_tag[pick_index]);

  // Chain flags
  assign chain_update = ing_alloc_valid || (leave != '0) || (candidate != '0) || (alc_wait_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= '0;
      tail_q     <= '0;
      waiting_q  <= '0;
      check_q    <= '0;
      alc_wait_q <= '0;
    end else if (chain_update) begin
      active_q <= (active_q & ~leave) | alloc_onehot;
      tail_q <= (tail_q & ~leave & ~(ing_alloc_valid ? tail_onehot : '0)) | alloc_onehot;
      waiting_q <= (waiting_q & ~wake & ~leave) | (link ? alloc_onehot : '0);
      check_q <= check_next & ~leave;
      alc_wait_q <= ((alc_wait_q & ~drop_wake) | alc_wait_set) & ~leave;
    end
  end

  // Line, kind and predecessor of a new entry, and the tag a waiter watches
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (alloc_onehot[entry]) begin
        line_q[entry]   <= alloc_line;
        prev_q[entry]   <= tail_found ? tail_index : trk_t'(victim_index);
        behind_victim_q[entry] <= !tail_found;
        atomic_q[entry] <= alloc_atomic;
        bypass_q[entry] <= alloc_bypass;
      end
      if (alc_wait_set[entry]) begin
        wait_tag_q[entry] <= cache_tag[entry];
      end
    end
  end

  // Head pulses and queue moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      queued_q <= '0;
    end else begin
      if ((head_q != '0) || (head_next != '0)) begin
        head_q <= head_next;
      end
      if ((queued_q != '0) || (enqueue_onehot != '0)) begin
        queued_q <= enqueue_onehot;
      end
    end
  end

  assign haz_trk_head   = head_q;
  assign haz_trk_queued = queued_q;

  // Only the line and the atomic fields of a request take part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_req;
  assign unused_req = ^{ing_alloc_req.src, ing_alloc_req.txn, ing_alloc_req.credit_used,
                        ing_alloc_req.amo_posted, ing_alloc_req.amo_operand};
  // verilator lint_on UNUSEDSIGNAL

endmodule
