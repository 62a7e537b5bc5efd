// Barrier and queue-lock unit in the home model
#include <algorithm>
#include <cstdio>

#include "home_model.h"

namespace lhn {

namespace {

constexpr uint64_t DONE = 1ull << 63;
constexpr uint64_t LOW63 = ~DONE;
// A retried request gets its Retry within a few cycles in which the response channel
// could carry it. Cycles that carry another response or find the home short of credits
// do not count, because the round robin and the credits may hold the Retry back for as
// long as they last. A request that has had no Retry for this many open cycles holds
// its place in the line.
constexpr uint64_t RETRY_WINDOW = 32;
// The home may see a returned credit a cycle after the pulse, so a cycle counts as open
// only while the receiver's count leaves the home at least this many.
constexpr int OPEN_CREDITS = 2;
// The model sees an execution only when its answer leaves, so a cancel this close to a
// lock handover on its word may have taken effect on either side of it.
constexpr uint64_t ORDER_WINDOW = 24;

unsigned long long hex(uint64_t value) { return static_cast<unsigned long long>(value); }

uint64_t word_of(const Req& req) { return req.addr & ~7ull; }

int word_offset(uint64_t word) { return static_cast<int>(word & (LINE_BYTES - 1)); }

uint64_t read_word64(const LineData& data, int offset) {
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

void write_word64(LineData& data, int offset, uint64_t value) {
    for (int i = 0; i < 8; ++i) data.bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

uint32_t participants(const Req& req) {
    uint32_t count = 0;
    for (int i = 3; i >= 0; --i) count = (count << 8) | req.amo_operand[i];
    return count;
}

bool lock_malformed(uint64_t word) {
    return (word >> 8) != 0 || (word & 0xff) > static_cast<uint64_t>(AGENTS);
}

bool barrier_malformed(uint64_t word) { return (word >> 33) != 0; }

const char* sync_op_name(int op) {
    switch (op) {
        case SYNC_LOCK_ACQUIRE: return "LockAcquire";
        case SYNC_LOCK_RELEASE: return "LockRelease";
        case SYNC_BARRIER_ARRIVE: return "BarrierArrive";
        default: return "malformed";
    }
}

}  // namespace

bool rejected_at_home(const Req& req) {
    if (req.op == REQ_REDUCE)
        return !reduce_op_valid(req.amo_op) || !req.amo_posted ||
               (req.addr & (LINE_BYTES - 1)) != 0;
    if (req.op == REQ_SYNC)
        return req.amo_op > SYNC_BARRIER_ARRIVE || !req.amo_size64 || req.amo_posted ||
               (req.addr & 7) != 0;
    const int size = req.amo_size64 ? 8 : 4;
    return !amo_op_valid(req.amo_op) || (req.addr & static_cast<uint64_t>(size - 1)) != 0;
}

// quarantine, as the home sees it once it has acted

bool HomeModel::sync_quarantined(int agent, uint64_t cycle) const {
    return quarantined(agent) && quarantine_effect(agent) <= cycle;
}

void HomeModel::sync_quarantine(int agent) {
    sync_quarantine_applied_.erase(agent);
    sync_apply_quarantines(now_);
}

void HomeModel::sync_apply_quarantines(uint64_t cycle) {
    bool changed = false;
    for (int agent : quarantined_) {
        if (sync_quarantine_applied_.count(agent) || quarantine_effect(agent) > cycle) continue;
        sync_quarantine_applied_.insert(agent);
        for (SyncWaiter& waiter : sync_table_) {
            if (waiter.ready) continue;
            if (waiter.agent == agent)
                sync_wake(waiter, STATUS_ERROR, false, CNT_SYNC_QUARANTINE, cycle);
            else if (waiter.lock && waiter.holder == agent)
                sync_wake(waiter, STATUS_POISON, false, CNT_SYNC_POISON, cycle);
        }
        changed = true;
    }
    if (changed) sync_settle_early();
}

// line order

bool HomeModel::sync_accepted(LineRec& line, Txn& txn) {
    bool later = false;
    for (const Event& event : line.events) {
        int dest = -1, id = -1;
        if (event.kind == EV_RSP) {
            dest = event.rsp.dest;
            id = event.rsp.txn;
        } else if (event.kind == EV_DOUT || event.kind == EV_FWD_DATA) {
            dest = event.delivery.dest;
            id = event.delivery.txn;
        }
        for (size_t i = 1; i < line.order.size() && dest >= 0; ++i)
            if (line.order[i]->req.src == dest && line.order[i]->req.txn == id) later = true;
    }
    if (!later && response_open_ < txn.open_at_accept + RETRY_WINDOW) return false;
    txn.decided = true;
    return true;
}

void HomeModel::response_port(bool sent, int credits) {
    if (!sent && credits >= OPEN_CREDITS) ++response_open_;
}

// A head whose word is complete and that will park is executed now, because no answer
// will show its execution. One answered at once waits for its answer.
void HomeModel::sync_progress(LineRec& line, Txn& txn) {
    if (txn.amo_executed || txn.amo_bad || !txn.decided || !answers_done(txn)) return;
    // an answer of its own is taken where it is applied
    for (const Event& event : line.events)
        if (event.kind == EV_RSP && event.rsp.dest == txn.req.src && event.rsp.txn == txn.req.txn)
            return;
    if (!txn.amo_cached) {
        bool read = false;
        for (const MemRead& candidate : line.reads)
            if (!candidate.user && candidate.issue >= txn.accept_cycle &&
                candidate.issue >= txn.read_floor && candidate.done)
                read = true;
        if (!read) return;
    }
    if (sync_poison_peek(line, txn) || sync_quarantined(txn.req.src, now_)) return;
    sync_apply_quarantines(now_);
    const uint64_t old = read_word64(golden_.get(txn.line), word_offset(txn.req.addr));
    if (!plan_sync(txn, old, now_).park) return;
    execute_atomic(line, txn, now_);
    if (!txn.sync_parked) {
        report_.error("model: %s was planned to park and did not", name(txn).c_str());
        return;
    }
    txn.completed = true;
    txn.completion_cycle = now_;
}

// the beat of the word is poisoned in the line, in the memory read or in the cache RAM
bool HomeModel::sync_poison_peek(LineRec& line, const Txn& txn) {
    const int offset = word_offset(txn.req.addr);
    const int beat = offset / BEAT_BYTES;
    if (golden_.get(txn.line).poison[beat]) return true;
    if (txn.amo_cached) {
        auto planted = cache_ram_errors_.find(txn.line);
        return planted != cache_ram_errors_.end() && planted->second == offset / 8;
    }
    for (const MemRead& read : line.reads) {
        if (read.user || read.issue < txn.accept_cycle || read.issue < txn.read_floor ||
            !read.done)
            continue;
        return read.error && !(txn.have_dirty && txn.dirty.mask[beat] == 0xffffffffu);
    }
    return false;
}

// execution

HomeModel::SyncPlan HomeModel::plan_sync(const Txn& txn, uint64_t old, uint64_t cycle) const {
    SyncPlan plan;
    const uint64_t word = word_of(txn.req);
    const int requester = txn.req.src;
    const SyncWaiter* head = nullptr;
    for (const SyncWaiter& waiter : sync_table_)
        if (!waiter.ready && waiter.word == word) {
            head = &waiter;
            break;
        }
    const bool room = !sync_full_forced_ && sync_taken(cycle) < SYNC_WAITERS;
    auto malformed = [&]() {
        plan.status = STATUS_ERROR;
        plan.poison_waiters = true;
        plan.cause = SYNC_ERR_MALFORMED_WORD;
    };
    auto hand_on = [&]() {
        plan.handover = true;
        plan.writes = true;
        plan.value = static_cast<uint64_t>(head->agent) + 1;
    };

    switch (txn.req.amo_op) {
        case SYNC_LOCK_ACQUIRE: {
            if (lock_malformed(old)) {
                malformed();
                break;
            }
            const int holder = static_cast<int>(old & 0xff) - 1;
            if (holder < 0 && !head) {
                plan.done = true;
                plan.writes = true;
                plan.value = static_cast<uint64_t>(requester) + 1;
            } else if (holder < 0) {
                hand_on();
                plan.park = room;
                plan.holder = head->agent;
            } else if (sync_quarantined(holder, cycle)) {
                plan.status = STATUS_POISON;
                plan.cause = SYNC_ERR_HOLDER_QUARANTINED;
            } else {
                plan.park = room;
                plan.holder = holder;
            }
            break;
        }
        case SYNC_LOCK_RELEASE: {
            if (lock_malformed(old)) {
                malformed();
                break;
            }
            const int holder = static_cast<int>(old & 0xff) - 1;
            if (holder >= 0 && (holder == requester || sync_quarantined(holder, cycle))) {
                plan.done = true;
                if (head) {
                    hand_on();
                } else {
                    plan.writes = true;
                    plan.value = 0;
                }
            } else {
                plan.status = STATUS_ERROR;
                plan.cause = SYNC_ERR_RELEASE;
                if (holder < 0 && head) hand_on();
            }
            break;
        }
        case SYNC_BARRIER_ARRIVE: {
            if (barrier_malformed(old)) {
                malformed();
                break;
            }
            const uint64_t needed = participants(txn.req);
            const uint64_t count = old & 0xffffffffull;
            const uint64_t generation = (old >> 32) & 1;
            if (needed == 0 || count >= needed) {
                plan.status = STATUS_ERROR;
                plan.cause = SYNC_ERR_BARRIER;
            } else if (count + 1 < needed) {
                plan.writes = true;
                plan.value = (generation << 32) | (count + 1);
                plan.park = room;
            } else {
                plan.writes = true;
                plan.value = (generation ^ 1) << 32;
                plan.done = true;
                plan.wake_all = true;
            }
            break;
        }
        default:
            plan.status = STATUS_ERROR;
            break;
    }
    return plan;
}

AmoOutcome HomeModel::execute_sync(LineRec& line, Txn& txn, uint64_t old, uint64_t cycle) {
    (void)line;
    AmoOutcome outcome;
    sync_apply_quarantines(cycle);
    const Req& req = txn.req;
    const uint64_t word = word_of(req);
    txn.amo_result = 0;
    if (sync_quarantined(req.src, cycle)) {
        txn.amo_status = STATUS_ERROR;
        ras().sync_error(SYNC_ERR_QUARANTINED, req.src, req.txn, word);
        report_.debug("model: %s from a quarantined agent, nothing written", name(txn).c_str());
        return outcome;
    }

    const SyncPlan plan = plan_sync(txn, old, cycle);
    txn.amo_status = plan.status;
    if (plan.status == STATUS_OK) txn.amo_result = (plan.done ? DONE : 0) | (old & LOW63);
    if (plan.cause >= 0) ras().sync_error(plan.cause, req.src, req.txn, word);
    if (plan.cause == SYNC_ERR_RELEASE) ras().count(CNT_SYNC_RELEASE_ERROR);
    if (plan.poison_waiters) sync_poison_word(word, cycle, &txn);

    if (plan.handover) {
        SyncWaiter* head = nullptr;
        for (SyncWaiter& waiter : sync_table_)
            if (!waiter.ready && waiter.word == word) {
                head = &waiter;
                break;
            }
        sync_wake(*head, STATUS_OK, true, CNT_SYNC_WAKE, cycle, &txn);
        head->handed = req.amo_op == SYNC_LOCK_RELEASE;
        for (SyncWaiter& waiter : sync_table_)
            if (!waiter.ready && waiter.word == word && waiter.lock) waiter.holder = head->agent;
    }
    if (plan.wake_all)
        for (SyncWaiter& waiter : sync_table_)
            if (!waiter.ready && waiter.word == word)
                sync_wake(waiter, STATUS_OK, true, CNT_SYNC_WAKE, cycle, &txn);

    // A cancel just before this release may have answered the head waiter that the
    // release would have handed the lock to.
    if (req.amo_op == SYNC_LOCK_RELEASE && plan.done && !plan.handover) {
        for (auto record = sync_cancels_.rbegin(); record != sync_cancels_.rend(); ++record) {
            if (record->cycle + ORDER_WINDOW < cycle) break;
            if (!record->every_word && record->word != word) continue;
            for (SyncWaiter& waiter : sync_table_) {
                if (waiter.word != word || !waiter.lock || waiter.alternative ||
                    std::find(record->removed.begin(), record->removed.end(), waiter.order) ==
                        record->removed.end())
                    continue;
                waiter.alternative = true;
                waiter.other = {STATUS_OK, DONE | (waiter.found & LOW63)};
                waiter.other_word = static_cast<uint64_t>(waiter.agent) + 1;
                waiter.other_counter = CNT_SYNC_WAKE;
                break;
            }
            break;
        }
    }

    if (plan.status == STATUS_OK && !plan.done) {
        if (plan.park) {
            SyncWaiter waiter;
            waiter.agent = req.src;
            waiter.txn = req.txn;
            waiter.word = word;
            waiter.line = txn.line;
            waiter.order = ++sync_order_;
            waiter.found = old;
            waiter.lock = req.amo_op != SYNC_BARRIER_ARRIVE;
            waiter.holder = plan.holder;
            sync_table_.push_back(waiter);
            txn.sync_parked = true;
            ++sync_parks;
            ras().count(CNT_SYNC_PARK);
        } else {
            ++sync_not_queued;
            ras().count(CNT_SYNC_NOT_QUEUED);
        }
    }
    report_.debug("model: %s %s found 0x%llx, status %d result 0x%llx%s, word now 0x%llx, "
                  "%zu entries taken", name(txn).c_str(), sync_op_name(req.amo_op), hex(old),
                  txn.amo_status, hex(txn.amo_result), txn.sync_parked ? ", parked" : "",
                  hex(plan.writes ? plan.value : old), sync_taken());
    sync_occupancy();
    outcome.writes = plan.writes;
    outcome.value = plan.value;
    return outcome;
}

// A poisoned word answers its requester with an error, and every waiter of the word
// with poison, because no later request could wake them.
void HomeModel::sync_poisoned(LineRec& line, Txn& txn, uint64_t cycle) {
    (void)line;
    sync_apply_quarantines(cycle);
    const uint64_t word = word_of(txn.req);
    if (sync_quarantined(txn.req.src, cycle)) {
        ras().sync_error(SYNC_ERR_QUARANTINED, txn.req.src, txn.req.txn, word);
        return;
    }
    ras().sync_error(SYNC_ERR_POISONED_WORD, txn.req.src, txn.req.txn, word);
    sync_poison_word(word, cycle, &txn);
}

void HomeModel::sync_poison_word(uint64_t word, uint64_t cycle, const Txn* waker) {
    for (SyncWaiter& waiter : sync_table_)
        if (!waiter.ready && waiter.word == word)
            sync_wake(waiter, STATUS_POISON, false, CNT_SYNC_POISON, cycle, waker);
}

void HomeModel::sync_wake(SyncWaiter& waiter, int status, bool done, int counter,
                          uint64_t cycle, const Txn* waker) {
    // The waiter's answer may leave before the waker's own, but never before the request
    // port took the waker.
    if (waker && waiter.left && waiter.left_cycle <= waker->accept_cycle)
        report_.error("the answer of the sync waiter of agent %d txn %d on word 0x%llx left "
                      "at cycle %llu, before the request port took %s at cycle %llu",
                      waiter.agent, waiter.txn, hex(waiter.word), hex(waiter.left_cycle),
                      name(*waker).c_str(), hex(waker->accept_cycle));
    waiter.ready = true;
    waiter.ready_cycle = cycle;
    waiter.answer.status = status;
    waiter.answer.result = status == STATUS_OK ? (done ? DONE : 0) | (waiter.found & LOW63) : 0;
    waiter.counter = counter;
    report_.debug("model: sync waiter agent %d txn %d on word 0x%llx answered with status %d "
                  "result 0x%llx", waiter.agent, waiter.txn, hex(waiter.word), status,
                  hex(waiter.answer.result));
}

// cancel

void HomeModel::sync_cancel(bool every_word, uint64_t word_address) {
    sync_apply_quarantines(now_);
    SyncCancelRecord record;
    record.cycle = now_;
    record.every_word = every_word;
    record.word = word_address & ~7ull & ((1ull << ADDR_W) - 1);
    for (SyncWaiter& waiter : sync_table_) {
        if (waiter.ready || !(every_word || waiter.word == record.word)) continue;
        sync_wake(waiter, STATUS_ERROR, false, CNT_SYNC_CANCEL, now_);
        record.removed.push_back(waiter.order);
    }
    // A lock that a release handed on just before may have been handed on after the
    // cancel, which would then have answered its new holder and left the lock free.
    for (SyncWaiter& waiter : sync_table_) {
        if (!waiter.ready || !waiter.handed || waiter.alternative ||
            !(every_word || waiter.word == record.word) ||
            now_ > waiter.ready_cycle + ORDER_WINDOW)
            continue;
        waiter.alternative = true;
        waiter.other = {STATUS_ERROR, 0};
        waiter.other_word = 0;
        waiter.other_counter = CNT_SYNC_CANCEL;
    }
    sync_cancels_.push_back(record);
    if (sync_cancels_.size() > 16) sync_cancels_.erase(sync_cancels_.begin());
    report_.debug("model: sync cancel of %s answers %zu waiters",
                  every_word ? "every word" : "one word", record.removed.size());
    sync_occupancy();
    sync_settle_early();
}

// answers of parked waiters

bool HomeModel::sync_answer(const Rsp& rsp, uint64_t cycle) {
    auto it = std::find_if(sync_table_.begin(), sync_table_.end(), [&](const SyncWaiter& waiter) {
        return waiter.agent == rsp.dest && waiter.txn == rsp.txn;
    });
    if (it == sync_table_.end()) return false;
    // the entry is free from the cycle after egress takes the answer, matched or not
    if (!it->left) {
        it->left = true;
        it->left_cycle = cycle;
        sync_occupancy();
    }
    if (!it->ready || sync_line_open(it->line, cycle)) {
        sync_early_.push_back({rsp, cycle});
        return true;
    }
    SyncWaiter& waiter = *it;
    char what[160];
    std::snprintf(what, sizeof what, "%s for the sync waiter of agent %d txn %d on word 0x%llx",
                  describe(rsp).c_str(), waiter.agent, waiter.txn, hex(waiter.word));
    if (rsp.op != RSP_AMO_RESULT) report_.error("%s: a waiter is answered with AtomicResult", what);
    if (rsp.home_id != 0) report_.error("%s: a parked waiter's answer carries home ID 0", what);

    int counter = waiter.counter;
    const bool primary = rsp.status == waiter.answer.status && rsp.result == waiter.answer.result;
    const bool other = waiter.alternative && rsp.status == waiter.other.status &&
                       rsp.result == waiter.other.result;
    if (!primary && other) {
        // the cancel and the handover took effect in the other order
        counter = waiter.other_counter;
        ++sync_open_orders;
        LineData value = golden_.get(waiter.line);
        write_word64(value, word_offset(waiter.word), waiter.other_word);
        golden_.set(waiter.line, value);
        LineRec& line = rec(waiter.line);
        if (!line.versions.empty()) line.versions.back().value = value;
        report_.debug("model: %s settles the cancel on the other side of the handover, word "
                      "now 0x%llx", what, hex(waiter.other_word));
    } else if (!primary) {
        report_.error("%s: expected status %d result 0x%llx%s", what, waiter.answer.status,
                      hex(waiter.answer.result), waiter.alternative ? " or the other order" : "");
    }

    const bool done = rsp.status == STATUS_OK && (rsp.result & DONE);
    if (done) {
        ++sync_wakes;
        for (const SyncWaiter& earlier : sync_table_)
            if (&earlier != &waiter && earlier.word == waiter.word && earlier.ready &&
                earlier.order < waiter.order && earlier.answer.status == STATUS_OK &&
                (earlier.answer.result & DONE) && (!earlier.left || earlier.left_cycle > cycle))
                report_.error("%s: the waiter of agent %d parked earlier on the word and was "
                              "woken, but is still unanswered", what, earlier.agent);
    }
    if (counter >= 0) ras().count(counter);
    sync_table_.erase(it);
    sync_occupancy();
    return true;
}

// A Sync request of the line that the model has not executed yet may have executed
// before the answer left, so the answer waits for it. One taken by the request port
// in the answer's cycle or later executed after it left.
bool HomeModel::sync_line_open(uint64_t address, uint64_t cycle) {
    const LineRec& line = rec(address);
    return std::any_of(line.order.begin(), line.order.end(), [&](const Txn* txn) {
        return txn->req.op == REQ_SYNC && !txn->amo_executed && txn->accept_cycle < cycle;
    });
}

// Entries taken for an execution in this cycle. A request that executes in the cycle
// after egress takes an answer can use that answer's entry.
int HomeModel::sync_taken(uint64_t cycle) const {
    return static_cast<int>(
        std::count_if(sync_table_.begin(), sync_table_.end(), [&](const SyncWaiter& waiter) {
            return !waiter.left || waiter.left_cycle >= cycle;
        }));
}

// answers seen before the model woke their waiter are taken once it has
void HomeModel::sync_settle_early() {
    bool progress = true;
    while (progress) {
        progress = false;
        for (size_t i = 0; i < sync_early_.size(); ++i) {
            const Rsp rsp = sync_early_[i].first;
            const uint64_t cycle = sync_early_[i].second;
            auto it = std::find_if(sync_table_.begin(), sync_table_.end(),
                                   [&](const SyncWaiter& waiter) {
                                       return waiter.agent == rsp.dest && waiter.txn == rsp.txn;
                                   });
            if (it == sync_table_.end() || !it->ready || sync_line_open(it->line, cycle)) continue;
            sync_early_.erase(sync_early_.begin() + static_cast<long>(i));
            sync_answer(rsp, cycle);
            progress = true;
            break;
        }
    }
}

// An answer for a request still in the line order is the answer of its execution, or,
// when it parked, the waiter's later answer.
bool HomeModel::sync_response(Txn& txn, const Rsp& rsp, uint64_t cycle) {
    if (!txn.amo_executed) {
        LineRec& line = rec(txn.line);
        sync_apply_quarantines(cycle);
        // Requests on other lines that the model has not reached may have taken the
        // last entries first, so an answer that says not queued is taken as such.
        const uint64_t old = read_word64(golden_.get(txn.line), word_offset(txn.req.addr));
        const bool not_queued = rsp.op == RSP_AMO_RESULT && rsp.status == STATUS_OK &&
                                rsp.result == (old & LOW63);
        if (not_queued && !txn.amo_bad && !sync_poison_peek(line, txn) &&
            !sync_quarantined(txn.req.src, cycle) && plan_sync(txn, old, cycle).park) {
            size_t pending = 0;
            for (uint64_t other : sync_lines_)
                for (const Txn* waiting : rec(other).order)
                    pending += waiting != &txn && waiting->req.op == REQ_SYNC &&
                               !waiting->amo_executed;
            if (static_cast<size_t>(sync_taken(cycle)) + pending >=
                static_cast<size_t>(SYNC_WAITERS)) {
                report_.debug("model: %s found the table full before requests the model has "
                              "not reached", name(txn).c_str());
                sync_full_forced_ = true;
            }
        }
        execute_atomic(line, txn, cycle);
        sync_full_forced_ = false;
    }
    if (!txn.sync_parked) return false;
    txn.completed = true;
    txn.completion_cycle = cycle;
    sync_answer(rsp, cycle);
    return true;
}

void HomeModel::sync_occupancy() { ras().sync_occupancy(sync_taken()); }

void HomeModel::sync_tick() {
    sync_apply_quarantines(now_);
    if (sync_lines_.empty()) return;
    const std::vector<uint64_t> lines(sync_lines_.begin(), sync_lines_.end());
    for (uint64_t address : lines) {
        drain(address);
        const LineRec& line = rec(address);
        const bool waiting = std::any_of(line.order.begin(), line.order.end(),
                                         [](const Txn* txn) { return txn->req.op == REQ_SYNC; });
        if (!waiting) sync_lines_.erase(address);
    }
}

void HomeModel::sync_reset() {
    sync_table_.clear();
    sync_early_.clear();
    sync_lines_.clear();
    sync_cancels_.clear();
    sync_quarantine_applied_.clear();
    sync_order_ = 0;
}

bool HomeModel::sync_idle() const {
    if (!sync_early_.empty()) return false;
    return std::none_of(sync_table_.begin(), sync_table_.end(),
                        [](const SyncWaiter& waiter) { return waiter.ready; });
}

void HomeModel::sync_final_check() {
    for (const SyncWaiter& waiter : sync_table_) {
        if (waiter.ready)
            report_.error("sync waiter of agent %d txn %d on word 0x%llx was due status %d "
                          "result 0x%llx from cycle %llu and never got it", waiter.agent,
                          waiter.txn, hex(waiter.word), waiter.answer.status,
                          hex(waiter.answer.result), hex(waiter.ready_cycle));
        else
            report_.info("sync waiter of agent %d txn %d on word 0x%llx is still parked",
                         waiter.agent, waiter.txn, hex(waiter.word));
    }
    for (const auto& [rsp, cycle] : sync_early_)
        report_.error("%s at cycle %llu answers a sync waiter that the model holds parked",
                      describe(rsp).c_str(), hex(cycle));
}

}  // namespace lhn
