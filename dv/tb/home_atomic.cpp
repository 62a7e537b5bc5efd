// Atomics and the atomic line cache in the home model
#include <algorithm>
#include <cstdint>
#include <cstdio>

#include "amo_ref.h"
#include "home_model.h"

namespace lhn {

namespace {

bool full_strobes(const LineMask& mask) {
    return mask[0] == 0xffffffffu && mask[1] == 0xffffffffu;
}

uint64_t read_word(const LineData& data, int offset, int size) {
    uint64_t value = 0;
    for (int i = size - 1; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

void write_word(LineData& data, int offset, int size, uint64_t value) {
    for (int i = 0; i < size; ++i) data.bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t operand_field(const Req& req, int first_byte) {
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | req.amo_operand[first_byte + i];
    return value;
}

int operand_size(const Req& req) { return req.amo_size64 ? 8 : 4; }

int operand_offset(const Req& req) { return static_cast<int>(req.addr & (LINE_BYTES - 1)); }

unsigned long long hex(uint64_t value) { return static_cast<unsigned long long>(value); }

// Every waiter on a quarantined agent completes with poison ("Quarantine"), so an atomic
// whose recall is lost gets status poisoned, not the status error of an atomic that
// finds its operand poisoned ("Atomics").
constexpr int LOST_ATOMIC_STATUS = STATUS_POISON;

}  // namespace

bool HomeModel::line_cached(uint64_t line) const {
    auto it = lines_.find(line);
    return it != lines_.end() && it->second.cached;
}

// memory reads

void HomeModel::on_mem_read(uint64_t line, uint64_t serial) {
    auto& reads = rec(line).reads;
    MemRead read;
    read.serial = serial;
    read.issue = now_;
    reads.push_back(read);
    if (reads.size() > 16) reads.pop_front();
}

void HomeModel::on_mem_read_done(uint64_t line, uint64_t serial) {
    for (auto& read : rec(line).reads)
        if (read.serial == serial) read.done = now_;
}

void HomeModel::on_mem_read_error(uint64_t line, uint64_t serial) {
    for (auto& read : rec(line).reads)
        if (read.serial == serial) read.error = true;
}

// Requests take their reads in line order, each the first one left that it issued after
// its acceptance and that ended before its data or answer left. A request's read has
// completed before its data or answer is made, and the next request of the line reads
// only after that, so these reads never overlap.
//
// A head atomic reads as soon as it heads its line, and reads again when its lookup finds
// the line in the victim buffer, so it can own two reads and only the second counts. Its
// earlier read is taken out as well, so that no later request ties it to its own data,
// and the second read must not leave before the first has completed.
const HomeModel::MemRead* HomeModel::take_read(LineRec& line, Txn& txn, uint64_t end_cycle) {
    for (const MemRead& read : line.reads)
        if (txn.read_serial && read.serial == txn.read_serial) return &read;
    auto open = [&](const MemRead& read) {
        return !read.user && read.issue >= txn.accept_cycle && read.issue >= txn.read_floor;
    };
    MemRead* chosen = nullptr;
    for (MemRead& read : line.reads) {
        if (!open(read) || !read.done || read.done > end_cycle) continue;
        chosen = &read;
        if (!txn.relooked) break;
    }
    if (!chosen) return nullptr;
    if (txn.relooked) {
        for (MemRead& read : line.reads) {
            if (&read == chosen || !open(read) || read.issue > chosen->issue) continue;
            read.user = txn.serial;
            if (!read.done || read.done >= chosen->issue)
                report_.error("%s read line 0x%llx again at cycle %llu while its earlier read, "
                              "issued at %llu, was still in flight", name(txn).c_str(),
                              hex(txn.line), hex(chosen->issue), hex(read.issue));
            report_.debug("model: %s set aside its earlier read of cycle %llu%s",
                          name(txn).c_str(), hex(read.issue), read.error ? ", which failed" : "");
        }
    }
    chosen->user = txn.serial;
    txn.read_serial = chosen->serial;
    if (chosen->error) ++error_reads_taken;
    return chosen;
}

// an error read that no request has taken yet, whose user's data is still to be placed
bool HomeModel::error_read_open(const LineRec& line) const {
    for (const MemRead& read : line.reads)
        if (read.error && !read.user) return true;
    return false;
}

// A beat whose every byte the recalled dirty data covers keeps none of the read's poison.
HomeModel::ReadOutcome HomeModel::read_outcome(LineRec& line, Txn& txn, uint64_t end_cycle) {
    ReadOutcome outcome;
    const MemRead* read = take_read(line, txn, end_cycle);
    outcome.error = read && read->error;
    for (int beat = 0; beat < BEATS; ++beat)
        outcome.poison[beat] =
            outcome.error && !(txn.have_dirty && txn.dirty.mask[beat] == 0xffffffffu);
    return outcome;
}

// lookup

void HomeModel::lookup_atomic(LineRec& line, Txn& txn, std::string& row) {
    txn.kind = K_ATOMIC;
    if (rejected_at_home(txn.req)) {
        // keeps its place in the order, touches neither directory nor line
        txn.amo_bad = true;
        row = std::string(req_op_name(txn.req.op)) + "/bad";
        return;
    }
    if (line.cached) {
        txn.amo_cached = true;
        row = std::string(req_op_name(txn.req.op)) + "/cache";
        return;
    }
    const int requester = txn.req.src;
    if (line.state == DIR_S) {
        row += (line.presence & agent_bit(requester)) ? "/R-in-P" : "/R-not-in-P";
        for (int agent = 0; agent < AGENTS; ++agent)
            if (line.presence & agent_bit(agent)) txn.snoops[agent] = SNP_INVALIDATE;
    } else if (line.state == DIR_O) {
        row += line.owner == requester ? "/R" : "/other";
        txn.snoops[line.owner] = SNP_RECALL;
    }
    line.state = DIR_I;
    line.presence = 0;
    line.owner = -1;
}

// A non-atomic request found the line in the cache. Everything ahead of it has been
// placed, so the value that the flush must write is known now. The write may already
// have been seen, and an eviction before the request arrived leaves nothing to flush
// unless a later atomic installed the line again.
void HomeModel::begin_flush(LineRec& line, const Txn& txn) {
    line.cached = false;
    const LineData value = golden_.get(line.address);
    for (auto it = line.exits.begin(); it != line.exits.end(); ++it) {
        if (it->cycle < txn.accept_cycle) continue;
        if (!same_as_cache(*it, value))
            report_.error("line cache flush of line 0x%llx wrote %s, expected %s",
                          hex(line.address), hex_line(it->data).c_str(), hex_line(value).c_str());
        take_dropped_bytes(line, *it);
        line.exits.erase(it);
        return;
    }
    uint64_t last_exit = 0;
    for (const MemWrite& write : line.exits) last_exit = std::max(last_exit, write.cycle);
    if (last_exit && line.last_install_accept < last_exit && line.reinstall_read < last_exit)
        return;
    line.flush_due = true;
    line.flush_value = value;
    match_writes(line.address);
}

// execution

void HomeModel::execute_atomic(LineRec& line, Txn& txn, uint64_t end_cycle) {
    // A waiter's answer held for a Sync execution is matched only after every return
    // below, so that a choice it settles on the word is not overwritten by this write.
    struct SyncSettle {
        HomeModel& model;
        bool sync;
        ~SyncSettle() {
            if (sync) model.sync_settle_early();
        }
    } settle{*this, txn.req.op == REQ_SYNC};
    txn.amo_executed = true;
    txn.amo_result = 0;
    if (txn.req.op == REQ_REDUCE) {
        execute_reduce(line, txn, end_cycle ? end_cycle : now_);
        return;
    }
    if (txn.amo_bad) {
        txn.amo_status = STATUS_ERROR;
        return;
    }
    const Req& req = txn.req;
    const int size = operand_size(req);
    const int offset = operand_offset(req);
    const int beat = offset / BEAT_BYTES;
    LineData value = golden_.get(txn.line);
    if (!end_cycle) end_cycle = now_;
    if ((txn.waiter_lost || txn.snoop_lost) && !txn.amo_cached) {
        lost_atomic(line, txn, end_cycle);
        return;
    }

    // The line was looked up while still cached, but after the error the atomic may not
    // have reached the operation queue yet. Such an atomic is a head atomic again and
    // shows itself by its own memory read, made after the drop write. One accepted
    // after the error was answered cannot have been queued.
    if (txn.amo_cached && line.closing) {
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
            --rows[txn.row];
            txn.row = "Atomic/I";
            ++rows[txn.row];
            take_drop_before(line, own_read);
            value = golden_.get(txn.line);
            report_.debug("model: %s reached line 0x%llx after the RAM error dropped it, read "
                          "from memory at cycle %llu", name(txn).c_str(), hex(txn.line),
                          hex(own_read));
        } else if (txn.accept_cycle >= line.closed_cycle) {
            report_.error("%s was accepted at cycle %llu, after the RAM error of line 0x%llx "
                          "was answered at %llu, and was still served from the line cache",
                          name(txn).c_str(), hex(txn.accept_cycle), hex(txn.line),
                          hex(line.closed_cycle));
        }
    }
    if (line.closing && !txn.amo_cached) ++atomics_after_drop;

    // An atomic that finds its line chosen for eviction waits for the eviction write,
    // then reads memory and installs the line again. We know it by a read of the line
    // after that write and by an eviction value without its result. An atomic that ran
    // in the cache and left the line unchanged can look the same, with the same result.
    if (txn.amo_cached && !line.closing) {
        const MemWrite* eviction = nullptr;
        for (const MemWrite& write : line.exits)
            if (write.cycle > txn.accept_cycle) {
                eviction = &write;
                break;
            }
        // a write after a later non-atomic request was accepted may be its flush
        uint64_t first_other = UINT64_MAX;
        for (const Txn* other : line.order)
            if (!executes_at_home(other->req.op))
                first_other = std::min(first_other, other->accept_cycle);
        if (eviction && first_other < eviction->cycle) eviction = nullptr;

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
            txn.row = "Atomic/I";
            ++rows[txn.row];
            report_.debug("model: %s reached line 0x%llx after its eviction write at cycle %llu, "
                          "read from memory at cycle %llu", name(txn).c_str(), hex(txn.line),
                          hex(eviction->cycle), hex(own_read));
        }
    }

    // The first atomic that reads a word with an uncorrectable RAM error poisons its
    // beat, and the line keeps that poison until the cache writes it to memory.
    bool ram_error = false;
    auto planted = cache_ram_errors_.find(txn.line);
    if (txn.amo_cached && planted != cache_ram_errors_.end() && planted->second == offset / 8) {
        cache_ram_errors_.erase(planted);
        value.poison[beat] = true;
        golden_.set(txn.line, value);
        ram_error = true;
        line.closing = true;
        line.closed_cycle = end_cycle;
        line.closed_beat = beat;
        line.closed_tag = golden_.forget(txn.line, whole_beat(beat));
        line.last_served_read = 0;
    }

    // An AXI read error poisons the memory bytes of both beats in the line buffer.
    const ReadOutcome read =
        txn.amo_cached ? ReadOutcome{} : read_outcome(line, txn, end_cycle);
    std::array<bool, BEATS> poison = value.poison;
    for (int b = 0; b < BEATS; ++b) poison[b] = poison[b] || read.poison[b];
    const bool failed = poison[beat];

    auto write_back = [&](const LineData& merged_value) {
        expect_merged_write(line, txn, merged_value, poison, read);
    };

    if (failed) {
        txn.amo_status = STATUS_ERROR;
        if (req.op == REQ_SYNC) sync_poisoned(line, txn, end_cycle);
        report_.debug("model: %s finds its word poisoned, nothing written", name(txn).c_str());
        if (ram_error) line.versions.push_back({txn.serial, txn.accept_cycle, 0, value});
        if (!txn.amo_cached) write_back(value);
        return;
    }

    const uint64_t old = read_word(value, offset, size);
    txn.amo_status = STATUS_OK;
    txn.amo_result = old;
    const AmoOutcome outcome =
        req.op == REQ_SYNC ? execute_sync(line, txn, old, end_cycle)
                           : amo_execute(req.amo_op, req.amo_size64, old, operand_field(req, 0),
                                         operand_field(req, 8));
    if (outcome.writes) {
        write_word(value, offset, size, outcome.value);
        golden_.set(txn.line, value);
    }
    if (amo_is_fp(req.amo_op))
        fp_log(req.amo_op, req.amo_size64, old, operand_field(req, 0) & (req.amo_size64 ? ~0ull : 0xffffffffull),
               outcome.writes ? outcome.value : old);
    report_.debug("model: %s %s old 0x%llx, line now %s", name(txn).c_str(),
                  amo_op_name(req.amo_op), hex(old), hex_line(value).c_str());

    if (!txn.amo_cached) {
        if (poison[0] || poison[1]) {
            write_back(value);
            return;
        }
        line.cached = true;
        line.closing = false;
    }
    // while a cache write waits to be placed, this atomic may be one it already holds
    line.last_install_accept = txn.accept_cycle;
    if (line.exits.empty()) line.cache_may_write = true;
    // An eviction write still waiting for its check can need values from before a
    // later flush, so versions are only dropped by age.
    line.versions.push_back({txn.serial, txn.accept_cycle, 0, value});
    if (line.versions.size() > 512) line.versions.pop_front();
    match_writes(txn.line);
}

// A line with a poisoned beat is never installed and is written whole with its beat
// poison.
void HomeModel::expect_merged_write(LineRec& line, Txn& txn, const LineData& value,
                                    const std::array<bool, BEATS>& poison,
                                    const ReadOutcome& read) {
    ExpectedWrite merged;
    merged.cause = txn.req.op == REQ_REDUCE ? "merged line of a reduction that is not installed"
                                            : "merged line of an atomic that is not installed";
    merged.data = value;
    merged.data.poison = poison;
    merged.strb = full_mask();

    // The beat of the RAM error is loose until the drop write gives its bytes, which the
    // memory read of a request served after the drop returns.
    if (line.closing && (read.error || golden_.unknown(txn.line, line.closed_beat)))
        merged.loose_beat = line.closed_beat;
    if (read.error && !line.closing) {
        // memory bytes of a beat poisoned by the read are not defined
        if (read.poison[0] && read.poison[1])
            merged.any_bytes = true;
        else if (read.poison[0] || read.poison[1])
            merged.loose_beat = read.poison[0] ? 0 : 1;
        LineData poisoned = golden_.get(txn.line);
        for (int b = 0; b < BEATS; ++b) poisoned.poison[b] = poisoned.poison[b] || poison[b];
        golden_.set(txn.line, poisoned);
    }
    for (int b = 0; b < BEATS; ++b) {
        if (!line.lost_bytes || !poison[b] || merged.loose_beat == b ||
            !golden_.unknown(txn.line, b))
            continue;
        if (merged.loose_beat >= 0) merged.any_bytes = true;
        merged.loose_beat = b;
    }
    // the bytes of a line lost with its owner are whatever memory held
    if (txn.lost_line && poison[0] && poison[1]) merged.any_bytes = true;
    expect_write(line, merged);
    match_writes(txn.line);
}

// The recall was marked lost, because its owner was quarantined before it answered or
// its answer lost a data beat or an attempt. Nothing is executed, the line is not
// installed, and because the owner may have held it dirty the whole line goes to memory
// with poison on both beats. Its bytes are not defined.
void HomeModel::lost_atomic(LineRec& line, Txn& txn, uint64_t end_cycle) {
    take_read(line, txn, end_cycle);
    txn.amo_status = LOST_ATOMIC_STATUS;
    if (!txn.lost_line) {
        report_.error("testbench: %s waited on an invalidation lost to a quarantine, which "
                      "the model does not predict", name(txn).c_str());
        return;
    }
    ++lost_atomics;
    report_.debug("model: %s lost its recall, line 0x%llx written poisoned",
                  name(txn).c_str(), hex(txn.line));

    ExpectedWrite write;
    write.cause = "whole line of an atomic whose recall was lost";
    write.strb = full_mask();
    write.data.poison = {true, true};
    write.any_bytes = true;
    write.not_before = txn.lost_after;
    write.due = settle_due(txn, end_cycle);
    expect_write(line, write);
    LineData lost = golden_.get(txn.line);
    lost.poison = {true, true};
    golden_.set(txn.line, lost);
    line.lost_bytes = true;
    match_writes(txn.line);
}

void HomeModel::atomic_response(Txn& txn, const Rsp& rsp, uint64_t cycle) {
    const bool posted =
        txn.req.op == REQ_REDUCE || (txn.req.amo_posted && txn.req.op != REQ_SYNC);
    const int expected_op = posted ? RSP_COMP : RSP_AMO_RESULT;
    if (rsp.op != expected_op)
        report_.error("%s for %s, a %s atomic completes with %s", describe(rsp).c_str(),
                      name(txn).c_str(), posted ? "posted" : "value-returning",
                      rsp_op_name(expected_op));
    if (!txn.snoops.empty() && (!answers_done(txn) || cycle <= txn.last_answer_cycle))
        report_.error("%s for %s sent before the last snoop answer", describe(rsp).c_str(),
                      name(txn).c_str());

    LineRec& line = rec(txn.line);

    // The answers of one line's atomics leave in queue order. Only an atomic rejected
    // for its opcode or alignment may overtake.
    if (!txn.amo_bad) {
        for (const Event& event : line.events) {
            if (event.kind != EV_RSP || event.cycle >= cycle) continue;
            for (const Txn* later : line.order) {
                if (later == &txn || !executes_at_home(later->req.op) ||
                    later->serial < txn.serial || later->req.src != event.rsp.dest ||
                    later->req.txn != event.rsp.txn)
                    continue;
                const bool rejected = rejected_at_home(later->req);
                if (event.rsp.op != RSP_RETRY && !rejected)
                    report_.error("%s left before %s, which is ahead of it on the line",
                                  describe(event.rsp).c_str(), name(txn).c_str());
            }
        }
    }

    if (!txn.amo_executed) execute_atomic(line, txn, cycle);
    if (txn.req.op == REQ_REDUCE) {
        if (txn.dbid_seen && rsp.home_id != txn.dbid_home_id)
            report_.error("%s for %s carries home ID %d, its DBID carried %d",
                          describe(rsp).c_str(), name(txn).c_str(), rsp.home_id,
                          txn.dbid_home_id);
        reduce_record(txn, cycle);
    }
    if (rsp.status != txn.amo_status)
        report_.error("%s for %s: status %d, expected %d", describe(rsp).c_str(),
                      name(txn).c_str(), rsp.status, txn.amo_status);
    const uint64_t result = txn.amo_status == STATUS_OK && !posted ? txn.amo_result : 0;
    if (rsp.result != result)
        report_.error("%s for %s: result 0x%llx, expected 0x%llx", describe(rsp).c_str(),
                      name(txn).c_str(), hex(rsp.result), hex(result));
    if (txn.waiter_lost && !txn.amo_cached) {
        check_lost_timing(txn, cycle, "atomic answer");
        ++poisoned_waiters;
    }

    for (auto& version : line.versions)
        if (version.serial == txn.serial) version.completion_cycle = cycle;

    // home time: acceptance to response less the snoop round trip and the memory read
    AtomicRecord record;
    std::vector<std::pair<uint64_t, uint64_t>> waits;
    if (txn.first_snoop_cycle && txn.last_answer_cycle >= txn.first_snoop_cycle) {
        waits.push_back({txn.first_snoop_cycle, txn.last_answer_cycle});
        record.snoop_cycle = txn.first_snoop_cycle;
        record.answer_cycle = txn.last_answer_cycle;
    }
    for (const MemRead& read : line.reads)
        if (read.issue >= txn.accept_cycle && read.done && read.done <= cycle) {
            waits.push_back({read.issue, read.done});
            record.read_cycle = read.issue;
            record.read_done_cycle = read.done;
            break;
        }
    std::sort(waits.begin(), waits.end());
    uint64_t excluded = 0, covered_to = 0;
    for (auto [from, to] : waits) {
        from = std::max(from, covered_to);
        if (to > from) excluded += to - from;
        covered_to = std::max(covered_to, to);
    }
    record.agent = txn.req.src;
    record.op = txn.req.amo_op;
    record.size64 = txn.req.amo_size64;
    record.posted = posted;
    record.status = rsp.status;
    record.from_cache = txn.amo_cached;
    record.recalled = !txn.snoops.empty();
    record.accept_cycle = txn.accept_cycle;
    record.response_cycle = cycle;
    record.home_time = static_cast<int64_t>(cycle - txn.accept_cycle) - static_cast<int64_t>(excluded);
    atomics.push_back(record);
}

// memory writes of the line cache

// A cached line has a poisoned beat only after a RAM error, and such a beat has no
// defined bytes.
bool HomeModel::same_as_cache(const MemWrite& write, const LineData& value) const {
    if (write.data.poison != value.poison) return false;
    for (int beat = 0; beat < BEATS; ++beat) {
        if (value.poison[beat]) continue;
        const auto first = value.bytes.begin() + beat * BEAT_BYTES;
        if (!std::equal(first, first + BEAT_BYTES, write.data.bytes.begin() + beat * BEAT_BYTES))
            return false;
    }
    return true;
}

// A full-line write while the line is in the cache is a flush, an eviction, or the
// write of a line the cache could not take. A flush has a known value. The others are
// checked once every atomic accepted before the write has been placed. After one such
// write the cache writes the line again only once an atomic has cached it again, so a
// full write of a non-atomic request that the model has not reached yet is not taken
// for a second cache write.
bool HomeModel::absorb_cache_write(LineRec& line) {
    if (line.seen_writes.empty()) return false;
    const MemWrite write = line.seen_writes.front();
    if ((line.cache_may_write || line.flush_due) && full_strobes(write.strb)) {
        line.seen_writes.pop_front();
        line.cache_may_write = false;
        ++atomic_cache_writes;
        if (line.flush_due) {
            line.flush_due = false;
            if (!same_as_cache(write, line.flush_value))
                report_.error("line cache flush of line 0x%llx wrote %s, expected %s",
                              hex(line.address), hex_line(write.data).c_str(),
                              hex_line(line.flush_value).c_str());
            take_dropped_bytes(line, write);
        } else {
            line.exits.push_back(write);
            settle_exits(line);
        }
        return true;
    }
    return false;
}

// The cache writes a beat poisoned by a RAM error with whatever its RAM held, and
// memory keeps those bytes for the requests served after the drop.
void HomeModel::take_dropped_bytes(LineRec& line, const MemWrite& write) {
    LineMask strb{};
    for (int beat = 0; beat < BEATS; ++beat)
        if (write.data.poison[beat]) strb[beat] = write.strb[beat];
    golden_.adopt(line.address, line.closed_tag, write.data, strb);
}

void HomeModel::take_drop_before(LineRec& line, uint64_t read_cycle) {
    for (auto it = line.exits.rbegin(); it != line.exits.rend(); ++it)
        if (it->cycle < read_cycle) {
            take_dropped_bytes(line, *it);
            return;
        }
}

void HomeModel::settle_exits(LineRec& line) {
    while (!line.exits.empty()) {
        const MemWrite write = line.exits.front();
        for (const Txn* txn : line.order)
            if (executes_at_home(txn->req.op) && !txn->amo_executed &&
                txn->accept_cycle < write.cycle)
                return;

        // The value holds every operation that completed before the write and at most
        // those accepted before it.
        size_t first = 0;
        for (size_t i = 0; i < line.versions.size(); ++i)
            if (line.versions[i].completion_cycle && line.versions[i].completion_cycle < write.cycle)
                first = i;
        bool match = false;
        for (size_t i = first; i < line.versions.size(); ++i) {
            if (line.versions[i].accept_cycle >= write.cycle) break;
            if (same_as_cache(write, line.versions[i].value)) match = true;
        }
        if (!match) {
            report_.error("line cache write of line 0x%llx at cycle %llu (%s) matches no value "
                          "the line held in the cache", hex(line.address), hex(write.cycle),
                          hex_line(write.data).c_str());
            for (size_t i = 0; i < line.versions.size(); ++i)
                report_.info("    %s value accepted %llu completed %llu: %s",
                             i >= first ? "candidate" : "older", hex(line.versions[i].accept_cycle),
                             hex(line.versions[i].completion_cycle),
                             hex_line(line.versions[i].value).c_str());
        }
        take_dropped_bytes(line, write);

        // the line left the cache here unless a later atomic installed it again
        if (line.last_install_accept < write.cycle && line.reinstall_read < write.cycle)
            line.cached = false;
        else if (line.exits.size() == 1)
            line.cache_may_write = true;
        line.exits.pop_front();
    }
}

void HomeModel::defer_behind_atomic(uint64_t address, int agent, int txn) {
    LineRec& line = rec(address);
    bool pending = false;
    for (const Event& event : line.events)
        if ((event.kind == EV_DOUT || event.kind == EV_FWD_DATA) && event.delivery.dest == agent &&
            event.delivery.txn == txn)
            pending = true;
    if (!pending) return;
    for (const Txn* ahead : line.order) {
        if (ahead->req.src == agent && ahead->req.txn == txn) return;
        if (executes_at_home(ahead->req.op)) {
            golden_.defer(agent, txn, address);
            return;
        }
    }
}

void HomeModel::atomic_final_check() {
    for (auto [address, word] : cache_ram_errors_)
        report_.error("line 0x%llx: no atomic read word %d, which holds a planted line cache "
                      "RAM error", hex(address), word);
    for (auto& [address, line] : lines_) {
        settle_exits(line);
        if (line.cached)
            report_.error("line 0x%llx is still in the atomic line cache at the end; the test "
                          "must flush it before memory is compared", hex(address));
        if (line.flush_due)
            report_.error("line 0x%llx: the line cache flush was never written", hex(address));
        if (!line.exits.empty())
            report_.error("line 0x%llx: %zu line cache writes never checked", hex(address),
                          line.exits.size());
    }
}

}  // namespace lhn
