// One head per line, seen from the hazard unit's ports

module lhn_hazard_head_chk
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ing_alloc_valid,
    input trk_t       ing_alloc_id,
    input line_t      ing_alloc_line,
    input trk_vec_t   trk_haz_retire,
    input trk_vec_t   haz_trk_head,
    input logic       trk_haz_pass_valid,
    input block_t     trk_haz_pass_block,
    input line_t      trk_haz_pass_line,
    input block_vec_t trk_haz_block_release,
    input alc_tag_t   [ALC_TAGS-1:0] alc_haz_tags,
    input logic       alc_haz_queued_valid,
    input trk_t       alc_haz_queued_trk,
    input trk_vec_t   haz_trk_queued,
    input logic       haz_alc_enqueue_valid,
    input logic       haz_alc_flush_valid,
    input trk_t       haz_alc_trk,

    input logic        vic_haz_alloc_valid,
    input victim_t     vic_haz_alloc_index,
    input line_t       vic_haz_alloc_line,
    input victim_vec_t vic_haz_retire
);

  // verilator lint_off SYNCASYNCNET
  trk_vec_t busy_q;
  trk_vec_t queued_q;
  trk_vec_t headed_q;
  line_t    line_q         [TRACKERS];
  trk_vec_t alloc_onehot;
  trk_vec_t install_onehot;

  assign alloc_onehot   = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign install_onehot = alc_haz_queued_valid ? trk_vec_t'(1) << alc_haz_queued_trk : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      queued_q <= '0;
      headed_q <= '0;
    end else begin
      busy_q   <= (busy_q & ~trk_haz_retire) | alloc_onehot;
      queued_q <= (queued_q | haz_trk_queued | install_onehot) & ~trk_haz_retire;
      // a head reduction leaves its line when it joins the op queue
      headed_q <= (headed_q | haz_trk_head) & ~trk_haz_retire & ~install_onehot & ~haz_trk_queued;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_alloc_valid) begin
      line_q[ing_alloc_id] <= ing_alloc_line;
    end
  end

  // Line blocks
  block_vec_t block_busy_q;
  line_t      block_line_q [LINE_BLOCKS];
  block_vec_t pass_onehot;

  assign pass_onehot = trk_haz_pass_valid ? block_vec_t'(1) << trk_haz_pass_block : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_busy_q <= '0;
    end else begin
      block_busy_q <= (block_busy_q & ~trk_haz_block_release) | pass_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_haz_pass_valid) begin
      block_line_q[trk_haz_pass_block] <= trk_haz_pass_line;
    end
  end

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

  // Victim entries
  victim_vec_t victim_busy_q;
  line_t       victim_line_q [VICTIMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_busy_q <= '0;
    end else begin
      victim_busy_q <= (victim_busy_q & ~vic_haz_retire) |
          (vic_haz_alloc_valid ? victim_vec_t'(1) << vic_haz_alloc_index : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (vic_haz_alloc_valid) begin
      victim_line_q[vic_haz_alloc_index] <= vic_haz_alloc_line;
    end
  end

  // Victim entries ahead of each tracker
  // A new request on a line with trackers waits with their chain, and one that finds
  // only a line block waits for the block. Otherwise it waits for the active victim
  // entry of its line, if there is one.
  trk_vec_t    staying;
  logic        alloc_tracker;
  logic        alloc_block;
  victim_vec_t alloc_inherited;
  victim_vec_t alloc_victims;
  victim_vec_t victims_ahead_q [TRACKERS];
  trk_vec_t    victim_waiting;
  logic        victim_line_taken;
  logic        victim_block_line;

  assign staying = busy_q & ~queued_q & ~trk_haz_retire & ~haz_trk_queued & ~install_onehot;

  always_comb begin
    alloc_tracker   = 1'b0;
    alloc_inherited = '0;
    alloc_block     = trk_haz_pass_valid && trk_haz_pass_line == ing_alloc_line;
    alloc_victims   = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (staying[entry] && line_q[entry] == ing_alloc_line) begin
        alloc_tracker = 1'b1;
        alloc_inherited |= victims_ahead_q[entry];
      end
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      if (block_busy_q[block] && !trk_haz_block_release[block] &&
          block_line_q[block] == ing_alloc_line) begin
        alloc_block = 1'b1;
      end
    end
    for (int victim = 0; victim < VICTIMS; victim++) begin
      if (victim_busy_q[victim] && victim_line_q[victim] == ing_alloc_line) begin
        alloc_victims[victim] = 1'b1;
      end
    end
    if (alloc_tracker) begin
      alloc_victims = alloc_inherited;
    end else if (alloc_block) begin
      alloc_victims = '0;
    end
    alloc_victims &= ~vic_haz_retire;
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_victims_ahead
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        victims_ahead_q[entry] <= '0;
      end else if (alloc_onehot[entry]) begin
        victims_ahead_q[entry] <= alloc_victims;
      end else begin
        victims_ahead_q[entry] <= victims_ahead_q[entry] & ~vic_haz_retire;
      end
    end

    assign victim_waiting[entry] = victims_ahead_q[entry] != '0;
  end

  always_comb begin
    victim_line_taken = 1'b0;
    victim_block_line = vic_haz_alloc_valid && trk_haz_pass_valid &&
        vic_haz_alloc_line == trk_haz_pass_line;
    for (int victim = 0; victim < VICTIMS; victim++) begin
      if (vic_haz_alloc_valid && victim_busy_q[victim] &&
          victim_line_q[victim] == vic_haz_alloc_line) begin
        victim_line_taken = 1'b1;
      end
      if (trk_haz_pass_valid && victim_busy_q[victim] &&
          victim_line_q[victim] == trk_haz_pass_line) begin
        victim_block_line = 1'b1;
      end
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      if (vic_haz_alloc_valid && block_busy_q[block] && block_line_q[block] == vic_haz_alloc_line) begin
        victim_block_line = 1'b1;
      end
    end
  end

  // What the proof assumes of the trackers, the victim engine and the line cache.
  // Each rule is reduced to one flag before its property, because Verilator emitted
  // code that did not compile for the sampled signals of these rules inside a property.
  logic alloc_busy;
  logic retire_early;
  logic install_broken;
  logic pass_broken;
  logic victim_busy_broken;
  logic tag_twice;
  logic victim_overtaken;

  always_comb begin
    alloc_busy = ing_alloc_valid && busy_q[ing_alloc_id];
    retire_early = (trk_haz_retire & ~(busy_q & (headed_q | queued_q))) != '0;
    install_broken = alc_haz_queued_valid && !(headed_q[alc_haz_queued_trk] &&
                                               !trk_haz_retire[alc_haz_queued_trk]);
    pass_broken = trk_haz_pass_valid && (trk_haz_retire == '0 ||
        (trk_haz_retire & (trk_haz_retire - 1)) != '0 || (trk_haz_retire & ~headed_q) != '0);
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (trk_haz_pass_valid && trk_haz_retire[entry] && line_q[entry] != trk_haz_pass_line) begin
        pass_broken = 1'b1;
      end
    end
    victim_busy_broken = (vic_haz_alloc_valid && victim_busy_q[vic_haz_alloc_index]) ||
        (vic_haz_retire & ~victim_busy_q) != '0;
    tag_twice = 1'b0;
    for (int first = 0; first < ALC_TAGS; first++) begin
      for (int second = first + 1; second < ALC_TAGS; second++) begin
        if (alc_haz_tags[first].valid && alc_haz_tags[second].valid &&
            alc_haz_tags[first].line == alc_haz_tags[second].line) begin
          tag_twice = 1'b1;
        end
      end
    end

    // The line cache takes an op or a flush at the clock edge, so one may be picked in
    // the cycle its victim entry finishes.
    victim_overtaken = (haz_trk_head & victim_waiting) != '0 ||
        ((haz_alc_enqueue_valid || haz_alc_flush_valid) &&
         (victims_ahead_q[haz_alc_trk] & ~vic_haz_retire) != '0);
  end

  alloc_tracker_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_busy)
  else $error("hazard: allocation of a busy tracker");

  retire_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_early)
  else $error("hazard: tracker retires before it headed its line or left for the line cache");

  install_by_head :
  assert property (@(posedge clk) disable iff (!rst_n) !install_broken)
  else $error("hazard: line installed by a tracker that does not head it");

  pass_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_broken)
  else $error("hazard: line block passed other than by the one retiring head of its line");

  victim_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_busy_broken)
  else $error("hazard: victim entry moved in while busy or retired while free");

  alc_tag_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_twice)
  else $error("hazard: line in two line cache tags");

  // A block is passed only while free and released only while it waits
  block_pass_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(trk_haz_pass_valid && block_busy_q[trk_haz_pass_block]))
  else $error("hazard: line block passed while it waits");

  block_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_haz_block_release & ~block_busy_q) == '0)
  else $error("hazard: line block released while free");

  one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_heads)
  else $error("hazard: two heads on one line");

  victim_entry_first :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_overtaken)
  else $error("hazard: tracker acts on its line before the victim entry ahead of it");

  // A line held by a victim entry has no directory entry, so it is never moved in again
  victim_line_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_line_taken)
  else $error("hazard: victim entry made for a line that a victim entry holds");

  // A line block's way is busy, and a head whose line has a victim entry replays its lookup
  victim_block_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_block_line)
  else $error("hazard: victim entry and line block on one line");

endmodule
