// Line hazard CAM and per-line wait chains.
// Each allocation compares its line with the tail of every active chain in the
// allocation cycle. A hit links the new tracker behind that tail and a miss makes it
// the head of a new chain, with its head pulse in the next cycle. When a head retires,
// the tracker linked behind it gets its head pulse in the cycle after the retire.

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
    output trk_vec_t haz_trk_head
);

  // Chain state per tracker
  trk_vec_t active_q;
  trk_vec_t tail_q;
  trk_vec_t waiting_q;
  line_t    line_q       [TRACKERS];
  trk_t     prev_q       [TRACKERS];
  trk_vec_t head_q;

  line_t    alloc_line;
  trk_vec_t alloc_onehot;
  trk_vec_t tail_match;
  logic     tail_found;
  trk_vec_t tail_onehot;
  trk_t     tail_index;
  trk_vec_t wake;
  trk_vec_t head_next;

  assign alloc_line   = ing_alloc_req.addr[ADDR_W-1:LINE_OFFSET_W];
  assign alloc_onehot = ing_alloc_valid ? trk_vec_t'(1) << ing_alloc_id : '0;

  // Tail CAM
  // A tail that retires in this cycle ends its chain, so the new tracker becomes the
  // head instead of linking behind a tracker that is leaving.
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_match
    assign tail_match[entry] = active_q[entry] && tail_q[entry] && !trk_haz_retire[entry] &&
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

  // Wake-up behind retiring heads
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_wake
    assign wake[entry] = active_q[entry] && waiting_q[entry] && trk_haz_retire[prev_q[entry]];
  end

  assign head_next = wake | (tail_found ? '0 : alloc_onehot);

  // Chain flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      tail_q    <= '0;
      waiting_q <= '0;
    end else if (ing_alloc_valid || (trk_haz_retire != '0)) begin
      active_q <= (active_q & ~trk_haz_retire) | alloc_onehot;
      tail_q <= (tail_q & ~trk_haz_retire & ~(ing_alloc_valid ? tail_onehot : '0)) | alloc_onehot;
      waiting_q <= (waiting_q & ~wake & ~trk_haz_retire) | (tail_found ? alloc_onehot : '0);
    end
  end

  // Line and predecessor of a new entry
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (alloc_onehot[entry]) begin
        line_q[entry] <= alloc_line;
        prev_q[entry] <= tail_index;
      end
    end
  end

  // Head pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if ((head_q != '0) || (head_next != '0)) begin
      head_q <= head_next;
    end
  end

  assign haz_trk_head = head_q;

  // Only the line of a request takes part in the CAM
  // verilator lint_off UNUSEDSIGNAL
  logic unused_req;
  assign unused_req = ^{ing_alloc_req.op, ing_alloc_req.src, ing_alloc_req.txn,
                        ing_alloc_req.credit_used, ing_alloc_req.addr[LINE_OFFSET_W-1:0],
                        ing_alloc_req.amo_op, ing_alloc_req.amo_size64,
                        ing_alloc_req.amo_posted, ing_alloc_req.amo_operand};
  // verilator lint_on UNUSEDSIGNAL

endmodule
