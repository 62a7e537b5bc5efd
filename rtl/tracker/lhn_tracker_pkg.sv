// Tracker-internal types and request decode
package lhn_tracker_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;

  // request fields kept per entry
  typedef struct packed {
    req_op_e op;
    agent_t  src;
    txn_t    txn;
    line_t   line;
    logic    amo_valid;
    logic    amo_posted;
    logic    reduce;
    logic    size64;
  } trk_request_t;

  // lookup result fields the entries act on
  typedef struct packed {
    logic          replay;
    replay_cause_e replay_cause;
    victim_t       victim;
    set_t    set;
    way_t    way;
    logic    way_valid;
    logic    snoop;
    snp_op_e snoop_op;
    logic    mem_read;
    logic    send_data;
    grant_e  grant;
    logic    stale;
    logic    lost_line;
  } trk_outcome_t;

  // response an entry asks egress to send
  typedef struct packed {
    rsp_op_e op;
    status_e status;
    grant_e  grant;
  } trk_response_t;

  // header of a data-in beat, checked a cycle after the port took it
  typedef struct packed {
    din_kind_e kind;
    agent_t    src;
    owner_t    owner;
    attempt_t  attempt;
    logic      beat;
    logic      parity_ok;
    logic      quarantined;
    logic      poison;
    logic      payload_ok;
    logic      whole_words;
    logic      whole_doubles;
  } din_header_t;

  typedef enum logic [2:0] {
    FLOW_READ   = 3'd0,
    FLOW_WRITE  = 3'd1,
    FLOW_REJECT = 3'd2,
    FLOW_ATOMIC = 3'd3,
    FLOW_REDUCE = 3'd4
  } trk_flow_e;

  // A misaligned atomic or an unknown operation is answered with an error and never
  // looks up. Ingress never passes an unknown opcode, so that lands here as well.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_flow_e request_flow(trk_request_t request);
    case (request.op)
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_READ_NOSNP: return FLOW_READ;
      REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL, REQ_EVICT, REQ_WRITE_NOSNP: return FLOW_WRITE;
      REQ_ATOMIC: begin
        if (!request.amo_valid) return FLOW_REJECT;
        return request.reduce ? FLOW_REDUCE : FLOW_ATOMIC;
      end
      default: return FLOW_REJECT;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic request_needs_compack(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE};
  endfunction

  function automatic logic snoop_is_forward(snp_op_e op);
    return op inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE};
  endfunction

endpackage
