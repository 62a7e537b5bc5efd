// Chain order of reduction DBID grants, kept from the hazard unit's ports.
// Each tracker records the trackers ahead of it on its line when it is allocated, and
// the line blocks passed by them, and drops each one as it leaves. A request that
// leaves in this cycle is no longer ahead, because the unit wakes its successor in the
// same cycle. The grant checker and the grant proof read the vectors below.

// verilator lint_off UNUSEDSIGNAL
module lhn_hazard_grant_order
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       ing_alloc_valid,
    input trk_t       ing_alloc_id,
    input req_t       ing_alloc_req,
    input trk_vec_t   trk_haz_retire,
    input logic       trk_haz_pass_valid,
    input block_t     trk_haz_pass_block,
    input line_t      trk_haz_pass_line,
    input block_vec_t trk_haz_block_release,
    input logic       alc_haz_queued_valid,
    input trk_t       alc_haz_queued_trk,
    input trk_vec_t   haz_trk_queued,
    input trk_vec_t   trk_haz_reduce_granted,
    input trk_vec_t   haz_trk_reduce_grant,

    // a plain request or its line block ahead, and a reduction ahead without its DBID
    output trk_vec_t plain_ahead,
    output trk_vec_t reduce_ahead,
    // request kinds, and reductions that have had their DBID
    output trk_vec_t plain_q,
    output trk_vec_t reduce_q,
    output trk_vec_t granted_q
);

  line_t      alloc_line;
  trk_vec_t   alloc_onehot;
  trk_vec_t   install_onehot;
  trk_vec_t   leave;
  block_vec_t pass_onehot;

  assign alloc_line     = ing_alloc_req.addr[ADDR_W-1:LINE_OFFSET_W];
  assign alloc_onehot   = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;
  assign install_onehot = alc_haz_queued_valid ? trk_vec_t'(1) << alc_haz_queued_trk : '0;
  assign leave          = trk_haz_retire | haz_trk_queued | install_onehot;
  assign pass_onehot    = trk_haz_pass_valid ? block_vec_t'(1) << trk_haz_pass_block : '0;

  // Trackers in their chains
  trk_vec_t chained_q;
  line_t    line_q    [TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chained_q <= '0;
      granted_q <= '0;
    end else begin
      chained_q <= (chained_q & ~leave) | alloc_onehot;
      granted_q <= (granted_q | haz_trk_reduce_grant | trk_haz_reduce_granted) & ~alloc_onehot;
    end
  end

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_kind
    always_ff @(posedge clk) begin
      if (alloc_onehot[entry]) begin
        line_q[entry]   <= alloc_line;
        plain_q[entry]  <= !amo_request_valid(ing_alloc_req);
        reduce_q[entry] <= reduce_request_valid(ing_alloc_req);
      end
    end
  end

  // Line blocks
  block_vec_t block_active_q;
  line_t      block_line_q   [LINE_BLOCKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_active_q <= '0;
    end else begin
      block_active_q <= (block_active_q & ~trk_haz_block_release) | pass_onehot;
    end
  end

  for (genvar block = 0; block < LINE_BLOCKS; block++) begin : gen_block
    always_ff @(posedge clk) begin
      if (pass_onehot[block]) begin
        block_line_q[block] <= trk_haz_pass_line;
      end
    end
  end

  // What is ahead of a new request
  trk_vec_t   alloc_ahead;
  block_vec_t alloc_blocks;

  always_comb begin
    alloc_ahead  = '0;
    alloc_blocks = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      alloc_ahead[entry] = chained_q[entry] && !leave[entry] && line_q[entry] == alloc_line;
    end
    for (int block = 0; block < LINE_BLOCKS; block++) begin
      alloc_blocks[block] = (block_active_q[block] && !trk_haz_block_release[block] &&
                             block_line_q[block] == alloc_line) ||
          (pass_onehot[block] && trk_haz_pass_line == alloc_line);
    end
  end

  // A tracker ahead that passes its line to a line block leaves the block ahead.
  trk_vec_t   ahead_q       [TRACKERS];
  block_vec_t blocks_ahead_q[TRACKERS];

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_ahead
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ahead_q[entry]        <= '0;
        blocks_ahead_q[entry] <= '0;
      end else if (alloc_onehot[entry]) begin
        ahead_q[entry]        <= alloc_ahead;
        blocks_ahead_q[entry] <= alloc_blocks;
      end else begin
        ahead_q[entry] <= ahead_q[entry] & ~leave;
        blocks_ahead_q[entry] <= (blocks_ahead_q[entry] & ~trk_haz_block_release) |
            ((ahead_q[entry] & trk_haz_retire) != '0 ? pass_onehot : '0);
      end
    end

    assign plain_ahead[entry] = chained_q[entry] &&
        ((ahead_q[entry] & plain_q & ~leave) != '0 ||
         (blocks_ahead_q[entry] & ~trk_haz_block_release) != '0);
    assign reduce_ahead[entry] = chained_q[entry] &&
        (ahead_q[entry] & reduce_q & ~granted_q & ~haz_trk_reduce_grant & ~leave) != '0;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
