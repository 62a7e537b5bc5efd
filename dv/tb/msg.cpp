// Pack and unpack of the port messages
#include "msg.h"

#include <cstdio>

namespace lhn {

namespace {

uint64_t field_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

bool parity_field(uint64_t value, int width) { return parity64(value & field_mask(width)); }

// fields of each struct in declaration order, shared by pack and unpack
void put_req(Packer& p, const Req& r) {
    p.put(4, r.op);
    p.put(AGENT_W, r.src);
    p.put(TXN_W, r.txn);
    p.put(1, r.credit_used);
    p.put(ADDR_W, r.addr);
    p.put(4, r.amo_op);
    p.put(1, r.amo_size64);
    p.put(1, r.amo_posted);
    p.put_bytes(r.amo_operand.data(), AMO_OPERAND_BYTES);
}

void get_req(Unpacker& u, Req& r) {
    r.op = static_cast<int>(u.get(4));
    r.src = static_cast<int>(u.get(AGENT_W));
    r.txn = static_cast<int>(u.get(TXN_W));
    r.credit_used = u.get(1);
    r.addr = u.get(ADDR_W);
    r.amo_op = static_cast<int>(u.get(4));
    r.amo_size64 = u.get(1);
    r.amo_posted = u.get(1);
    u.get_bytes(r.amo_operand.data(), AMO_OPERAND_BYTES);
}

void put_rsp(Packer& p, const Rsp& r) {
    p.put(3, r.op);
    p.put(AGENT_W, r.dest);
    p.put(TXN_W, r.txn);
    p.put(OWNER_W, r.home_id);
    p.put(2, r.status);
    p.put(1, r.credit_class);
    p.put(2, r.grant);
    p.put(AMO_RESULT_W, r.result);
}

void get_rsp(Unpacker& u, Rsp& r) {
    r.op = static_cast<int>(u.get(3));
    r.dest = static_cast<int>(u.get(AGENT_W));
    r.txn = static_cast<int>(u.get(TXN_W));
    r.home_id = static_cast<int>(u.get(OWNER_W));
    r.status = static_cast<int>(u.get(2));
    r.credit_class = static_cast<int>(u.get(1));
    r.grant = static_cast<int>(u.get(2));
    r.result = u.get(AMO_RESULT_W);
}

void put_snp(Packer& p, const Snp& s) {
    p.put(2, s.op);
    p.put(AGENT_W, s.dest);
    p.put(OWNER_W, s.owner);
    p.put(ATTEMPT_W, s.attempt);
    p.put(LINE_W, s.line);
    p.put(AGENT_W, s.fwd_agent);
    p.put(TXN_W, s.fwd_txn);
}

void get_snp(Unpacker& u, Snp& s) {
    s.op = static_cast<int>(u.get(2));
    s.dest = static_cast<int>(u.get(AGENT_W));
    s.owner = static_cast<int>(u.get(OWNER_W));
    s.attempt = static_cast<int>(u.get(ATTEMPT_W));
    s.line = u.get(LINE_W);
    s.fwd_agent = static_cast<int>(u.get(AGENT_W));
    s.fwd_txn = static_cast<int>(u.get(TXN_W));
}

void put_srsp(Packer& p, const Srsp& s) {
    p.put(2, s.op);
    p.put(AGENT_W, s.src);
    p.put(OWNER_W, s.owner);
    p.put(ATTEMPT_W, s.attempt);
}

void get_srsp(Unpacker& u, Srsp& s) {
    s.op = static_cast<int>(u.get(2));
    s.src = static_cast<int>(u.get(AGENT_W));
    s.owner = static_cast<int>(u.get(OWNER_W));
    s.attempt = static_cast<int>(u.get(ATTEMPT_W));
}

void put_din(Packer& p, const Din& d) {
    p.put(2, d.kind);
    p.put(AGENT_W, d.src);
    p.put(OWNER_W, d.owner);
    p.put(ATTEMPT_W, d.attempt);
    p.put(1, d.beat);
    p.put(1, d.poison);
    p.put(BEAT_BYTES, d.mask);
    p.put_bytes(d.data.data(), BEAT_BYTES);
}

void get_din(Unpacker& u, Din& d) {
    d.kind = static_cast<int>(u.get(2));
    d.src = static_cast<int>(u.get(AGENT_W));
    d.owner = static_cast<int>(u.get(OWNER_W));
    d.attempt = static_cast<int>(u.get(ATTEMPT_W));
    d.beat = static_cast<int>(u.get(1));
    d.poison = u.get(1);
    d.mask = static_cast<uint32_t>(u.get(BEAT_BYTES));
    u.get_bytes(d.data.data(), BEAT_BYTES);
}

void put_dout(Packer& p, const Dout& d) {
    p.put(AGENT_W, d.dest);
    p.put(TXN_W, d.txn);
    p.put(OWNER_W, d.home_id);
    p.put(2, d.grant);
    p.put(1, d.beat);
    p.put(1, d.poison);
    p.put_bytes(d.data.data(), BEAT_BYTES);
}

void get_dout(Unpacker& u, Dout& d) {
    d.dest = static_cast<int>(u.get(AGENT_W));
    d.txn = static_cast<int>(u.get(TXN_W));
    d.home_id = static_cast<int>(u.get(OWNER_W));
    d.grant = static_cast<int>(u.get(2));
    d.beat = static_cast<int>(u.get(1));
    d.poison = u.get(1);
    u.get_bytes(d.data.data(), BEAT_BYTES);
}

// parity over a whole struct, through its packed form
template <typename T, typename Put>
bool struct_parity(const T& value, int width, Put put) {
    BitVec bits(width);
    Packer p(bits);
    put(p, value);
    p.finish();
    return bits.parity(0, width);
}

}  // namespace

bool req_header_parity(const Req& r) {
    return parity_field(r.op, 4) ^ parity_field(r.src, AGENT_W) ^ parity_field(r.txn, TXN_W) ^
           r.credit_used;
}

bool req_payload_parity(const Req& r) {
    return parity_field(r.addr, ADDR_W) ^ parity_field(r.amo_op, 4) ^ r.amo_size64 ^
           r.amo_posted ^ parity_bytes(r.amo_operand.data(), AMO_OPERAND_BYTES);
}

bool rsp_parity(const Rsp& r) { return struct_parity(r, RSP_W, put_rsp); }
bool snp_parity(const Snp& s) { return struct_parity(s, SNP_W, put_snp); }
bool srsp_parity(const Srsp& s) { return struct_parity(s, SRSP_W, put_srsp); }

bool din_header_parity(const Din& d) {
    return parity_field(d.kind, 2) ^ parity_field(d.src, AGENT_W) ^
           parity_field(d.owner, OWNER_W) ^ parity_field(d.attempt, ATTEMPT_W) ^
           (d.beat & 1);
}

bool din_payload_parity(const Din& d) {
    return d.poison ^ parity_field(d.mask, BEAT_BYTES) ^
           parity_bytes(d.data.data(), BEAT_BYTES);
}

bool dout_header_parity(const Dout& d) {
    return parity_field(d.dest, AGENT_W) ^ parity_field(d.txn, TXN_W) ^
           parity_field(d.home_id, OWNER_W) ^ parity_field(d.grant, 2) ^ (d.beat & 1);
}

bool dout_payload_parity(const Dout& d) {
    return d.poison ^ parity_bytes(d.data.data(), BEAT_BYTES);
}

ReqMsg make_req_msg(const Req& req) {
    ReqMsg m;
    m.req = req;
    m.header_parity = req_header_parity(req);
    m.payload_parity = req_payload_parity(req);
    return m;
}

SrspMsg make_srsp_msg(const Srsp& srsp) {
    SrspMsg m;
    m.srsp = srsp;
    m.parity = srsp_parity(srsp);
    return m;
}

DinMsg make_din_msg(const Din& din) {
    DinMsg m;
    m.din = din;
    m.header_parity = din_header_parity(din);
    m.payload_parity = din_payload_parity(din);
    return m;
}

BitVec pack(const ReqMsg& m) {
    BitVec bits(REQ_MSG_W);
    Packer p(bits);
    p.put(1, m.header_parity);
    p.put(1, m.payload_parity);
    put_req(p, m.req);
    p.finish();
    return bits;
}

BitVec pack(const RspMsg& m) {
    BitVec bits(RSP_MSG_W);
    Packer p(bits);
    p.put(1, m.parity);
    put_rsp(p, m.rsp);
    p.finish();
    return bits;
}

BitVec pack(const SnpMsg& m) {
    BitVec bits(SNP_MSG_W);
    Packer p(bits);
    p.put(1, m.parity);
    put_snp(p, m.snp);
    p.finish();
    return bits;
}

BitVec pack(const SrspMsg& m) {
    BitVec bits(SRSP_MSG_W);
    Packer p(bits);
    p.put(1, m.parity);
    put_srsp(p, m.srsp);
    p.finish();
    return bits;
}

BitVec pack(const DinMsg& m) {
    BitVec bits(DIN_MSG_W);
    Packer p(bits);
    p.put(1, m.header_parity);
    p.put(1, m.payload_parity);
    put_din(p, m.din);
    p.finish();
    return bits;
}

BitVec pack(const DoutMsg& m) {
    BitVec bits(DOUT_MSG_W);
    Packer p(bits);
    p.put(1, m.header_parity);
    p.put(1, m.payload_parity);
    put_dout(p, m.dout);
    p.finish();
    return bits;
}

ReqMsg unpack_req(const BitVec& bits) {
    ReqMsg m;
    Unpacker u(bits);
    m.header_parity = u.get(1);
    m.payload_parity = u.get(1);
    get_req(u, m.req);
    u.finish();
    return m;
}

RspMsg unpack_rsp(const BitVec& bits) {
    RspMsg m;
    Unpacker u(bits);
    m.parity = u.get(1);
    get_rsp(u, m.rsp);
    u.finish();
    return m;
}

SnpMsg unpack_snp(const BitVec& bits) {
    SnpMsg m;
    Unpacker u(bits);
    m.parity = u.get(1);
    get_snp(u, m.snp);
    u.finish();
    return m;
}

SrspMsg unpack_srsp(const BitVec& bits) {
    SrspMsg m;
    Unpacker u(bits);
    m.parity = u.get(1);
    get_srsp(u, m.srsp);
    u.finish();
    return m;
}

DinMsg unpack_din(const BitVec& bits) {
    DinMsg m;
    Unpacker u(bits);
    m.header_parity = u.get(1);
    m.payload_parity = u.get(1);
    get_din(u, m.din);
    u.finish();
    return m;
}

DoutMsg unpack_dout(const BitVec& bits) {
    DoutMsg m;
    Unpacker u(bits);
    m.header_parity = u.get(1);
    m.payload_parity = u.get(1);
    get_dout(u, m.dout);
    u.finish();
    return m;
}

const char* req_op_name(int op) {
    static const char* names[] = {"ReadShared", "ReadUnique",  "CleanUnique",
                                  "WriteBackFull", "WriteBackPartial", "Evict",
                                  "ReadNoSnp",  "WriteNoSnp",  "Atomic", "Sync",
                                  "ReduceLine"};
    return (op >= 0 && op <= REQ_REDUCE) ? names[op] : "UnknownOp";
}

const char* rsp_op_name(int op) {
    static const char* names[] = {"Comp", "CompDBID", "DBID", "Retry", "CreditGrant", "AmoResult"};
    return (op >= 0 && op <= 5) ? names[op] : "UnknownRsp";
}

const char* snp_op_name(int op) {
    static const char* names[] = {"FwdShared", "FwdUnique", "Recall", "Invalidate"};
    return (op >= 0 && op <= 3) ? names[op] : "UnknownSnp";
}

const char* srsp_op_name(int op) {
    static const char* names[] = {"CompAck", "InvAck", "NoCopy", "FwdDone"};
    return (op >= 0 && op <= 3) ? names[op] : "UnknownSrsp";
}

const char* grant_name(int grant) {
    static const char* names[] = {"I", "S", "E", "?"};
    return names[grant & 3];
}

std::string describe(const Req& r) {
    char text[160];
    std::snprintf(text, sizeof text, "%s src %d txn %d line 0x%llx%s", req_op_name(r.op), r.src,
                  r.txn, static_cast<unsigned long long>(line_of(r.addr)),
                  r.credit_used ? " credited" : "");
    return text;
}

std::string describe(const Rsp& r) {
    char text[160];
    std::snprintf(text, sizeof text, "%s dest %d txn %d home %d status %d class %d grant %s",
                  rsp_op_name(r.op), r.dest, r.txn, r.home_id, r.status, r.credit_class,
                  grant_name(r.grant));
    return text;
}

std::string describe(const Snp& s) {
    char text[160];
    std::snprintf(text, sizeof text, "%s dest %d owner %d attempt %d line 0x%llx fwd %d/%d",
                  snp_op_name(s.op), s.dest, s.owner, s.attempt,
                  static_cast<unsigned long long>(s.line), s.fwd_agent, s.fwd_txn);
    return text;
}

std::string describe(const Srsp& s) {
    char text[120];
    std::snprintf(text, sizeof text, "%s src %d owner %d attempt %d", srsp_op_name(s.op), s.src,
                  s.owner, s.attempt);
    return text;
}

}  // namespace lhn
