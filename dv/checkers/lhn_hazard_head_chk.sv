// One head per line, seen from the hazard unit's ports, counting trackers and line
// blocks. A tracker heads its line from its head pulse until it retires or installs
// its line in the line cache. A line block heads its line from the cycle after its
// tracker passes it the line until the cycle after its release.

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
    input logic       alc_haz_queued_valid,
    input trk_t       alc_haz_queued_trk
);

  // verilator lint_off SYNCASYNCNET
  trk_vec_t headed_q;
  line_t    line_q         [TRACKERS];
  trk_vec_t install_onehot;

  assign install_onehot = alc_haz_queued_valid ? trk_vec_t'(1) << alc_haz_queued_trk : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headed_q <= '0;
    end else begin
      headed_q <= (headed_q | haz_trk_head) & ~trk_haz_retire & ~install_onehot;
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

endmodule
