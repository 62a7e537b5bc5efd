// Directory lookup issue of the tracker table. The lookup is offered from a register
// so that the arbiter and its 64-to-1 mux stay off the directory's D0 path. The
// register holds its lookup until the directory takes it and is offered only while
// its bank is free. A bank is busy only for the D4 writes of lookups we already handed
// over, so a held lookup waits at most four cycles.
module lhn_tracker_lookup
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input trk_vec_t     lookup_req,
    // Only the fields of the lookup matter here.
    // verilator lint_off UNUSEDSIGNAL
    input trk_request_t request    [TRACKERS],
    // verilator lint_on UNUSEDSIGNAL
    input trk_vec_t     alloc_hit,
    input line_t        alloc_line,

    output logic                    trk_dir_lookup_valid,
    input  logic                    dir_trk_lookup_ready,
    output dir_lookup_t             trk_dir_lookup,
    input  logic        [BANKS-1:0] dir_trk_bank_free,

    output trk_vec_t grant,
    output logic     valid_q
);

  // A lookup taken at D0 writes its bank at D4, so the lookup we load now meets
  // the one taken three cycles ago.
  localparam int LOOKUP_AHEAD = 3;

  trk_vec_t                         candidate;
  trk_vec_t                         arb_grant;
  logic                             arb_valid;
  trk_t                             arb_index;
  logic                             advance;
  dir_lookup_t                      payload             [TRACKERS];
  dir_lookup_t                      selected;
  dir_lookup_t                      lookup_q;
  trk_vec_t                         held_q;
  logic                             taken;
  logic                             load;
  logic        [LOOKUP_AHEAD-2:0]   taken_valid_q;
  set_t                             taken_set_q         [LOOKUP_AHEAD-1];
  logic                             oldest_superseded;
  logic        [       BANKS-1:0]   bank_soon_busy_next;
  trk_vec_t                         bank_busy_q;

  // The arbiter's priority moves only when the register loads, so a pick that
  // waits for a full register keeps its turn.
  assign advance = !valid_q || taken;

  lhn_rr_arb #(
      .N(TRACKERS)
  ) u_lookup_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (candidate),
      .advance    (advance),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  // Payload mux
  always_comb begin
    selected = '0;
    for (int index = 0; index < TRACKERS; index++) begin
      selected |= arb_grant[index] ? payload[index] : '0;
    end
  end

  assign trk_dir_lookup_valid = valid_q && dir_trk_bank_free[set_bank(line_set(lookup_q.line))];
  assign trk_dir_lookup = lookup_q;
  assign taken = trk_dir_lookup_valid && dir_trk_lookup_ready;
  assign load = arb_valid && advance;
  assign grant = taken ? held_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      held_q  <= '0;
    end else if (load || taken) begin
      valid_q <= load;
      held_q  <= load ? arb_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      lookup_q <= selected;
    end
  end

  // Banks written next cycle by our own earlier lookups
  // Entries of that bank sit out one round, so the register rarely loads a
  // lookup that will find its bank busy. A later lookup of the same set
  // supersedes the write, which keeps same-set bursts at one per cycle. The
  // directory's own bank_free still decides the offer.
  // The mask is registered in each entry, so it is built a cycle ahead from the
  // lookups taken two cycles ago, in the last cycle and in this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= '0;
    end else begin
      taken_valid_q <= {taken_valid_q[LOOKUP_AHEAD-3:0], taken};
    end
  end

  always_ff @(posedge clk) begin
    taken_set_q[0] <= line_set(lookup_q.line);
    for (int stage = 1; stage < LOOKUP_AHEAD - 1; stage++) begin
      taken_set_q[stage] <= taken_set_q[stage-1];
    end
  end

  always_comb begin
    oldest_superseded = taken && line_set(lookup_q.line) == taken_set_q[LOOKUP_AHEAD-2];
    for (int stage = 0; stage < LOOKUP_AHEAD - 2; stage++) begin
      oldest_superseded |= taken_valid_q[stage] &&
          taken_set_q[stage] == taken_set_q[LOOKUP_AHEAD-2];
    end
  end

  always_comb begin
    bank_soon_busy_next = '0;
    if (taken_valid_q[LOOKUP_AHEAD-2] && !oldest_superseded) begin
      bank_soon_busy_next[set_bank(taken_set_q[LOOKUP_AHEAD-2])] = 1'b1;
    end
  end

  // Bank hint, registered per entry from the mask's next value and the line the
  // entry will hold, so the shared mask stays off the arbiter's inputs
  for (genvar index = 0; index < TRACKERS; index++) begin : gen_entry
    line_t line_next;

    assign line_next = alloc_hit[index] ? alloc_line : request[index].line;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_busy_q[index] <= 1'b0;
      end else begin
        bank_busy_q[index] <= bank_soon_busy_next[set_bank(line_set(line_next))];
      end
    end

    assign candidate[index] = lookup_req[index] && !held_q[index] && !bank_busy_q[index];

    assign payload[index] = dir_lookup_t'{
            owner: OWNER_W'(index),
            op: request[index].op,
            src: request[index].src,
            txn: request[index].txn,
            line: request[index].line
        };
  end

  // The index form of the pick is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_index;
  assign unused_index = ^arb_index;
  // verilator lint_on UNUSEDSIGNAL

endmodule
