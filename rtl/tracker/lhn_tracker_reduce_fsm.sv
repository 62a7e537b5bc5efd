// Line reduction flow of one tracker entry. A head reduction runs the head atomic's
// gather without executing: memory read with the lookup, recall or invalidation, merge
// in the line buffer, then a whole-line install and, when the install handed back a
// victim, the victim's memory write. Only then is its DBID decided. A reduction further
// down its chain is granted by the hazard unit. From the DBID on both kinds send DBID,
// take exactly two operand beats, check them and report ready, void if a check failed.
module lhn_tracker_reduce_fsm
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         head_start,
    input logic         replay,
    input logic         start,
    input trk_outcome_t result,
    input logic         retire,

    // head gather
    input logic             snoop_done,
    input logic             snoop_got_data,
    input logic             snoop_lost,
    input logic             rd_grant,
    input logic             rd_done,
    input logic             rd_error,
    input logic [BEATS-1:0] line_poison,

    // install and victim write
    input logic install_grant,
    input logic installed,
    input logic installed_writeback,
    input logic flushed,

    // DBID and operand
    input logic grant,
    input logic rsp_grant,
    input logic beat_accept,
    input logic beat_index,
    input logic beat_partial,
    input logic beat_poison,
    input logic abandon,

    // poisoned line written home
    input logic wr_grant,
    input logic wr_taken,

    // line cache
    input logic queued,
    input logic alc_done,
    input logic err_grant,

    output logic             rd_req,
    output logic             install_req,
    output logic             wr_req,
    output logic             spoil,
    output logic             poison_gaps,
    output logic             write_whole,
    output logic             rsp_req,
    output trk_response_t    response,
    output logic             data_wait,
    output logic [BEATS-1:0] beats_open,
    output logic             lb_clear,
    output logic             granted,
    output logic             ready,
    output logic             void_out,
    output logic             err_req,
    output reduce_cause_e    err_cause,
    output logic             finished
);

  typedef enum logic [2:0] {
    REDUCE_IDLE      = 3'd0,
    REDUCE_GATHER    = 3'd1,
    REDUCE_INSTALL   = 3'd2,
    REDUCE_INSTALLED = 3'd3,
    REDUCE_DBID      = 3'd4,
    REDUCE_OPERAND   = 3'd5,
    REDUCE_READY     = 3'd6,
    REDUCE_POISONED  = 3'd7
  } reduce_state_e;

  reduce_state_e               state_q;
  reduce_state_e               state_next;
  logic                        head_q;
  logic                        snoop_wait;
  logic                        rd_wait;
  logic                        rd_stale;
  logic                        read_error;
  logic                        lost;
  logic                        lost_answer;
  logic                        gathered;
  logic                        line_bad;
  logic                        poisoned_now;
  logic                        installed_q;
  logic                        writeback_q;
  logic                        flushed_q;
  logic                        victim_clear;
  logic                        install_now;
  logic                        dbid_now;
  logic        [   BEATS-1:0] beats_q;
  logic        [   BEATS-1:0] beats_next;
  logic                        operand_in;
  logic                        fault_q;
  reduce_cause_e               cause_q;
  logic                        void_q;
  logic                        err_req_q;
  logic                        queued_q;
  logic                        done_q;
  logic                        wr_req_q;
  logic                        wr_wait_q;
  logic                        rsp_req_q;
  logic                        comp_sent_q;

  // State
  // The gather ends in the cycle of the last answer or read done, and the install is
  // asked for at once. The line buffer has written the last memory or recall beat and
  // its poison by then, but a read error reaches its poison a cycle later, so the
  // error and a lost recall of this cycle are taken from the events themselves.
  assign gathered = state_q == REDUCE_GATHER && (!snoop_wait || snoop_done) &&
      (!rd_wait || rd_done) && !rd_stale;
  assign line_bad = lost || lost_answer || (rd_done && rd_error) || (|line_poison);
  assign install_now = gathered && !line_bad;
  assign poisoned_now = gathered && line_bad;
  assign victim_clear = (installed_q && (!writeback_q || flushed_q || flushed)) ||
      (installed && !installed_writeback);
  assign dbid_now = state_q == REDUCE_INSTALLED && victim_clear;
  assign beats_next = beats_q | (beat_accept ? BEATS'(1) << beat_index : '0);
  assign operand_in = &beats_next;

  always_comb begin
    state_next = state_q;
    case (state_q)
      REDUCE_IDLE:      if (grant) state_next = REDUCE_DBID;
      REDUCE_GATHER: begin
        if (poisoned_now) begin
          state_next = REDUCE_POISONED;
        end else if (install_now) begin
          state_next = install_grant ? REDUCE_INSTALLED : REDUCE_INSTALL;
        end
      end
      REDUCE_INSTALL:   if (install_grant) state_next = REDUCE_INSTALLED;
      REDUCE_INSTALLED: begin
        if (victim_clear) state_next = rsp_grant ? REDUCE_OPERAND : REDUCE_DBID;
      end
      REDUCE_DBID:      if (rsp_grant) state_next = REDUCE_OPERAND;
      REDUCE_OPERAND:   if (abandon || operand_in) state_next = REDUCE_READY;
      default:          ;
    endcase
    if (start) begin
      state_next = REDUCE_GATHER;
    end
    if (retire) begin
      state_next = REDUCE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REDUCE_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= 1'b0;
    end else if (head_start || retire) begin
      head_q <= head_start;
    end
  end

  // Memory read and answers, as in the atomic flow
  // The read queue flag and the recall loss are the atomic flow's.
  // verilator lint_off UNUSEDSIGNAL
  logic read_queued;
  logic recall_lost;
  // verilator lint_on UNUSEDSIGNAL

  lhn_tracker_gather u_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_start    (head_start),
      .replay        (replay),
      .start         (start),
      .result        (result),
      .gathering     (state_q == REDUCE_GATHER),
      .snoop_done    (snoop_done),
      .snoop_got_data(snoop_got_data),
      .snoop_lost    (snoop_lost),
      .rd_grant      (rd_grant),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .rd_req        (rd_req),
      .read_queued   (read_queued),
      .read_wait     (rd_wait),
      .read_stale    (rd_stale),
      .read_error    (read_error),
      .snoop_wait    (snoop_wait),
      .lost          (lost),
      .lost_answer   (lost_answer),
      .recall_lost   (recall_lost)
  );

  // Install and victim write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      installed_q <= 1'b0;
      writeback_q <= 1'b0;
      flushed_q   <= 1'b0;
    end else if (start || installed || flushed) begin
      installed_q <= !start && (installed_q || installed);
      writeback_q <= !start && (writeback_q || (installed && installed_writeback));
      flushed_q   <= !start && (flushed_q || flushed);
    end
  end

  // Operand beats
  // The first failed check names the cause. A partly masked element wins over poison
  // in the same beat, and a beat with bad payload parity arrives here as poisoned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      fault_q <= 1'b0;
      void_q  <= 1'b0;
    end else if (retire) begin
      beats_q <= '0;
      fault_q <= 1'b0;
      void_q  <= 1'b0;
    end else if (state_q == REDUCE_OPERAND) begin
      beats_q <= beats_next;
      fault_q <= fault_q || (beat_accept && (beat_partial || beat_poison));
      void_q  <= void_q || abandon || (beat_accept && (beat_partial || beat_poison));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == REDUCE_OPERAND && beat_accept && !fault_q && (beat_partial || beat_poison)) begin
      cause_q <= beat_partial ? REDUCE_CAUSE_PARTIAL_MASK : REDUCE_CAUSE_OPERAND_POISON;
    end else if (state_q == REDUCE_OPERAND && abandon && !fault_q) begin
      cause_q <= REDUCE_CAUSE_ABANDONED;
    end else if (poisoned_now) begin
      cause_q <= REDUCE_CAUSE_LINE_POISON;
    end
  end

  // Error report, one per reduction that fails
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_req_q <= 1'b0;
    end else if (err_grant || retire) begin
      err_req_q <= 1'b0;
    end else if ((state_q == REDUCE_OPERAND && state_next == REDUCE_READY &&
                  (abandon || fault_q || (beat_accept && (beat_partial || beat_poison)))) ||
                 poisoned_now) begin
      err_req_q <= 1'b1;
    end
  end

  // Line cache progress after the enqueue of a head reduction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (retire) begin
      queued_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      if (queued) queued_q <= 1'b1;
      if (alc_done && (queued_q || queued)) done_q <= 1'b1;
    end
  end

  // Poisoned merged line
  // The line is never installed, so it is written home whole instead. A lost line or
  // recall is given up with both beats poisoned. After a read error every beat that
  // the recall did not fill is poisoned, and otherwise each beat keeps its own poison.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_q  <= 1'b0;
      wr_wait_q <= 1'b0;
    end else begin
      if (poisoned_now || wr_grant || retire) begin
        wr_req_q <= !wr_grant && !retire;
      end
      if ((wr_req_q && wr_grant) || wr_taken || retire) begin
        wr_wait_q <= !wr_taken && !retire;
      end
    end
  end

  // DBID, or the Comp of a poisoned line
  // A head reduction asks for the response port in the cycle its DBID is decided. Only
  // if that request loses does the DBID wait in DBID with a registered request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_req_q   <= 1'b0;
      comp_sent_q <= 1'b0;
    end else begin
      if (rsp_grant || retire || (state_q != REDUCE_DBID && state_next == REDUCE_DBID) ||
          poisoned_now) begin
        rsp_req_q <= !rsp_grant && !retire;
      end
      if ((state_q == REDUCE_POISONED && rsp_grant) || retire) begin
        comp_sent_q <= !retire;
      end
    end
  end

  always_comb begin
    if (state_q == REDUCE_POISONED) begin
      response = '{op: RSP_COMP, status: STATUS_POISON, grant: GRANT_I};
    end else begin
      response = '{op: RSP_DBID, status: STATUS_OK, grant: GRANT_I};
    end
  end

  // Outputs
  assign install_req = state_q == REDUCE_INSTALL || install_now;
  assign wr_req      = wr_req_q;
  assign spoil       = poisoned_now && (lost || lost_answer);
  assign poison_gaps = state_q == REDUCE_POISONED && read_error && !lost;
  assign write_whole = state_q == REDUCE_POISONED && !read_error && !lost;
  assign rsp_req     = rsp_req_q || dbid_now;
  assign data_wait   = state_q == REDUCE_OPERAND;
  assign beats_open  = ~beats_q;
  assign lb_clear    = (state_q == REDUCE_DBID || dbid_now) && rsp_grant;
  assign granted     = dbid_now;
  assign ready       = state_q == REDUCE_READY;
  assign void_out    = state_q == REDUCE_READY && void_q;
  assign err_req     = err_req_q;
  assign err_cause   = cause_q;
  assign finished    = !err_req_q && ((state_q == REDUCE_READY && head_q && done_q) ||
      (state_q == REDUCE_POISONED && comp_sent_q && !wr_req_q && !wr_wait_q));

endmodule
