// One head per line, seen from the hazard unit's ports. A tracker heads its line
// from its head pulse until it retires or installs its line in the line cache.

module lhn_hazard_head_chk
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ing_alloc_valid,
    input trk_t     ing_alloc_id,
    input line_t    ing_alloc_line,
    input trk_vec_t trk_haz_retire,
    input trk_vec_t haz_trk_head,
    input logic     alc_haz_queued_valid,
    input trk_t     alc_haz_queued_trk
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

  logic two_heads;

  always_comb begin
    two_heads = 1'b0;
    for (int first = 0; first < TRACKERS; first++) begin
      for (int second = first + 1; second < TRACKERS; second++) begin
        if (headed_q[first] && headed_q[second] && line_q[first] == line_q[second]) begin
          two_heads = 1'b1;
        end
      end
    end
  end

  one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_heads)
  else $error("hazard: two trackers head one line");

endmodule
