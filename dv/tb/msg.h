// Port message formats of lhn_top
#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "bits.h"

namespace lhn {

// build sizes, picked by a define from the make fragment (lhn36 without one)
#if defined(LHN_BUILD_LHN128)
constexpr int AGENTS = 128;
constexpr int AGENT_W = 7;
constexpr bool PRESENCE_POINTERS = true;
constexpr int TRACKERS = 64;
constexpr int OWNER_W = 7;
constexpr int SETS = 2048;
constexpr int SET_W = 11;
#elif defined(LHN_BUILD_LAYOUT)
constexpr int AGENTS = 36;
constexpr int AGENT_W = 6;
constexpr bool PRESENCE_POINTERS = false;
constexpr int TRACKERS = 16;
constexpr int OWNER_W = 5;
constexpr int SETS = 256;
constexpr int SET_W = 8;
#else
constexpr int AGENTS = 36;
constexpr int AGENT_W = 6;
constexpr bool PRESENCE_POINTERS = false;
constexpr int TRACKERS = 64;
constexpr int OWNER_W = 7;
constexpr int SETS = 2048;
constexpr int SET_W = 11;
#endif
constexpr int TXN_W = 8;
constexpr int VICTIMS = 8;
constexpr int OWNERS = TRACKERS + VICTIMS;
// line blocks have the home IDs after the victim entries
#if defined(LHN_BUILD_LAYOUT)
constexpr int LINE_BLOCKS = 8;
#else
constexpr int LINE_BLOCKS = 16;
#endif
constexpr int BLOCK_BASE = OWNERS;
inline bool is_line_block(int home_id) {
    return home_id >= BLOCK_BASE && home_id < BLOCK_BASE + LINE_BLOCKS;
}
constexpr int WB_RESERVE = 8;
constexpr int RSP_CREDITS = 8;
constexpr int SNP_CREDITS = 8;
constexpr int DOUT_CREDITS = 8;

// common widths
constexpr int ADDR_W = 48;
constexpr int LINE_OFFSET_W = 6;
constexpr int LINE_W = ADDR_W - LINE_OFFSET_W;
constexpr int SET_LSB = 10;
constexpr int WAYS = 16;
constexpr int ATTEMPT_W = 2;
constexpr int BEATS = 2;
constexpr int BEAT_BYTES = 32;
constexpr int LINE_BYTES = BEATS * BEAT_BYTES;
constexpr int AMO_OPERAND_BYTES = 16;
constexpr int AMO_RESULT_W = 64;
constexpr int AXI_ID_W = 6;
constexpr int AXI_READS = 32;
constexpr int AXI_WRITES = 16;

// L2 models on the lowest agents, non-coherent requesters above them. In lhn128 the
// non-coherent agents fill group 15 alone, so no coarse group holds one.
constexpr int COHERENT_AGENTS = AGENTS == 128 ? 120 : 32;

enum ReqOp : int {
    REQ_READ_SHARED = 0,
    REQ_READ_UNIQUE = 1,
    REQ_CLEAN_UNIQUE = 2,
    REQ_WRITEBACK_FULL = 3,
    REQ_WRITEBACK_PARTIAL = 4,
    REQ_EVICT = 5,
    REQ_READ_NOSNP = 6,
    REQ_WRITE_NOSNP = 7,
    REQ_ATOMIC = 8,
    REQ_SYNC = 9,
    REQ_REDUCE = 10
};

enum AmoOp : int { AMO_ADD = 0, AMO_SWAP = 4, AMO_CAS = 9 };

// sync operations, in amo_op of a Sync request
enum SyncOp : int { SYNC_LOCK_ACQUIRE = 0, SYNC_LOCK_RELEASE = 1, SYNC_BARRIER_ARRIVE = 2 };

enum CreditClass : int { CLASS_READ = 0, CLASS_WRITEBACK = 1 };

enum RspOp : int {
    RSP_COMP = 0,
    RSP_COMP_DBID = 1,
    RSP_DBID = 2,
    RSP_RETRY = 3,
    RSP_CREDIT_GRANT = 4,
    RSP_AMO_RESULT = 5
};

enum Status : int { STATUS_OK = 0, STATUS_ERROR = 1, STATUS_POISON = 2 };

enum Grant : int { GRANT_I = 0, GRANT_S = 1, GRANT_E = 2 };

enum SnpOp : int { SNP_FWD_SHARED = 0, SNP_FWD_UNIQUE = 1, SNP_RECALL = 2, SNP_INVALIDATE = 3 };

enum SrspOp : int { SRSP_COMP_ACK = 0, SRSP_INV_ACK = 1, SRSP_NO_COPY = 2, SRSP_FWD_DONE = 3 };

enum DinKind : int { DIN_WRITE = 0, DIN_SNOOP = 1, DIN_SNOOP_FWD = 2 };

// message widths
constexpr int REQ_W = 4 + AGENT_W + TXN_W + 1 + ADDR_W + 4 + 1 + 1 + 8 * AMO_OPERAND_BYTES;
constexpr int REQ_MSG_W = 2 + REQ_W;
constexpr int RSP_W = 3 + AGENT_W + TXN_W + OWNER_W + 2 + 1 + 2 + AMO_RESULT_W;
constexpr int RSP_MSG_W = 1 + RSP_W;
constexpr int SNP_W = 2 + AGENT_W + OWNER_W + ATTEMPT_W + LINE_W + AGENT_W + TXN_W;
constexpr int SNP_MSG_W = 1 + SNP_W;
constexpr int SRSP_W = 2 + AGENT_W + OWNER_W + ATTEMPT_W;
constexpr int SRSP_MSG_W = 1 + SRSP_W;
constexpr int DIN_W = 2 + AGENT_W + OWNER_W + ATTEMPT_W + 1 + 1 + BEAT_BYTES + 8 * BEAT_BYTES;
constexpr int DIN_MSG_W = 2 + DIN_W;
constexpr int DOUT_W = AGENT_W + TXN_W + OWNER_W + 2 + 1 + 1 + 8 * BEAT_BYTES;
constexpr int DOUT_MSG_W = 2 + DOUT_W;

constexpr int words_of(int width) { return (width + 31) / 32; }

using Beat = std::array<uint8_t, BEAT_BYTES>;

struct Req {
    int op = 0;
    int src = 0;
    int txn = 0;
    bool credit_used = false;
    uint64_t addr = 0;
    int amo_op = 0;
    bool amo_size64 = false;
    bool amo_posted = false;
    std::array<uint8_t, AMO_OPERAND_BYTES> amo_operand{};
};

struct ReqMsg {
    bool header_parity = false;
    bool payload_parity = false;
    Req req;
};

struct Rsp {
    int op = 0;
    int dest = 0;
    int txn = 0;
    int home_id = 0;
    int status = 0;
    int credit_class = 0;
    int grant = 0;
    uint64_t result = 0;
};

struct RspMsg {
    bool parity = false;
    Rsp rsp;
};

struct Snp {
    int op = 0;
    int dest = 0;
    int owner = 0;
    int attempt = 0;
    uint64_t line = 0;
    int fwd_agent = 0;
    int fwd_txn = 0;
};

struct SnpMsg {
    bool parity = false;
    Snp snp;
};

struct Srsp {
    int op = 0;
    int src = 0;
    int owner = 0;
    int attempt = 0;
};

struct SrspMsg {
    bool parity = false;
    Srsp srsp;
};

struct Din {
    int kind = 0;
    int src = 0;
    int owner = 0;
    int attempt = 0;
    int beat = 0;
    bool poison = false;
    uint32_t mask = 0;
    Beat data{};
};

struct DinMsg {
    bool header_parity = false;
    bool payload_parity = false;
    Din din;
};

struct Dout {
    int dest = 0;
    int txn = 0;
    int home_id = 0;
    int grant = 0;
    int beat = 0;
    bool poison = false;
    Beat data{};
};

struct DoutMsg {
    bool header_parity = false;
    bool payload_parity = false;
    Dout dout;
};

// parity as the home computes it
bool req_header_parity(const Req& req);
bool req_payload_parity(const Req& req);
bool rsp_parity(const Rsp& rsp);
bool snp_parity(const Snp& snp);
bool srsp_parity(const Srsp& srsp);
bool din_header_parity(const Din& din);
bool din_payload_parity(const Din& din);
bool dout_header_parity(const Dout& dout);
bool dout_payload_parity(const Dout& dout);

// well-formed messages with correct parity
ReqMsg make_req_msg(const Req& req);
SrspMsg make_srsp_msg(const Srsp& srsp);
DinMsg make_din_msg(const Din& din);

BitVec pack(const ReqMsg& msg);
BitVec pack(const RspMsg& msg);
BitVec pack(const SnpMsg& msg);
BitVec pack(const SrspMsg& msg);
BitVec pack(const DinMsg& msg);
BitVec pack(const DoutMsg& msg);

ReqMsg unpack_req(const BitVec& bits);
RspMsg unpack_rsp(const BitVec& bits);
SnpMsg unpack_snp(const BitVec& bits);
SrspMsg unpack_srsp(const BitVec& bits);
DinMsg unpack_din(const BitVec& bits);
DoutMsg unpack_dout(const BitVec& bits);

// address helpers
inline uint64_t line_of(uint64_t addr) { return addr >> LINE_OFFSET_W; }
inline uint64_t addr_of(uint64_t line) { return line << LINE_OFFSET_W; }
inline int set_of(uint64_t line) {
    return static_cast<int>((line >> (SET_LSB - LINE_OFFSET_W)) & (SETS - 1));
}

inline int req_class(int op) {
    return (op == REQ_WRITEBACK_FULL || op == REQ_WRITEBACK_PARTIAL || op == REQ_EVICT)
               ? CLASS_WRITEBACK
               : CLASS_READ;
}

// Opcode 9 and the sync registers are live since the barrier and queue-lock unit is on
// the request path. Set it false for a tree without it, where opcode 9 is reserved.
constexpr bool SYNC_CONNECTED = true;

// Opcode 10 and the reduction registers, live once the line cache runs reductions. Opcodes
// 11 to 15 stay reserved.
constexpr bool REDUCE_CONNECTED = true;

inline bool req_op_known(int op) {
    const int last = REDUCE_CONNECTED ? REQ_REDUCE : SYNC_CONNECTED ? REQ_SYNC : REQ_ATOMIC;
    return op >= REQ_READ_SHARED && op <= last;
}

// requests that execute where an atomic executes
inline bool executes_at_home(int op) {
    return op == REQ_ATOMIC || op == REQ_SYNC || op == REQ_REDUCE;
}

const char* req_op_name(int op);
const char* rsp_op_name(int op);
const char* snp_op_name(int op);
const char* srsp_op_name(int op);
const char* grant_name(int grant);

std::string describe(const Req& req);
std::string describe(const Rsp& rsp);
std::string describe(const Snp& snp);
std::string describe(const Srsp& srsp);

}  // namespace lhn
