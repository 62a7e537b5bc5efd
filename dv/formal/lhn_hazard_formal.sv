// Proof harness for one head per line in the hazard unit

module lhn_hazard_formal
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
#(
    // Requests use the lines 0 to 2**LINE_BITS-1 of the slice
    parameter int LINE_BITS = LINE_W
) (
    input logic clk,
    input logic rst_n,

    input logic                 alloc_valid,
    input trk_t                 alloc_id,
    input req_op_e              alloc_op,
    input amo_op_e              alloc_amo_op,
    input logic                 alloc_amo_size64,
    input logic [LINE_BITS-1:0] alloc_line,
    input logic [          2:0] alloc_offset,
    input trk_vec_t             retire,
    input logic                 pass_valid,
    input block_t               pass_block,
    input block_vec_t           block_release,

    input logic                 vic_alloc_valid,
    input victim_t              vic_alloc_index,
    input logic [LINE_BITS-1:0] vic_alloc_line,
    input victim_vec_t          vic_retire,

    input logic [ALC_TAGS-1:0]                 tag_valid,
    input logic [ALC_TAGS-1:0]                 tag_flushing,
    input logic [ALC_TAGS-1:0][LINE_BITS-1:0]  tag_line,
    input alc_tag_vec_t                        alc_drop,
    input logic                                alc_ready,
    input logic                                install_valid,
    input trk_t                                install_trk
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
    request.addr       = addr_t'({line_t'(alloc_line), 3'b000, alloc_offset});
  end

  alc_tag_t [ALC_TAGS-1:0] tags;

  for (genvar tag = 0; tag < ALC_TAGS; tag++) begin : gen_tags
    assign tags[tag] = '{valid: tag_valid[tag], flushing: tag_flushing[tag],
                         poisoned: 1'b0, line: line_t'(tag_line[tag])};
  end

  trk_vec_t             haz_trk_head;
  trk_vec_t             free;
  logic [LINE_BITS-1:0] pass_line;
  trk_vec_t             haz_trk_queued;
  logic                 enqueue_valid;
  logic                 flush_valid;
  trk_t                 alc_trk;
  // verilator lint_off UNUSEDSIGNAL
  alc_slot_t            alc_slot;
  logic [ALC_LINES-1:0] slot_busy;
  trk_vec_t             reduce_grant;
  logic [ALC_LINES-1:0] slot_pinned;
  // verilator lint_on UNUSEDSIGNAL

  lhn_hazard u_hazard (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ing_alloc_valid      (alloc_valid),
      .ing_alloc_id         (alloc_id),
      .ing_alloc_req        (request),
      .trk_haz_retire       (retire),
      .haz_trk_head         (haz_trk_head),
      .trk_haz_free         (free),
      .trk_haz_pass_valid   (pass_valid),
      .trk_haz_pass_block   (pass_block),
      .trk_haz_pass_line    (line_t'(pass_line)),
      .trk_haz_block_release(block_release),
      .vic_haz_alloc_valid  (vic_alloc_valid),
      .vic_haz_alloc_index  (vic_alloc_index),
      .vic_haz_alloc_line   (line_t'(vic_alloc_line)),
      .vic_haz_retire       (vic_retire),
      .alc_haz_tags         (tags),
      .alc_haz_drop         (alc_drop),
      .alc_haz_ready        (alc_ready),
      .haz_alc_enqueue_valid(enqueue_valid),
      .haz_alc_flush_valid  (flush_valid),
      .haz_alc_trk          (alc_trk),
      .haz_alc_slot         (alc_slot),
      .alc_haz_queued_valid (install_valid),
      .alc_haz_queued_trk   (install_trk),
      .haz_trk_queued       (haz_trk_queued),
      .haz_alc_slot_busy    (slot_busy),
      .trk_haz_reduce_granted('0),
      .trk_haz_reduce_ready ('0),
      .haz_trk_reduce_grant (reduce_grant),
      .haz_alc_slot_pinned  (slot_pinned)
  );

  // Trackers as the rest of the block sees them
  trk_vec_t             busy_q;
  trk_vec_t             headed_q;
  trk_vec_t             queued_q;
  trk_vec_t             atomic_q;
  logic [LINE_BITS-1:0] line_q         [TRACKERS];
  trk_vec_t             alloc_onehot;
  trk_vec_t             install_onehot;

  assign alloc_onehot   = alloc_valid ? trk_vec_t'(1) << alloc_id : '0;
  assign install_onehot = install_valid ? trk_vec_t'(1) << install_trk : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      headed_q <= '0;
      queued_q <= '0;
    end else begin
      busy_q   <= (busy_q & ~retire) | alloc_onehot;
      headed_q <= (headed_q | haz_trk_head) & ~retire & ~install_onehot;
      queued_q <= (queued_q | haz_trk_queued | install_onehot) & ~retire;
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

  // The ingress allocates a free tracker, a tracker retires once it has headed its
  // line or left it for the line cache, and only a head atomic installs its line.
  always_comb begin
    assume (!alloc_valid || !busy_q[alloc_id]);
    // reductions are covered by the hazard testbench, not by this proof
    assume (!alloc_valid || request.op != REQ_REDUCE);
    assume ((retire & ~(busy_q & (headed_q | queued_q))) == '0);
    assume (!install_valid || (headed_q[install_trk] && atomic_q[install_trk] &&
                               !retire[install_trk]));
  end

  // Line blocks
  // A retire passes its line to a line block only from a tracker that heads its line,
  // one retire at a time, and the block is free until then. Such a retire does not
  // free the tracker's place in its chain. A block is released only while it waits.
  block_vec_t           block_busy_q;
  logic [LINE_BITS-1:0] block_line_q [LINE_BLOCKS];
  block_vec_t           pass_onehot;

  assign pass_onehot = pass_valid ? block_vec_t'(1) << pass_block : '0;
  assign free = pass_valid ? '0 : retire;

  always_comb begin
    pass_line = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      pass_line |= retire[entry] ? line_q[entry] : '0;
    end
  end

  always_comb begin
    assume (!pass_valid || (retire != '0 && (retire & (retire - 1)) == '0 &&
                            (retire & ~headed_q) == '0));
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
  victim_vec_t          vic_busy_q;
  victim_vec_t          vic_alloc_onehot;
  logic [LINE_BITS-1:0] vic_line_q      [VICTIMS];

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

  // A line held by a victim entry has no directory entry until the entry finishes,
  // because every lookup of the line replays, so it never becomes a second victim.
  always_comb begin
    assume (!vic_alloc_valid || !vic_busy_q[vic_alloc_index]);
    assume ((vic_retire & ~vic_busy_q) == '0);
    for (int victim = 0; victim < VICTIMS; victim++) begin
      assume (!(vic_alloc_valid && vic_busy_q[victim] && vic_line_q[victim] == vic_alloc_line));
    end
  end

  // A line block's way is busy, so no victim is taken from it, and a head whose line is
  // in the victim buffer replays its lookup, so it takes no line block before the entry
  // finishes.
  always_comb begin
    assume (!(vic_alloc_valid && pass_valid && vic_alloc_line == pass_line));
    for (int victim = 0; victim < VICTIMS; victim++) begin
      assume (!(pass_valid && vic_busy_q[victim] && vic_line_q[victim] == pass_line));
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      assume (!(vic_alloc_valid && block_busy_q[block] && block_line_q[block] == vic_alloc_line));
    end
  end

  // Victim entries ahead of each tracker
  // A new request on a line with trackers waits with their chain, and one that finds
  // only a line block waits for the block. Otherwise it waits for the active victim
  // entry of its line, if there is one.
  trk_vec_t    staying;
  trk_vec_t    alloc_on_line;
  victim_vec_t alloc_inherited;
  logic        alloc_block;
  victim_vec_t alloc_victims;
  victim_vec_t victims_ahead_q [TRACKERS];
  trk_vec_t    victim_waiting;

  assign staying = busy_q & ~queued_q & ~retire & ~haz_trk_queued & ~install_onehot;

  always_comb begin
    alloc_on_line   = '0;
    alloc_inherited = '0;
    alloc_block     = pass_valid && pass_line == alloc_line;
    alloc_victims   = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (staying[entry] && line_q[entry] == alloc_line) begin
        alloc_on_line[entry] = 1'b1;
        alloc_inherited |= victims_ahead_q[entry];
      end
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      if (block_busy_q[block] && !block_release[block] && block_line_q[block] == alloc_line) begin
        alloc_block = 1'b1;
      end
    end
    for (int victim = 0; victim < VICTIMS; victim++) begin
      if (vic_busy_q[victim] && vic_line_q[victim] == alloc_line) begin
        alloc_victims[victim] = 1'b1;
      end
    end
    if (alloc_on_line != '0) begin
      alloc_victims = alloc_inherited;
    end else if (alloc_block) begin
      alloc_victims = '0;
    end
    alloc_victims &= ~vic_retire;
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_victims_ahead
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        victims_ahead_q[entry] <= '0;
      end else if (alloc_onehot[entry]) begin
        victims_ahead_q[entry] <= alloc_victims;
      end else begin
        victims_ahead_q[entry] <= victims_ahead_q[entry] & ~vic_retire;
      end
    end

    assign victim_waiting[entry] = victims_ahead_q[entry] != '0;
  end

  // A tracker with a victim entry ahead gets no head pulse and no line cache action.
  // The line cache takes an op or a flush at the clock edge, so one may be picked in
  // the cycle its victim entry finishes.
  logic victim_overtaken;

  assign victim_overtaken = (haz_trk_head & victim_waiting) != '0 ||
      ((enqueue_valid || flush_valid) && (victims_ahead_q[alc_trk] & ~vic_retire) != '0);

  // A line sits in at most one line cache tag
  always_comb begin
    for (int first = 0; first < ALC_TAGS; first++) begin
      for (int second = first + 1; second < ALC_TAGS; second++) begin
        assume (!(tag_valid[first] && tag_valid[second] &&
                  tag_line[first] == tag_line[second]));
      end
    end
  end

  // Two heads of one line
  logic two_heads;

  always_comb begin
    two_heads = 1'b0;
    for (int first = 0; first < TRACKERS; first++) begin
      for (int second = first + 1; second < TRACKERS; second++) begin
        if (headed_q[first] && headed_q[second] && line_q[first] == line_q[second]) begin
          two_heads = 1'b1;
        end
      end
      for (int block = 0; block < LINE_BLOCKS; block++) begin
        if (headed_q[first] && block_busy_q[block] && line_q[first] == block_line_q[block]) begin
          two_heads = 1'b1;
        end
      end
    end
    for (int first = 0; first < LINE_BLOCKS; first++) begin
      for (int second = first + 1; second < LINE_BLOCKS; second++) begin
        if (block_busy_q[first] && block_busy_q[second] &&
            block_line_q[first] == block_line_q[second]) begin
          two_heads = 1'b1;
        end
      end
    end
  end

  // Chain invariants that make the property inductive. A tracker that left for the
  // line cache is out of its chain, a tracker at the front of its line is in one
  // step of its way to the head, every waiting tracker names an active
  // predecessor on its line, one successor at most per predecessor, and a line has
  // at most one tail and one front among the active trackers.
  trk_vec_t front;
  logic     chain_broken;
  logic     block_clash;
  trk_t     prev_trk     [TRACKERS];

  assign front = u_hazard.active_q & ~u_hazard.waiting_q;

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_prev
    assign prev_trk[entry] = trk_t'(u_hazard.prev_q[entry]);
  end

  // Trackers and line blocks with a waiting tracker linked behind them
  trk_vec_t   successor;
  block_vec_t block_successor;
  trk_vec_t   behind_other;

  assign behind_other = u_hazard.behind_victim_q | u_hazard.behind_block_q;

  always_comb begin
    successor       = '0;
    block_successor = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (u_hazard.active_q[entry] && u_hazard.waiting_q[entry]) begin
        if (u_hazard.behind_block_q[entry]) begin
          block_successor[block_t'(u_hazard.prev_q[entry])] = 1'b1;
        end else if (!u_hazard.behind_victim_q[entry]) begin
          successor[prev_trk[entry]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    chain_broken = u_hazard.victim_active_q != vic_busy_q ||
        u_hazard.block_active_q != block_busy_q ||
        (u_hazard.block_tail_q & ~u_hazard.block_active_q) != '0 ||
        (u_hazard.block_active_q & ~u_hazard.block_tail_q & ~block_successor) != '0 ||
        (u_hazard.behind_victim_q & u_hazard.behind_block_q & u_hazard.active_q) != '0 ||
        (u_hazard.victim_tail_q & ~u_hazard.victim_active_q) != '0 ||
        ((u_hazard.waiting_q | u_hazard.tail_q) & ~u_hazard.active_q) != '0 ||
        (queued_q & (u_hazard.active_q | headed_q | ~busy_q)) != '0 ||
        (u_hazard.queued_q & ~(front & ~u_hazard.check_q & ~u_hazard.alc_wait_q)) != '0 ||
        (u_hazard.queued_q & (headed_q | u_hazard.head_q)) != '0 ||
        ((u_hazard.check_q | u_hazard.alc_wait_q) & ~front) != '0 ||
        (u_hazard.check_q & u_hazard.alc_wait_q) != '0 ||
        (u_hazard.head_q & (~front | u_hazard.check_q | u_hazard.alc_wait_q | headed_q)) != '0 ||
        (headed_q & (u_hazard.check_q | u_hazard.alc_wait_q)) != '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (headed_q[entry] && !(front[entry] && busy_q[entry] &&
                               u_hazard.line_q[entry] == line_t'(line_q[entry]))) begin
        chain_broken = 1'b1;
      end
      if (u_hazard.head_q[entry] && !front[entry]) begin
        chain_broken = 1'b1;
      end
      if (u_hazard.active_q[entry] && !(busy_q[entry] &&
                                        u_hazard.line_q[entry] == line_t'(line_q[entry]))) begin
        chain_broken = 1'b1;
      end
      if (u_hazard.active_q[entry] && u_hazard.waiting_q[entry]) begin
        if (u_hazard.behind_block_q[entry]) begin
          if (!u_hazard.block_active_q[block_t'(u_hazard.prev_q[entry])] ||
              u_hazard.block_tail_q[block_t'(u_hazard.prev_q[entry])] ||
              u_hazard.prev_onehot_q[entry] != '0 ||
              u_hazard.block_line_q[block_t'(u_hazard.prev_q[entry])] != u_hazard.line_q[entry])
          begin
            chain_broken = 1'b1;
          end
        end else if (u_hazard.behind_victim_q[entry]) begin
          if (!vic_busy_q[victim_t'(u_hazard.prev_q[entry])] ||
              u_hazard.victim_tail_q[victim_t'(u_hazard.prev_q[entry])] ||
              u_hazard.victim_line_q[victim_t'(u_hazard.prev_q[entry])] != u_hazard.line_q[entry])
          begin
            chain_broken = 1'b1;
          end
        end else if (u_hazard.prev_q[entry] != prev_trk[entry] ||
                     !u_hazard.active_q[prev_trk[entry]] ||
                     u_hazard.tail_q[prev_trk[entry]] ||
                     prev_trk[entry] == trk_t'(entry) ||
                     u_hazard.prev_onehot_q[entry] != trk_vec_t'(1) << prev_trk[entry] ||
                     u_hazard.line_q[prev_trk[entry]] != u_hazard.line_q[entry]) begin
          chain_broken = 1'b1;
        end
      end
      if (u_hazard.active_q[entry] && !u_hazard.tail_q[entry] && !successor[entry]) begin
        chain_broken = 1'b1;
      end
      for (int other = 0; other < TRACKERS; other++) begin
        if (other != entry && u_hazard.active_q[entry] && u_hazard.active_q[other] &&
            u_hazard.line_q[entry] == u_hazard.line_q[other]) begin
          if (front[entry] && front[other]) begin
            chain_broken = 1'b1;
          end
          if (u_hazard.tail_q[entry] && u_hazard.tail_q[other]) begin
            chain_broken = 1'b1;
          end
          if (u_hazard.waiting_q[entry] && u_hazard.waiting_q[other] &&
              u_hazard.behind_victim_q[entry] == u_hazard.behind_victim_q[other] &&
              u_hazard.behind_block_q[entry] == u_hazard.behind_block_q[other] &&
              u_hazard.prev_q[entry] == u_hazard.prev_q[other]) begin
            chain_broken = 1'b1;
          end
        end
      end
    end
  end

  // Rank of each tracker in its chain, the number of trackers ahead of it. It keeps
  // the prev pointers free of cycles, which no local check of the pointers can see.
  localparam int RANK_W = TRK_W + 1;

  logic [RANK_W-1:0] rank_q [TRACKERS];
  trk_vec_t          rank_shift;

  always_comb begin
    rank_shift = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      for (int other = 0; other < TRACKERS; other++) begin
        if (other != entry && u_hazard.active_q[other] && u_hazard.leave[other] &&
            u_hazard.line_q[other] == u_hazard.line_q[entry]) begin
          rank_shift[entry] = 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_rank
    always_ff @(posedge clk) begin
      if (alloc_onehot[entry]) begin
        rank_q[entry] <= u_hazard.tail_found ? rank_q[u_hazard.tail_index] + RANK_W'(1) -
            RANK_W'(rank_shift[u_hazard.tail_index]) : '0;
      end else if (rank_shift[entry]) begin
        rank_q[entry] <= rank_q[entry] - RANK_W'(1);
      end
    end
  end

  // Chain roots and tails. A root is a tracker at the front of its line or waiting on
  // a victim entry or line block. These checks are local forms of the chain rule that
  // every chain runs from one root to one tail, which induction would otherwise have to
  // find by walking the prev pointers.
  trk_vec_t   root;
  logic       root_broken;
  trk_vec_t   tail_on_line;
  block_vec_t block_tail_on_line;

  assign root = u_hazard.active_q & (~u_hazard.waiting_q | behind_other);

  always_comb begin
    root_broken        = 1'b0;
    tail_on_line       = '0;
    block_tail_on_line = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      for (int other = 0; other < TRACKERS; other++) begin
        if (u_hazard.active_q[other] && u_hazard.tail_q[other] &&
            u_hazard.line_q[other] == u_hazard.line_q[entry]) begin
          tail_on_line[entry] = 1'b1;
        end
        if (other != entry && u_hazard.active_q[entry] && u_hazard.active_q[other] &&
            u_hazard.line_q[entry] == u_hazard.line_q[other] &&
            (root[entry] && (root[other] || u_hazard.tail_q[entry]))) begin
          root_broken = 1'b1;
        end
      end
      for (int block = 0; block < LINE_BLOCKS; block++) begin
        if (u_hazard.active_q[entry] && u_hazard.tail_q[entry] &&
            u_hazard.line_q[entry] == u_hazard.block_line_q[block]) begin
          block_tail_on_line[block] = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (u_hazard.active_q[entry] &&
          (root[entry] ? rank_q[entry] != '0 :
           rank_q[entry] != rank_q[prev_trk[entry]] + RANK_W'(1))) begin
        root_broken = 1'b1;
      end
    end
    if ((u_hazard.active_q & ~tail_on_line) != '0 ||
        (u_hazard.block_active_q & ~u_hazard.block_tail_q & ~block_tail_on_line) != '0) begin
      root_broken = 1'b1;
    end
  end

  // A line block heads its line, so it shares it with no front tracker, no tracker
  // tail while it is the tail itself, and no other line block.
  always_comb begin
    block_clash = 1'b0;
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      if (block_busy_q[block] && u_hazard.block_line_q[block] != line_t'(block_line_q[block])) begin
        block_clash = 1'b1;
      end
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (u_hazard.block_active_q[block] && u_hazard.active_q[entry] &&
            u_hazard.block_line_q[block] == u_hazard.line_q[entry] &&
            (front[entry] || (u_hazard.block_tail_q[block] && u_hazard.tail_q[entry]))) begin
          block_clash = 1'b1;
        end
      end
      for (int other = block + 1; other < LINE_BLOCKS; other++) begin
        if (u_hazard.block_active_q[block] && u_hazard.block_active_q[other] &&
            u_hazard.block_line_q[block] == u_hazard.block_line_q[other]) begin
          block_clash = 1'b1;
        end
      end
    end
  end

  // Victim entries and the trackers that wait for them. Every active tracker of a line
  // waits for the same victim entries, and a tracker linked behind a victim entry waits
  // for that entry alone.
  logic        victim_broken;
  victim_vec_t victim_successor;

  always_comb begin
    victim_successor = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (u_hazard.active_q[entry] && u_hazard.waiting_q[entry] &&
          u_hazard.behind_victim_q[entry]) begin
        victim_successor[victim_t'(u_hazard.prev_q[entry])] = 1'b1;
      end
    end
  end

  always_comb begin
    victim_broken = u_hazard.active_q != (busy_q & ~queued_q) ||
        (u_hazard.victim_active_q & ~u_hazard.victim_tail_q & ~victim_successor) != '0;
    for (int victim = 0; victim < VICTIMS; victim++) begin
      if (vic_busy_q[victim] && u_hazard.victim_line_q[victim] != line_t'(vic_line_q[victim])) begin
        victim_broken = 1'b1;
      end
      for (int other = victim + 1; other < VICTIMS; other++) begin
        if (vic_busy_q[victim] && vic_busy_q[other] && vic_line_q[victim] == vic_line_q[other]) begin
          victim_broken = 1'b1;
        end
      end
      for (int block = 0; block < LINE_BLOCKS; block++) begin
        if (vic_busy_q[victim] && block_busy_q[block] && vic_line_q[victim] == block_line_q[block]) begin
          victim_broken = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (victim_waiting[entry] && !(u_hazard.active_q[entry] && u_hazard.waiting_q[entry])) begin
        victim_broken = 1'b1;
      end
      for (int victim = 0; victim < VICTIMS; victim++) begin
        if (victims_ahead_q[entry][victim] &&
            !(vic_busy_q[victim] && vic_line_q[victim] == line_q[entry])) begin
          victim_broken = 1'b1;
        end
      end
      if (u_hazard.active_q[entry] && u_hazard.waiting_q[entry]) begin
        if (u_hazard.behind_block_q[entry] && victim_waiting[entry]) begin
          victim_broken = 1'b1;
        end
        if (u_hazard.behind_victim_q[entry] && !u_hazard.behind_block_q[entry] &&
            victims_ahead_q[entry] != victim_vec_t'(1) << victim_t'(u_hazard.prev_q[entry])) begin
          victim_broken = 1'b1;
        end
      end
      for (int other = entry + 1; other < TRACKERS; other++) begin
        if (u_hazard.active_q[entry] && u_hazard.active_q[other] &&
            line_q[entry] == line_q[other] && victims_ahead_q[entry] != victims_ahead_q[other]) begin
          victim_broken = 1'b1;
        end
      end
    end
  end

  // No reduction is accepted here, so no tracker holds a reduction or a grant. Said as
  // an assertion, it keeps the induction from starting in such a state.
  logic reduce_state;

  assign reduce_state = (u_hazard.reduce_q & u_hazard.active_q) != '0 ||
      u_hazard.granted_q != '0;

  // The assertions check the current state rather than the state at the last clock
  // edge, so induction at depth 1 already assumes them in the step it starts from.
  // PDR proves each assertion alone, without the others, so its run joins them into one.
`ifdef LHN_FORMAL_JOINED
  always_comb begin
    if (rst_n) begin
      one_head_chain_intact : assert (!two_heads && !victim_overtaken && !chain_broken &&
                                      !block_clash && !root_broken && !victim_broken &&
                                      !reduce_state);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      one_head_per_line : assert (!two_heads);
      victim_entry_first : assert (!victim_overtaken);
      chain_intact : assert (!chain_broken);
      block_heads_line : assert (!block_clash);
      chain_rooted : assert (!root_broken);
      victims_kept : assert (!victim_broken);
      no_reduce_state : assert (!reduce_state);
    end
  end
`endif

endmodule
