// Snoop answers. Snoop responses and data-in headers are registered with their
// parity, quarantine and owner and agent decodes, and handed to the owners the cycle
// after. CompAcks go to the trackers, and every answer that no owner takes is
// classified for the event record.
module lhn_snoop_answer
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      srsp_fire,
    input srsp_msg_t srsp_msg,
    input logic      din_fire,
    input din_msg_t  din_msg,
    input agent_vec_t ras_snp_quarantine,

    output logic   snp_lb_din_accept,
    output logic   snp_trk_compack_valid,
    output owner_t snp_trk_compack_owner,
    output agent_t snp_trk_compack_agent,

    // answers toward the owners, and what they made of them
    output logic       [OWNERS-1:0] srsp_valid,
    output srsp_op_e                srsp_op,
    output agent_vec_t              srsp_agent,
    output attempt_t                srsp_attempt,
    output logic       [OWNERS-1:0] din_valid,
    output din_kind_e               din_kind,
    output logic                    din_beat,
    output agent_vec_t              din_agent,
    output attempt_t                din_attempt,
    input  logic       [OWNERS-1:0] srsp_taken,
    input  logic       [OWNERS-1:0] srsp_duplicate,
    input  logic       [OWNERS-1:0] din_taken,
    input  logic       [OWNERS-1:0] din_duplicate,

    // answer events
    output logic       evt_valid,
    output evt_t       evt,
    output evt_count_t srsp_raised,
    output evt_count_t din_raised
);

  typedef struct packed {
    din_kind_e kind;
    agent_t    src;
    owner_t    owner;
    attempt_t  attempt;
    logic      beat;
    logic      parity_ok;
  } din_header_t;

  typedef struct packed {
    owner_vec_t owner;
    agent_vec_t agent;
  } answer_decode_t;

  logic           srsp_valid_q;
  srsp_t          srsp_q;
  logic           srsp_parity_ok_q;
  logic           srsp_duplicate_q;
  logic           srsp_quarantined_q;
  answer_decode_t srsp_decode_q;
  logic           srsp_answer;
  logic           srsp_expected;

  logic           din_valid_q;
  din_header_t    din_q;
  answer_decode_t din_decode_q;
  logic           din_quarantined_q;
  logic           din_snoop_beat;
  logic           din_snoop_good;
  logic           din_expected;

  logic           srsp_parity_evt;
  logic           srsp_unexpected_evt;
  logic           srsp_duplicate_evt;
  logic           srsp_quarantine_evt;
  logic           din_parity_evt;
  logic           din_unexpected_evt;
  logic           din_duplicate_evt;
  logic           din_quarantine_evt;

  // Answer registers
  // Parity and the owner and agent decodes are done at the port, so the cycle
  // after only has to look at each owner's own pending vector.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_valid_q <= 1'b0;
      din_valid_q  <= 1'b0;
    end else begin
      srsp_valid_q <= srsp_fire;
      din_valid_q  <= din_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (srsp_fire) begin
      srsp_q <= srsp_msg.srsp;
      srsp_parity_ok_q <= srsp_msg.parity == ^srsp_msg.srsp;
      srsp_decode_q.owner <= owner_decode(srsp_msg.srsp.owner);
      srsp_decode_q.agent <= agent_decode(srsp_msg.srsp.src);
      srsp_quarantined_q <= |(agent_decode(srsp_msg.srsp.src) & ras_snp_quarantine);
      // An agent that answers one snoop on both channels in the same cycle has
      // sent a duplicate. The data beat is kept and the response is dropped.
      srsp_duplicate_q       <= din_fire && din_msg.din.kind inside {DIN_SNOOP, DIN_SNOOP_FWD} &&
          din_msg.header_parity == din_header_parity(
          din_msg.din
      ) && din_msg.din.owner == srsp_msg.srsp.owner && din_msg.din.src == srsp_msg.srsp.src &&
          din_msg.din.attempt == srsp_msg.srsp.attempt;
    end
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      din_q.kind         <= din_msg.din.kind;
      din_q.src          <= din_msg.din.src;
      din_q.owner        <= din_msg.din.owner;
      din_q.attempt      <= din_msg.din.attempt;
      din_q.beat         <= din_msg.din.beat;
      din_q.parity_ok    <= din_msg.header_parity == din_header_parity(din_msg.din);
      din_decode_q.owner <= owner_decode(din_msg.din.owner);
      din_decode_q.agent <= agent_decode(din_msg.din.src);
      din_quarantined_q  <= |(agent_decode(din_msg.din.src) & ras_snp_quarantine);
    end
  end

  // Snoop-response check
  // Answers from quarantined agents are dropped before they reach an owner.
  assign srsp_answer = srsp_valid_q && srsp_parity_ok_q && !srsp_quarantined_q &&
      srsp_q.op != SRSP_COMP_ACK && !srsp_duplicate_q;
  assign srsp_expected = |srsp_taken;

  // CompAck goes straight to the tracker, which checks it against its entry.
  assign snp_trk_compack_valid = srsp_valid_q && srsp_parity_ok_q && !srsp_quarantined_q &&
      srsp_q.op == SRSP_COMP_ACK;
  assign snp_trk_compack_owner = srsp_q.owner;
  assign snp_trk_compack_agent = srsp_q.src;

  // Data-in check
  // DIN_WRITE beats belong to the tracker, which also logs their header errors.
  assign din_snoop_beat = din_valid_q && din_q.kind != DIN_WRITE;
  assign din_snoop_good = din_snoop_beat && din_q.parity_ok && !din_quarantined_q &&
      din_q.kind inside {DIN_SNOOP, DIN_SNOOP_FWD};
  assign din_expected = |din_taken;
  assign snp_lb_din_accept = din_expected;

  // Answers toward the owners
  assign srsp_valid = srsp_decode_q.owner & {OWNERS{srsp_answer}};
  assign srsp_op = srsp_q.op;
  assign srsp_agent = srsp_decode_q.agent;
  assign srsp_attempt = srsp_q.attempt;
  assign din_valid = din_decode_q.owner & {OWNERS{din_snoop_good}};
  assign din_kind = din_q.kind;
  assign din_beat = din_q.beat;
  assign din_agent = din_decode_q.agent;
  assign din_attempt = din_q.attempt;

  // Answer events
  // The record keeps header parity first, then the data-in answer, then the snoop
  // response. The strobes count all.
  assign din_parity_evt = din_snoop_beat && !din_q.parity_ok;
  assign din_quarantine_evt = din_snoop_beat && din_q.parity_ok && din_quarantined_q;
  assign din_duplicate_evt = din_snoop_good && !din_expected && |din_duplicate;
  assign din_unexpected_evt = din_snoop_beat && din_q.parity_ok && !din_quarantined_q &&
      !din_expected && !(|din_duplicate);
  assign srsp_parity_evt = srsp_valid_q && !srsp_parity_ok_q;
  assign srsp_quarantine_evt = srsp_valid_q && srsp_parity_ok_q && srsp_quarantined_q;
  assign srsp_duplicate_evt = (srsp_answer && !srsp_expected && |srsp_duplicate) ||
      (srsp_valid_q && srsp_parity_ok_q && !srsp_quarantined_q && srsp_q.op != SRSP_COMP_ACK &&
       srsp_duplicate_q);
  assign srsp_unexpected_evt = srsp_answer && !srsp_expected && !(|srsp_duplicate);
  assign evt_valid = din_parity_evt || srsp_parity_evt || din_quarantine_evt ||
      din_duplicate_evt || din_unexpected_evt || srsp_quarantine_evt || srsp_duplicate_evt ||
      srsp_unexpected_evt;

  always_comb begin
    evt = '0;
    if (din_parity_evt || (!srsp_parity_evt &&
                           (din_quarantine_evt || din_duplicate_evt || din_unexpected_evt))) begin
      evt.kind = din_parity_evt ? EVT_DIN_HEADER_PARITY :
          din_quarantine_evt ? EVT_QUARANTINE_DROP :
          din_duplicate_evt ? EVT_SNOOP_DUPLICATE : EVT_SNOOP_UNEXPECTED;
      evt.agent = din_q.src;
      evt.owner = din_q.owner;
      evt.detail = din_q.kind;
      evt.syndrome = 8'({1'b1, din_q.attempt});
    end else begin
      evt.kind = srsp_parity_evt ? EVT_SRSP_PARITY :
          srsp_quarantine_evt ? EVT_QUARANTINE_DROP :
          srsp_duplicate_evt ? EVT_SNOOP_DUPLICATE : EVT_SNOOP_UNEXPECTED;
      evt.agent = srsp_q.src;
      evt.owner = srsp_q.owner;
      evt.detail = srsp_q.op;
      evt.syndrome = 8'(srsp_q.attempt);
    end
  end

  always_comb begin
    srsp_raised                        = '0;
    srsp_raised[EVT_SRSP_PARITY]       = srsp_parity_evt;
    srsp_raised[EVT_QUARANTINE_DROP]   = srsp_quarantine_evt;
    srsp_raised[EVT_SNOOP_DUPLICATE]   = srsp_duplicate_evt;
    srsp_raised[EVT_SNOOP_UNEXPECTED]  = srsp_unexpected_evt;
    din_raised                         = '0;
    din_raised[EVT_DIN_HEADER_PARITY]  = din_parity_evt;
    din_raised[EVT_QUARANTINE_DROP]    = din_quarantine_evt;
    din_raised[EVT_SNOOP_DUPLICATE]    = din_duplicate_evt;
    din_raised[EVT_SNOOP_UNEXPECTED]   = din_unexpected_evt;
  end

  // Data and payload parity of data-in are the line buffer's.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{din_msg.payload_parity, din_msg.din.poison, din_msg.din.mask,
                           din_msg.din.data};
  // verilator lint_on UNUSEDSIGNAL

endmodule
