// Victim entries and broadcast lookups of the home model
#include <algorithm>

#include "home_model.h"

namespace lhn {

namespace {

// AGENTS can be the full width of AgentSet, so the mask is built without a shift by it
constexpr AgentSet ALL_AGENTS = ~AgentSet(0) >> (8 * sizeof(AgentSet) - AGENTS);

bool requester_in_broadcast(int op) {
    return op == REQ_WRITEBACK_FULL || op == REQ_WRITEBACK_PARTIAL || op == REQ_READ_NOSNP ||
           op == REQ_WRITE_NOSNP || executes_at_home(op);
}

}  // namespace

// broadcast sets

void HomeModel::mark_broadcast_set(int set) { broadcast_sets_.insert(set); }

void HomeModel::clear_broadcast_set(int set) { broadcast_sets_.erase(set); }

bool HomeModel::broadcast_possible(uint64_t line) const {
    return global_broadcast_ || broadcast_sets_.count(set_of(line)) != 0;
}

bool HomeModel::presence_covers(uint64_t line_addr, int agent) const {
    auto it = lines_.find(line_addr);
    if (it == lines_.end()) return false;
    const LineRec& line = it->second;
    const AgentSet bit = agent_bit(agent);

    // events still queued mean the model has not caught up with the port
    if (!line.events.empty() || (line.presence & bit)) return true;
    for (const Txn* txn : line.order) {
        if (txn->optional & bit) return true;
        if ((txn->bcast_open || txn->broadcast) && (txn->bcast_targets & bit)) return true;
        auto snooped = txn->snoops.find(agent);
        if (snooped == txn->snoops.end()) continue;
        auto answer = txn->answers.find(agent);
        if (answer == txn->answers.end() || answer->second == A_NONE) return true;
    }
    return false;
}

// victim entries

// A snoop from a victim entry at the front of a line's events starts the entry. The
// eviction happened in the directory before any request still waiting on the line looked
// up, so the entry goes ahead of them, and a head whose lookup the model made early
// looks up again after it.
bool HomeModel::victim_at_front(LineRec& line) {
    if (line.events.empty()) return false;
    const Event& front = line.events.front();
    if (front.kind != EV_SNP || front.snp.owner < TRACKERS) return false;
    const Snp snp = front.snp;

    auto drop = [&]() {
        line.events.pop_front();
        return true;
    };
    if (snp.owner >= OWNERS) {
        report_.error("%s carries home ID %d, beyond the victim entries", describe(snp).c_str(),
                      snp.owner);
        return drop();
    }
    if (snp.op != SNP_RECALL && snp.op != SNP_INVALIDATE) {
        report_.error("%s from a victim entry, which only recalls and invalidates",
                      describe(snp).c_str());
        return drop();
    }
    if (line.order.empty()) {
        start_victim(line, snp, nullptr);
        return true;
    }
    Txn* head = line.order.front();
    if (head->victim) {
        if (head->home_id == snp.owner) return false;
        if (retire_ready(*head)) {
            retire(line, head);
            return true;
        }
        report_.error("%s while %s still holds the line", describe(snp).c_str(),
                      name(*head).c_str());
        return drop();
    }
    // a WriteNoSnp may have its DBID and data before its lookup, which the victim
    // then goes ahead of
    const bool before_lookup = head->req.op == REQ_WRITE_NOSNP && head->snooped.empty() &&
                               !head->completed;
    if (head->events_applied && !before_lookup) {
        report_.error("%s while %s is the line's head", describe(snp).c_str(),
                      name(*head).c_str());
        return drop();
    }
    start_victim(line, snp, head);
    return true;
}

void HomeModel::start_victim(LineRec& line, const Snp& snp, Txn* behind) {
    if (behind && behind->looked_up) undo_lookup(line, *behind);

    auto owned = std::make_unique<Txn>();
    Txn* victim = owned.get();
    victim_entries_.push_back(std::move(owned));
    victim->serial = ++serial_;
    victim->victim = true;
    victim->kind = K_VICTIM;
    victim->line = line.address;
    victim->req.src = -1;
    victim->decided = true;
    victim->looked_up = true;
    victim->completed = true;  // it owes no completion, only answers
    victim->accept_cycle = now_;
    victim->state_before = line.state;
    victim->presence_before = line.presence;
    victim->owner_before = line.owner;

    switch (line.state) {
        case DIR_S:
            victim->row = "victim/S";
            for (int agent = 0; agent < AGENTS; ++agent)
                if ((line.presence & agent_bit(agent)) && !quarantined(agent))
                    victim->snoops[agent] = SNP_INVALIDATE;
            break;
        case DIR_O:
            victim->row = "victim/O";
            victim->snoops[line.owner] = SNP_RECALL;
            if (quarantined(line.owner)) {
                // the line is lost: no recall, only a poisoned write
                report_.error("%s recalls agent %d, which is quarantined", describe(snp).c_str(),
                              line.owner);
                victim->lost_line = true;
            }
            break;
        default:
            victim->row = "victim/I";
            report_.error("%s for line 0x%llx, which has no directory entry",
                          describe(snp).c_str(), static_cast<unsigned long long>(line.address));
            break;
    }

    // An Evict of one sharer, accepted before the eviction, may have looked up first and
    // taken its agent out. Its Comp or the victim's snoop to that agent tells which, and
    // the agent stays expected until then.
    if (behind && behind->req.op == REQ_EVICT && line.state == DIR_S) {
        const AgentSet self = agent_bit(behind->req.src);
        if ((line.presence & self) && (line.presence & ~self)) {
            victim->optional = self;
            victim->crossing = behind;
            ++victim_crossings;
        }
    }

    line.state = DIR_I;
    line.presence = 0;
    line.owner = -1;
    ++victims;
    ++rows[victim->row];
    if (behind) ++victims_before_request;
    // An atomic already at the head of the line may have read memory before its lookup
    // found the victim, and then reads again.
    for (Txn* waiting : line.order)
        if (executes_at_home(waiting->req.op) && !waiting->amo_executed) waiting->relooked = true;
    line.order.push_front(victim);
    bind_home_id(*victim, snp.owner, "snoop", now_);
    report_.debug("model: %s started%s", name(*victim).c_str(),
                  behind ? " ahead of a waiting request" : "");
}

void HomeModel::undo_lookup(LineRec& line, Txn& txn) {
    line.state = txn.state_before;
    line.presence = txn.presence_before;
    line.owner = txn.owner_before;
    auto row = rows.find(txn.row);
    if (row != rows.end() && --row->second <= 0) rows.erase(row);
    txn.looked_up = false;
    txn.relooked = true;
    txn.kind = K_COMP;
    txn.grant = GRANT_I;
    txn.needs_compack = false;
    txn.snoops.clear();
    txn.row.clear();
    txn.bcast_open = false;
    txn.bcast_targets = 0;
}

// The crossing Evict's Comp reached the port before the victim snooped its agent, so the
// Evict looked up first and the victim leaves that agent out.
bool HomeModel::crossing_completion(LineRec& line) {
    if (line.order.empty() || line.events.empty()) return false;
    Txn* victim = line.order.front();
    if (!victim->victim || !victim->crossing) return false;
    Txn* evict = victim->crossing;
    const Event event = line.events.front();
    if (event.kind != EV_RSP || event.rsp.dest != evict->req.src ||
        event.rsp.txn != evict->req.txn)
        return false;

    victim->optional = 0;
    victim->crossing = nullptr;
    victim->snoops.erase(evict->req.src);
    victim->answers.erase(evict->req.src);
    auto position = std::find(line.order.begin(), line.order.end(), evict);
    if (position == line.order.end()) return false;
    line.order.erase(position);
    line.order.push_front(evict);
    line.events.pop_front();

    LineRec found;
    found.address = line.address;
    found.state = victim->state_before;
    found.presence = victim->presence_before;
    found.owner = victim->owner_before;
    evict->decided = true;
    lookup(found, *evict);
    evict->bcast_open = false;
    apply(line, *evict, event);
    if (retire_ready(*evict)) {
        retire(line, evict);
    } else {
        report_.error("%s did not complete with its Comp", name(*evict).c_str());
        line.order.pop_front();
    }
    return true;
}

void HomeModel::retire_victim(LineRec& line, Txn* victim) {
    count_resends(*victim);
    if (victim->lost_line) {
        // the recall ended with its owner quarantined
        ExpectedWrite write;
        write.strb = full_mask();
        write.data.poison = {true, true};
        write.any_bytes = true;
        write.not_before = victim->lost_after;
        write.due = settle_due(*victim, now_);
        write.cause = "lost line of a victim";
        expect_write(line, write);
        line.lost_bytes = true;
        LineData lost = golden_.get(line.address);
        lost.poison = {true, true};
        golden_.set(line.address, lost);
        match_writes(line.address);
    } else if (victim->have_dirty) {
        ExpectedWrite write;
        write.data = victim->dirty.data;
        write.strb = victim->dirty.mask;
        write.cause = "dirty bytes of a victim";
        expect_write(line, write);
        match_writes(line.address);
        ++victims_dirty;
    }
    auto it = by_home_id_.find(victim->home_id);
    if (it != by_home_id_.end() && it->second == victim) by_home_id_.erase(it);
    if (line.order.empty() || line.order.front() != victim) {
        report_.error("model: %s is not at the head of its line", name(*victim).c_str());
        return;
    }
    line.order.pop_front();
    report_.debug("model: %s finished", name(*victim).c_str());
}

// An O victim whose owner is already quarantined sends no snoop, so the model learns of
// it from its poisoned write. The line must be idle in the model, or the write belongs
// to a request.
bool HomeModel::lost_victim(LineRec& line) {
    if (line.state != DIR_O || !quarantined(line.owner) || line.cached) return false;
    if (!line.expected_writes.empty() || !line.seen_writes.empty()) return false;
    if (!line.order.empty() && line.order.front()->looked_up) return false;

    ++victims;
    ++rows["victim/O/lost"];
    ++lost_lines;
    ras().count(CNT_LOST_LINE);
    ras().raise(IRQ_LOST_LINE);
    // the victim entry's home ID is not seen at any port, tests leave it out
    ras().log(REG_RECOVERY_LOG, RasRegs::recovery_log(RECOVERY_LOST_LINE, line.owner, 0));
    ExpectedWrite write;
    write.strb = full_mask();
    write.data.poison = {true, true};
    write.any_bytes = true;
    write.not_before = quarantine_effect(line.owner);
    write.cause = "lost line of a victim";
    expect_write(line, write);
    line.lost_bytes = true;
    LineData lost = golden_.get(line.address);
    lost.poison = {true, true};
    golden_.set(line.address, lost);
    report_.debug("model: victim of lost line 0x%llx, owned by quarantined agent %d",
                  static_cast<unsigned long long>(line.address), line.owner);
    line.state = DIR_I;
    line.presence = 0;
    line.owner = -1;
    line.coarse = false;
    return true;
}

// A victim snoop to the sharer of a crossing Evict shows that the Evict came after the
// victim. A snoop of a lookup that may broadcast is recorded here. Returns true when the
// snoop needs nothing more.
bool HomeModel::before_snoop(LineRec& line, Txn& txn, const Snp& snp, uint64_t cycle) {
    if (txn.victim && (txn.optional & agent_bit(snp.dest))) {
        txn.optional = 0;
        txn.crossing = nullptr;
    }
    return (txn.bcast_open || txn.broadcast) && broadcast_snoop(line, txn, snp, cycle);
}

// broadcast lookups

// An Evict that misses changes nothing and sends nothing, so it never broadcasts.
void HomeModel::open_broadcast(const LineRec& line, Txn& txn) {
    (void)line;
    if (txn.req.op == REQ_EVICT) return;
    const AgentSet self = agent_bit(txn.req.src);
    txn.bcast_open = true;
    txn.bcast_targets = requester_in_broadcast(txn.req.op) ? ALL_AGENTS : ALL_AGENTS & ~self;
}

// A snoop of a lookup that may have broadcast, which recalls every agent. It settles
// the question when only one of the two outcomes sends it. Returns true when the snoop
// has been recorded.
bool HomeModel::broadcast_snoop(LineRec& line, Txn& txn, const Snp& snp, uint64_t cycle) {
    if (snp.attempt != 0 || txn.snooped.count(snp.dest)) return false;
    const bool fits_broadcast = (txn.bcast_targets & agent_bit(snp.dest)) && snp.op == SNP_RECALL;
    if (txn.bcast_open) {
        auto normal = txn.snoops.find(snp.dest);
        const bool fits_hit = normal != txn.snoops.end() && normal->second == snp.op;
        if (fits_hit && fits_broadcast) return false;
        settle_broadcast(line, txn, fits_broadcast);
        if (!txn.broadcast) return false;
    }
    if (!fits_broadcast) return false;

    // record it as any first attempt, so resends and answers match it
    txn.snoops[snp.dest] = snp.op;
    apply_snp(txn, snp, cycle);
    return true;
}

void HomeModel::settle_broadcast(LineRec& line, Txn& txn, bool broadcast) {
    txn.bcast_open = false;
    if (!broadcast) {
        txn.bcast_targets = 0;
        return;
    }
    txn.broadcast = true;
    ++broadcasts;
    ++broadcasts_per_set[set_of(txn.line)];
    if (txn.bcast_targets & agent_bit(txn.req.src)) ++broadcasts_with_requester;

    // the lookup missed its entry, so it proceeds as from I once every agent has answered
    LineRec miss;
    miss.address = line.address;
    Txn probe = txn;
    probe.snoops.clear();
    lookup(miss, probe);
    auto old_row = rows.find(txn.row);
    if (old_row != rows.end() && --old_row->second <= 0) rows.erase(old_row);
    auto probe_row = rows.find(probe.row);
    if (probe_row != rows.end() && --probe_row->second <= 0) rows.erase(probe_row);
    txn.kind = probe.kind;
    txn.grant = probe.grant;
    txn.needs_compack = probe.needs_compack;
    txn.row = "broadcast/" + probe.row;
    ++rows[txn.row];
    line.state = miss.state;
    line.presence = miss.presence;
    line.owner = miss.owner;

    std::map<int, int> snoops;
    for (int agent = 0; agent < AGENTS; ++agent) {
        const bool sent = txn.snooped.count(agent) != 0;
        if (!(txn.bcast_targets & agent_bit(agent)) && !sent) continue;
        auto seen = txn.snoops.find(agent);
        snoops[agent] = sent && seen != txn.snoops.end() ? seen->second : SNP_RECALL;
    }
    txn.snoops = snoops;
    report_.debug("model: %s broadcasts", name(txn).c_str());
}

}  // namespace lhn
