// Line reductions in the home model
#include <algorithm>
#include <cstdio>

#include "amo_ref.h"
#include "home_model.h"

namespace lhn {

namespace {

unsigned long long hex(uint64_t value) { return static_cast<unsigned long long>(value); }

// The write-data wait starts when the DBID is handed to the output arbitration, a few
// cycles before it reaches the port, and the end can take a while to reach the Comp.
constexpr uint64_t WATCHDOG_EARLY = 64;
constexpr uint64_t WATCHDOG_LATE = 64;

}  // namespace

// DBID

// The DBID of a reduction may leave while the reduction is still behind others on its
// line, so it is checked when it arrives rather than in line order. Everything ahead of
// it on the line must be an atomic, a sync request or a reduction that holds its DBID.
void HomeModel::reduce_dbid(Txn& txn, const Rsp& rsp) {
    txn.decided = true;
    if (rejected_at_home(txn.req))
        report_.error("%s for %s, a malformed reduction that must get no DBID",
                      describe(rsp).c_str(), name(txn).c_str());
    if (txn.dbid_seen) {
        report_.error("second DBID for %s", name(txn).c_str());
        return;
    }
    if (rsp.status != STATUS_OK || rsp.result != 0 || rsp.grant != GRANT_I)
        report_.error("%s for %s: a DBID carries status OK, result 0 and no grant",
                      describe(rsp).c_str(), name(txn).c_str());
    if (rsp.home_id < 0 || rsp.home_id >= TRACKERS)
        report_.error("%s for %s carries home ID %d, outside the trackers",
                      describe(rsp).c_str(), name(txn).c_str(), rsp.home_id);
    if (txn.home_id >= 0 && txn.home_id != rsp.home_id)
        report_.error("%s for %s carries home ID %d, earlier messages carried %d",
                      describe(rsp).c_str(), name(txn).c_str(), rsp.home_id, txn.home_id);
    txn.dbid_seen = true;
    txn.dbid_cycle = now_;
    txn.dbid_home_id = rsp.home_id;

    auto held = reduce_by_home_id_.find(rsp.home_id);
    if (held != reduce_by_home_id_.end() && held->second != &txn && !held->second->write_seen &&
        !held->second->completed)
        report_.error("%s for %s carries home ID %d, whose DBID %s still waits for its operand",
                      describe(rsp).c_str(), name(txn).c_str(), rsp.home_id,
                      name(*held->second).c_str());
    reduce_by_home_id_[rsp.home_id] = &txn;

    // The DBIDs of a line are decided in chain order, but the response channel may send
    // them in another order. A reduction ahead without its DBID is therefore checked only
    // when it ends without one. A plain request ahead must have finished all but its
    // completion, which may still be queued.
    const LineRec& line = rec(txn.line);
    for (const Txn* ahead : line.order) {
        if (ahead == &txn) break;
        if (ahead->victim) {
            report_.error("DBID for %s while %s heads the line", name(txn).c_str(),
                          name(*ahead).c_str());
        } else if (!executes_at_home(ahead->req.op)) {
            const bool finished = only_completion_missing(*ahead) ||
                                  (ahead->completed && (!ahead->needs_compack || ahead->compack_seen));
            if (ahead->decided && !ahead->presumed_retried && !finished)
                report_.error("DBID for %s while %s is ahead of it on the line",
                              name(txn).c_str(), name(*ahead).c_str());
        }
    }
    report_.debug("model: DBID %d for %s", rsp.home_id, name(txn).c_str());
    // a head reduction is accepted now, so its snoops can be applied
    drain(txn.line);
}

// The operand, both beats, to the home ID of the DBID. Beats that the requester sends
// after its reduction ended are marked unexpected by the agent and never reach here.
bool HomeModel::reduce_operand(const DinLine& din) {
    auto it = reduce_by_home_id_.find(din.owner);
    if (it == reduce_by_home_id_.end()) return false;
    Txn& txn = *it->second;
    if (txn.write_seen || txn.req.src != din.src) return false;
    if (txn.completed)
        report_.error("operand of %s arrived after its Comp", name(txn).c_str());
    txn.write_seen = true;
    txn.write = din;
    txn.write_cycle = now_;
    report_.debug("model: operand of %s in, mask %08x/%08x%s%s", name(txn).c_str(), din.mask[0],
                  din.mask[1], din.data.poison[0] ? " beat 0 poisoned" : "",
                  din.data.poison[1] ? " beat 1 poisoned" : "");
    return true;
}

// execution

void HomeModel::reduce_error(const Txn& txn, int cause) {
    ras().reduce_error(cause, txn.req.src, txn.req.txn, txn.line);
}

// The outcome rows are taken in this order: malformed, recall lost to a quarantine,
// poisoned merged line of a head reduction, operand never complete, partly masked element,
// poisoned operand beat, poisoned line in the line cache, and execution.
void HomeModel::execute_reduce(LineRec& line, Txn& txn, uint64_t end_cycle) {
    const Req& req = txn.req;
    txn.amo_result = 0;
    txn.amo_status = STATUS_ERROR;
    auto fail = [&](int status, int cause, const char* why) {
        txn.amo_status = status;
        txn.reduce_cause = cause;
        reduce_error(txn, cause);
        report_.debug("model: %s ends with status %d (%s)", name(txn).c_str(), status, why);
    };

    if (txn.amo_bad) {
        fail(STATUS_ERROR, REDUCE_ERR_MALFORMED, "malformed");
        return;
    }

    if ((txn.waiter_lost || txn.snoop_lost) && !txn.amo_cached) {
        if (txn.dbid_seen)
            report_.error("%s got a DBID although its recall was lost", name(txn).c_str());
        lost_atomic(line, txn, end_cycle);
        fail(STATUS_POISON, REDUCE_ERR_LINE_POISON, "recall lost to a quarantine");
        return;
    }

    LineData value = golden_.get(txn.line);

    // A reduction without its DBID on a line held poisoned waits for the drop and is then
    // served from memory as a head reduction, shown by its own read after the drop.
    if (txn.amo_cached && line.closing && !txn.dbid_seen) {
        uint64_t own_read = 0;
        for (const MemRead& read : line.reads)
            if (read.issue >= txn.accept_cycle && read.issue > line.last_served_read &&
                read.issue <= end_cycle) {
                own_read = read.issue;
                break;
            }
        if (own_read) {
            txn.amo_cached = false;
            txn.read_floor = own_read;
            line.last_served_read = own_read;
            line.cached = false;
            ++atomics_after_drop;
            --rows[txn.row];
            txn.row = "ReduceLine/I";
            ++rows[txn.row];
            take_drop_before(line, own_read);
            value = golden_.get(txn.line);
            report_.debug("model: %s reached line 0x%llx after the RAM error dropped it, read "
                          "from memory at cycle %llu", name(txn).c_str(), hex(txn.line),
                          hex(own_read));
        }
    }

    // A reduction that arrives after its line was chosen as a victim waits for the
    // eviction write and becomes a head reduction. Its own read of the line after that
    // write shows it.
    if (txn.amo_cached && !line.closing) {
        const MemWrite* eviction = nullptr;
        for (const MemWrite& write : line.exits)
            if (write.cycle > txn.accept_cycle) {
                eviction = &write;
                break;
            }
        uint64_t own_read = 0;
        if (eviction && same_as_cache(*eviction, value))
            for (const MemRead& read : line.reads)
                if (read.issue > eviction->cycle && read.issue > line.reinstall_read &&
                    read.issue <= end_cycle) {
                    own_read = read.issue;
                    break;
                }
        if (own_read) {
            txn.amo_cached = false;
            txn.read_floor = own_read;
            line.reinstall_read = own_read;
            line.cached = false;
            --rows[txn.row];
            txn.row = "ReduceLine/I";
            ++rows[txn.row];
            report_.debug("model: %s reached line 0x%llx after its eviction, read from memory "
                          "at cycle %llu", name(txn).c_str(), hex(txn.line), hex(own_read));
        }
    }

    const ReadOutcome read = txn.amo_cached ? ReadOutcome{} : read_outcome(line, txn, end_cycle);
    std::array<bool, BEATS> poison = value.poison;
    for (int beat = 0; beat < BEATS; ++beat) poison[beat] = poison[beat] || read.poison[beat];

    // a head reduction finds the poison before its install, so it sends no DBID
    if (!txn.amo_cached && (poison[0] || poison[1])) {
        if (txn.dbid_seen)
            report_.error("%s got a DBID although its merged line is poisoned",
                          name(txn).c_str());
        for (const Txn* behind : line.order)
            if (behind != &txn && behind->serial > txn.serial && behind->req.op == REQ_REDUCE &&
                behind->dbid_seen)
                report_.error("%s got a DBID although %s ahead of it ended without one",
                              name(*behind).c_str(), name(txn).c_str());
        expect_merged_write(line, txn, value, poison, read);
        fail(STATUS_POISON, REDUCE_ERR_LINE_POISON, "merged line poisoned");
        return;
    }
    if (!txn.dbid_seen) {
        report_.error("%s completed without a DBID on a good line", name(txn).c_str());
        txn.amo_status = -1;
        return;
    }
    if (!txn.snoops.empty() && txn.dbid_cycle <= txn.last_answer_cycle)
        report_.error("DBID for %s at cycle %llu, before its last snoop answer at %llu",
                      name(txn).c_str(), hex(txn.dbid_cycle), hex(txn.last_answer_cycle));

    // a head reduction installs the merged line before its DBID, whatever happens next
    if (!txn.amo_cached) {
        line.cached = true;
        line.closing = false;
        line.last_install_accept = txn.accept_cycle;
        if (line.exits.empty()) line.cache_may_write = true;
        line.versions.push_back({txn.serial, txn.accept_cycle, 0, value});
    }
    auto keep_version = [&]() {
        line.last_install_accept = std::max(line.last_install_accept, txn.accept_cycle);
        line.versions.push_back({txn.serial, txn.accept_cycle, 0, value});
        if (line.versions.size() > 512) line.versions.pop_front();
        match_writes(txn.line);
    };

    // The operand wait ends at a quarantine of the requester or at the watchdog. Beats
    // that did arrive in part count as never sent.
    if (!txn.write_seen) {
        if (txn.operand_abandoned) {
            check_lost_timing(txn, end_cycle, "Comp");
            fail(STATUS_ERROR, REDUCE_ERR_ABANDONED, "requester quarantined");
        } else {
            const uint64_t period = ras().watchdog();
            if (!period || end_cycle + WATCHDOG_EARLY < txn.dbid_cycle + period)
                report_.error("Comp for %s %llu cycles after its DBID, before its operand "
                              "arrived and before the watchdog could end the wait",
                              name(txn).c_str(), hex(end_cycle - txn.dbid_cycle));
            ras().count(CNT_WATCHDOG);
            ras().raise(IRQ_WATCHDOG);
            ras().log(REG_RECOVERY_LOG,
                      RasRegs::recovery_log(RECOVERY_WRITE_DATA, req.src, txn.dbid_home_id));
            fail(STATUS_ERROR, REDUCE_ERR_ABANDONED, "operand overdue at the watchdog");
        }
        keep_version();
        return;
    }

    const LineMask& mask = txn.write.mask;
    const int partial = partly_masked_element(req.amo_size64, mask);
    if (partial >= 0) {
        fail(STATUS_ERROR, REDUCE_ERR_PARTIAL_MASK, "element partly masked");
        keep_version();
        return;
    }
    if (txn.write.data.poison[0] || txn.write.data.poison[1]) {
        fail(STATUS_ERROR, REDUCE_ERR_OPERAND_POISON, "operand beat poisoned");
        keep_version();
        return;
    }

    // An uncorrectable error planted under any word of the line poisons that word's beat.
    auto planted = cache_ram_errors_.find(txn.line);
    if (txn.amo_cached && planted != cache_ram_errors_.end()) {
        const int beat = planted->second / (BEAT_BYTES / 8);
        cache_ram_errors_.erase(planted);
        value.poison[beat] = true;
        golden_.set(txn.line, value);
        line.closing = true;
        line.closed_cycle = end_cycle;
        line.closed_beat = beat;
        line.closed_tag = golden_.forget(txn.line, whole_beat(beat));
        line.last_served_read = 0;
    }
    if (value.poison[0] || value.poison[1]) {
        fail(STATUS_POISON, REDUCE_ERR_LINE_POISON, "line poisoned in the line cache");
        keep_version();
        return;
    }

    const LineData before = value;
    value = reduce_line(req.amo_op, req.amo_size64, before, txn.write.data, mask, true);
    golden_.set(txn.line, value);
    txn.amo_status = STATUS_OK;
    ras().count(CNT_REDUCE);
    report_.debug("model: %s %s%d, line now %s", name(txn).c_str(), amo_op_name(req.amo_op),
                  req.amo_size64 ? 64 : 32, hex_line(value).c_str());
    keep_version();
}

void HomeModel::reduce_record(const Txn& txn, uint64_t cycle) {
    ReduceRecord record;
    record.agent = txn.req.src;
    record.txn = txn.req.txn;
    record.line = txn.line;
    record.op = txn.req.amo_op;
    record.size64 = txn.req.amo_size64;
    record.status = txn.amo_status;
    record.cause = txn.reduce_cause;
    record.from_cache = txn.amo_cached;
    record.recalled = !txn.snoops.empty();
    record.accept_cycle = txn.accept_cycle;
    record.dbid_cycle = txn.dbid_seen ? txn.dbid_cycle : 0;
    record.operand_cycle = txn.write_seen ? txn.write_cycle : 0;
    record.comp_cycle = cycle;
    reductions.push_back(record);
}

void HomeModel::reduce_retire(const Txn& txn) {
    if (txn.dbid_home_id < 0) return;
    auto it = reduce_by_home_id_.find(txn.dbid_home_id);
    if (it != reduce_by_home_id_.end() && it->second == &txn) reduce_by_home_id_.erase(it);
}

// An operand that never comes is ended by the watchdog between one period and two periods
// and 16 cycles after the DBID.
void HomeModel::reduce_tick() {
    const uint64_t period = ras().watchdog();
    if (!period) return;
    for (auto& [home_id, txn] : reduce_by_home_id_) {
        if (txn->write_seen || txn->completed || txn->operand_abandoned || txn->overdue_reported)
            continue;
        if (now_ <= txn->dbid_cycle + 2 * period + 16 + WATCHDOG_LATE) continue;
        bool comp_waiting = false;
        for (const Event& event : rec(txn->line).events)
            comp_waiting = comp_waiting || (event.kind == EV_RSP && event.rsp.dest == txn->req.src &&
                                            event.rsp.txn == txn->req.txn);
        if (comp_waiting) continue;
        txn->overdue_reported = true;
        report_.error("%s has waited %llu cycles for its operand since its DBID, past the "
                      "watchdog bound", name(*txn).c_str(), hex(now_ - txn->dbid_cycle));
    }
}

// A malformed request is answered once everything ahead of it has moved into the operation
// queue, so its Comp can pass a reduction that still waits for its operand. It is taken
// out of the line's order here, since the reduction ahead of it cannot retire early.
bool HomeModel::malformed_overtakes(LineRec& line) {
    const Event& next = line.events.front();
    if (next.kind != EV_RSP) return false;
    for (size_t i = 1; i < line.order.size(); ++i) {
        Txn* later = line.order[i];
        if (later->victim || later->req.src != next.rsp.dest || later->req.txn != next.rsp.txn)
            continue;
        if (!executes_at_home(later->req.op) || !rejected_at_home(later->req)) return false;
        const Event event = next;
        line.events.pop_front();
        later->decided = true;
        later->looked_up = true;
        later->kind = K_ATOMIC;
        later->amo_bad = true;
        later->row = std::string(req_op_name(later->req.op)) + "/bad";
        ++rows[later->row];
        apply_rsp(*later, event.rsp, event.cycle);
        if (later->home_id >= 0) {
            auto held = by_home_id_.find(later->home_id);
            if (held != by_home_id_.end() && held->second == later) by_home_id_.erase(held);
        }
        completions.push_back({later->completion_cycle, later->req.op});
        reduce_retire(*later);
        line.order.erase(line.order.begin() + static_cast<long>(i));
        by_key_.erase(Key{later->req.src, later->req.txn});
        return true;
    }
    return false;
}

}  // namespace lhn
