// Tracker watchdog. Each entry that waits for write data or only for its CompAck ages
// by one at every watchdog period, and at two periods it is overdue. A writer found in
// the quarantine mask is given up at once. One entry is acted on per cycle.
module lhn_tracker_watchdog
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       tick,
    input agent_vec_t quarantine,
    input agent_t     src        [TRACKERS],
    input trk_vec_t   data_wait,
    input trk_vec_t   ack_alone,

    output trk_vec_t quarantined,
    output trk_vec_t data_abort,
    output trk_vec_t ack_abort,
    output logic     abort_valid,
    output trk_t     abort_index,
    output logic     overdue_abort,
    output logic     ack_abort_any
);

  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_OVERDUE = 2'd2;

  logic     [AGE_W-1:0] age_q                [TRACKERS];
  trk_vec_t             writer_quarantined_q;
  trk_vec_t             overdue;
  trk_vec_t             abort_request;
  trk_vec_t             abort_grant;

  for (genvar index = 0; index < TRACKERS; index++) begin : gen_watchdog
    logic watched;

    assign watched = data_wait[index] || ack_alone[index];
    assign quarantined[index] = agent_in(quarantine, src[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[index] <= '0;
      end else if (!watched || abort_grant[index]) begin
        age_q[index] <= '0;
      end else if (tick && age_q[index] != AGE_OVERDUE) begin
        age_q[index] <= age_q[index] + AGE_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writer_quarantined_q[index] <= 1'b0;
      end else begin
        writer_quarantined_q[index] <= data_wait[index] && quarantined[index];
      end
    end

    assign overdue[index] = watched && age_q[index] == AGE_OVERDUE;
    assign abort_request[index] = overdue[index] ||
        (writer_quarantined_q[index] && data_wait[index]);
  end

  lhn_rr_arb #(
      .N(TRACKERS)
  ) u_abort_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (abort_request),
      .advance    (abort_valid),
      .grant      (abort_grant),
      .grant_index(abort_index),
      .grant_valid(abort_valid)
  );

  assign data_abort    = abort_grant & data_wait;
  assign ack_abort     = abort_grant & ack_alone;
  assign overdue_abort = |(abort_grant & overdue);
  assign ack_abort_any = |(abort_grant & ack_alone);

endmodule
