// Types and sizes of the barrier and queue-lock unit
package lhn_sync_pkg;

  import lhn_cfg_pkg::*;
  import lhn_pkg::*;

  // waiter table entries: lhn36 64, lhn128 128, layout build 16
  localparam int SYNC_WAITERS = (AGENTS > 64) ? 128 : (TRACKERS < 64) ? 16 : 64;

  // Sync requests between the staging cycle and the execute stage. Three are in
  // flight when one request is staged every cycle, so one spare keeps the rate.
  localparam int SYNC_LOOKUPS = 4;

  // word formats
  localparam int WORD_ADDR_W = ADDR_W - 3;
  localparam int LOCK_HOLDER_W = 8;
  localparam int BARRIER_COUNT_W = 32;
  localparam int BARRIER_GENERATION = 32;
  localparam int PARK_WORD_W = BARRIER_COUNT_W + 1;
  localparam int DONE_BIT = 63;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [PARK_WORD_W-1:0] park_word_t;
  typedef logic [BARRIER_COUNT_W-1:0] barrier_count_t;

  typedef enum logic [1:0] {
    SYNC_LOCK_ACQUIRE   = 2'd0,
    SYNC_LOCK_RELEASE   = 2'd1,
    SYNC_BARRIER_ARRIVE = 2'd2,
    SYNC_OP_RESERVED    = 2'd3
  } sync_op_e;

  // why a waiter's answer is ready
  typedef enum logic [1:0] {
    WAKE_DONE       = 2'd0,
    WAKE_CANCEL     = 2'd1,
    WAKE_QUARANTINE = 2'd2,
    WAKE_POISON     = 2'd3
  } wake_cause_e;

  typedef enum logic [2:0] {
    SYNC_ERR_RELEASE     = 3'd0,
    SYNC_ERR_POISON      = 3'd1,
    SYNC_ERR_MALFORMED   = 3'd2,
    SYNC_ERR_QUARANTINED = 3'd3,
    SYNC_ERR_BARRIER     = 3'd4,
    SYNC_ERR_HOLDER      = 3'd5
  } sync_err_e;

  // sync request in the execute stage, line cache to sync unit
  typedef struct packed {
    trk_t           trk;
    sync_op_e       op;
    agent_t         src;
    txn_t           txn;
    barrier_count_t participants;
  } sync_exec_t;

  // outcome of the request itself, one cycle after it executes
  typedef struct packed {
    trk_t    trk;
    logic    answer;
    status_e status;
    word_t   result;
    logic    write;
    word_t   word;
  } sync_result_t;

  // one strobe per counted event
  typedef struct packed {
    logic park;
    logic wake;
    logic not_queued;
    logic release_error;
    logic cancel;
    logic quarantine;
    logic poison;
  } sync_evt_t;

  typedef struct packed {
    sync_err_e  cause;
    agent_t     agent;
    txn_t       txn;
    word_addr_t addr;
  } sync_err_t;

  // waiter table entry, without its state
  typedef struct packed {
    word_addr_t  addr;
    agent_t      src;
    txn_t        txn;
    logic        lock;
    agent_t      holder;
    park_word_t  word;
    wake_cause_e cause;
  } sync_entry_t;

  // Whether an agent is in a mask, as one indexed read. The shared agent_in builds a
  // chain of compares, which sits on the execute stage's late paths here.
  function automatic logic agent_marked(agent_vec_t agents, agent_t agent);
    logic [2**AGENT_W-1:0] map;
    map = (2 ** AGENT_W)'(agents);
    return map[agent];
  endfunction

  // Whether a lock word's holder field (agent plus one) names an agent in a mask
  function automatic logic holder_marked(agent_vec_t agents, logic [LOCK_HOLDER_W-1:0] field);
    logic [2**LOCK_HOLDER_W-1:0] map;
    map = (2 ** LOCK_HOLDER_W)'({agents, 1'b0});
    return map[field];
  endfunction

endpackage
