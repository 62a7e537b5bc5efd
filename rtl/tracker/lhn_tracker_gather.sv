// Head gather shared by the atomic and reduction flows. The memory read leaves with
// the head pulse, in parallel with the lookup, and the recall or invalidation answers
// are awaited after the lookup result starts the flow. A lookup that replays may have
// let a victim write of our line pass the early read, so after a replay the line is
// read again once the first read is done.
module lhn_tracker_gather
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         head_start,
    input logic         replay,
    input logic         start,
    // Only the snoop and lost-line fields matter here.
    // verilator lint_off UNUSEDSIGNAL
    input trk_outcome_t result,
    // verilator lint_on UNUSEDSIGNAL
    // the flow waits in its gather state
    input logic         gathering,

    input logic snoop_done,
    input logic snoop_got_data,
    input logic snoop_lost,
    input logic rd_grant,
    input logic rd_done,
    input logic rd_error,

    output logic rd_req,
    output logic read_queued,
    output logic read_wait,
    output logic read_stale,
    output logic read_error,
    output logic snoop_wait,
    output logic lost,
    output logic lost_answer,
    output logic recall_lost
);

  logic rd_req_q;
  logic rd_wait_q;
  logic rd_stale_q;
  logic rd_error_q;
  logic read_open;
  logic reread;
  logic snoop_wait_q;
  logic recall_q;
  logic lost_q;
  logic recall_lost_q;

  // Memory read
  // A stale read's data is overwritten by the second read, which is issued only after
  // the first is done so the two cannot land out of order.
  assign read_open = head_start || reread;
  assign reread = gathering && rd_stale_q && !rd_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q   <= 1'b0;
      rd_wait_q  <= 1'b0;
      rd_stale_q <= 1'b0;
    end else begin
      if (read_open || rd_grant) rd_req_q <= read_open && !rd_grant;
      if (read_open || rd_done) rd_wait_q <= read_open;
      if (read_open || replay) rd_stale_q <= replay;
    end
  end

  // Only the newest read's error counts, as in the line buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_error_q <= 1'b0;
    end else if (read_open || rd_done) begin
      rd_error_q <= !read_open && rd_error;
    end
  end

  // Recall or invalidation answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_wait_q <= 1'b0;
    end else if (start || snoop_done) begin
      snoop_wait_q <= start && result.snoop;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      recall_q <= result.snoop && result.snoop_op == SNP_RECALL;
    end
  end

  // A lost line or a lost recall poisons the whole line, because the owner's dirty
  // copy may be gone. A lost invalidation took no data, unless a sharer answered with
  // data and a beat of it went missing.
  assign lost_answer = snoop_done && snoop_wait_q && snoop_lost && (recall_q || snoop_got_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q        <= 1'b0;
      recall_lost_q <= 1'b0;
    end else if (start || lost_answer) begin
      lost_q        <= !start || result.lost_line;
      recall_lost_q <= !start;
    end
  end

  // The head pulse asks for the read at once
  assign rd_req      = rd_req_q || head_start;
  assign read_queued = rd_req_q;
  assign read_wait   = rd_wait_q;
  assign read_stale  = rd_stale_q;
  assign read_error  = rd_error_q;
  assign snoop_wait  = snoop_wait_q;
  assign lost        = lost_q;
  assign recall_lost = lost_q && recall_lost_q;

endmodule
