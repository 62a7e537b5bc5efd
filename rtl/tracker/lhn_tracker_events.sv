// Error events and reduction errors of the tracker table, registered toward the RAS unit.
// The event record keeps the most severe event of the cycle and the strobes count all of
// them. Reduction errors wait in their entries and leave one a cycle in round robin.
module lhn_tracker_events
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lost line found by a lookup
    input logic   lost_valid,
    input agent_t lost_agent,
    input owner_t lost_owner,
    input set_t   lost_set,
    input way_t   lost_way,
    input line_t  lost_line,

    // write-data beat, one cycle after the port
    input logic      din_write,
    input logic      din_parity_ok,
    input logic      din_quarantined,
    input logic      din_accepted,
    input din_kind_e din_kind,
    input agent_t    din_src,
    input owner_t    din_owner,
    input attempt_t  din_attempt,

    // CompAck that no tracker or line block takes
    input logic   compack_valid,
    input logic   compack_taken,
    input owner_t compack_owner,
    input agent_t compack_agent,

    // watchdog recoveries of entries and line blocks
    input logic   watchdog_valid,
    input agent_t watchdog_agent,
    input trk_t   watchdog_trk,
    input logic   watchdog_ack,
    input logic   block_recover_valid,
    input agent_t block_recover_agent,
    input block_t block_recover_index,

    output logic       evt_valid,
    output evt_t       evt,
    output evt_count_t evt_count,

    // reduction errors
    input  trk_vec_t      err_req,
    input  reduce_cause_e err_cause  [TRACKERS],
    input  trk_request_t  err_request[TRACKERS],
    output trk_vec_t      err_grant,
    output logic          reduce_err_valid,
    output reduce_err_t   reduce_err
);

  logic       lost_line_evt;
  logic       din_parity_evt;
  logic       din_quarantine_evt;
  logic       din_unexpected_evt;
  logic       compack_unexpected_evt;
  logic       evt_any;
  evt_t       evt_next;
  evt_count_t evt_count_next;

  // Error events
  // The record keeps the more severe event: a lost line first, then write-data
  // header parity, a beat from a quarantined agent, unexpected write data and an
  // unexpected CompAck.
  assign lost_line_evt = lost_valid;
  assign din_parity_evt = din_write && !din_parity_ok;
  assign din_quarantine_evt = din_write && din_parity_ok && din_quarantined;
  assign din_unexpected_evt = din_write && din_parity_ok && !din_quarantined && !din_accepted;
  assign compack_unexpected_evt = compack_valid && !compack_taken;
  assign evt_any = lost_line_evt || din_parity_evt || din_quarantine_evt || din_unexpected_evt ||
      compack_unexpected_evt || watchdog_valid || block_recover_valid;

  always_comb begin
    evt_count_next                         = '0;
    evt_count_next[EVT_LOST_LINE]          = lost_line_evt;
    evt_count_next[EVT_DIN_HEADER_PARITY]  = din_parity_evt;
    evt_count_next[EVT_QUARANTINE_DROP]    = din_quarantine_evt;
    evt_count_next[EVT_DIN_UNEXPECTED]     = din_unexpected_evt;
    evt_count_next[EVT_COMPACK_UNEXPECTED] = compack_unexpected_evt;
    evt_count_next[EVT_WATCHDOG]           = watchdog_valid || block_recover_valid;
  end

  always_comb begin
    evt_next = '0;
    if (lost_line_evt) begin
      evt_next.kind  = EVT_LOST_LINE;
      evt_next.agent = lost_agent;
      evt_next.owner = lost_owner;
      evt_next.set   = lost_set;
      evt_next.way   = lost_way;
      evt_next.line  = lost_line;
    end else if (din_parity_evt || din_quarantine_evt || din_unexpected_evt) begin
      evt_next.kind = din_parity_evt ? EVT_DIN_HEADER_PARITY :
          din_quarantine_evt ? EVT_QUARANTINE_DROP : EVT_DIN_UNEXPECTED;
      evt_next.agent = din_src;
      evt_next.owner = din_owner;
      evt_next.detail = din_kind;
      evt_next.syndrome = 8'({1'b1, din_attempt});
    end else if (watchdog_valid) begin
      evt_next.kind   = EVT_WATCHDOG;
      evt_next.agent  = watchdog_agent;
      evt_next.owner  = OWNER_W'(watchdog_trk);
      evt_next.detail = {1'b0, watchdog_ack};
    end else if (block_recover_valid) begin
      evt_next.kind   = EVT_WATCHDOG;
      evt_next.agent  = block_recover_agent;
      evt_next.owner  = OWNER_W'(BLOCK_BASE) + OWNER_W'(block_recover_index);
      evt_next.detail = {1'b0, 1'b1};
    end else begin
      evt_next.kind  = EVT_COMPACK_UNEXPECTED;
      evt_next.agent = compack_agent;
      evt_next.owner = compack_owner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_count <= '0;
    end else begin
      evt_valid <= evt_any;
      evt_count <= evt_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_any) begin
      evt <= evt_next;
    end
  end

  // Reduction errors
  logic err_valid;

  // verilator lint_off UNUSEDSIGNAL
  trk_t err_index;
  // verilator lint_on UNUSEDSIGNAL

  lhn_rr_arb #(
      .N(TRACKERS)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (err_req),
      .advance    (err_valid),
      .grant      (err_grant),
      .grant_index(err_index),
      .grant_valid(err_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_err_valid <= 1'b0;
    end else if (err_valid || reduce_err_valid) begin
      reduce_err_valid <= err_valid;
    end
  end

  // The report is picked by the one-hot grant, which arrives ahead of the index.
  reduce_err_t err_selected;

  always_comb begin
    err_selected = '0;
    for (int index = 0; index < TRACKERS; index++) begin
      err_selected |= err_grant[index] ? reduce_err_t'{
          cause: err_cause[index],
          agent: err_request[index].src,
          txn: err_request[index].txn,
          line: err_request[index].line
      } : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (err_valid) begin
      reduce_err <= err_selected;
    end
  end

endmodule
