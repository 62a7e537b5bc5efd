// Line hazard CAM and per-line wait chains.
// Each allocation compares its line with the tail of every active chain in the
// allocation cycle. A hit links the new tracker behind that tail and a miss makes it
// the head of a new chain, with its head pulse in the next cycle. When a head retires,
// the tracker linked behind it gets its head pulse in the cycle after the retire.
// A victim entry is the head of its line from the cycle after the directory moves
// it, and a request that finds no tracker tail on its line but an active victim
// entry waits behind that entry until it retires.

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
    input  logic        vic_haz_alloc_valid,
    input  victim_t     vic_haz_alloc_index,
    input  line_t       vic_haz_alloc_line,
    input  victim_vec_t vic_haz_retire,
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

  // Victim entries
  victim_vec_t victim_active_q;
  victim_vec_t victim_tail_q;
  line_t       victim_line_q     [VICTIMS];
  trk_vec_t    behind_victim_q;
  victim_vec_t victim_alloc_onehot;
  victim_vec_t victim_match;
  logic        victim_found;
  victim_vec_t victim_onehot;
  victim_t     victim_index;
  logic        link;
  victim_vec_t victim_linked;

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

  // Wake-up behind retiring heads
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_wake
    assign wake[entry] = active_q[entry] && waiting_q[entry] && (behind_victim_q[entry] ?
        vic_haz_retire[victim_t'(prev_q[entry])] : trk_haz_retire[prev_q[entry]]);
  end

  assign head_next = wake | (link ? '0 : alloc_onehot);

  // Chain flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      tail_q    <= '0;
      waiting_q <= '0;
    end else if (ing_alloc_valid || (trk_haz_retire != '0) || (vic_haz_retire != '0)) begin
      active_q <= (active_q & ~trk_haz_retire) | alloc_onehot;
      tail_q <= (tail_q & ~trk_haz_retire & ~(ing_alloc_valid ? tail_onehot : '0)) | alloc_onehot;
      waiting_q <= (waiting_q & ~wake & ~trk_haz_retire) | (link ? alloc_onehot : '0);
    end
  end

  // Line and predecessor of a new entry
  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (alloc_onehot[entry]) begin
        line_q[entry]          <= alloc_line;
        prev_q[entry]          <= tail_found ? tail_index : trk_t'(victim_index);
        behind_victim_q[entry] <= !tail_found;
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
