// Message formats, internal transfers and shared widths
package lhn_pkg;

  import lhn_cfg_pkg::*;

  // addresses and lines
  localparam int ADDR_W = 48;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_W = ADDR_W - LINE_OFFSET_W;
  localparam int SET_LSB = 10;
  localparam int INTERLEAVE_LSB = 6;
  localparam int INTERLEAVE_W = 4;

  // directory geometry
  localparam int WAYS = 16;
  localparam int WAY_W = 4;
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int ROWS_PER_BANK = SETS / BANKS;
  localparam int TAG_HIGH_W = ADDR_W - SET_LSB - SET_W;
  localparam int TAG_W = TAG_HIGH_W + INTERLEAVE_W;
  localparam int PLRU_W = WAYS - 1;

  // data
  localparam int BEATS = 2;
  localparam int BEAT_W = 256;
  localparam int BEAT_BYTES = BEAT_W / 8;
  localparam int AMO_OPERAND_W = 128;
  localparam int AMO_RESULT_W = 64;

  // owners: trackers first, then victim entries; line blocks have the home IDs after them
  localparam int OWNERS = TRACKERS + VICTIMS;
  localparam int BLOCK_BASE = OWNERS;
  localparam int BLOCK_W = $clog2(LINE_BLOCKS);
  localparam int ATTEMPT_W = 2;

  // memory port
  localparam int AXI_ID_W = 6;
  localparam int AXI_ADDR_W = ADDR_W;
  localparam int AXI_DATA_W = BEAT_W;
  localparam int AXI_STRB_W = BEAT_BYTES;
  localparam int AXI_READS = 32;
  localparam int AXI_WRITES = 16;

  // register port
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // RAM instance IDs for the bit-flip hook
  localparam int RAM_ID_DIR_BANK0 = 0;
  localparam int RAM_ID_LB_BEAT0 = 4;
  localparam int RAM_ID_ALC_WORD0 = 8;
  localparam int RAM_ID_ALC_OPERAND = 16;

  // egress sources
  localparam int RSP_SOURCES = 4;
  localparam int RSP_SRC_INGRESS = 0;
  localparam int RSP_SRC_TRACKER = 1;
  localparam int RSP_SRC_ALC = 2;
  localparam int RSP_SRC_SYNC = 3;
  localparam int SNP_SOURCES = 1;
  localparam int DOUT_SOURCES = 1;

  typedef logic [AGENT_W-1:0] agent_t;
  typedef logic [AGENTS-1:0] agent_vec_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [OWNER_W-1:0] owner_t;
  typedef logic [TRK_W-1:0] trk_t;
  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [OWNERS-1:0] owner_vec_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [LINE_BLOCKS-1:0] block_vec_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [ATTEMPT_W-1:0] attempt_t;
  typedef logic [PRESENCE_W-1:0] presence_t;
  typedef logic [BEAT_W-1:0] beat_data_t;
  typedef logic [BEAT_BYTES-1:0] beat_mask_t;
  typedef logic [$clog2(VICTIMS)-1:0] victim_t;
  typedef logic [VICTIMS-1:0] victim_vec_t;

  // request opcodes
  typedef enum logic [3:0] {
    REQ_READ_SHARED       = 4'd0,
    REQ_READ_UNIQUE       = 4'd1,
    REQ_CLEAN_UNIQUE      = 4'd2,
    REQ_WRITEBACK_FULL    = 4'd3,
    REQ_WRITEBACK_PARTIAL = 4'd4,
    REQ_EVICT             = 4'd5,
    REQ_READ_NOSNP        = 4'd6,
    REQ_WRITE_NOSNP       = 4'd7,
    REQ_ATOMIC            = 4'd8,
    REQ_SYNC              = 4'd9,
    REQ_REDUCE            = 4'd10
  } req_op_e;

  typedef enum logic [3:0] {
    AMO_ADD  = 4'd0,
    AMO_AND  = 4'd1,
    AMO_OR   = 4'd2,
    AMO_XOR  = 4'd3,
    AMO_SWAP = 4'd4,
    AMO_SMIN = 4'd5,
    AMO_SMAX = 4'd6,
    AMO_UMIN = 4'd7,
    AMO_UMAX = 4'd8,
    AMO_CAS  = 4'd9,
    AMO_FADD = 4'd10,
    AMO_FMIN = 4'd11,
    AMO_FMAX = 4'd12
  } amo_op_e;

  typedef enum logic {
    CLASS_READ      = 1'b0,
    CLASS_WRITEBACK = 1'b1
  } credit_class_e;

  typedef enum logic [2:0] {
    RSP_COMP         = 3'd0,
    RSP_COMP_DBID    = 3'd1,
    RSP_DBID         = 3'd2,
    RSP_RETRY        = 3'd3,
    RSP_CREDIT_GRANT = 3'd4,
    RSP_AMO_RESULT   = 3'd5
  } rsp_op_e;

  typedef enum logic [1:0] {
    STATUS_OK     = 2'd0,
    STATUS_ERROR  = 2'd1,
    STATUS_POISON = 2'd2
  } status_e;

  typedef enum logic [1:0] {
    GRANT_I = 2'd0,
    GRANT_S = 2'd1,
    GRANT_E = 2'd2
  } grant_e;

  typedef enum logic [1:0] {
    SNP_FWD_SHARED = 2'd0,
    SNP_FWD_UNIQUE = 2'd1,
    SNP_RECALL     = 2'd2,
    SNP_INVALIDATE = 2'd3
  } snp_op_e;

  typedef enum logic [1:0] {
    SRSP_COMP_ACK = 2'd0,
    SRSP_INV_ACK  = 2'd1,
    SRSP_NO_COPY  = 2'd2,
    SRSP_FWD_DONE = 2'd3
  } srsp_op_e;

  typedef enum logic [1:0] {
    DIN_WRITE    = 2'd0,
    DIN_SNOOP    = 2'd1,
    DIN_SNOOP_FWD = 2'd2
  } din_kind_e;

  typedef enum logic [1:0] {
    DIR_I = 2'd0,
    DIR_S = 2'd1,
    DIR_O = 2'd2
  } dir_state_e;

  // request channel
  typedef struct packed {
    req_op_e op;
    agent_t src;
    txn_t txn;
    logic credit_used;
    addr_t addr;
    amo_op_e amo_op;
    logic amo_size64;
    logic amo_posted;
    logic [AMO_OPERAND_W-1:0] amo_operand;
  } req_t;

  typedef struct packed {
    logic header_parity;
    logic payload_parity;
    req_t req;
  } req_msg_t;

  // response channel
  typedef struct packed {
    rsp_op_e op;
    agent_t dest;
    txn_t txn;
    owner_t home_id;
    status_e status;
    credit_class_e credit_class;
    grant_e grant;
    logic [AMO_RESULT_W-1:0] result;
  } rsp_t;

  typedef struct packed {
    logic parity;
    rsp_t rsp;
  } rsp_msg_t;

  // snoop channel
  typedef struct packed {
    snp_op_e op;
    agent_t dest;
    owner_t owner;
    attempt_t attempt;
    line_t line;
    agent_t fwd_agent;
    txn_t fwd_txn;
  } snp_t;

  typedef struct packed {
    logic parity;
    snp_t snp;
  } snp_msg_t;

  // snoop-response channel
  typedef struct packed {
    srsp_op_e op;
    agent_t src;
    owner_t owner;
    attempt_t attempt;
  } srsp_t;

  typedef struct packed {
    logic parity;
    srsp_t srsp;
  } srsp_msg_t;

  // data-in channel
  typedef struct packed {
    din_kind_e kind;
    agent_t src;
    owner_t owner;
    attempt_t attempt;
    logic beat;
    logic poison;
    beat_mask_t mask;
    beat_data_t data;
  } din_t;

  typedef struct packed {
    logic header_parity;
    logic payload_parity;
    din_t din;
  } din_msg_t;

  // data-out channel
  typedef struct packed {
    agent_t dest;
    txn_t txn;
    owner_t home_id;
    grant_e grant;
    logic beat;
    logic poison;
    beat_data_t data;
  } dout_t;

  typedef struct packed {
    logic header_parity;
    logic payload_parity;
    dout_t dout;
  } dout_msg_t;

  // directory lookup, tracker to directory
  typedef struct packed {
    owner_t owner;
    req_op_e op;
    agent_t src;
    txn_t txn;
    line_t line;
  } dir_lookup_t;

  typedef enum logic [1:0] {
    REPLAY_NONE        = 2'd0,
    REPLAY_BUSY_WAYS   = 2'd1,
    REPLAY_VICTIM_FULL = 2'd2,
    REPLAY_IN_VICTIM   = 2'd3
  } replay_cause_e;

  // directory result at D4, directory to tracker
  typedef struct packed {
    owner_t owner;
    logic replay;
    replay_cause_e replay_cause;
    victim_t victim;
    set_t set;
    way_t way;
    logic way_valid;
    dir_state_e state_before;
    agent_t owner_agent;
    logic requester_present;
    logic snoop;
    snp_op_e snoop_op;
    logic mem_read;
    logic send_data;
    grant_e grant;
    logic stale;
    logic lost_line;
  } dir_result_t;

  // entry moved to the victim buffer at D4, directory to victim engine
  typedef struct packed {
    victim_t    index;
    line_t      line;
    dir_state_e state;
    agent_vec_t targets;
    logic       lost;
  } vic_alloc_t;

  // snoop job, directory (or victim engine) to snoop unit
  typedef struct packed {
    owner_t owner;
    snp_op_e op;
    agent_vec_t targets;
    agent_t fwd_agent;
    txn_t fwd_txn;
    line_t line;
  } snp_job_t;

  // snoop job summary, snoop unit to owner
  // lost: a target was quarantined before it answered, so dirty data may be gone
  typedef struct packed {
    owner_t owner;
    logic got_data;
    logic fwd_done;
    logic no_copy;
    logic lost;
  } snp_done_t;

  // line send, tracker to line buffers
  typedef struct packed {
    owner_t line_index;
    agent_t dest;
    txn_t txn;
    owner_t home_id;
    grant_e grant;
    logic poison;
  } lb_send_t;

  // memory requests, tracker to memory port
  typedef struct packed {
    owner_t owner;
    line_t line;
  } axi_req_t;

  // memory read beat, memory port to line buffers
  typedef struct packed {
    owner_t owner;
    logic beat;
    logic poison;
    beat_data_t data;
  } lb_rbeat_t;

  // write-data read, memory port to line buffers
  typedef struct packed {
    owner_t owner;
    logic beat;
  } lb_wread_t;

  typedef struct packed {
    beat_data_t data;
    beat_mask_t strb;
    logic poison;
  } lb_wdata_t;

  // error events toward the RAS logs and counters
  typedef enum logic [4:0] {
    EVT_REQ_HEADER_PARITY  = 5'd0,
    EVT_REQ_PAYLOAD_PARITY = 5'd1,
    EVT_CREDIT_MISUSE      = 5'd2,
    EVT_SRSP_PARITY        = 5'd3,
    EVT_DIN_HEADER_PARITY  = 5'd4,
    EVT_DIN_PAYLOAD_PARITY = 5'd5,
    EVT_SNOOP_UNEXPECTED   = 5'd6,
    EVT_DIN_UNEXPECTED     = 5'd7,
    EVT_COMPACK_UNEXPECTED = 5'd8,
    EVT_DIR_CORRECTABLE    = 5'd9,
    EVT_DIR_UNCORRECTABLE  = 5'd10,
    EVT_LB_CORRECTABLE     = 5'd11,
    EVT_LB_UNCORRECTABLE   = 5'd12,
    EVT_AXI_READ_ERROR     = 5'd13,
    EVT_AXI_WRITE_ERROR    = 5'd14,
    EVT_LOST_LINE          = 5'd15,
    EVT_ALC_CORRECTABLE    = 5'd16,
    EVT_ALC_UNCORRECTABLE  = 5'd17,
    EVT_SNOOP_DUPLICATE    = 5'd18,
    EVT_SNOOP_TIMEOUT      = 5'd19,
    EVT_SNOOP_RESEND       = 5'd20,
    EVT_QUARANTINE         = 5'd21,
    EVT_QUARANTINE_DROP    = 5'd22,
    EVT_REQ_QUARANTINED    = 5'd23,
    EVT_WATCHDOG           = 5'd24,
    EVT_CREDIT_RECLAIM     = 5'd25,
    EVT_BCAST_OVERFLOW     = 5'd26,
    EVT_RETRY              = 5'd27
  } evt_kind_e;

  localparam int EVT_KINDS = 28;

  // One strobe per event kind raised by a unit in a cycle, beside the log record.
  // A unit that can raise one kind twice in a cycle gives the second one a cycle
  // later, so the RAS counters see every event.
  typedef logic [EVT_KINDS-1:0] evt_count_t;

  typedef struct packed {
    evt_kind_e kind;
    agent_t agent;
    owner_t owner;
    set_t set;
    way_t way;
    logic [7:0] syndrome;
    logic [1:0] detail;
    line_t line;
  } evt_t;


  // broadcast-set table, directory to RAS
  localparam int BCAST_SETS = 8;
  localparam int BCAST_INDEX_W = 3;

  typedef struct packed {
    logic     valid;
    set_t     set;
    way_vec_t disabled;
  } bcast_entry_t;

  // atomic ALU operation, atomic line cache to ALU
  // tag names the 64-bit word: line cache slot and word in the line
  localparam int ALC_LINES = 16;
  localparam int ALC_SLOT_W = 4;
  localparam int LINE_WORDS = 8;
  localparam int LINE_WORD_W = 3;
  localparam int ALU_TAG_W = ALC_SLOT_W + LINE_WORD_W;
  localparam int ALU_FWD_DEPTH = 3;

  typedef logic [ALU_TAG_W-1:0] alu_tag_t;
  typedef logic [63:0] word_t;

  // A sync request reads its word through the ALU, and the sync unit decides its
  // outcome beside it.
  typedef struct packed {
    owner_t   owner;
    alu_tag_t tag;
    logic     sync;
    amo_op_e  op;
    logic     size64;
    logic     upper;
    word_t    operand;
    word_t    compare;
    word_t    old;
    logic     old_poison;
  } alu_op_t;

  // ALU result: the new word to write, the value returned to the requester. A parked
  // sync request is answered later by the sync unit, so it has no answer here.
  typedef struct packed {
    owner_t   owner;
    alu_tag_t tag;
    word_t    word;
    word_t    result;
    logic     write;
    status_e  status;
    logic     sync;
    logic     parked;
  } alu_result_t;

  // atomic line cache toward the hazard unit: the slots, then the line being evicted
  localparam int ALC_TAGS = ALC_LINES + 1;
  localparam int ALC_TAG_W = $clog2(ALC_TAGS);
  localparam int ALC_EVICT_TAG = ALC_LINES;

  typedef logic [ALC_SLOT_W-1:0] alc_slot_t;
  typedef logic [ALC_TAGS-1:0] alc_tag_vec_t;
  typedef logic [ALC_TAG_W-1:0] alc_tag_index_t;

  // A poisoned line stays in its slot while reductions pin it, and takes no new pin
  typedef struct packed {
    logic  valid;
    logic  flushing;
    logic  poisoned;
    line_t line;
  } alc_tag_t;

  // head atomic asking for its merged line to be installed, tracker to line cache
  // A head reduction installs its merged line without executing
  typedef struct packed {
    trk_t  trk;
    line_t line;
    logic  poison;
    logic  reduce;
  } alc_install_t;

  // Line reduction lanes: four 64-bit lanes take one beat of the line per cycle, or
  // half a beat (two words) for an FP32 add. Each 32-bit element of the beat has its
  // own select, and an element not selected keeps its old value.
  localparam int LANES = 4;
  localparam int LANE_ELEMS = 2 * LANES;

  typedef struct packed {
    trk_t                    trk;
    alc_slot_t               slot;
    amo_op_e                 op;
    logic                    size64;
    logic                    beat;
    logic                    half;
    logic                    last;
    logic [LANE_ELEMS-1:0]   select;
    word_t [LANES-1:0]       old;
    word_t [LANES-1:0]       operand;
  } lanes_op_t;

  // Words outside an FP32 add's half come back unchanged, with their valid bit clear
  typedef struct packed {
    trk_t                    trk;
    alc_slot_t               slot;
    logic                    beat;
    logic                    half;
    logic                    last;
    logic [LANES-1:0]        word_valid;
    word_t [LANES-1:0]       word;
  } lanes_result_t;

  // reduction errors toward the RAS log, with the cause as REDUCE_ERR_LOG gives it
  typedef enum logic [2:0] {
    REDUCE_CAUSE_MALFORMED      = 3'd0,
    REDUCE_CAUSE_PARTIAL_MASK   = 3'd1,
    REDUCE_CAUSE_OPERAND_POISON = 3'd2,
    REDUCE_CAUSE_LINE_POISON    = 3'd3,
    REDUCE_CAUSE_ABANDONED      = 3'd4
  } reduce_cause_e;

  typedef struct packed {
    reduce_cause_e cause;
    agent_t        agent;
    txn_t          txn;
    line_t         line;
  } reduce_err_t;

  // line beat copied from the atomic line cache into a line buffer
  typedef struct packed {
    owner_t     line;
    logic       beat;
    logic       poison;
    beat_data_t data;
  } lb_copy_t;

  // Atomics, sync requests and reductions share the line order, the recall and the
  // line cache
  function automatic logic req_is_amo(req_op_e op);
    return op inside {REQ_ATOMIC, REQ_SYNC, REQ_REDUCE};
  endfunction

  // A sync request takes amo_op 0 to 2 on an aligned 64-bit word, and is never posted
  localparam logic [3:0] SYNC_OP_LAST = 4'd2;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic sync_request_valid(req_t req);
    return req.op == REQ_SYNC && 4'(req.amo_op) <= SYNC_OP_LAST && req.amo_size64 &&
        !req.amo_posted && req.addr[2:0] == 3'd0;
  endfunction

  // A reduction takes every atomic operation but swap and compare-and-swap on a whole
  // aligned line, and is always posted
  function automatic logic reduce_request_valid(req_t req);
    return req.op == REQ_REDUCE && req.amo_posted && req.addr[LINE_OFFSET_W-1:0] == '0 &&
        req.amo_op inside {AMO_ADD, AMO_AND, AMO_OR, AMO_XOR, AMO_SMIN, AMO_SMAX, AMO_UMIN,
                           AMO_UMAX, AMO_FADD, AMO_FMIN, AMO_FMAX};
  endfunction

  // An atomic, sync request or reduction is served by the line cache only when its
  // operation is known and its address is aligned to its size.
  function automatic logic amo_request_valid(req_t req);
    return (req.op == REQ_ATOMIC && req.amo_op inside {[AMO_ADD : AMO_FMAX]} &&
            (req.amo_size64 ? req.addr[2:0] == 3'd0 : req.addr[1:0] == 2'd0)) ||
        sync_request_valid(req) || reduce_request_valid(req);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // parity helpers, even parity over the covered fields
  // Each helper takes the whole message and covers part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic req_header_parity(req_t req);
    return ^{req.op, req.src, req.txn, req.credit_used};
  endfunction

  function automatic logic req_payload_parity(req_t req);
    return ^{req.addr, req.amo_op, req.amo_size64, req.amo_posted, req.amo_operand};
  endfunction

  function automatic logic din_header_parity(din_t din);
    return ^{din.kind, din.src, din.owner, din.attempt, din.beat};
  endfunction

  function automatic logic din_payload_parity(din_t din);
    return ^{din.poison, din.mask, din.data};
  endfunction

  function automatic logic dout_header_parity(dout_t dout);
    return ^{dout.dest, dout.txn, dout.home_id, dout.grant, dout.beat};
  endfunction

  function automatic logic dout_payload_parity(dout_t dout);
    return ^{dout.poison, dout.data};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // request decode
  function automatic credit_class_e req_class(req_op_e op);
    return (op inside {REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL, REQ_EVICT}) ? CLASS_WRITEBACK
                                                                              : CLASS_READ;
  endfunction

  function automatic logic req_op_known(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITEBACK_FULL,
                      REQ_WRITEBACK_PARTIAL, REQ_EVICT, REQ_READ_NOSNP, REQ_WRITE_NOSNP,
                      REQ_ATOMIC, REQ_SYNC, REQ_REDUCE};
  endfunction

  // address fields, each taking part of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t line_set(line_t line);
    return line[SET_LSB-LINE_OFFSET_W+:SET_W];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return {line[LINE_W-1-:TAG_HIGH_W], line[INTERLEAVE_LSB-LINE_OFFSET_W+:INTERLEAVE_W]};
  endfunction

  function automatic bank_t set_bank(set_t set);
    return set[BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Agent IDs past AGENTS decode to nothing.
  function automatic logic agent_in(agent_vec_t agents, agent_t agent);
    logic found;
    found = 1'b0;
    for (int index = 0; index < AGENTS; index++) begin
      found |= agents[index] && agent == AGENT_W'(index);
    end
    return found;
  endfunction

  // Agent IDs past AGENTS decode to nothing.
  function automatic agent_vec_t agent_decode(agent_t agent);
    agent_vec_t onehot;
    for (int index = 0; index < AGENTS; index++) begin
      onehot[index] = agent == AGENT_W'(index);
    end
    return onehot;
  endfunction

  // owner ID decodes
  function automatic owner_vec_t owner_decode(owner_t owner);
    owner_vec_t onehot;
    for (int index = 0; index < OWNERS; index++) begin
      onehot[index] = owner == OWNER_W'(index);
    end
    return onehot;
  endfunction

  // tracker and victim parts of the owner decode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_vec_t owner_tracker(owner_t owner);
    owner_vec_t onehot;
    onehot = owner_decode(owner);
    return onehot[TRACKERS-1:0];
  endfunction

  function automatic victim_vec_t owner_victim(owner_t owner);
    owner_vec_t onehot;
    onehot = owner_decode(owner);
    return onehot[OWNERS-1:TRACKERS];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
