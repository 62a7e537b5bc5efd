#include "agent.h"

#include <algorithm>

#include "amo_ref.h"
#include "env.h"

namespace lhn {

namespace {
constexpr int DROPPED_TXN = 255;  // requests the home must drop carry this ID only
constexpr int LAST_ATTEMPT = 3;
}

const char* state_name(Agent::State state) {
    static const char* names[] = {"I", "S", "E", "M"};
    return names[state];
}

Agent::Agent(Env& env, int index)
    : id(index), coherent(index < COHERENT_AGENTS), env_(env) {
    reset();
}

void Agent::reset() {
    cache_.clear();
    requests_.clear();
    by_txn_.clear();
    by_line_.clear();
    retried_[0].clear();
    retried_[1].clear();
    spare_grants_[0] = spare_grants_[1] = 0;
    req_out.clear();
    srsp_out.clear();
    din_out.clear();
    free_txns_.clear();
    snoops_seen.clear();
    snoops_received.clear();
    answers_sent.clear();
    snoop_epochs_.clear();
    held_snoops.clear();
    faults.clear();
    quarantined = false;
    for (int txn = DROPPED_TXN - 1; txn >= 0; --txn) free_txns_.push_back(txn);
    held_lines_ = 0;
}

// A Sync request parked at home may wait for as long as the test runs, so an accepted
// one does not keep the agent busy. The home model knows which answers are due.
int Agent::parked_syncs() const {
    int parked = 0;
    for (auto [line, handle] : by_line_) {
        const Request& request = requests_.at(handle);
        if (request.op == REQ_SYNC && request.stage == WAIT_RSP) ++parked;
    }
    return parked;
}

bool Agent::idle() const {
    for (const OutDin& out : din_out)
        if (!out.abandoned || out.next_beat < out.beats_to_send) return false;
    return static_cast<int>(by_line_.size()) == parked_syncs() && req_out.empty() && srsp_out.empty() &&
           retried_[0].empty() && retried_[1].empty() && held_snoops.empty();
}

bool Agent::done(int handle) const {
    auto it = requests_.find(handle);
    return it != requests_.end() && it->second.stage == DONE;
}

bool Agent::accepted(int handle) const {
    auto it = requests_.find(handle);
    return it != requests_.end() && it->second.accept_cycle != 0 && it->second.stage != RETRIED &&
           it->second.stage != QUEUED;
}

Agent::State Agent::state(uint64_t line) const {
    auto it = cache_.find(line);
    return it == cache_.end() ? I : it->second.state;
}

const Agent::CacheLine* Agent::copy(uint64_t line) const {
    auto it = cache_.find(line);
    return it == cache_.end() ? nullptr : &it->second;
}

int Agent::delay(int low, int high) { return env_.rng.range(low, high); }

void Agent::set_state(uint64_t line, State next) {
    CacheLine& entry = cache_[line];
    if (entry.state == I && next != I) ++held_lines_;
    if (entry.state != I && next == I) --held_lines_;
    entry.state = next;
    if (next != M) entry.dirty = {0, 0};
    env_.touch(line);
}

int Agent::allocate_txn() {
    if (free_txns_.empty()) {
        env_.report.error("agent %d ran out of transaction IDs", id);
        return 0;
    }
    const int txn = free_txns_.back();
    free_txns_.pop_back();
    return txn;
}

void Agent::release(Request& request) {
    env_.advance_epoch(request.line);
    request.stage = DONE;
    request.done_cycle = env_.now;
    by_txn_.erase(request.txn);
    by_line_.erase(request.line);
    free_txns_.insert(free_txns_.begin(), request.txn);
    ++completed;
}

Agent::Request* Agent::by_txn(int txn, const char* what) {
    auto it = by_txn_.find(txn);
    if (it == by_txn_.end()) {
        env_.report.error("agent %d: %s for txn %d, which has no request outstanding", id, what,
                          txn);
        return nullptr;
    }
    return &requests_[it->second];
}

// stimulus

int Agent::issue(int op, uint64_t line, const IssueOptions& options) {
    if (busy(line)) {
        env_.report.error("testbench: agent %d issues %s to line 0x%llx with a request "
                          "outstanding", id, req_op_name(op), static_cast<unsigned long long>(line));
        return -1;
    }
    Request request;
    request.handle = next_handle_++;
    request.op = op;
    request.line = line;
    request.txn = allocate_txn();
    request.cls = req_class(op);
    request.options = options;
    request.issue_cycle = env_.now;

    if (op == REQ_WRITE_NOSNP) {
        if (options.given_data) {
            request.data = options.data;
            request.mask = options.mask;
        } else {
            for (auto& byte : request.data.bytes) byte = static_cast<uint8_t>(env_.rng.next());
            if (env_.rng.chance(0.3)) {
                request.mask = full_mask();
            } else {
                request.mask = {static_cast<uint32_t>(env_.rng.next()),
                                static_cast<uint32_t>(env_.rng.next())};
                if (mask_empty(request.mask)) request.mask[0] = 1;
            }
        }
    }

    // an Evict gives up the copy at once, so a snoop that crosses it finds nothing
    if (op == REQ_EVICT) set_state(line, I);

    requests_[request.handle] = request;
    by_txn_[request.txn] = request.handle;
    by_line_[line] = request.handle;
    present(requests_[request.handle], options.claim_credit);
    return request.handle;
}

void Agent::present(Request& request, bool credit_used) {
    Req req;
    req.op = request.op;
    req.src = id;
    req.txn = request.txn;
    req.credit_used = credit_used;
    req.addr = addr_of(request.line);
    if (executes_at_home(request.op)) {
        req.addr += static_cast<uint64_t>(request.options.offset);
        req.amo_op = request.options.amo_op;
        req.amo_size64 = request.options.amo_size64;
        req.amo_posted = request.options.posted;
        for (int i = 0; i < 8; ++i) {
            req.amo_operand[i] = static_cast<uint8_t>(request.options.operand >> (8 * i));
            req.amo_operand[8 + i] = static_cast<uint8_t>(request.options.compare >> (8 * i));
        }
    }
    OutReq out;
    out.msg = make_req_msg(req);
    out.handle = request.handle;
    out.ready_at = std::max(env_.now, request.options.not_before);
    if (request.options.bad_payload && request.retries == 0) {
        out.msg.payload_parity = !out.msg.payload_parity;
        out.meta.bad_payload = true;
    }
    request.stage = QUEUED;
    req_out.push_back(out);
}

void Agent::issue_dropped(int op, uint64_t line, bool bad_header) {
    Req req;
    req.op = op;
    req.src = id;
    req.txn = DROPPED_TXN;
    req.addr = addr_of(line);
    OutReq out;
    out.msg = make_req_msg(req);
    if (bad_header) out.msg.header_parity = !out.msg.header_parity;
    out.meta.bad_header = bad_header;
    out.ready_at = env_.now;
    req_out.push_back(out);
}

void Agent::store(uint64_t line, int offset, const std::vector<uint8_t>& bytes) {
    CacheLine& entry = cache_[line];
    if (entry.state != E && entry.state != M) {
        env_.report.error("testbench: agent %d stores to line 0x%llx in state %s", id,
                          static_cast<unsigned long long>(line), state_name(entry.state));
        return;
    }
    for (size_t i = 0; i < bytes.size(); ++i) {
        const int index = (offset + static_cast<int>(i)) % LINE_BYTES;
        entry.data.bytes[index] = bytes[i];
        entry.dirty[index / BEAT_BYTES] |= 1u << (index % BEAT_BYTES);
    }
    const LineMask dirty = entry.dirty;
    set_state(line, M);
    entry.dirty = dirty;
    env_.golden.set(line, entry.data);
    env_.golden.define(line);
}

void Agent::store_random(uint64_t line) {
    std::vector<uint8_t> bytes(static_cast<size_t>(env_.rng.range(1, 8)));
    for (auto& byte : bytes) byte = static_cast<uint8_t>(env_.rng.next());
    store(line, env_.rng.range(0, LINE_BYTES - 1), bytes);
}

void Agent::poison_copy(uint64_t line, int beat) {
    CacheLine& entry = cache_[line];
    entry.data.poison[beat] = true;
    entry.dirty[beat] |= 1u;
    const LineMask dirty = entry.dirty;
    set_state(line, M);
    entry.dirty = dirty;
    env_.golden.set(line, entry.data);
    env_.golden.define(line);
}

void Agent::forget(uint64_t line) { set_state(line, I); }

void Agent::send_bogus_srsp(int op, int owner, int attempt, uint64_t line, bool bad_parity) {
    OutSrsp out;
    out.msg = make_srsp_msg({op, id, owner, attempt});
    if (bad_parity) out.msg.parity = !out.msg.parity;
    out.line = line;
    out.expected = false;
    out.ready_at = env_.now;
    srsp_out.push_back(out);
}

void Agent::send_bogus_din(int kind, int owner, int attempt, uint64_t line, bool bad_header) {
    OutDin out;
    for (int beat = 0; beat < BEATS; ++beat) {
        Din din;
        din.kind = kind;
        din.src = id;
        din.owner = owner;
        din.attempt = attempt;
        din.beat = beat;
        din.mask = 0xffffffffu;
        for (auto& byte : din.data) byte = 0xa5;
        out.beats[beat] = make_din_msg(din);
        if (bad_header) out.beats[beat].header_parity = !out.beats[beat].header_parity;
    }
    out.line = line;
    out.expected = false;
    out.ready_at = env_.now;
    din_out.push_back(out);
}

// channel events

void Agent::on_req_accepted(const OutReq& out) {
    if (out.handle < 0) return;
    Request& request = requests_[out.handle];
    request.stage = WAIT_RSP;
    if (!request.accept_cycle) request.accept_cycle = env_.now;
}

void Agent::hold_resends(bool hold) {
    hold_resends_ = hold;
    use_grants(CLASS_READ);
    use_grants(CLASS_WRITEBACK);
}

void Agent::use_grants(int cls) {
    while (!hold_resends_ && spare_grants_[cls] > 0 && !retried_[cls].empty()) {
        const int handle = retried_[cls].front();
        retried_[cls].pop_front();
        --spare_grants_[cls];
        present(requests_[handle], true);
    }
}

void Agent::on_rsp(const Rsp& rsp) {
    if (rsp.op == RSP_CREDIT_GRANT) {
        if (faults.ignore_grants) {
            ++faults.grants_ignored;
            return;
        }
        ++spare_grants_[rsp.credit_class];
        use_grants(rsp.credit_class);
        return;
    }
    Request* request = by_txn(rsp.txn, rsp_op_name(rsp.op));
    if (!request) return;
    if (quarantined && rsp.op == RSP_COMP && rsp.status == STATUS_ERROR) {
        request->status = rsp.status;
        request->last_rsp = rsp.op;
        if (request->op == REQ_REDUCE) end_reduction(*request, rsp);
        release(*request);
        return;
    }
    if (request->stage != WAIT_RSP && request->stage != WAIT_COMP) {
        env_.report.error("agent %d: %s for %s txn %d, which is not waiting for one", id,
                          rsp_op_name(rsp.op), req_op_name(request->op), rsp.txn);
        return;
    }
    request->home_id = rsp.home_id;
    request->status = rsp.status;
    request->last_rsp = rsp.op;
    request->result = rsp.result;
    const uint64_t line = request->line;
    CacheLine& entry = cache_[line];

    switch (rsp.op) {
        case RSP_RETRY:
            request->stage = RETRIED;
            ++request->retries;
            ++retries;
            retried_[request->cls].push_back(request->handle);
            use_grants(request->cls);
            return;

        case RSP_COMP_DBID:
            if (request->op != REQ_WRITEBACK_FULL && request->op != REQ_WRITEBACK_PARTIAL) break;
            if (entry.state != M)
                env_.report.error("agent %d: CompDBID for line 0x%llx, whose dirty data a "
                                  "snoop already took", id, static_cast<unsigned long long>(line));
            send_write_data(*request);
            set_state(line, I);
            release(*request);
            return;

        case RSP_DBID:
            if (request->op == REQ_REDUCE) {
                if (++request->dbids > 1 || request->stage != WAIT_RSP) break;
                request->dbid_cycle = env_.now;
                request->dbid_home_id = rsp.home_id;
                request->stage = WAIT_COMP;
                send_operand(*request);
                return;
            }
            if (request->op != REQ_WRITE_NOSNP || request->stage != WAIT_RSP) break;
            send_write_data(*request);
            request->stage = WAIT_COMP;
            return;

        case RSP_COMP:
            switch (request->op) {
                case REQ_WRITEBACK_FULL:
                case REQ_WRITEBACK_PARTIAL:
                    // stale writeback: the data went home with a snoop answer
                    if (entry.state == M)
                        env_.report.error("agent %d: writeback of line 0x%llx completed without "
                                          "DBID while the agent still holds it dirty", id,
                                          static_cast<unsigned long long>(line));
                    set_state(line, I);
                    release(*request);
                    return;
                case REQ_EVICT:
                case REQ_ATOMIC:
                    release(*request);
                    return;
                case REQ_CLEAN_UNIQUE:
                    if (entry.state == I)
                        env_.report.error("agent %d: dataless Comp for CleanUnique of line 0x%llx, "
                                          "which it does not hold", id,
                                          static_cast<unsigned long long>(line));
                    request->grant = rsp.grant;
                    set_state(line, E);
                    queue_compack(*request);
                    return;
                case REQ_WRITE_NOSNP:
                    if (request->stage != WAIT_COMP) break;
                    release(*request);
                    return;
                case REQ_REDUCE:
                    end_reduction(*request, rsp);
                    release(*request);
                    return;
                default:
                    break;
            }
            break;

        case RSP_AMO_RESULT:
            if (!executes_at_home(request->op) || request->op == REQ_REDUCE) break;
            release(*request);
            return;

        default:
            break;
    }
    env_.report.error("agent %d: %s does not fit its %s of line 0x%llx", id,
                      describe(rsp).c_str(), req_op_name(request->op),
                      static_cast<unsigned long long>(line));
}

void Agent::on_data(const DeliveryLine& delivery, bool from_home) {
    Request* request = by_txn(delivery.txn, from_home ? "data-out" : "forwarded data");
    if (!request) return;
    const bool reads = request->op == REQ_READ_SHARED || request->op == REQ_READ_UNIQUE ||
                       request->op == REQ_CLEAN_UNIQUE || request->op == REQ_READ_NOSNP;
    if (!reads || request->stage != WAIT_RSP || request->got_data) {
        env_.report.error("agent %d: line data for its %s txn %d, which does not wait for data",
                          id, req_op_name(request->op), delivery.txn);
        return;
    }
    const uint64_t line = request->line;
    env_.advance_epoch(line);
    env_.golden.check(line, delivery.data, from_home ? "data-out" : "forwarded data", id,
                      delivery.txn);
    request->got_data = true;
    request->data_cycle = env_.now;
    request->received = delivery.data;
    request->grant = delivery.grant;
    request->home_id = delivery.home_id;

    if (request->op == REQ_READ_NOSNP) {
        release(*request);
        return;
    }
    if (delivery.grant != GRANT_S && delivery.grant != GRANT_E)
        env_.report.error("agent %d: %s of line 0x%llx granted %s", id, req_op_name(request->op),
                          static_cast<unsigned long long>(line), grant_name(delivery.grant));
    CacheLine& entry = cache_[line];
    entry.data = delivery.data;
    set_state(line, delivery.grant == GRANT_S ? S : E);
    queue_compack(*request);
}

void Agent::queue_compack(Request& request) {
    OutSrsp out;
    out.msg = make_srsp_msg({SRSP_COMP_ACK, id, request.home_id, 0});
    out.line = request.line;
    out.ready_at = env_.now + static_cast<uint64_t>(delay(ack_delay_min, ack_delay_max));
    out.handle = request.handle;
    out.expected = !quarantined;
    request.stage = WAIT_ACK;
    srsp_out.push_back(out);
}

void Agent::on_srsp_sent(const OutSrsp& out) {
    answers_sent.push_back({env_.now, out.line, out.msg.srsp});
    if (out.handle < 0) return;
    Request& request = requests_[out.handle];
    if (request.stage == WAIT_ACK) release(request);
}

void Agent::send_write_data(Request& request) {
    const CacheLine& entry = cache_[request.line];
    LineData data = request.op == REQ_WRITE_NOSNP ? request.data : entry.data;
    LineMask mask = request.op == REQ_WRITE_NOSNP        ? request.mask
                    : request.op == REQ_WRITEBACK_FULL ? full_mask()
                                                       : entry.dirty;
    if (request.op != REQ_WRITE_NOSNP) {
        request.data = data;
        request.mask = mask;
    }
    OutDin out;
    for (int beat = 0; beat < BEATS; ++beat) {
        Din din;
        din.kind = DIN_WRITE;
        din.src = id;
        din.owner = request.home_id;
        din.beat = beat;
        din.poison = data.poison[beat];
        din.mask = mask[beat];
        din.data = data.beat(beat);
        out.beats[beat] = make_din_msg(din);
        if (request.options.write_bad_payload[beat]) {
            out.beats[beat].payload_parity = !out.beats[beat].payload_parity;
            out.bad_payload[beat] = true;
            if (request.op != REQ_WRITE_NOSNP && mask[beat]) {
                // the home poisons the beat, so readers must see poison from now on
                LineData poisoned = env_.golden.get(request.line);
                poisoned.poison[beat] = true;
                env_.golden.set(request.line, poisoned);
            }
        }
    }
    if (request.op == REQ_WRITE_NOSNP) {
        for (int beat = 0; beat < BEATS; ++beat)
            if (request.options.write_bad_payload[beat] && mask[beat])
                request.data.poison[beat] = true;
    }
    out.line = request.line;
    out.ready_at = env_.now;
    auto fault = faults.write.find(request.line);
    if (fault != faults.write.end()) {
        const AnswerFault applied = fault->second;
        faults.write.erase(fault);
        if (applied.lose || applied.beats < BEATS) ++faults.writes_lost;
        if (applied.lose) return;
        out.ready_at += static_cast<uint64_t>(applied.delay);
        out.beats_to_send = applied.beats;
    }
    din_out.push_back(out);
}

// The two operand beats of a reduction go to the home ID of its DBID as write data.
// Beats past operand_beats stay queued, withheld, until the Comp ends the reduction.
void Agent::send_operand(Request& request) {
    const IssueOptions& options = request.options;
    request.data = options.operand_line;
    request.mask = options.operand_mask;
    if (options.operand_beats <= 0) return;
    OutDin out;
    for (int beat = 0; beat < BEATS; ++beat) {
        Din din;
        din.kind = DIN_WRITE;
        din.src = id;
        din.owner = request.dbid_home_id;
        din.beat = beat;
        din.poison = options.operand_line.poison[beat];
        din.mask = options.operand_mask[beat];
        din.data = options.operand_line.beat(beat);
        out.beats[beat] = make_din_msg(din);
        if (options.write_bad_payload[beat]) {
            out.beats[beat].payload_parity = !out.beats[beat].payload_parity;
            out.bad_payload[beat] = true;
            request.data.poison[beat] = true;
        }
    }
    out.line = request.line;
    out.expected = !quarantined;
    out.handle = request.handle;
    out.ready_at = env_.now + options.operand_delay;
    out.beats_to_send = std::min(options.operand_beats, BEATS);
    din_out.push_back(out);
}

// Every reduction ends with exactly one Comp, after at most one DBID. Operand beats still
// queued then are no longer expected by the home: late ones are sent and counted as
// unexpected write data, withheld ones are never sent.
void Agent::end_reduction(Request& request, const Rsp& rsp) {
    if (++request.comps > 1)
        env_.report.error("agent %d: second Comp for its ReduceLine txn %d", id, request.txn);
    if (rsp.result != 0)
        env_.report.error("agent %d: Comp of its ReduceLine txn %d carries result 0x%llx", id,
                          request.txn, static_cast<unsigned long long>(rsp.result));
    for (OutDin& out : din_out) {
        if (out.handle != request.handle) continue;
        if (request.dbids == 0)
            env_.report.error("agent %d: operand of ReduceLine txn %d queued without a DBID", id,
                              request.txn);
        if (rsp.status == STATUS_OK && out.next_beat < BEATS)
            env_.report.error("agent %d: Comp with status OK for ReduceLine txn %d before its "
                              "operand beat %d was sent", id, request.txn, out.next_beat);
        out.expected = false;
        out.abandoned = true;
    }
}

// snoops

void Agent::answer(const Snp& snp, int op) {
    auto delay_for = snoop_delay_for_line.find(snp.line);
    const int wait = delay_for != snoop_delay_for_line.end()
                         ? delay_for->second
                         : delay(snoop_delay_min, snoop_delay_max);
    AnswerFault taken;
    const AnswerFault* fault = faults.take_snoop(snp.line, snp.attempt, taken) ? &taken : nullptr;
    if (fault && fault->lose) {
        lose_answer(snp);
        return;
    }
    OutSrsp out;
    out.msg = make_srsp_msg({op, id, snp.owner, snp.attempt});
    out.line = snp.line;
    out.ready_at = env_.now + static_cast<uint64_t>(wait + (fault ? fault->delay : 0));
    out.expected = !quarantined;
    if (fault && fault->bad_parity) {
        out.msg.parity = !out.msg.parity;
        out.expected = false;
    }
    srsp_out.push_back(out);
    if (corrupt_answer_copies) {
        // a corrupted copy that names another answer type, so applying it would show
        OutSrsp bad = out;
        bad.msg = make_srsp_msg({op == SRSP_NO_COPY ? SRSP_FWD_DONE : SRSP_NO_COPY, id,
                                 snp.owner, snp.attempt});
        bad.msg.parity = !bad.msg.parity;
        bad.expected = false;
        bad.ready_at = env_.now;
        srsp_out.push_back(bad);
    }
}

void Agent::answer_data(const Snp& snp, int kind, const CacheLine& entry) {
    auto delay_for = snoop_delay_for_line.find(snp.line);
    const int wait = delay_for != snoop_delay_for_line.end()
                         ? delay_for->second
                         : delay(snoop_delay_min, snoop_delay_max);
    AnswerFault taken;
    const AnswerFault* fault = faults.take_snoop(snp.line, snp.attempt, taken) ? &taken : nullptr;
    if (fault && fault->lose) {
        lose_answer(snp);
        return;
    }
    OutDin out;
    out.expected = !quarantined;
    for (int beat = 0; beat < BEATS; ++beat) {
        Din din;
        din.kind = kind;
        din.src = id;
        din.owner = snp.owner;
        din.attempt = snp.attempt;
        din.beat = beat;
        din.poison = entry.data.poison[beat];
        din.mask = entry.dirty[beat];
        din.data = entry.data.beat(beat);
        out.beats[beat] = make_din_msg(din);
        if (fault && fault->bad_header_beat == beat)
            out.beats[beat].header_parity = !out.beats[beat].header_parity;
    }
    out.line = snp.line;
    out.ready_at = env_.now + static_cast<uint64_t>(wait + (fault ? fault->delay : 0));
    din_out.push_back(out);
    if (corrupt_answer_copies) {
        OutDin copy = out;
        for (int beat = 0; beat < BEATS; ++beat) {
            Din din = copy.beats[beat].din;
            for (auto& byte : din.data) byte ^= 0xff;
            copy.beats[beat] = make_din_msg(din);
            copy.beats[beat].header_parity ^= true;
        }
        copy.expected = false;
        copy.ready_at = out.ready_at + static_cast<uint64_t>(delay(0, 6));
        din_out.push_back(copy);
    }
}

// A job sends each agent at most one snoop per attempt. The same home ID, line and
// attempt may come back only in a later job, and a later job of a home ID starts with a
// request accepted after the earlier one ended, or its line was handed to an agent in
// between (a victim entry), so either moves the line's epoch.
void Agent::receive_snoop(const Snp& snp) {
    snoops_received.push_back({env_.now, snp});
    const uint64_t epoch = env_.line_epoch(snp.line);
    auto [it, first] = snoop_epochs_.try_emplace({snp.owner, snp.line, snp.attempt}, epoch);
    if (!first && it->second == epoch)
        env_.report.error("agent %d: second %s for one job and attempt", id,
                          describe(snp).c_str());
    it->second = epoch;
    on_snp(snp);
}

int Agent::snoops_received_since(uint64_t cycle, uint64_t line, int owner, int attempt) const {
    int count = 0;
    for (const Arrival& arrival : snoops_received)
        count += arrival.cycle >= cycle && arrival.snp.line == line &&
                 arrival.snp.owner == owner && arrival.snp.attempt == attempt;
    return count;
}

void Agent::on_snp(const Snp& snp) {
    if (!coherent) {
        // a broadcast reaches every agent, and the home model judges whether it may
        if (snp.op == SNP_RECALL || snp.op == SNP_INVALIDATE) {
            answer(snp, SRSP_NO_COPY);
            return;
        }
        env_.report.error("%s to non-coherent agent %d", describe(snp).c_str(), id);
        return;
    }
    auto held = faults.hold.find({snp.line, snp.attempt});
    if (held != faults.hold.end() && held->second < 0) {
        faults.hold.erase(held);
        lose_answer(snp);
        return;
    }
    if (held != faults.hold.end()) {
        held_snoops.push_back({env_.now + static_cast<uint64_t>(held->second), snp});
        faults.hold.erase(held);
        return;
    }
    snoops_seen.push_back(snp);
    CacheLine& entry = cache_[snp.line];
    const State before = entry.state;

    switch (snp.op) {
        case SNP_INVALIDATE:
            if (before == M)
                env_.report.error("%s reached agent %d holding the line dirty",
                                  describe(snp).c_str(), id);
            if (before == I)
                answer(snp, env_.rng.chance(0.5) ? SRSP_NO_COPY : SRSP_INV_ACK);
            else
                answer(snp, SRSP_INV_ACK);
            set_state(snp.line, I);
            break;

        case SNP_RECALL:
            if (before == M)
                answer_data(snp, DIN_SNOOP, entry);
            else
                answer(snp, before == I ? SRSP_NO_COPY : SRSP_INV_ACK);
            set_state(snp.line, I);
            break;

        case SNP_FWD_SHARED:
        case SNP_FWD_UNIQUE: {
            // a repeated forward that finds the line in S must not send it again
            if (before != E && before != M) {
                answer(snp, SRSP_NO_COPY);
                break;
            }
            const bool shared = snp.op == SNP_FWD_SHARED;
            DeliveryLine delivery;
            delivery.dest = snp.fwd_agent;
            delivery.txn = snp.fwd_txn;
            delivery.home_id = snp.owner;
            delivery.grant = shared ? GRANT_S : GRANT_E;
            delivery.data = entry.data;
            auto delay_for = forward_delay_for_line.find(snp.line);
            const int wait = delay_for != forward_delay_for_line.end()
                                 ? delay_for->second
                                 : delay(forward_delay_min, forward_delay_max);
            env_.schedule_forward(snp.fwd_agent, delivery, snp.line, wait);
            if (before == M)
                answer_data(snp, DIN_SNOOP_FWD, entry);
            else
                answer(snp, SRSP_FWD_DONE);
            set_state(snp.line, shared ? S : I);
            break;
        }
    }
}

// quarantine

void Agent::lose_answer(const Snp& snp) {
    ++faults.snoops_lost;
    env_.report.debug("agent %d loses its answer to %s", id, describe(snp).c_str());
    if (snp.attempt == LAST_ATTEMPT) quarantine();
}

// The home gives up on the agent after the last attempt times out. Its owned lines are
// lost and read back poisoned, its copies are gone, and whatever it still sends is dropped.
void Agent::quarantine() {
    if (quarantined) return;
    quarantined = true;
    quarantine_cycle = env_.now;
    for (auto& [line, entry] : cache_) {
        if (entry.state == E || entry.state == M) {
            LineData lost = env_.golden.get(line);
            lost.poison = {true, true};
            env_.golden.set(line, lost);
        }
    }
    for (auto& [line, entry] : cache_)
        if (entry.state != I) set_state(line, I);
    for (auto& out : srsp_out) out.expected = false;
    for (auto& out : din_out) out.expected = false;
    for (int cls = 0; cls < 2; ++cls) {
        for (int handle : retried_[cls]) release(requests_[handle]);
        retried_[cls].clear();
        spare_grants_[cls] = 0;
    }
    env_.model.quarantine(id);
    env_.report.info("agent %d quarantined", id);
}

// a grant kept past its reclaim, so the resent request is credit misuse
void Agent::spend_ignored_grant(int cls) {
    ++spare_grants_[cls];
    use_grants(cls);
}

void Agent::drop_withheld_data() {
    for (auto it = din_out.begin(); it != din_out.end();) {
        if (it->next_beat >= it->beats_to_send)
            it = din_out.erase(it);
        else
            ++it;
    }
}

// random traffic

void Agent::tick() {
    for (size_t i = 0; i < held_snoops.size();) {
        if (held_snoops[i].first <= env_.now) {
            const Snp snp = held_snoops[i].second;
            held_snoops.erase(held_snoops.begin() + static_cast<long>(i));
            on_snp(snp);
        } else {
            ++i;
        }
    }
    if (!traffic.enabled || !traffic.lines || traffic.lines->empty()) return;
    if (outstanding() >= traffic.max_outstanding) return;
    if (!env_.rng.chance(traffic.rate)) return;
    generate();
}

void Agent::generate() {
    if (traffic.atomic_share > 0 && env_.rng.chance(traffic.atomic_share)) {
        const auto& pool = traffic.atomic_lines ? *traffic.atomic_lines : *traffic.lines;
        const uint64_t line = env_.rng.pick(pool);
        if (!busy(line) && !env_.golden.held(line)) generate_atomic(line);
        return;
    }
    const bool hot = traffic.hot && !traffic.hot->empty() && env_.rng.chance(traffic.hot_share);
    const uint64_t line = hot ? env_.rng.pick(*traffic.hot) : env_.rng.pick(*traffic.lines);
    if (busy(line) || env_.golden.held(line)) return;
    if (coherent)
        generate_coherent(line);
    else
        generate_noncoherent(line);
}

void Agent::generate_coherent(uint64_t line) {
    const State current = state(line);
    const bool full = held_lines_ >= traffic.capacity;
    const double roll = static_cast<double>(env_.rng.next() % 1000) / 1000.0;
    const CacheLine* entry = copy(line);
    const bool poisoned = entry && (entry->data.poison[0] || entry->data.poison[1]);

    switch (current) {
        case I:
            if (full) return;
            issue(roll < 0.6 ? REQ_READ_SHARED : REQ_READ_UNIQUE, line);
            break;
        case S:
            if (roll < 0.35 && !full && !poisoned)
                issue(REQ_CLEAN_UNIQUE, line);
            else if (roll < 0.45 && !poisoned)
                issue(REQ_READ_UNIQUE, line);
            else if (roll < 0.65)
                issue(REQ_EVICT, line);
            else
                set_state(line, I);  // silent drop
            break;
        case E:
            if (roll < 0.6 && !full && !poisoned)
                store_random(line);
            else
                issue(REQ_EVICT, line);
            break;
        case M:
            if (roll < 0.5 && !full)
                store_random(line);
            else
                issue(roll < 0.75 ? REQ_WRITEBACK_FULL : REQ_WRITEBACK_PARTIAL, line);
            break;
    }
}

// Operands lean on a few words and on boundary values, so chained operations meet
// wrap-around, sign changes and FP specials.
void Agent::generate_atomic(uint64_t line) {
    static const uint64_t edges[] = {0,
                                     1,
                                     0x7fffffffull,
                                     0x80000000ull,
                                     0xffffffffull,
                                     0x7fffffffffffffffull,
                                     0x8000000000000000ull,
                                     ~0ull,
                                     0x3ff0000000000000ull,
                                     0x7ff0000000000000ull,
                                     0x0000000000000001ull,
                                     0x3f800000ull,
                                     0x7f800000ull,
                                     0x00000001ull};
    IssueOptions options;
    options.amo_op = env_.rng.range(0, AMO_CODE_FMAX);
    options.amo_size64 = env_.rng.chance(0.5);
    options.posted = env_.rng.chance(0.4);
    const int size = options.amo_size64 ? 8 : 4;
    options.offset = env_.rng.chance(0.6) ? size * env_.rng.range(0, 1)
                                          : size * env_.rng.range(0, LINE_BYTES / size - 1);
    options.operand = env_.rng.chance(0.3) ? edges[env_.rng.range(0, 13)] : env_.rng.next();
    if (options.amo_op == AMO_CODE_ADD && env_.rng.chance(0.5))
        options.operand = static_cast<uint64_t>(env_.rng.range(1, 9));
    options.compare = env_.rng.chance(0.5) ? edges[env_.rng.range(0, 13)] : env_.rng.next();
    if (env_.rng.chance(traffic.bad_atomic_share)) {
        if (env_.rng.chance(0.5))
            options.amo_op = env_.rng.range(AMO_CODES, 15);
        else
            options.offset += env_.rng.range(1, size - 1);
    }
    issue(REQ_ATOMIC, line, options);
}

void Agent::generate_noncoherent(uint64_t line) {
    if (!traffic.reads_only && env_.rng.chance(traffic.write_share))
        issue(REQ_WRITE_NOSNP, line);
    else
        issue(REQ_READ_NOSNP, line);
}

}  // namespace lhn
