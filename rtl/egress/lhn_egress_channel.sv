// One fabric output channel under credits. Every source has a one-entry skid
// register, which keeps its ready a flop output, and a round-robin arbiter picks
// among the skids and the messages arriving now. A multi-beat message starts only
// with a credit for each beat and then holds the channel, so its beats leave in
// consecutive cycles.
//
// A source with a message waiting is sent before any other source of the channel
// starts two messages. It therefore waits for at most SOURCES-1 other messages,
// plus any cycles without enough credits.

module lhn_egress_channel #(
    parameter  int SOURCES       = 2,
    parameter  int WIDTH         = 8,
    parameter  int CREDITS       = 8,
    parameter  int MESSAGE_BEATS = 1,
    localparam int CREDIT_W      = $clog2(CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic [SOURCES-1:0]            src_valid,
    output logic [SOURCES-1:0]            src_ready,
    input  logic [SOURCES-1:0][WIDTH-1:0] src_message,

    output logic             out_valid,
    output logic [WIDTH-1:0] out_message,
    input  logic             credit_return
);

  localparam int SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int BEAT_COUNT_W = (MESSAGE_BEATS > 1) ? $clog2(MESSAGE_BEATS) : 1;

  if (CREDITS < MESSAGE_BEATS) begin : gen_credit_check
    $error("lhn_egress_channel needs at least one credit per beat of a message");
  end

  logic                           enable_q;
  logic [ SOURCES-1:0]            skid_valid_q;
  logic [ SOURCES-1:0][WIDTH-1:0] skid_message_q;
  logic [ SOURCES-1:0]            candidate_valid;
  logic [ SOURCES-1:0][WIDTH-1:0] candidate_message;
  logic [ SOURCES-1:0]            arb_request;
  logic [ SOURCES-1:0]            grant;
  logic [ SOURCES-1:0]            lock_mask;
  logic [   WIDTH-1:0]            selected_message;
  logic                           send;
  logic                           locked;
  logic                           start_allowed;
  logic [CREDIT_W-1:0]            credit_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The message is selected with the one-hot grant.
  logic [SOURCE_W-1:0]            grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Readies stay low through reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Candidates from the skids or the ports
  assign src_ready = {SOURCES{enable_q}} & ~skid_valid_q;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_candidate
    assign candidate_valid[source] = skid_valid_q[source] ||
        (src_valid[source] && src_ready[source]);
    assign candidate_message[source] = skid_valid_q[source] ? skid_message_q[source]
                                                             : src_message[source];
  end

  // Arbitration
  assign start_allowed = credit_q >= CREDIT_W'(MESSAGE_BEATS);
  assign arb_request = locked ? (candidate_valid & lock_mask)
                              : (start_allowed ? candidate_valid : '0);

  lhn_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_request),
      .advance    (send),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(send)
  );

  // Message lock, multi-beat channels only
  if (MESSAGE_BEATS > 1) begin : gen_lock
    logic [     SOURCES-1:0] lock_mask_q;
    logic [BEAT_COUNT_W-1:0] beats_left_q;

    assign locked    = beats_left_q != '0;
    assign lock_mask = lock_mask_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_left_q <= '0;
      end else if (send) begin
        beats_left_q <= locked ? beats_left_q - BEAT_COUNT_W'(1) : BEAT_COUNT_W'(MESSAGE_BEATS - 1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_mask_q <= '0;
      end else if (send && !locked) begin
        lock_mask_q <= grant;
      end
    end
  end else begin : gen_no_lock
    assign locked    = 1'b0;
    assign lock_mask = '0;
  end

  // Skid registers
  for (genvar source = 0; source < SOURCES; source++) begin : gen_skid
    logic skid_load;

    assign skid_load = src_valid[source] && src_ready[source] && !grant[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skid_valid_q[source] <= 1'b0;
      end else if (skid_load || grant[source]) begin
        skid_valid_q[source] <= skid_load;
      end
    end

    always_ff @(posedge clk) begin
      if (skid_load) begin
        skid_message_q[source] <= src_message[source];
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= send;
    end
  end

  always_comb begin
    selected_message = '0;
    for (int source = 0; source < SOURCES; source++) begin
      selected_message |= grant[source] ? candidate_message[source] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_message <= selected_message;
    end
  end

  // Credits, one per beat sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(CREDITS);
    end else if (credit_return != send) begin
      credit_q <= credit_return ? credit_q + CREDIT_W'(1) : credit_q - CREDIT_W'(1);
    end
  end

endmodule
