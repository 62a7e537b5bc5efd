// Line hazard CAM and per-line wait chains.
// Each allocation compares its line with the tail of every active chain in the
// allocation cycle. A hit links the new tracker behind that tail and a miss makes it
// the head of a new chain. A tracker that leaves its chain, by retiring or by moving
// into the atomic line cache queue, wakes the tracker linked behind it.
// A tracker that reaches the front of its line is checked against the line cache tags
// before it gets its head pulse: an atomic on a cached line goes to the op queue, any
// other request on a cached line asks for a flush and waits for the line to be dropped.
// A new request that heads its line and finds its line cached takes that check in the
// next cycle from its registered line, so the line cache actions start from flops.
// A reduction gets its DBID (a grant) when everything ahead of it on an open cached line
// is an atomic, a sync request or a granted reduction. The front of a chain is granted
// through the line cache pick, and grants then step one tracker per cycle down the chain
// from the registered predecessor, so the DBIDs of a line leave in chain order.
// A victim entry is the head of its line from the cycle after the directory moves it,
// and a request that finds no tracker tail on its line but an active victim entry
// waits behind that entry until it retires.
// A line block is the head of its line from the cycle after its tracker retires and
// passes it the CompAck wait. The tracker linked behind that tracker, or a request
// that finds the line block as the tail of its line, waits until the block frees.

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

    // line blocks: retires that leave the line, the retire that passes it to a block,
    // and blocks that free
    input trk_vec_t   trk_haz_free,
    input logic       trk_haz_pass_valid,
    input block_t     trk_haz_pass_block,
    input line_t      trk_haz_pass_line,
    input block_vec_t trk_haz_block_release,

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
    output logic         [ALC_LINES-1:0] haz_alc_slot_busy,

    // line reductions: DBID decisions, operands in, and pinned slots
    input  trk_vec_t                     trk_haz_reduce_granted,
    input  trk_vec_t                     trk_haz_reduce_ready,
    output trk_vec_t                     haz_trk_reduce_grant,
    output logic         [ALC_LINES-1:0] haz_alc_slot_pinned
);

  // A waiting tracker's predecessor is a tracker, a victim entry or a line block, so the
  // link index is as wide as the widest of the three.
  localparam int VICTIM_W = $bits(victim_t);
  localparam int LINK_W = (TRK_W > VICTIM_W) ? ((TRK_W > BLOCK_W) ? TRK_W : BLOCK_W) :
      ((VICTIM_W > BLOCK_W) ? VICTIM_W : BLOCK_W);

  typedef logic [LINK_W-1:0] link_t;

  // Chain state per tracker
  trk_vec_t       active_q;
  trk_vec_t       tail_q;
  trk_vec_t       waiting_q;
  trk_vec_t       atomic_q;
  trk_vec_t       reduce_q;
  trk_vec_t       granted_q;
  trk_vec_t       head_run_q;
  trk_vec_t       bypass_q;
  trk_vec_t       check_q;
  trk_vec_t       alc_wait_q;
  alc_tag_index_t wait_tag_q          [TRACKERS];
  line_t          line_q              [TRACKERS];
  link_t          prev_q              [TRACKERS];
  trk_vec_t       prev_onehot_q       [TRACKERS];
  trk_vec_t       head_q;
  trk_vec_t       queued_q;

  line_t          alloc_line;
  logic           alloc_atomic;
  logic           alloc_reduce;
  logic           alloc_bypass;
  trk_vec_t       alloc_onehot;
  alc_tag_vec_t   alloc_tag_hit;
  logic           alloc_cache_hit;
  trk_vec_t       alloc_head;
  trk_vec_t       alloc_check;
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
  trk_vec_t       cache_dropping;
  trk_vec_t       cache_poisoned;
  trk_vec_t       cache_open;
  trk_vec_t       cache_closed;
  alc_tag_index_t cache_tag           [TRACKERS];
  alc_tag_vec_t   cache_tag_hit       [TRACKERS];
  trk_vec_t       front;
  trk_vec_t       step_kind;
  trk_vec_t       stepping;
  trk_vec_t       want_enqueue;
  trk_vec_t       want_grant;
  trk_vec_t       want_flush;
  trk_vec_t       reduce_enqueue_want;
  trk_vec_t       candidate_want;
  trk_vec_t       cache_want;
  logic           pick_found;
  trk_vec_t       pick_onehot;
  trk_t           pick_index;
  trk_vec_t       picked;
  trk_vec_t       head_next;
  trk_vec_t       check_next;
  trk_vec_t       alc_wait_set;
  trk_vec_t       enqueue_onehot;
  trk_vec_t       enqueue_kind;
  trk_vec_t       grant_kind;
  trk_vec_t       grant_pick;
  trk_vec_t       grant_step;
  trk_vec_t       grant_report_q;
  logic           chain_update;

  // Victim entries
  victim_vec_t    victim_active_q;
  victim_vec_t    victim_tail_q;
  line_t          victim_line_q       [ VICTIMS];
  trk_vec_t       behind_victim_q;
  victim_vec_t    victim_alloc_onehot;
  victim_vec_t    victim_match;
  logic           victim_found;
  victim_vec_t    victim_onehot;
  victim_t        victim_index;
  logic           link;
  victim_vec_t    victim_linked;

  // Line blocks
  block_vec_t     block_active_q;
  block_vec_t     block_tail_q;
  line_t          block_line_q        [LINE_BLOCKS];
  trk_vec_t       behind_block_q;
  trk_vec_t       leave_wake;
  trk_vec_t       pass_onehot;
  logic           pass_tail;
  logic           pass_match;
  block_vec_t     pass_block_onehot;
  block_vec_t     block_match;
  logic           block_found;
  block_vec_t     block_onehot;
  block_t         block_index;
  logic           behind_new_block;
  block_t         link_block;
  block_vec_t     block_linked;
  trk_vec_t       repoint;

  assign alloc_line = ing_alloc_req.addr[ADDR_W-1:LINE_OFFSET_W];
  assign alloc_atomic = amo_request_valid(ing_alloc_req);
  assign alloc_reduce = alloc_atomic && ing_alloc_req.op == REQ_REDUCE;
  assign alloc_bypass = req_is_amo(ing_alloc_req.op) && !alloc_atomic;
  assign alloc_onehot = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign install_leave = alc_haz_queued_valid ? trk_vec_t'(1) << alc_haz_queued_trk : '0;
  assign leave = trk_haz_retire | queued_q | install_leave;
  // A tracker that passes its line to a line block leaves without waking its successor.
  assign leave_wake = trk_haz_free | queued_q | install_leave;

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

  // Line block CAM, used only when no tracker tail matches. The block that a tracker
  // passes its line to in this cycle is matched from the passed line.
  assign pass_onehot = trk_haz_pass_valid ? trk_haz_retire : '0;
  assign pass_tail = |(pass_onehot & tail_q);
  assign pass_block_onehot = trk_haz_pass_valid ? block_vec_t'(1) << trk_haz_pass_block : '0;
  assign pass_match = trk_haz_pass_valid && pass_tail && trk_haz_pass_line == alloc_line;

  for (genvar entry = 0; entry < LINE_BLOCKS; entry++) begin : gen_block_match
    assign block_match[entry] = block_active_q[entry] && block_tail_q[entry] &&
        !trk_haz_block_release[entry] && (block_line_q[entry] == alloc_line);
  end

  lhn_ffs #(
      .N(LINE_BLOCKS)
  ) u_block_ffs (
      .in    (block_match),
      .found (block_found),
      .onehot(block_onehot),
      .index (block_index)
  );

  assign behind_new_block = !tail_found && (block_found || pass_match);
  assign link_block = block_found ? block_index : trk_haz_pass_block;
  assign link = tail_found || victim_found || block_found || pass_match;
  assign victim_linked = (ing_alloc_valid && !tail_found && !block_found && !pass_match) ?
      victim_onehot : '0;
  assign block_linked = (ing_alloc_valid && !tail_found) ?
      (block_found ? block_onehot : (pass_match ? pass_block_onehot : '0)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_active_q <= '0;
      block_tail_q   <= '0;
    end else begin
      block_active_q <= (block_active_q & ~trk_haz_block_release) | pass_block_onehot;
      block_tail_q   <= ((block_tail_q & ~trk_haz_block_release) |
                         (pass_tail ? pass_block_onehot : '0)) & ~block_linked;
    end
  end

  for (genvar entry = 0; entry < LINE_BLOCKS; entry++) begin : gen_block
    always_ff @(posedge clk) begin
      if (pass_block_onehot[entry]) begin
        block_line_q[entry] <= trk_haz_pass_line;
      end
    end
  end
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
  // The tracker predecessor is also kept one-hot, so a wake is an AND-OR of the leave
  // vector instead of a wide mux behind the index, which starts the line cache pick.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_wake
    logic other_done;

    // a victim entry or line block ahead, from flops only
    assign other_done = behind_block_q[entry] ? trk_haz_block_release[block_t'(prev_q[entry])] :
        vic_haz_retire[victim_t'(prev_q[entry])];
    assign wake[entry] = active_q[entry] && waiting_q[entry] &&
        ((behind_victim_q[entry] || behind_block_q[entry]) ? other_done :
        |(prev_onehot_q[entry] & leave_wake));
    // the successor of a tracker that passes its line to a line block waits for the block
    assign repoint[entry] = active_q[entry] && waiting_q[entry] && !behind_victim_q[entry] &&
        !behind_block_q[entry] && |(prev_onehot_q[entry] & pass_onehot);
    assign drop_wake[entry] = active_q[entry] && alc_wait_q[entry] && drop_wide[wait_tag_q[entry]];
  end

  assign candidate = wake | check_q;

  // New request on its line
  // A new chain head whose line misses every tag gets its head pulse at once. One that
  // hits a tag is checked again in the next cycle, against the tags of that cycle, so a
  // drop, an eviction or a flush in between is seen before it acts.
  for (genvar tag = 0; tag < ALC_TAGS; tag++) begin : gen_alloc_tag
    assign alloc_tag_hit[tag] = alc_haz_tags[tag].valid && alc_haz_tags[tag].line == alloc_line;
  end

  assign alloc_cache_hit = |alloc_tag_hit && !alloc_bypass;
  assign alloc_head = (link || alloc_cache_hit) ? '0 : alloc_onehot;
  assign alloc_check = (link || !alloc_cache_hit) ? '0 : alloc_onehot;

  // Line cache CAM on the registered lines of the candidates
  // A line sits in at most one tag, because a line is installed only by the head of an
  // uncached line, so the tag index and state are ORed from the hits without priority.
  alc_tag_vec_t tag_flushing;
  alc_tag_vec_t tag_poisoned;

  for (genvar tag = 0; tag < ALC_TAGS; tag++) begin : gen_tag_flushing
    assign tag_flushing[tag] = alc_haz_tags[tag].flushing;
    assign tag_poisoned[tag] = alc_haz_tags[tag].poisoned;
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_cache
    alc_tag_vec_t tag_hit;

    for (genvar tag = 0; tag < ALC_TAGS; tag++) begin : gen_tag
      assign tag_hit[tag] = alc_haz_tags[tag].valid && alc_haz_tags[tag].line == line_q[entry];
    end

    always_comb begin
      cache_tag[entry] = '0;
      for (int tag = 0; tag < ALC_TAGS; tag++) begin
        cache_tag[entry] |= tag_hit[tag] ? ALC_TAG_W'(tag) : '0;
      end
    end

    assign cache_flushing[entry] = |(tag_hit & tag_flushing);
    assign cache_poisoned[entry] = |(tag_hit & tag_poisoned);
    assign cache_tag_hit[entry] = tag_hit;

    assign cache_hit[entry] = |tag_hit && !bypass_q[entry];
    assign cache_dropping[entry] = drop_wide[cache_tag[entry]];
  end

  // Slots with requests still on their way, which the line cache must not evict.
  // A request in its allocation cycle is left out to keep the ingress decode off the
  // eviction choice. Should its slot be evicted in that cycle, its check in the next
  // cycle finds the line being evicted and waits for the drop.
  always_comb begin
    haz_alc_slot_busy = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (active_q[entry] && cache_hit[entry] && cache_tag[entry] < ALC_TAG_W'(ALC_LINES)) begin
        haz_alc_slot_busy[cache_tag[entry][ALC_SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  // What a candidate at the front of its line wants from the line cache
  // An atomic or sync request also joins the queue of a poisoned line, because waiting
  // for the drop would deadlock against a pinned reduction behind it. A granted
  // reduction is no candidate: it stays at the front until its operand is in.
  // A waiting tracker whose predecessor holds its grant is granted by the step below,
  // also when it reaches the front in this cycle, so the pick leaves it alone then.
  // Every term but the wake comes from flops and the tag compare, so the wake only
  // gates the finished wants on their way into the pick.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_step_kind
    assign step_kind[entry] = active_q[entry] && waiting_q[entry] && atomic_q[entry] &&
        !granted_q[entry] && !behind_victim_q[entry] && !behind_block_q[entry] &&
        |(prev_onehot_q[entry] & granted_q);
  end

  assign cache_open = cache_hit & ~cache_flushing & ~cache_poisoned;
  assign front = active_q & ~waiting_q;
  assign enqueue_kind = (atomic_q & ~reduce_q) | (reduce_q & granted_q);
  assign grant_kind = reduce_q & ~granted_q;
  assign stepping = step_kind & cache_open;
  assign want_enqueue = cache_hit & ~cache_flushing & atomic_q & ~reduce_q;
  assign want_grant = cache_open & grant_kind & ~stepping;
  assign want_flush = cache_open & ~atomic_q;
  assign reduce_enqueue_want = front & reduce_q & granted_q & trk_haz_reduce_ready &
      cache_hit & ~queued_q;
  assign candidate_want = candidate & (want_enqueue | want_grant | want_flush);

  // One line cache action per cycle, the others try again next cycle
  assign cache_want = candidate_want | reduce_enqueue_want;

  // Lowest wanting tracker, found in groups of eight to keep the pick shallow. Builds
  // of fewer than 16 trackers split them into two groups.
  localparam int PICK_GROUP = (TRACKERS >= 16) ? 8 : TRACKERS / 2;
  localparam int PICK_GROUP_W = $clog2(PICK_GROUP);
  localparam int PICK_GROUPS = TRACKERS / PICK_GROUP;
  localparam int PICK_GROUPS_W = TRK_W - PICK_GROUP_W;

  logic [  PICK_GROUPS-1:0]                   group_want;
  logic [  PICK_GROUPS-1:0]                   group_onehot;
  logic [PICK_GROUPS_W-1:0]                   group_index;
  logic [  PICK_GROUPS-1:0][  PICK_GROUP-1:0] member_onehot;
  logic [  PICK_GROUPS-1:0][PICK_GROUP_W-1:0] member_index;
  logic [ PICK_GROUP_W-1:0]                   pick_member;

  if (TRACKERS < 4 || 2 ** TRK_W != TRACKERS || PICK_GROUPS * PICK_GROUP != TRACKERS ||
      2 ** PICK_GROUPS_W != PICK_GROUPS) begin : gen_pick_size
    $error("lhn_hazard: the pick needs a power of two of at least 4 trackers");
  end

  for (genvar group = 0; group < PICK_GROUPS; group++) begin : gen_pick_group
    lhn_ffs #(
        .N(PICK_GROUP)
    ) u_member_ffs (
        .in    (cache_want[group*PICK_GROUP+:PICK_GROUP]),
        .found (group_want[group]),
        .onehot(member_onehot[group]),
        .index (member_index[group])
    );

    assign pick_onehot[group*PICK_GROUP+:PICK_GROUP] =
        group_onehot[group] ? member_onehot[group] : '0;
  end

  lhn_ffs #(
      .N(PICK_GROUPS)
  ) u_group_ffs (
      .in    (group_want),
      .found (pick_found),
      .onehot(group_onehot),
      .index (group_index)
  );

  always_comb begin
    pick_member = '0;
    for (int group = 0; group < PICK_GROUPS; group++) begin
      pick_member |= group_onehot[group] ? member_index[group] : '0;
    end
  end

  assign pick_index = {group_index, pick_member};

  // A candidate that finds its line flushing waits for the drop. If the drop comes in
  // this very cycle, the waiter would miss it, so it checks again in the next cycle.
  // A reduction without its DBID and a plain request also wait for a poisoned line to
  // be dropped.
  assign cache_closed = candidate & ~(reduce_q & granted_q) & cache_hit & ~candidate_want &
      ~stepping;
  assign picked = alc_haz_ready ? pick_onehot : '0;
  assign head_next = (candidate & ~(reduce_q & granted_q) & ~cache_hit) | alloc_head;
  assign check_next = (candidate_want & ~picked) | (cache_closed & cache_dropping) | drop_wake |
      alloc_check;
  assign alc_wait_set = (cache_closed & ~cache_dropping) | (picked & ~atomic_q);
  assign enqueue_onehot = picked & enqueue_kind;
  assign grant_pick = picked & grant_kind;

  // Pick outputs from the one-hot pick, in parallel with its index
  logic      pick_atomic;
  logic      pick_enqueue;
  alc_slot_t pick_slot;

  always_comb begin
    pick_slot = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      pick_slot |= pick_onehot[entry] ? alc_slot_t'(cache_tag[entry]) : '0;
    end
  end

  assign pick_atomic = |(pick_onehot & atomic_q);
  assign pick_enqueue = |(pick_onehot & enqueue_kind);

  assign haz_alc_enqueue_valid = pick_found && alc_haz_ready && pick_enqueue;
  assign haz_alc_flush_valid = pick_found && alc_haz_ready && !pick_atomic;
  assign haz_alc_trk = pick_index;
  assign haz_alc_slot = pick_slot;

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
        line_q[entry] <= alloc_line;
        prev_q[entry] <= tail_found ? link_t'(tail_index) :
            behind_new_block ? link_t'(link_block) : link_t'(victim_index);
        prev_onehot_q[entry] <= tail_onehot;
        behind_victim_q[entry] <= !tail_found && !behind_new_block;
        behind_block_q[entry] <= behind_new_block;
        atomic_q[entry] <= alloc_atomic;
        reduce_q[entry] <= alloc_reduce;
        bypass_q[entry] <= alloc_bypass;
      end else if (repoint[entry]) begin
        prev_q[entry] <= link_t'(trk_haz_pass_block);
        prev_onehot_q[entry] <= '0;
        behind_block_q[entry] <= 1'b1;
      end
      if (alc_wait_set[entry]) begin
        wait_tag_q[entry] <= cache_tag[entry];
      end
    end
  end

  // DBID grants
  // A waiting atomic, sync request or reduction is granted one cycle after its tracker
  // predecessor, from the registered one-hot link and grant flags, so the step stays
  // off the pick.
  assign grant_step = stepping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q      <= '0;
      head_run_q     <= '0;
      grant_report_q <= '0;
    end else begin
      granted_q <= (granted_q | grant_pick | grant_step | trk_haz_reduce_granted) & ~leave &
          ~alloc_onehot;
      head_run_q <= (head_run_q & ~leave & ~alloc_onehot) | head_next;
      grant_report_q <= (grant_pick | grant_step) & reduce_q;
    end
  end

  assign haz_trk_reduce_grant = grant_report_q;

  // Pinned slots
  // A reduction pins its slot from the cycle its DBID is decided, and a head reduction
  // from its install, which is when its line first hits a tag. Same-cycle grants are
  // included so that the victim choice never takes a slot that is being pinned.
  // The pick's grant is the late term, so it is ORed in last.
  trk_vec_t             pin_entry;
  logic [ALC_LINES-1:0] pin_held;
  logic [ALC_LINES-1:0] pin_picked;

  assign pin_entry = active_q & reduce_q & (granted_q | head_run_q | grant_step);

  always_comb begin
    pin_held   = '0;
    pin_picked = '0;
    for (int slot = 0; slot < ALC_LINES; slot++) begin
      for (int entry = 0; entry < TRACKERS; entry++) begin
        pin_held[slot] |= pin_entry[entry] && cache_tag_hit[entry][slot];
        pin_picked[slot] |= pick_onehot[entry] && grant_kind[entry] && cache_tag_hit[entry][slot];
      end
    end
  end

  assign haz_alc_slot_pinned = pin_held | (alc_haz_ready ? pin_picked : '0);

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
