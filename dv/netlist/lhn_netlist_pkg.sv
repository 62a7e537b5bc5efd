// Message formats and sizes of the layout build, taken from the interface specification
package lhn_netlist_pkg;

  // layout build
  localparam int AGENTS = 36;
  localparam int AGENT_W = 6;
  localparam int TRACKERS = 16;
  localparam int VICTIMS = 8;
  localparam int LINE_BLOCKS = 8;
  localparam int OWNER_W = 5;
  localparam int TXN_W = 8;
  localparam int SETS = 256;
  localparam int WAYS = 16;
  localparam int CREDITS = 8;

  // home IDs: trackers, then victim entries, then line blocks
  localparam int BLOCK_BASE = TRACKERS + VICTIMS;

  // lines and beats
  localparam int ADDR_W = 48;
  localparam int LINE_W = 42;
  localparam int BEAT_W = 256;
  localparam int BEAT_BYTES = 32;
  localparam int LINE_BITS = 512;
  localparam int LINE_BYTES = 64;

  typedef logic [AGENT_W-1:0] agent_t;
  typedef logic [OWNER_W-1:0] owner_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;

  // request opcodes
  localparam logic [3:0] OP_READ_SHARED = 4'd0;
  localparam logic [3:0] OP_READ_UNIQUE = 4'd1;
  localparam logic [3:0] OP_CLEAN_UNIQUE = 4'd2;
  localparam logic [3:0] OP_WRITEBACK_FULL = 4'd3;
  localparam logic [3:0] OP_WRITEBACK_PARTIAL = 4'd4;
  localparam logic [3:0] OP_EVICT = 4'd5;
  localparam logic [3:0] OP_READ_NOSNP = 4'd6;
  localparam logic [3:0] OP_WRITE_NOSNP = 4'd7;
  localparam logic [3:0] OP_ATOMIC = 4'd8;

  // atomic operations
  localparam logic [3:0] AMO_ADD = 4'd0;
  localparam logic [3:0] AMO_OR = 4'd2;
  localparam logic [3:0] AMO_SWAP = 4'd4;

  // response opcodes
  localparam logic [2:0] RSP_COMP = 3'd0;
  localparam logic [2:0] RSP_COMP_DBID = 3'd1;
  localparam logic [2:0] RSP_DBID = 3'd2;
  localparam logic [2:0] RSP_RETRY = 3'd3;
  localparam logic [2:0] RSP_CREDIT_GRANT = 3'd4;
  localparam logic [2:0] RSP_ATOMIC_RESULT = 3'd5;

  localparam logic [1:0] STATUS_OK = 2'd0;

  localparam logic [1:0] GRANT_NONE = 2'd0;
  localparam logic [1:0] GRANT_SHARED = 2'd1;
  localparam logic [1:0] GRANT_EXCLUSIVE = 2'd2;

  localparam logic [1:0] SNP_FORWARD_SHARED = 2'd0;
  localparam logic [1:0] SNP_FORWARD_UNIQUE = 2'd1;
  localparam logic [1:0] SNP_RECALL = 2'd2;
  localparam logic [1:0] SNP_INVALIDATE = 2'd3;

  localparam logic [1:0] SRSP_COMP_ACK = 2'd0;
  localparam logic [1:0] SRSP_INV_ACK = 2'd1;
  localparam logic [1:0] SRSP_NO_COPY = 2'd2;
  localparam logic [1:0] SRSP_FWD_DONE = 2'd3;

  localparam logic [1:0] DIN_WRITE = 2'd0;
  localparam logic [1:0] DIN_SNOOP = 2'd1;
  localparam logic [1:0] DIN_SNOOP_FORWARD = 2'd2;

  // request (203 bits)
  typedef struct packed {
    logic [3:0]   op;
    agent_t       src;
    txn_t         txn;
    logic         credit_used;
    addr_t        addr;
    logic [3:0]   amo_op;
    logic         amo_size64;
    logic         amo_posted;
    logic [127:0] amo_operand;
  } req_t;

  typedef struct packed {
    logic header_parity;
    logic payload_parity;
    req_t req;
  } req_msg_t;

  // response (92 bits)
  typedef struct packed {
    logic [2:0]  op;
    agent_t      dest;
    txn_t        txn;
    owner_t      home_id;
    logic [1:0]  status;
    logic        credit_class;
    logic [1:0]  grant;
    logic [63:0] result;
  } rsp_t;

  typedef struct packed {
    logic parity;
    rsp_t rsp;
  } rsp_msg_t;

  // snoop (72 bits)
  typedef struct packed {
    logic [1:0] op;
    agent_t     dest;
    owner_t     owner;
    logic [1:0] attempt;
    line_t      line;
    agent_t     fwd_agent;
    txn_t       fwd_txn;
  } snp_t;

  typedef struct packed {
    logic parity;
    snp_t snp;
  } snp_msg_t;

  // snoop response (16 bits)
  typedef struct packed {
    logic [1:0] op;
    agent_t     src;
    owner_t     owner;
    logic [1:0] attempt;
  } srsp_t;

  typedef struct packed {
    logic  parity;
    srsp_t srsp;
  } srsp_msg_t;

  // data in (307 bits)
  typedef struct packed {
    logic [1:0]            kind;
    agent_t                src;
    owner_t                owner;
    logic [1:0]            attempt;
    logic                  beat;
    logic                  poison;
    logic [BEAT_BYTES-1:0] mask;
    beat_t                 data;
  } din_t;

  typedef struct packed {
    logic header_parity;
    logic payload_parity;
    din_t din;
  } din_msg_t;

  // data out (281 bits)
  typedef struct packed {
    agent_t     dest;
    txn_t       txn;
    owner_t     home_id;
    logic [1:0] grant;
    logic       beat;
    logic       poison;
    beat_t      data;
  } dout_t;

  typedef struct packed {
    logic  header_parity;
    logic  payload_parity;
    dout_t dout;
  } dout_msg_t;

  // Messages toward the home, with even parity
  function automatic req_msg_t make_req(req_t req);
    req_msg_t message;
    message.req = req;
    message.header_parity = ^{req.op, req.src, req.txn, req.credit_used};
    message.payload_parity = ^{req.addr, req.amo_op, req.amo_size64, req.amo_posted,
                               req.amo_operand};
    return message;
  endfunction

  function automatic srsp_msg_t make_srsp(srsp_t srsp);
    srsp_msg_t message;
    message.srsp   = srsp;
    message.parity = ^srsp;
    return message;
  endfunction

  function automatic din_msg_t make_din(din_t din);
    din_msg_t message;
    message.din = din;
    message.header_parity = ^{din.kind, din.src, din.owner, din.attempt, din.beat};
    message.payload_parity = ^{din.poison, din.mask, din.data};
    return message;
  endfunction

  // Parity of messages from the home
  function automatic logic rsp_parity_ok(rsp_msg_t message);
    return message.parity == ^message.rsp;
  endfunction

  function automatic logic snp_parity_ok(snp_msg_t message);
    return message.parity == ^message.snp;
  endfunction

  function automatic logic dout_parity_ok(dout_msg_t message);
    dout_t dout;
    dout = message.dout;
    return message.header_parity == ^{dout.dest, dout.txn, dout.home_id, dout.grant, dout.beat}
        && message.payload_parity == ^{dout.poison, dout.data};
  endfunction

  // Memory contents before any write: every 64-bit word holds its line and its index.
  function automatic line_data_t line_pattern(line_t line);
    line_data_t data;
    for (int word = 0; word < 8; word++) begin
      data[64*word+:64] = {8'(word) ^ 8'hA5, 14'h2C5, line};
    end
    return data;
  endfunction

  function automatic line_t addr_line(addr_t addr);
    return addr[ADDR_W-1:6];
  endfunction

  // Bytes of a line written over another
  function automatic line_data_t merge_bytes(line_data_t base, line_data_t update,
                                             line_mask_t mask);
    line_data_t data;
    data = base;
    for (int index = 0; index < LINE_BYTES; index++) begin
      if (mask[index]) begin
        data[8*index+:8] = update[8*index+:8];
      end
    end
    return data;
  endfunction

  // Byte mask of a 64-bit word of a line
  function automatic line_mask_t word_mask(int word);
    line_mask_t mask;
    mask = '0;
    mask[8*word+:8] = 8'hFF;
    return mask;
  endfunction

  function automatic bit is_tracker(owner_t home_id);
    return int'(home_id) < TRACKERS;
  endfunction

  function automatic bit is_tracker_or_block(owner_t home_id);
    return int'(home_id) < TRACKERS ||
        (int'(home_id) >= BLOCK_BASE && int'(home_id) < BLOCK_BASE + LINE_BLOCKS);
  endfunction

endpackage
