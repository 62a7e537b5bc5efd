// Proof harness for the order of reduction DBID grants in the hazard unit

module lhn_hazard_grant_formal
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
#(
    // Requests use the lines 0 to 2**LINE_BITS-1 of the slice
    parameter int LINE_BITS = LINE_W
) (
    input logic clk,
    input logic rst_n,

    input logic                       alloc_valid,
    input trk_t                       alloc_id,
    input req_op_e                    alloc_op,
    input amo_op_e                    alloc_amo_op,
    input logic                       alloc_amo_size64,
    input logic                       alloc_amo_posted,
    input logic       [LINE_BITS-1:0] alloc_line,
    input logic       [          5:0] alloc_offset,
    input trk_vec_t                   retire,
    input logic                       pass_valid,
    input block_t                     pass_block,
    input block_vec_t                 block_release,

    input logic                        vic_alloc_valid,
    input victim_t                     vic_alloc_index,
    input logic        [LINE_BITS-1:0] vic_alloc_line,
    input victim_vec_t                 vic_retire,

    input logic         [ALC_TAGS-1:0]                tag_valid,
    input logic         [ALC_TAGS-1:0]                tag_flushing,
    input logic         [ALC_TAGS-1:0]                tag_poisoned,
    input logic         [ALC_TAGS-1:0][LINE_BITS-1:0] tag_line,
    input alc_tag_vec_t                               alc_drop,
    input logic                                       alc_ready,
    input logic                                       install_valid,
    input trk_t                                       install_trk,

    input trk_vec_t reduce_granted,
    input trk_vec_t reduce_ready
);

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Request
  req_t request;

  always_comb begin
    request            = '0;
    request.op         = alloc_op;
    request.amo_op     = alloc_amo_op;
    request.amo_size64 = alloc_amo_size64;
    request.amo_posted = alloc_amo_posted;
    request.addr       = addr_t'({line_t'(alloc_line), alloc_offset});
  end

  alc_tag_t [ALC_TAGS-1:0] tags;

  for (genvar tag = 0; tag < ALC_TAGS; tag++) begin : gen_tags
    assign tags[tag] = '{
            valid: tag_valid[tag],
            flushing: tag_flushing[tag],
            poisoned: tag_poisoned[tag],
            line: line_t'(tag_line[tag])
        };
  end

  trk_vec_t                  haz_trk_head;
  trk_vec_t                  free;
  logic      [LINE_BITS-1:0] pass_line;
  trk_vec_t                  haz_trk_queued;
  trk_vec_t                  reduce_grant;
  // verilator lint_off UNUSEDSIGNAL
  logic                      enqueue_valid;
  logic                      flush_valid;
  trk_t                      alc_trk;
  alc_slot_t                 alc_slot;
  logic      [ALC_LINES-1:0] slot_busy;
  logic      [ALC_LINES-1:0] slot_pinned;
  // verilator lint_on UNUSEDSIGNAL

  lhn_hazard u_hazard (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_alloc_valid       (alloc_valid),
      .ing_alloc_id          (alloc_id),
      .ing_alloc_req         (request),
      .trk_haz_retire        (retire),
      .haz_trk_head          (haz_trk_head),
      .trk_haz_free          (free),
      .trk_haz_pass_valid    (pass_valid),
      .trk_haz_pass_block    (pass_block),
      .trk_haz_pass_line     (line_t'(pass_line)),
      .trk_haz_block_release (block_release),
      .vic_haz_alloc_valid   (vic_alloc_valid),
      .vic_haz_alloc_index   (vic_alloc_index),
      .vic_haz_alloc_line    (line_t'(vic_alloc_line)),
      .vic_haz_retire        (vic_retire),
      .alc_haz_tags          (tags),
      .alc_haz_drop          (alc_drop),
      .alc_haz_ready         (alc_ready),
      .haz_alc_enqueue_valid (enqueue_valid),
      .haz_alc_flush_valid   (flush_valid),
      .haz_alc_trk           (alc_trk),
      .haz_alc_slot          (alc_slot),
      .alc_haz_queued_valid  (install_valid),
      .alc_haz_queued_trk    (install_trk),
      .haz_trk_queued        (haz_trk_queued),
      .haz_alc_slot_busy     (slot_busy),
      .trk_haz_reduce_granted(reduce_granted),
      .trk_haz_reduce_ready  (reduce_ready),
      .haz_trk_reduce_grant  (reduce_grant),
      .haz_alc_slot_pinned   (slot_pinned)
  );

  // Grant order, as the checker keeps it
  trk_vec_t plain_ahead;
  trk_vec_t reduce_ahead;
  trk_vec_t plain_q;
  trk_vec_t reduce_q;
  trk_vec_t granted_q;

  lhn_hazard_grant_order u_order (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_alloc_valid       (alloc_valid),
      .ing_alloc_id          (alloc_id),
      .ing_alloc_req         (request),
      .trk_haz_retire        (retire),
      .trk_haz_pass_valid    (pass_valid),
      .trk_haz_pass_block    (pass_block),
      .trk_haz_pass_line     (line_t'(pass_line)),
      .trk_haz_block_release (block_release),
      .alc_haz_queued_valid  (install_valid),
      .alc_haz_queued_trk    (install_trk),
      .haz_trk_queued        (haz_trk_queued),
      .trk_haz_reduce_granted(reduce_granted),
      .haz_trk_reduce_grant  (reduce_grant),
      .plain_ahead           (plain_ahead),
      .reduce_ahead          (reduce_ahead),
      .plain_q               (plain_q),
      .reduce_q              (reduce_q),
      .granted_q             (granted_q)
  );

  // Trackers as the rest of the block sees them
  trk_vec_t                 busy_q;
  trk_vec_t                 headed_q;
  trk_vec_t                 queued_q;
  trk_vec_t                 atomic_q;
  logic     [LINE_BITS-1:0] line_q         [TRACKERS];
  trk_vec_t                 alloc_onehot;
  trk_vec_t                 install_onehot;

  assign alloc_onehot   = alloc_valid ? trk_vec_t'(1) << alloc_id : '0;
  assign install_onehot = install_valid ? trk_vec_t'(1) << install_trk : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      headed_q <= '0;
      queued_q <= '0;
    end else begin
      busy_q <= (busy_q & ~retire) | alloc_onehot;
      headed_q <= (headed_q | haz_trk_head) & ~retire & ~install_onehot & ~haz_trk_queued &
          ~alloc_onehot;
      queued_q <= (queued_q | haz_trk_queued | install_onehot) & ~retire & ~alloc_onehot;
    end
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (alloc_onehot[entry]) begin
        line_q[entry]   <= alloc_line;
        atomic_q[entry] <= amo_request_valid(request);
      end
    end
  end

  // The ingress allocates a free tracker and drops reserved opcodes. A tracker retires
  // once it has headed its line or left it for the line cache, and only a head atomic
  // that is no reduction installs its line and leaves its chain.
  always_comb begin
    assume (!alloc_valid || (!busy_q[alloc_id] && alloc_op <= REQ_REDUCE));
    assume ((retire & ~(busy_q & (headed_q | queued_q))) == '0);
    assume (!install_valid || (headed_q[install_trk] && atomic_q[install_trk] &&
                               !reduce_q[install_trk] && !retire[install_trk]));
  end

  // Reductions
  // A head reduction decides its own DBID once, while it heads its line, and a
  // reduction reports its operand in only once it holds its DBID. A reduction retires
  // after it has left for the line cache, except a head reduction whose merged line is
  // poisoned, which retires without a DBID.
  always_comb begin
    assume ((retire & reduce_q & ~(queued_q | (headed_q & ~granted_q))) == '0);
    assume ((reduce_granted & ~(busy_q & headed_q & reduce_q & ~granted_q & ~retire)) == '0);
    assume ((reduce_ready & ~(busy_q & reduce_q & granted_q)) == '0);
  end

  // Line blocks
  // A retire passes its line to a line block only from a plain request that heads its
  // line, one retire at a time, and the block is free until then. Such a retire does
  // not free the tracker's place in its chain. A block is released only while it
  // waits.
  block_vec_t                 block_busy_q;
  logic       [LINE_BITS-1:0] block_line_q [LINE_BLOCKS];
  block_vec_t                 pass_onehot;

  assign pass_onehot = pass_valid ? block_vec_t'(1) << pass_block : '0;
  assign free        = pass_valid ? '0 : retire;

  always_comb begin
    pass_line = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      pass_line |= retire[entry] ? line_q[entry] : '0;
    end
  end

  always_comb begin
    assume (!pass_valid || (retire != '0 && (retire & (retire - 1)) == '0 &&
                            (retire & ~(headed_q & plain_q)) == '0));
    assume (!pass_valid || !block_busy_q[pass_block]);
    assume ((block_release & ~block_busy_q) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_busy_q <= '0;
    end else begin
      block_busy_q <= (block_busy_q & ~block_release) | pass_onehot;
    end
  end

  for (genvar block = 0; block < LINE_BLOCKS; block++) begin : gen_block
    always_ff @(posedge clk) begin
      if (pass_onehot[block]) begin
        block_line_q[block] <= pass_line;
      end
    end
  end

  // Victim entries
  // A line held by a victim entry or a line block is not moved into a second victim
  // entry, and a line in a victim entry is not passed to a line block.
  victim_vec_t                 vic_busy_q;
  victim_vec_t                 vic_alloc_onehot;
  logic        [LINE_BITS-1:0] vic_line_q       [VICTIMS];

  assign vic_alloc_onehot = vic_alloc_valid ? victim_vec_t'(1) << vic_alloc_index : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_busy_q <= '0;
    end else begin
      vic_busy_q <= (vic_busy_q & ~vic_retire) | vic_alloc_onehot;
    end
  end

  for (genvar victim = 0; victim < VICTIMS; victim++) begin : gen_victim
    always_ff @(posedge clk) begin
      if (vic_alloc_onehot[victim]) begin
        vic_line_q[victim] <= vic_alloc_line;
      end
    end
  end

  always_comb begin
    assume (!vic_alloc_valid || !vic_busy_q[vic_alloc_index]);
    assume ((vic_retire & ~vic_busy_q) == '0);
    assume (!(vic_alloc_valid && pass_valid && vic_alloc_line == pass_line));
    for (int victim = 0; victim < VICTIMS; victim++) begin
      assume (!(vic_alloc_valid && vic_busy_q[victim] && vic_line_q[victim] == vic_alloc_line));
      assume (!(pass_valid && vic_busy_q[victim] && vic_line_q[victim] == pass_line));
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      assume (!(vic_alloc_valid && block_busy_q[block] && block_line_q[block] == vic_alloc_line));
    end
  end

  // A line sits in at most one line cache tag
  always_comb begin
    for (int first = 0; first < ALC_TAGS; first++) begin
      for (int second = first + 1; second < ALC_TAGS; second++) begin
        assume (!(tag_valid[first] && tag_valid[second] && tag_line[first] == tag_line[second]));
      end
    end
  end

  // Properties
  // The unit reports a grant in the cycle after it decides it, so the grant is checked
  // against the order of the cycle before.
  trk_vec_t plain_ahead_q;
  trk_vec_t reduce_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_ahead_q  <= '0;
      reduce_ahead_q <= '0;
    end else begin
      plain_ahead_q  <= plain_ahead;
      reduce_ahead_q <= reduce_ahead;
    end
  end

  always_comb begin
    if (rst_n) begin
      grant_not_past_plain : assert ((reduce_grant & plain_ahead_q) == '0);
      grant_in_chain_order : assert ((reduce_grant & reduce_ahead_q) == '0);
      grant_once : assert ((reduce_grant & ~(reduce_q & ~granted_q)) == '0);
    end
  end

  // Invariants
  // They tie the unit's chains, victim entries and line blocks to the order kept by
  // lhn_hazard_grant_order, and make the grant properties inductive at depth 1.
  trk_vec_t        active;
  trk_vec_t        front;
  logic            others_kept;
  logic            kinds_kept;
  logic            flags_placed;
  logic     [12:0] flags_ok;
  logic            ahead_ordered;
  logic            links_kept;
  logic            tails_kept;
  logic            grants_kept;

  assign active = u_hazard.active_q;
  assign front  = u_hazard.active_q & ~u_hazard.waiting_q;

  always_comb begin
    // victim entries and line blocks as the harness moved them, one of each per line
    others_kept = u_hazard.victim_active_q == vic_busy_q &&
        (u_hazard.victim_tail_q & ~vic_busy_q) == '0 &&
        u_hazard.block_active_q == block_busy_q && u_order.block_active_q == block_busy_q &&
        (u_hazard.block_tail_q & ~block_busy_q) == '0;
    for (int victim = 0; victim < VICTIMS; victim++) begin
      if (vic_busy_q[victim] && u_hazard.victim_line_q[victim] != line_t'(vic_line_q[victim])) begin
        others_kept = 1'b0;
      end
      for (int block = 0; block < LINE_BLOCKS; block++) begin
        if (vic_busy_q[victim] && block_busy_q[block] &&
            vic_line_q[victim] == block_line_q[block]) begin
          others_kept = 1'b0;
        end
      end
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      if (block_busy_q[block] && (u_hazard.block_line_q[block] != line_t'(block_line_q[block]) ||
                                  u_order.block_line_q[block] != line_t'(block_line_q[block]))) begin
        others_kept = 1'b0;
      end
      for (int other = block + 1; other < LINE_BLOCKS; other++) begin
        if (block_busy_q[block] && block_busy_q[other] &&
            block_line_q[block] == block_line_q[other]) begin
          others_kept = 1'b0;
        end
      end
    end

    // the unit and the order agree on every request in a chain
    kinds_kept = active == u_order.chained_q && (active & ~busy_q) == '0 &&
        (active & reduce_q & plain_q) == '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (active[entry] && !(u_hazard.line_q[entry] == u_order.line_q[entry] &&
                             u_order.line_q[entry] == line_t'(line_q[entry]) &&
                             u_hazard.atomic_q[entry] == !plain_q[entry] &&
                             atomic_q[entry] == !plain_q[entry] &&
                             u_hazard.reduce_q[entry] == reduce_q[entry])) begin
        kinds_kept = 1'b0;
      end
    end

    // heads, checks, line cache waits and queue moves sit at the front of a chain
    flags_ok = {
      (headed_q & ~(front & ~u_hazard.check_q & ~u_hazard.alc_wait_q)) == '0,
      (u_hazard.head_q & ~(front & ~u_hazard.check_q & ~u_hazard.alc_wait_q)) == '0,
      ((u_hazard.check_q | u_hazard.alc_wait_q) & ~front) == '0,
      (u_hazard.check_q & u_hazard.alc_wait_q) == '0,
      (u_hazard.queued_q & ~(front & ~u_hazard.check_q & ~u_hazard.alc_wait_q &
                             ~u_hazard.head_q)) == '0,
      (u_hazard.head_q & headed_q) == '0,
      (u_hazard.queued_q & headed_q & ~(reduce_q & u_hazard.granted_q)) == '0,
      (queued_q & (active | ~busy_q)) == '0,
      (headed_q & ~busy_q) == '0,
      (u_hazard.tail_q & ~active) == '0,
      (u_hazard.waiting_q & ~active) == '0,
      ((u_hazard.check_q | u_hazard.alc_wait_q) & reduce_q & u_hazard.granted_q) == '0,
      (u_hazard.waiting_q & u_hazard.behind_victim_q & u_hazard.behind_block_q) == '0
    };
    flags_placed = &flags_ok;

    // what is ahead of a tracker is a strict order on its line
    ahead_ordered = 1'b1;
    links_kept = 1'b1;
    tails_kept = 1'b1;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (active[entry]) begin
        trk_vec_t   ahead;
        block_vec_t blocks;
        block_vec_t line_blocks;
        logic       tail_seen;

        ahead  = u_order.ahead_q[entry];
        blocks = u_order.blocks_ahead_q[entry];
        if (ahead[entry] || (ahead & ~active) != '0) ahead_ordered = 1'b0;
        if (front[entry] && (ahead != '0 || blocks != '0)) ahead_ordered = 1'b0;
        for (int other = 0; other < TRACKERS; other++) begin
          if (ahead[other] && (u_order.line_q[other] != u_order.line_q[entry] ||
                               u_order.ahead_q[other][entry] ||
                               (u_order.ahead_q[other] & ~ahead) != '0)) begin
            ahead_ordered = 1'b0;
          end
        end
        line_blocks = '0;
        for (int block = 0; block < LINE_BLOCKS; block++) begin
          line_blocks[block] = block_busy_q[block] &&
              line_t'(block_line_q[block]) == u_order.line_q[entry];
        end
        if ((blocks & ~line_blocks) != '0) ahead_ordered = 1'b0;

        // a waiting tracker waits for the last tracker ahead of it, or for the victim
        // entry or line block of its line with nothing else ahead
        if (u_hazard.waiting_q[entry]) begin
          trk_vec_t prev;

          prev = u_hazard.prev_onehot_q[entry];
          if (u_hazard.behind_victim_q[entry]) begin
            if (ahead != '0 || blocks != '0 ||
                !vic_busy_q[victim_t'(u_hazard.prev_q[entry])] ||
                line_t'(vic_line_q[victim_t'(u_hazard.prev_q[entry])]) != u_order.line_q[entry]) begin
              links_kept = 1'b0;
            end
          end else if (u_hazard.behind_block_q[entry]) begin
            if (ahead != '0 || blocks != block_vec_t'(1) << block_t'(u_hazard.prev_q[entry]) ||
                !line_blocks[block_t'(u_hazard.prev_q[entry])]) begin
              links_kept = 1'b0;
            end
          end else begin
            if (prev == '0 || (prev & (prev - 1)) != '0 || (prev & ~ahead) != '0) begin
              links_kept = 1'b0;
            end
            for (int other = 0; other < TRACKERS; other++) begin
              if (prev[other] && (ahead != (u_order.ahead_q[other] | prev) ||
                                  blocks != u_order.blocks_ahead_q[other])) begin
                links_kept = 1'b0;
              end
            end
          end
        end

        // the tail of a line has every other tracker and the line block of the line
        // ahead of it
        tail_seen = 1'b0;
        for (int other = 0; other < TRACKERS; other++) begin
          if (active[other] && u_hazard.tail_q[other] &&
              u_order.line_q[other] == u_order.line_q[entry]) begin
            tail_seen = 1'b1;
            if (other != entry && !u_order.ahead_q[other][entry]) tails_kept = 1'b0;
            if (u_order.blocks_ahead_q[other] != line_blocks) tails_kept = 1'b0;
          end
        end
        if (!tail_seen || (line_blocks & u_hazard.block_tail_q) != '0) tails_kept = 1'b0;
      end
    end

    // a line block that is not a tail has a tracker waiting on its line
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      logic behind;

      behind = 1'b0;
      for (int entry = 0; entry < TRACKERS; entry++) begin
        behind |= active[entry] && u_order.line_q[entry] == line_t'(block_line_q[block]);
      end
      if (block_busy_q[block] && !u_hazard.block_tail_q[block] && !behind) tails_kept = 1'b0;
    end

    // a granted tracker has nothing but granted reductions and atomics ahead of it
    grants_kept = (u_hazard.granted_q & ~active) == '0 &&
        (u_hazard.grant_report_q & ~(reduce_q & ~granted_q)) == '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (active[entry] && reduce_q[entry] &&
          u_hazard.granted_q[entry] != (granted_q[entry] || u_hazard.grant_report_q[entry])) begin
        grants_kept = 1'b0;
      end
      if (u_hazard.granted_q[entry] && (!u_hazard.atomic_q[entry] ||
          (u_order.ahead_q[entry] & plain_q) != '0 || u_order.blocks_ahead_q[entry] != '0 ||
          (u_order.ahead_q[entry] & reduce_q & ~granted_q & ~u_hazard.grant_report_q) != '0)) begin
        grants_kept = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      others_kept_in_step : assert (others_kept);
      kinds_kept_in_step : assert (kinds_kept);
      flags_placed_in_step : assert (flags_placed);
      ahead_ordered_in_step : assert (ahead_ordered);
      links_kept_in_step : assert (links_kept);
      tails_kept_in_step : assert (tails_kept);
      grants_kept_in_step : assert (grants_kept);
    end
  end

  // Reachable grants, for the cover run: a grant behind a granted reduction of its
  // line, grants to reductions that waited for a plain request, a line block and a
  // victim entry, and three DBIDs given on one line
  trk_vec_t plain_ahead_seen_q;
  trk_vec_t block_ahead_seen_q;
  trk_vec_t victim_ahead_seen_q;
  trk_vec_t block_ahead;
  trk_vec_t granted_on_line;
  logic     three_granted;

  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      block_ahead[entry] = u_order.blocks_ahead_q[entry] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_ahead_seen_q  <= '0;
      block_ahead_seen_q  <= '0;
      victim_ahead_seen_q <= '0;
    end else begin
      plain_ahead_seen_q <= (plain_ahead_seen_q | plain_ahead) & ~alloc_onehot;
      block_ahead_seen_q <= (block_ahead_seen_q | block_ahead) & ~alloc_onehot;
      victim_ahead_seen_q <= (victim_ahead_seen_q |
                              (u_hazard.waiting_q & u_hazard.behind_victim_q)) & ~alloc_onehot;
    end
  end

  always_comb begin
    three_granted = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      int count;
      granted_on_line[entry] = 1'b0;
      count = 0;
      for (int other = 0; other < TRACKERS; other++) begin
        if (busy_q[other] && granted_q[other] && line_q[other] == line_q[entry]) begin
          count++;
          granted_on_line[entry] |= other != entry;
        end
      end
      three_granted |= count >= 3;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_grant_behind_grant : cover ((reduce_grant & granted_on_line) != '0);
      cover_grant_after_plain : cover ((reduce_grant & plain_ahead_seen_q) != '0);
      cover_grant_after_block : cover ((reduce_grant & block_ahead_seen_q) != '0);
      cover_grant_after_victim : cover ((reduce_grant & victim_ahead_seen_q) != '0);
      cover_three_granted : cover (three_granted);
    end
  end

endmodule
