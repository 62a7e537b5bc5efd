#include "home_model.h"

#include <algorithm>
#include <cstdio>

namespace lhn {

namespace {

const char* dir_name(DirState state) {
    switch (state) {
        case DIR_I: return "I";
        case DIR_S: return "S";
        default: return "O";
    }
}

bool is_forward(int op) { return op == SNP_FWD_SHARED || op == SNP_FWD_UNIQUE; }

}  // namespace

RasRegs& HomeModel::ras() {
    static RasRegs spare;
    return regs ? *regs : spare;
}

std::string HomeModel::name(const Txn& txn) const {
    char text[200];
    if (txn.victim) {
        std::snprintf(text, sizeof text, "victim entry %d line 0x%llx (%s)", txn.home_id,
                      static_cast<unsigned long long>(txn.line), txn.row.c_str());
        return text;
    }
    std::snprintf(text, sizeof text, "%s src %d txn %d line 0x%llx (%s)",
                  req_op_name(txn.req.op), txn.req.src, txn.req.txn,
                  static_cast<unsigned long long>(txn.line), txn.row.c_str());
    return text;
}

void HomeModel::reset() {
    lines_.clear();
    victim_entries_.clear();
    broadcast_sets_.clear();
    global_broadcast_ = false;
    by_key_.clear();
    by_home_id_.clear();
    block_holds_.clear();
    dropped_keys_.clear();
    quarantined_.clear();
    quarantine_cycle_.clear();
    quarantine_effect_.clear();
    orphans_.clear();
    stale_resends_.clear();
    watch_.clear();
    compack_waits_.clear();
    recovered_compacks_.clear();
    for (auto& row : owed_) row[0] = row[1] = 0;
    for (auto& row : granted_) row[0] = row[1] = 0;
    read_grants_over_writeback_ = 0;
    atomic_lines_.clear();
    cache_ram_errors_.clear();
    reduce_by_home_id_.clear();
    sync_reset();
    response_open_ = 0;
}

bool HomeModel::dir_coarse(uint64_t line) const {
    auto it = lines_.find(line);
    return it != lines_.end() && it->second.coarse;
}

DirState HomeModel::dir_state(uint64_t line) const {
    auto it = lines_.find(line);
    return it == lines_.end() ? DIR_I : it->second.state;
}

AgentSet HomeModel::dir_presence(uint64_t line) const {
    auto it = lines_.find(line);
    return it == lines_.end() ? 0 : it->second.presence;
}

// requests

void HomeModel::on_req(const Req& req, const ReqMeta& meta) {
    const Key key{req.src, req.txn};
    if (meta.bad_header || !req_op_known(req.op)) {
        dropped_keys_.insert(key);
        ras().count(CNT_REQ_HEADER_PARITY);
        ras().raise(IRQ_REQ_PARITY);
        ras().log(REG_REQ_ERR_LOG, RasRegs::req_log(REQ_ERR_HEADER, req.src, req.txn));
        return;
    }
    if (by_key_.count(key)) {
        report_.error("model: %s accepted while txn %d of agent %d is still outstanding",
                      describe(req).c_str(), req.txn, req.src);
        return;
    }

    auto owned = std::make_unique<Txn>();
    Txn* txn = owned.get();
    txn->serial = ++serial_;
    txn->req = req;
    txn->line = line_of(req.addr);
    txn->cls = req_class(req.op);
    txn->accept_cycle = now_;
    txn->open_at_accept = response_open_;
    by_key_[key] = std::move(owned);
    if (executes_at_home(req.op)) atomic_lines_.insert(txn->line);
    if (req.op == REQ_SYNC) sync_lines_.insert(txn->line);

    if (meta.bad_payload) {
        txn->must_retry = true;
        ras().count(CNT_REQ_PAYLOAD_PARITY);
        ras().raise(IRQ_REQ_PARITY);
        ras().log(REG_REQ_ERR_LOG, RasRegs::req_log(REQ_ERR_PAYLOAD, req.src, req.txn));
        return;
    }
    if (quarantined(req.src)) {
        txn->rejected = true;
        ++rejected_requests;
        ras().count(CNT_REQ_QUARANTINED);
        ras().raise(IRQ_QUARANTINED_TRAFFIC);
        ras().log(REG_REQ_ERR_LOG,
                  RasRegs::req_log(REQ_ERR_FROM_QUARANTINED, req.src, req.txn));
        return;
    }
    if (req.credit_used) {
        if (granted_[req.src][txn->cls] > 0) {
            --granted_[req.src][txn->cls];
            txn->decided = true;
        } else {
            txn->misuse = true;
            ++credit_misuse;
            ras().count(CNT_CREDIT_MISUSE);
            ras().raise(IRQ_CREDIT_MISUSE);
            ras().log(REG_REQ_ERR_LOG, RasRegs::req_log(REQ_ERR_MISUSE, req.src, req.txn));
        }
    }
    rec(txn->line).order.push_back(txn);
    drain(txn->line);
}

// responses

void HomeModel::on_rsp(const Rsp& rsp) {
    const Key key{rsp.dest, rsp.txn};

    if (rsp.op == RSP_CREDIT_GRANT) {
        const int cls = rsp.credit_class;
        if (rsp.dest >= AGENTS) {
            report_.error("credit grant to agent %d", rsp.dest);
            return;
        }
        if (owed_[rsp.dest][cls] <= 0) {
            // the Retry it pays for may still be on its way; the final check catches a grant
            // that no Retry ever explains
            ++early_grants;
        }
        if (rsp.txn != 0)
            report_.error("credit grant to agent %d carries txn %d", rsp.dest, rsp.txn);
        if (quarantined(rsp.dest)) {
            report_.error("credit grant to agent %d, which is quarantined", rsp.dest);
            return;
        }
        --owed_[rsp.dest][cls];
        ++granted_[rsp.dest][cls];
        ++grants[cls];

        int writeback_owed = 0;
        for (auto& row : owed_) writeback_owed += std::max(0, row[CLASS_WRITEBACK]);
        if (cls == CLASS_WRITEBACK || writeback_owed == 0) {
            read_grants_over_writeback_ = 0;
        } else if (++read_grants_over_writeback_ == 5) {
            // a grant decided in the same cycle as a writeback retry is not a fault, so a
            // few are allowed before the writeback is called passed over
            report_.error("credit grants: five read-class grants while a writeback-class credit "
                          "stays owed");
        }
        return;
    }

    if (rsp.dest >= AGENTS || rsp.op > RSP_AMO_RESULT) {
        report_.error("response with dest %d op %d", rsp.dest, rsp.op);
        return;
    }
    if (dropped_keys_.count(key)) {
        report_.error("%s answers a request the home had to drop", describe(rsp).c_str());
        return;
    }
    auto it = by_key_.find(key);
    if (it == by_key_.end() && sync_answer(rsp, now_)) return;
    if (it == by_key_.end()) {
        report_.error("%s matches no outstanding request", describe(rsp).c_str());
        return;
    }
    Txn* txn = it->second.get();

    if (txn->rejected) {
        if (rsp.op != RSP_COMP || rsp.status != STATUS_ERROR)
            report_.error("%s for %s from a quarantined agent, expected Comp with status error",
                          describe(rsp).c_str(), name(*txn).c_str());
        by_key_.erase(it);
        return;
    }

    if (rsp.op == RSP_RETRY) {
        if (txn->retired_early && !txn->decided) {
            --late_completions;
            golden_.forget_later(txn->req.src, txn->req.txn);
        } else if (txn->decided) {
            report_.error("Retry for %s, which was already accepted or credited",
                          name(*txn).c_str());
            return;
        }
        if (rsp.credit_class != txn->cls)
            report_.error("Retry for %s carries class %d", name(*txn).c_str(), rsp.credit_class);
        ++owed_[rsp.dest][txn->cls];
        ++retries[txn->cls];
        ras().count(CNT_RETRY);
        const uint64_t line = txn->line;
        auto& order = rec(line).order;
        auto position = std::find(order.begin(), order.end(), txn);
        if (position != order.end()) order.erase(position);
        by_key_.erase(it);
        drain(line);
        return;
    }

    if (txn->must_retry) {
        report_.error("%s for a request with a payload parity error, which must be retried",
                      describe(rsp).c_str());
        return;
    }
    if (txn->presumed_retried) {
        report_.error("%s for %s, which a later request on its line overtook",
                      describe(rsp).c_str(), name(*txn).c_str());
        return;
    }
    if (txn->req.op == REQ_REDUCE && rsp.op == RSP_DBID) {
        reduce_dbid(*txn, rsp);
        return;
    }
    Event event{EV_RSP};
    event.rsp = rsp;
    if (txn->retired_early) {
        complete_late(txn, event);
        return;
    }
    enqueue(txn->line, event);
}

void HomeModel::on_snp(const Snp& snp, uint64_t waited_from) {
    // the harness quarantines at the last attempt, the home one timeout later, and a
    // snoop queued by then may still leave
    auto since = quarantine_cycle_.find(snp.dest);
    if (since != quarantine_cycle_.end() && quarantined(snp.dest) &&
        now_ > since->second + ras().snoop_timeout() + 64) {
        // A resend that already waited for a snoop credit when the quarantine settled its
        // job leaves once a credit comes back, however long that takes. It belongs to a
        // job that has ended, so it is not applied to the line.
        const auto stale = stale_resends_.find({snp.owner, snp.line, snp.dest, snp.attempt});
        if (waited_from && waited_from <= quarantine_effect(snp.dest) + 64 &&
            stale != stale_resends_.end()) {
            stale_resends_.erase(stale);
            report_.debug("model: %s waited for a credit since cycle %llu", describe(snp).c_str(),
                          static_cast<unsigned long long>(waited_from));
            return;
        }
        report_.error("%s to a quarantined agent", describe(snp).c_str());
    }
    Event event{EV_SNP};
    event.snp = snp;
    enqueue(snp.line, event);
}

void HomeModel::on_dout(const DeliveryLine& delivery) {
    const Key key{delivery.dest, delivery.txn};
    auto it = by_key_.find(key);
    if (it == by_key_.end() || it->second->must_retry) {
        report_.error("data-out to agent %d txn %d matches no outstanding request", delivery.dest,
                      delivery.txn);
        return;
    }
    if (it->second->presumed_retried) {
        report_.error("data-out for %s, which a later request on its line overtook",
                      name(*it->second).c_str());
        return;
    }
    Event event{EV_DOUT};
    event.delivery = delivery;
    if (it->second->retired_early) {
        complete_late(it->second.get(), event);
        return;
    }
    Txn& txn = *it->second;
    const uint64_t line = txn.line;
    enqueue(line, event);
    defer_behind_atomic(line, delivery.dest, delivery.txn);
    // data whose memory read may have failed is checked once the model has tied the read
    // to its request
    const bool applied = txn.completed && txn.completion_cycle == now_;
    if (!applied && error_read_open(rec(line)) && !golden_.deferred(delivery.dest, delivery.txn))
        golden_.defer(delivery.dest, delivery.txn, line);
}

// The memory read that a request's data came from decides its poison by the poison
// merge rule, so the line's taint does not excuse poison on a beat that recalled dirty
// bytes covered in full. The expectation is set only before the data is checked.
void HomeModel::expect_read_poison(LineRec& line, Txn& txn, const DeliveryLine& delivery,
                                   uint64_t cycle) {
    if (txn.kind != K_READ_HOME && txn.kind != K_READ_RECALL && txn.kind != K_FORWARD) return;
    const ReadOutcome read = read_outcome(line, txn, cycle);
    if (!read.error || txn.waiter_lost || txn.lost_line) return;
    if (cycle != now_ && !golden_.deferred(delivery.dest, delivery.txn)) return;
    std::array<bool, BEATS> poison = golden_.get(txn.line).poison;
    for (int beat = 0; beat < BEATS; ++beat) poison[beat] = poison[beat] || read.poison[beat];
    golden_.expect_poison(delivery.dest, delivery.txn, poison);
}

void HomeModel::on_forward_data(const DeliveryLine& delivery, uint64_t line) {
    Event event{EV_FWD_DATA};
    event.delivery = delivery;
    enqueue(line, event);
    defer_behind_atomic(line, delivery.dest, delivery.txn);
}

void HomeModel::on_srsp(const Srsp& srsp, uint64_t line, bool expected_by_sender) {
    if (!expected_by_sender) return;
    if (srsp.op != SRSP_COMP_ACK) {
        auto orphan = orphans_.find({srsp.owner, srsp.src, srsp.attempt});
        if (orphan != orphans_.end()) {
            orphans_.erase(orphan);
            ++late_answers_dropped;
            ras().count(CNT_UNEXPECTED_ANSWER);
            ras().raise(IRQ_UNEXPECTED);
            ras().log(REG_ANSWER_ERR_LOG,
                      RasRegs::answer_log(ANSWER_UNEXPECTED, MSG_SNOOP_RESPONSE, srsp.op,
                                          srsp.src, srsp.owner, srsp.attempt));
            return;
        }
    }
    Event event{EV_SRSP};
    event.srsp = srsp;
    enqueue(line, event);
}

void HomeModel::on_din(const DinLine& din, uint64_t line, bool expected_by_sender) {
    if (!expected_by_sender) return;
    // Snoop data counts at its beat 1, so without it the attempt stays unanswered.
    if (din.kind != DIN_WRITE && din.dropped[1]) return;
    if (din.kind == DIN_WRITE && reduce_operand(din)) return;
    if (din.kind != DIN_WRITE) {
        auto orphan = orphans_.find({din.owner, din.src, din.attempt});
        if (orphan != orphans_.end()) {
            orphans_.erase(orphan);
            ++late_answers_dropped;
            ras().count(CNT_UNEXPECTED_ANSWER, BEATS);
            ras().raise(IRQ_UNEXPECTED);
            ras().log(REG_ANSWER_ERR_LOG,
                      RasRegs::answer_log(ANSWER_UNEXPECTED, MSG_SNOOP_DATA, din.kind, din.src,
                                          din.owner, din.attempt));
            return;
        }
    }
    Event event{EV_DIN};
    event.din = din;
    enqueue(line, event);
}

void HomeModel::on_mem_write(const MemWrite& write) {
    LineRec& line = rec(write.line);
    lost_victim(line);
    line.seen_writes.push_back(write);
    match_writes(write.line);
}

void HomeModel::enqueue(uint64_t line, const Event& event) {
    Event stamped = event;
    stamped.cycle = now_;
    rec(line).events.push_back(stamped);
    drain(line);
}

// line processing

// A head with no answer of its own yet is either still working or was retried. An
// output that names a request behind it shows that the head no longer holds the line:
// it was retried (its Retry may still be queued behind credits) or, if all it owes is a
// completion, it finished and that completion is still on its way. A head that could
// only have been retried is taken out; one that may have finished is kept for its
// Retry or its completion, unless its lookup would change the directory, in which case
// the line waits for the answer.
HomeModel::Decision HomeModel::decide_head(LineRec& line) {
    Txn* head = line.order.front();
    bool later_seen = false;
    for (const Event& event : line.events) {
        const bool own =
            (event.kind == EV_RSP && event.rsp.dest == head->req.src &&
             event.rsp.txn == head->req.txn) ||
            ((event.kind == EV_DOUT || event.kind == EV_FWD_DATA) &&
             event.delivery.dest == head->req.src && event.delivery.txn == head->req.txn) ||
            (event.kind == EV_SNP && is_forward(event.snp.op) &&
             event.snp.fwd_agent == head->req.src && event.snp.fwd_txn == head->req.txn);
        if (own) {
            head->decided = true;
            return D_DECIDED;
        }
    }
    // An atomic changes the line, so its place in the order must be known before
    // anything behind it is judged. It waits for its own Retry or completion.
    if (head->req.op == REQ_SYNC && sync_accepted(line, *head)) return D_DECIDED;
    if (executes_at_home(head->req.op)) return D_WAIT;
    for (const Event& event : line.events) {
        int dest = -1, txn = -1;
        if (event.kind == EV_RSP) {
            dest = event.rsp.dest;
            txn = event.rsp.txn;
        } else if (event.kind == EV_DOUT || event.kind == EV_FWD_DATA) {
            dest = event.delivery.dest;
            txn = event.delivery.txn;
        } else if (event.kind == EV_SNP && is_forward(event.snp.op)) {
            dest = event.snp.fwd_agent;
            txn = event.snp.fwd_txn;
        }
        if (dest < 0) continue;
        for (size_t i = 1; i < line.order.size(); ++i)
            if (line.order[i]->req.src == dest && line.order[i]->req.txn == txn) later_seen = true;
        if (later_seen) break;
    }
    if (!later_seen) return D_WAIT;

    LineRec trial;
    trial.state = line.state;
    trial.presence = line.presence;
    trial.owner = line.owner;
    trial.coarse = line.coarse;
    Txn probe = *head;
    lookup(trial, probe);
    const bool changes = trial.state != line.state || trial.presence != line.presence ||
                         trial.owner != line.owner || trial.coarse != line.coarse;
    if (!probe.snoops.empty() || (probe.kind != K_COMP && probe.kind != K_ATOMIC &&
                                  !(probe.kind == K_READ_HOME &&
                                    probe.req.op == REQ_READ_NOSNP))) {
        head->presumed_retried = true;
        report_.debug("model: %s taken as retried", name(*head).c_str());
    } else if (!changes) {
        report_.debug("model: %s finished or retried, its answer is still queued",
                      name(*head).c_str());
        head->kind = probe.kind;
        head->grant = probe.grant;
        head->row = probe.row;
        head->looked_up = true;
        head->retired_early = true;
        ++late_completions;
        if (head->req.op == REQ_READ_NOSNP)
            golden_.expect_later(head->req.src, head->req.txn, golden_.get(head->line));
    } else {
        return D_WAIT;
    }
    line.order.pop_front();
    return D_GONE;
}

void HomeModel::drain(uint64_t line_addr) {
    LineRec& line = rec(line_addr);
    while (true) {
        if (victim_at_front(line) || crossing_completion(line)) continue;
        if (line.order.empty()) {
            while (!line.events.empty()) {
                const Event& event = line.events.front();
                const char* what = event.kind == EV_SNP    ? "snoop"
                                   : event.kind == EV_RSP  ? "response"
                                   : event.kind == EV_DOUT ? "data-out"
                                   : event.kind == EV_SRSP ? "snoop answer"
                                   : event.kind == EV_DIN  ? "data-in"
                                                           : "forwarded data";
                if (event.kind == EV_SNP)
                    report_.error("%s for line 0x%llx, which has no request in flight",
                                  describe(event.snp).c_str(),
                                  static_cast<unsigned long long>(line_addr));
                else
                    report_.error("%s for line 0x%llx, which has no request in flight", what,
                                  static_cast<unsigned long long>(line_addr));
                line.events.pop_front();
            }
            return;
        }

        Txn* head = line.order.front();
        if (!head->decided) {
            const Decision decision = decide_head(line);
            if (decision == D_WAIT) return;
            if (decision == D_GONE) continue;
        }
        if (!head->looked_up) lookup(line, *head);
        if (head->req.op == REQ_SYNC) sync_progress(line, *head);
        expire_holds(*head);
        if (retire_ready(*head)) {
            retire(line, head);
            continue;
        }
        if (line.events.empty()) return;

        // The home may retire a tracker once its last message is queued toward the port.
        // An event of the next request then shows that, and the message is matched when it
        // leaves.
        const Event& next = line.events.front();
        const bool own_completion =
            (next.kind == EV_RSP && next.rsp.dest == head->req.src &&
             next.rsp.txn == head->req.txn) ||
            (next.kind == EV_DOUT && next.delivery.dest == head->req.src &&
             next.delivery.txn == head->req.txn);
        // a snoop of the head's own broadcast is not a sign that the head has finished
        const bool own_broadcast = next.kind == EV_SNP && head->bcast_open &&
                                   (head->home_id < 0 || next.snp.owner == head->home_id);
        // nor is a resend that leaves after the harness quarantined its agent, while the
        // home still waits for it
        const bool own_resend = next.kind == EV_SNP && next.snp.attempt > 0 &&
                                head->home_id >= 0 && next.snp.owner == head->home_id &&
                                head->snooped.count(next.snp.dest) != 0;
        if (!own_completion && !own_broadcast && !own_resend &&
            only_completion_missing(*head)) {
            ++late_completions;
            report_.debug("model: %s retired before its completion left",
                          name(*head).c_str());
            head->retired_early = true;
            if (head->req.op == REQ_READ_NOSNP)
                golden_.expect_later(head->req.src, head->req.txn, golden_.get(head->line));
            retire(line, head);
            for (auto it = line.events.begin(); it != line.events.end(); ++it) {
                const bool own =
                    (it->kind == EV_RSP && it->rsp.dest == head->req.src &&
                     it->rsp.txn == head->req.txn) ||
                    (it->kind == EV_DOUT && it->delivery.dest == head->req.src &&
                     it->delivery.txn == head->req.txn);
                if (own) {
                    const Event late = *it;
                    line.events.erase(it);
                    complete_late(head, late);
                    break;
                }
            }
            continue;
        }
        // A message of the next request while the head waits only for its CompAck shows
        // that the watchdog has recovered the wait, once it may have.
        const bool own_data = (next.kind == EV_DOUT || next.kind == EV_FWD_DATA) &&
                              next.delivery.dest == head->req.src &&
                              next.delivery.txn == head->req.txn;
        const bool foreign =
            next.kind == EV_SNP || (next.kind == EV_RSP && !own_completion) ||
            ((next.kind == EV_DOUT || next.kind == EV_FWD_DATA) && !own_data);
        if (foreign && head->compack_waiting && answers_done(*head) &&
            watchdog_may_act(*head, next.cycle)) {
            recover_compack(*head, next.cycle - 1);
            continue;
        }
        if (head->req.op == REQ_REDUCE && malformed_overtakes(line)) continue;
        Event event = line.events.front();
        line.events.pop_front();
        apply(line, *head, event);
    }
}

void HomeModel::lookup(LineRec& line, Txn& txn) {
    txn.looked_up = true;
    if (line.state == DIR_O && quarantined(line.owner)) {
        txn.lost_line = true;
        txn.owner_dropped = true;
        txn.lost_after = std::max(txn.lost_after, quarantine_effect(line.owner));
        ++lost_lines;
        ras().count(CNT_LOST_LINE);
        ras().raise(IRQ_LOST_LINE);
        // the home ID is not known before the first message, tests leave it out
        ras().log(REG_RECOVERY_LOG, RasRegs::recovery_log(RECOVERY_LOST_LINE, line.owner, 0));
        line.state = DIR_I;
        line.presence = 0;
        line.owner = -1;
    }
    for (int agent : quarantined_) line.presence &= ~agent_bit(agent);
    if (line.state == DIR_S && line.presence == 0) line.state = DIR_I;
    const int r = txn.req.src;
    const AgentSet self = agent_bit(r);
    const DirState state = line.state;
    const AgentSet presence = line.presence;
    const int owner = line.owner;
    const bool in_p = presence & self;
    const bool coarse = line.coarse;
    std::string row = std::string(req_op_name(txn.req.op)) + "/" + dir_name(state);
    if (coarse) row += "/coarse";
    if (!executes_at_home(txn.req.op) && line.cached) begin_flush(line, txn);
    if (!executes_at_home(txn.req.op)) line.closing = false;

    auto forward = [&](int op, int grant) {
        txn.kind = K_FORWARD;
        txn.snoops[owner] = op;
        txn.grant = grant;
    };
    auto invalidate = [&](AgentSet targets) {
        for (int agent = 0; agent < AGENTS; ++agent)
            if (targets & agent_bit(agent)) txn.snoops[agent] = SNP_INVALIDATE;
    };
    auto own = [&](int agent) {
        line.state = DIR_O;
        line.presence = agent_bit(agent);
        line.owner = agent;
        line.coarse = false;
    };
    auto clear = [&]() {
        line.state = DIR_I;
        line.presence = 0;
        line.owner = -1;
        line.coarse = false;
    };

    switch (txn.req.op) {
        case REQ_READ_SHARED:
            txn.needs_compack = true;
            if (state == DIR_I) {
                txn.kind = K_READ_HOME;
                txn.grant = GRANT_E;
                own(r);
            } else if (state == DIR_S) {
                row += in_p ? "/R-in-P" : "/R-not-in-P";
                txn.kind = K_READ_HOME;
                txn.grant = GRANT_S;
                add_sharer(line.presence, line.coarse, r);
                if (line.coarse && !coarse) row += "/overflow";
            } else if (owner != r) {
                row += "/other";
                forward(SNP_FWD_SHARED, GRANT_S);
                line.state = DIR_S;
                line.presence = agent_bit(owner) | self;
                line.owner = -1;
                line.coarse = false;
            } else {
                row += "/R";
                txn.kind = K_READ_HOME;
                txn.grant = GRANT_E;
                own(r);
            }
            break;

        case REQ_READ_UNIQUE:
        case REQ_CLEAN_UNIQUE: {
            const bool clean_unique = txn.req.op == REQ_CLEAN_UNIQUE;
            txn.needs_compack = true;
            txn.grant = GRANT_E;
            if (state == DIR_I) {
                txn.kind = K_READ_HOME;
            } else if (state == DIR_S) {
                row += in_p ? "/R-in-P" : "/R-not-in-P";
                // a group bit cannot tell whether R still holds its copy
                if (clean_unique && in_p && !coarse) {
                    txn.kind = K_CU_COMP;
                } else {
                    txn.kind = K_READ_HOME;
                }
                row += (presence & ~self) ? "/others" : "/alone";
                invalidate(presence & ~self);
            } else if (owner != r) {
                row += "/other";
                forward(SNP_FWD_UNIQUE, GRANT_E);
            } else {
                row += "/R";
                txn.kind = clean_unique ? K_CU_COMP : K_READ_HOME;
            }
            own(r);
            break;
        }

        case REQ_WRITEBACK_FULL:
        case REQ_WRITEBACK_PARTIAL:
            if (state == DIR_O && owner == r) {
                txn.kind = K_WB_DBID;
                clear();
            } else {
                row += "/stale";
                txn.kind = K_COMP;
                ++stale_writebacks;
            }
            break;

        case REQ_EVICT:
            txn.kind = K_COMP;
            if (in_p) {
                row += "/R-in-P";
                remove_sharer(line.presence, line.coarse, r);
                if (state == DIR_O || line.presence == 0) clear();
            } else {
                row += "/R-not-in-P";
            }
            break;

        case REQ_READ_NOSNP:
            txn.grant = GRANT_I;
            if (state == DIR_O) {
                row += owner == r ? "/R" : "/other";
                txn.kind = K_READ_RECALL;
                txn.snoops[owner] = SNP_RECALL;
                clear();
            } else {
                txn.kind = K_READ_HOME;
            }
            break;

        case REQ_WRITE_NOSNP:
            txn.kind = K_WRITE_NOSNP;
            if (state == DIR_S) {
                invalidate(presence);
            } else if (state == DIR_O) {
                txn.snoops[owner] = SNP_RECALL;
            }
            clear();
            break;

        case REQ_ATOMIC:
        case REQ_SYNC:
        case REQ_REDUCE:
            lookup_atomic(line, txn, row);
            break;
    }
    txn.row = row;
    ++rows[row];
    txn.state_before = state;
    txn.presence_before = presence;
    txn.owner_before = owner;
    if (broadcast_possible(txn.line)) open_broadcast(line, txn);
}

// The data or Comp of a ReadShared, ReadUnique or CleanUnique may carry a line block's
// home ID, which the CompAck returns. The tracker's home ID is then free for the next
// request, and the line block's until the CompAck. A line block frees the cycle after
// its CompAck is taken, so a message that carries it again leaves after that cycle.
bool HomeModel::bind_line_block(Txn& txn, int home_id, const char* where, uint64_t cycle) {
    if (!is_line_block(home_id)) return false;
    if (txn.victim || !txn.needs_compack)
        report_.error("%s of %s carries line block home ID %d, but no CompAck is owed", where,
                      name(txn).c_str(), home_id);
    if (txn.block_id == home_id) return true;
    if (txn.block_id >= 0)
        report_.error("%s of %s carries line block home ID %d, earlier messages carried %d",
                      where, name(txn).c_str(), home_id, txn.block_id);

    // the hold before this one must have ended, and the one after must start after
    // this request's CompAck, which free_line_block checks
    auto& holds = block_holds_[home_id];
    auto next = holds.upper_bound(cycle);
    if (next != holds.begin()) {
        BlockHold& earlier = std::prev(next)->second;
        if (!earlier.acked && earlier.txn && watchdog_may_act(*earlier.txn, cycle)) {
            watch_.insert(earlier.txn->line);
            recover_compack(*earlier.txn, cycle - 1);
        }
        if (!earlier.acked || earlier.ack_cycle >= cycle)
            report_.error("%s of %s carries line block home ID %d, which %s still holds", where,
                          name(txn).c_str(), home_id, earlier.name.c_str());
    }
    BlockHold& hold = holds[cycle];
    hold.txn = &txn;
    hold.name = name(txn);
    hold.acked = false;
    txn.block_id = home_id;
    txn.block_cycle = cycle;
    if (txn.home_id >= 0) {
        auto it = by_home_id_.find(txn.home_id);
        if (it != by_home_id_.end() && it->second == &txn) by_home_id_.erase(it);
    }
    return true;
}

void HomeModel::free_line_block(Txn& txn, uint64_t cycle) {
    if (txn.block_id < 0) return;
    auto& holds = block_holds_[txn.block_id];
    auto it = holds.find(txn.block_cycle);
    if (it == holds.end() || it->second.txn != &txn || it->second.acked) return;
    it->second.txn = nullptr;
    it->second.acked = true;
    it->second.ack_cycle = cycle;
    auto next = std::next(it);
    if (next != holds.end() && next->first <= cycle)
        report_.error("line block home ID %d went to %s before the CompAck of %s",
                      txn.block_id, next->second.name.c_str(), it->second.name.c_str());
}

void HomeModel::bind_home_id(Txn& txn, int home_id, const char* where, uint64_t cycle) {
    if (bind_line_block(txn, home_id, where, cycle)) return;
    if (txn.block_owed)
        report_.error("%s of %s carries home ID %d, which went to another request before it "
                      "left", where, name(txn).c_str(), home_id);
    const bool in_range = txn.victim ? home_id >= TRACKERS && home_id < OWNERS
                                     : home_id >= 0 && home_id < TRACKERS;
    if (txn.home_id < 0 && only_completion_missing(txn) && txn.snooped.empty()) {
        // its only message may leave after the ID went to the next request
        if (!in_range)
            report_.error("%s of %s carries home ID %d, outside the trackers", where,
                          name(txn).c_str(), home_id);
        txn.home_id = home_id;
        return;
    }
    if (!in_range) {
        report_.error("%s of %s carries home ID %d, outside the %s", where, name(txn).c_str(),
                      home_id, txn.victim ? "victim entries" : "trackers");
        return;
    }
    if (txn.home_id < 0) {
        auto it = by_home_id_.find(home_id);
        if (it != by_home_id_.end() && it->second != &txn && it->second->compack_waiting &&
            watchdog_may_act(*it->second, cycle)) {
            // the watchdog recovered the holder's CompAck wait and its tracker retired
            Txn* holder = it->second;
            recover_compack(*holder, cycle - 1);
            if (holder->line != txn.line) drain(holder->line);
            it = by_home_id_.find(home_id);
        }
        if (it != by_home_id_.end() && it->second != &txn && it->second->bind_cycle > cycle) {
            // this request used the ID before the holder got it; its events were held
            // behind an undecided request on its line
            txn.home_id = home_id;
            txn.bind_cycle = cycle;
            return;
        }
        if (it != by_home_id_.end() && it->second != &txn) {
            Txn* holder = it->second;
            LineRec& holder_line = rec(holder->line);
            if (!holder->victim && holder->needs_compack && !holder->completed &&
                holder->kind != K_FORWARD && answers_done(*holder)) {
                // the holder's tracker retired with its data or Comp still queued in the
                // home, so that message must carry a line block's home ID
                holder->block_owed = true;
                by_home_id_.erase(it);
            } else if (only_completion_missing(*holder) && !holder_line.order.empty() &&
                holder_line.order.front() == holder) {
                // the holder finished and its completion is still queued in the home
                holder->retired_early = true;
                ++late_completions;
                if (holder->req.op == REQ_READ_NOSNP)
                    golden_.expect_later(holder->req.src, holder->req.txn,
                                         golden_.get(holder->line));
                retire(holder_line, holder);
            } else {
                report_.error("%s of %s carries home ID %d, which %s still holds", where,
                              name(txn).c_str(), home_id, name(*holder).c_str());
            }
        }
        txn.home_id = home_id;
        txn.bind_cycle = cycle;
        by_home_id_[home_id] = &txn;
    } else if (txn.home_id != home_id) {
        report_.error("%s of %s carries home ID %d, earlier messages carried %d", where,
                      name(txn).c_str(), home_id, txn.home_id);
    }
}

bool HomeModel::answers_done(const Txn& txn) const {
    for (auto& [agent, op] : txn.snoops) {
        auto it = txn.answers.find(agent);
        if (it == txn.answers.end() || it->second == A_NONE) return false;
    }
    return true;
}

void HomeModel::apply(LineRec& line, Txn& txn, const Event& event) {
    txn.events_applied = true;
    // a WriteNoSnp's DBID leaves at once either way, so only a completion settles
    const bool settles = (event.kind == EV_RSP && event.rsp.op != RSP_DBID) ||
                         event.kind == EV_DOUT || event.kind == EV_FWD_DATA;
    if (txn.bcast_open && settles) {
        // a completion settles whether the lookup hit or broadcast: only the hit's snoops
        // were sent, or more
        bool hit = true;
        for (int agent : txn.snooped) hit = hit && txn.snoops.count(agent);
        for (auto& [agent, op] : txn.snoops) hit = hit && txn.snooped.count(agent);
        settle_broadcast(line, txn, !hit);
    }
    if (event.kind == EV_SNP && before_snoop(line, txn, event.snp, event.cycle)) return;
    auto belongs = [&](int dest, int id, const char* what) {
        if (dest == txn.req.src && id == txn.req.txn) return true;
        report_.error("%s to agent %d txn %d arrived while %s is the line's head", what, dest, id,
                      name(txn).c_str());
        return false;
    };

    switch (event.kind) {
        case EV_SNP:
            apply_snp(txn, event.snp, event.cycle);
            break;
        case EV_RSP:
            if (belongs(event.rsp.dest, event.rsp.txn, rsp_op_name(event.rsp.op)))
                apply_rsp(txn, event.rsp, event.cycle);
            break;
        case EV_DOUT:
            if (belongs(event.delivery.dest, event.delivery.txn, "data-out"))
                apply_data(txn, event.delivery, true, event.cycle);
            break;
        case EV_FWD_DATA:
            if (belongs(event.delivery.dest, event.delivery.txn, "forwarded data"))
                apply_data(txn, event.delivery, false, event.cycle);
            break;
        case EV_SRSP:
            apply_srsp(txn, event.srsp, event.cycle);
            break;
        case EV_DIN:
            apply_din(txn, event.din, event.cycle);
            break;
    }
    if (!txn.victim && txn.needs_compack && txn.completed && !txn.compack_seen &&
        !txn.compack_waiting)
        begin_compack_wait(txn);
}

void HomeModel::apply_snp(Txn& txn, const Snp& snp, uint64_t cycle) {
    auto it = txn.snoops.find(snp.dest);
    if (it == txn.snoops.end()) {
        report_.error("unexpected %s while %s is the line's head", describe(snp).c_str(),
                      name(txn).c_str());
        return;
    }
    Tries& tries = txn.tries[snp.dest];
    if (snp.attempt == 0 && txn.snooped.count(snp.dest)) {
        report_.error("second %s for %s", describe(snp).c_str(), name(txn).c_str());
        return;
    }
    if (snp.attempt > 0) {
        const uint64_t timeout = ras().snoop_timeout();
        if (!txn.snooped.count(snp.dest) || snp.attempt != tries.sent)
            report_.error("%s for %s out of order, %d attempts sent before", describe(snp).c_str(),
                          name(txn).c_str(), tries.sent);
        else if ((txn.answers[snp.dest] != A_NONE || tries.held != A_NONE) &&
                 !resent_before_quarantine(txn, snp, cycle))
            report_.error("%s for %s resent to an agent that has answered",
                          describe(snp).c_str(), name(txn).c_str());
        else if (timeout == 0)
            report_.error("%s for %s with timeouts disabled", describe(snp).c_str(),
                          name(txn).c_str());
        else if (cycle < txn.round_end[snp.attempt - 1] + timeout)
            report_.error("%s for %s %llu cycles after attempt %d, before the timeout of %llu",
                          describe(snp).c_str(), name(txn).c_str(),
                          static_cast<unsigned long long>(cycle - txn.round_end[snp.attempt - 1]),
                          snp.attempt - 1, static_cast<unsigned long long>(timeout));
        ++resends;
        if (snp.attempt == txn.rounds) ras().raise(IRQ_SNOOP_TIMEOUT);
    }
    tries.sent = snp.attempt + 1;
    if (snp.attempt > 0) watch_.insert(txn.line);
    txn.round_end[snp.attempt] = std::max(txn.round_end[snp.attempt], cycle);
    txn.rounds = std::max(txn.rounds, snp.attempt + 1);
    if (it->second != snp.op)
        report_.error("%s for %s, expected %s", describe(snp).c_str(), name(txn).c_str(),
                      snp_op_name(it->second));
    if (is_forward(snp.op) && (snp.fwd_agent != txn.req.src || snp.fwd_txn != txn.req.txn))
        report_.error("%s for %s names the wrong requester", describe(snp).c_str(),
                      name(txn).c_str());
    if (snp.attempt == 0) {
        txn.snooped.insert(snp.dest);
        txn.answers[snp.dest] = A_NONE;
    }
    if (!txn.first_snoop_cycle) txn.first_snoop_cycle = cycle;
    bind_home_id(txn, snp.owner, "snoop", cycle);
}

void HomeModel::apply_rsp(Txn& txn, const Rsp& rsp, uint64_t cycle) {
    if (txn.req.op == REQ_SYNC && sync_response(txn, rsp, cycle)) return;
    bind_home_id(txn, rsp.home_id, rsp_op_name(rsp.op), cycle);
    if (rsp.result != 0 && rsp.op != RSP_AMO_RESULT)
        report_.error("%s for %s carries a non-zero result", describe(rsp).c_str(),
                      name(txn).c_str());
    if (rsp.grant != GRANT_I && txn.kind != K_CU_COMP)
        report_.error("%s for %s grants a state without data", describe(rsp).c_str(),
                      name(txn).c_str());
    if (txn.write_lost && txn.kind == K_WRITE_NOSNP && rsp.op == RSP_COMP) {
        if (rsp.status != STATUS_ERROR)
            report_.error("%s for %s, whose write data never came, must carry an error",
                          describe(rsp).c_str(), name(txn).c_str());
        check_lost_timing(txn, cycle, "Comp");
    } else if ((txn.waiter_lost && rsp.op == RSP_COMP &&
                (txn.kind == K_CU_COMP || recall_lost(txn))) ||
               (txn.snoop_lost && rsp.op == RSP_COMP && recall_lost(txn))) {
        if (rsp.status != STATUS_POISON)
            report_.error("%s for %s, whose snoop was marked lost, must carry poison",
                          describe(rsp).c_str(), name(txn).c_str());
        if (txn.waiter_lost) check_lost_timing(txn, cycle, "Comp");
    } else if (rsp.status != STATUS_OK && txn.kind != K_ATOMIC &&
               !(txn.waiter_lost && rsp.status == STATUS_POISON)) {
        report_.error("%s for %s has status %d", describe(rsp).c_str(), name(txn).c_str(),
                      rsp.status);
    }

    auto complete = [&]() {
        if (txn.completed)
            report_.error("second completion %s for %s", describe(rsp).c_str(),
                          name(txn).c_str());
        txn.completed = true;
        txn.completion_cycle = cycle;
    };
    auto after_answers = [&]() {
        if (!answers_done(txn) || cycle <= txn.last_answer_cycle)
            report_.error("%s for %s sent before the last snoop answer", describe(rsp).c_str(),
                          name(txn).c_str());
    };

    switch (txn.kind) {
        case K_WB_DBID:
            if (rsp.op != RSP_COMP_DBID)
                report_.error("%s for %s, the owner's writeback expects CompDBID",
                              describe(rsp).c_str(), name(txn).c_str());
            txn.dbid_seen = true;
            complete();
            break;
        case K_COMP:
            if (rsp.op != RSP_COMP)
                report_.error("%s for %s, expected Comp without DBID", describe(rsp).c_str(),
                              name(txn).c_str());
            complete();
            break;
        case K_CU_COMP:
            if (rsp.op != RSP_COMP || rsp.grant != GRANT_E)
                report_.error("%s for %s, expected Comp with grant E", describe(rsp).c_str(),
                              name(txn).c_str());
            after_answers();
            complete();
            break;
        case K_WRITE_NOSNP:
            if (rsp.op == RSP_DBID) {
                if (txn.dbid_seen)
                    report_.error("second DBID for %s", name(txn).c_str());
                txn.dbid_seen = true;
            } else if (rsp.op == RSP_COMP && txn.write_lost) {
                complete();
            } else if (rsp.op == RSP_COMP) {
                if (!txn.dbid_seen || !txn.write_seen || cycle <= txn.write_cycle)
                    report_.error("Comp for %s before its write data arrived", name(txn).c_str());
                after_answers();
                complete();
            } else {
                report_.error("%s for %s, expected DBID then Comp", describe(rsp).c_str(),
                              name(txn).c_str());
            }
            break;
        case K_ATOMIC:
            atomic_response(txn, rsp, cycle);
            complete();
            break;
        default:
            report_.error("%s for %s, which completes with data", describe(rsp).c_str(),
                          name(txn).c_str());
            break;
    }
}

void HomeModel::apply_data(Txn& txn, const DeliveryLine& delivery, bool from_home,
                           uint64_t cycle) {
    const char* source = from_home ? "data-out" : "forwarded data";
    if (from_home) expect_read_poison(rec(txn.line), txn, delivery, cycle);
    golden_.run_deferred(delivery.dest, delivery.txn);
    if (from_home && rec(txn.line).flush_due)
        report_.error("data-out for %s before the atomic line cache wrote the line to memory",
                      name(txn).c_str());
    if (delivery.grant != txn.grant)
        report_.error("%s for %s grants %s, expected %s", source, name(txn).c_str(),
                      grant_name(delivery.grant), grant_name(txn.grant));

    if (!from_home) {
        if (txn.kind != K_FORWARD)
            report_.error("forwarded data for %s, which was not forwarded", name(txn).c_str());
        txn.forwarded = true;
    } else {
        bind_home_id(txn, delivery.home_id, "data-out", cycle);
        switch (txn.kind) {
            case K_READ_HOME:
            case K_READ_RECALL:
                if (!txn.snoops.empty() && (!answers_done(txn) || cycle <= txn.last_answer_cycle))
                    report_.error("data-out for %s sent before the last snoop answer",
                                  name(txn).c_str());
                break;
            case K_FORWARD: {
                auto answer = txn.answers.find(txn.snoops.begin()->first);
                if (answer == txn.answers.end() || answer->second == A_NONE ||
                    cycle <= txn.last_answer_cycle)
                    report_.error("data-out for %s before the owner answered the forward",
                                  name(txn).c_str());
                else if (answer->second != A_NO_COPY && answer->second != A_LOST)
                    report_.error("data-out for %s although the owner served the forward",
                                  name(txn).c_str());
                else if (txn.compack_seen)
                    report_.error("data-out for %s after the requester's CompAck showed that "
                                  "the owner served the forward", name(txn).c_str());
                break;
            }
            default:
                report_.error("data-out for %s, which completes without data", name(txn).c_str());
                break;
        }
    }
    // after a resend the home sends data only once every attempt is answered or the
    // timeout of attempt 3 has expired
    if (from_home && txn.rounds > 1 && !every_attempt_answered(txn) && cycle < hold_until(txn))
        report_.error("data-out for %s %llu cycles before the timeout of attempt 3, with an "
                      "attempt unanswered", name(txn).c_str(),
                      static_cast<unsigned long long>(hold_until(txn) - cycle));
    if (from_home && (txn.waiter_lost || txn.lost_line)) {
        if (!delivery.data.poison[0] || !delivery.data.poison[1])
            report_.error("data-out for %s, whose snoop was marked lost, is not poisoned "
                          "in both beats", name(txn).c_str());
        if (txn.waiter_lost) check_lost_timing(txn, cycle, "data-out");
        ++poisoned_waiters;
    }
    if (txn.completed) {
        report_.error("second data for %s", name(txn).c_str());
        return;
    }
    txn.completed = true;
    txn.completion_cycle = cycle;
    if (from_home) home_lines.push_back(cycle);
}

void HomeModel::apply_srsp(Txn& txn, const Srsp& srsp, uint64_t cycle) {
    if (srsp.op == SRSP_COMP_ACK) {
        if (srsp.src != txn.req.src || !txn.needs_compack || !txn.completed || txn.compack_seen)
            report_.error("%s does not fit %s", describe(srsp).c_str(), name(txn).c_str());
        const int expected = txn.block_id >= 0 ? txn.block_id : txn.home_id;
        if (srsp.owner != expected)
            report_.error("%s for %s, home ID %d", describe(srsp).c_str(), name(txn).c_str(),
                          expected);
        if (watchdog_may_act(txn, cycle))
            report_.error("testbench: %s for %s came %llu cycles after its data or Comp, where "
                          "the watchdog may already have recovered the wait",
                          describe(srsp).c_str(), name(txn).c_str(),
                          static_cast<unsigned long long>(cycle - txn.completion_cycle));
        txn.compack_seen = true;
        end_compack_wait(txn);
        free_line_block(txn, cycle);
        return;
    }
    auto snooped = txn.snoops.find(srsp.src);
    Tries& tries = txn.tries[srsp.src];
    if (snooped == txn.snoops.end() || !txn.snooped.count(srsp.src) ||
        srsp.attempt >= tries.sent || tries.answered.count(srsp.attempt)) {
        report_.error("testbench: %s does not fit %s", describe(srsp).c_str(), name(txn).c_str());
        return;
    }
    tries.answered.insert(srsp.attempt);
    txn.answered_cycle = cycle;
    if (txn.answers[srsp.src] != A_NONE) {
        // the agent gave its final answer, so this one only counts for its attempt
        ras().count(CNT_DUPLICATE_ANSWER);
        ras().raise(IRQ_UNEXPECTED);
        ras().log(REG_ANSWER_ERR_LOG,
                  RasRegs::answer_log(ANSWER_DUPLICATE, MSG_SNOOP_RESPONSE, srsp.op, srsp.src,
                                      srsp.owner, srsp.attempt));
        return;
    }
    Answer answer = srsp.op == SRSP_INV_ACK   ? A_INV_ACK
                    : srsp.op == SRSP_NO_COPY ? A_NO_COPY
                                              : A_FWD_DONE;
    // a no-data answer to a recall or forward waits for every earlier attempt
    const bool final = answer == A_FWD_DONE || snooped->second == SNP_INVALIDATE ||
                       static_cast<int>(tries.answered.size()) == tries.sent;
    if (final) {
        settle(txn, srsp.src, answer, cycle);
    } else {
        tries.held = answer;
    }
}

void HomeModel::settle(Txn& txn, int agent, Answer answer, uint64_t cycle) {
    txn.tries[agent].held = A_NONE;
    if (answer == A_NO_COPY && is_forward(txn.snoops[agent])) ++forwards_no_copy;
    txn.answers[agent] = answer;
    txn.last_answer_cycle = cycle;
}

void HomeModel::apply_din(Txn& txn, const DinLine& din, uint64_t cycle) {
    if (din.kind == DIN_WRITE) {
        if ((txn.kind != K_WB_DBID && txn.kind != K_WRITE_NOSNP) || !txn.dbid_seen ||
            txn.write_seen || din.src != txn.req.src) {
            report_.error("testbench: write data from agent %d does not fit %s", din.src,
                          name(txn).c_str());
            return;
        }
        txn.write_seen = true;
        txn.write = din;
        txn.write_cycle = cycle;
        return;
    }
    auto snooped = txn.snoops.find(din.src);
    Tries& tries = txn.tries[din.src];
    if (snooped == txn.snoops.end() || !txn.snooped.count(din.src) ||
        din.attempt >= tries.sent || tries.answered.count(din.attempt)) {
        report_.error("testbench: snoop data from agent %d attempt %d does not fit %s", din.src,
                      din.attempt, name(txn).c_str());
        return;
    }
    tries.answered.insert(din.attempt);
    txn.answered_cycle = cycle;
    if (txn.answers[din.src] != A_NONE) {
        // a late copy is never written
        ras().count(CNT_DUPLICATE_ANSWER, BEATS);
        ras().raise(IRQ_UNEXPECTED);
        ras().log(REG_ANSWER_ERR_LOG,
                  RasRegs::answer_log(ANSWER_DUPLICATE, MSG_SNOOP_DATA, din.kind, din.src,
                                      din.owner, din.attempt));
        return;
    }
    if (din.dropped[0]) {
        settle(txn, din.src, A_LOST, cycle);
        lose_snoop(txn, din.src, cycle);
        return;
    }
    settle(txn, din.src, A_DATA, cycle);
    txn.have_dirty = true;
    txn.dirty = din;
}

// A recall or forward whose data lost a beat, or whose held answer became final with an
// attempt still unanswered, is marked lost without a quarantine. The line goes poisoned
// to memory and to a requester that the home still serves.
void HomeModel::lose_snoop(Txn& txn, int agent, uint64_t cycle) {
    if (!txn.snoop_lost)
        report_.debug("model: %s marks its snoop to agent %d lost", name(txn).c_str(), agent);
    txn.snoop_lost = true;
    txn.lost_line = true;
    txn.lost_after = std::max(txn.lost_after, cycle);
}

bool HomeModel::only_completion_missing(const Txn& txn) const {
    if (txn.completed || !answers_done(txn)) return false;
    // a reduction that still waits for its operand has not finished
    if (txn.req.op == REQ_REDUCE && !rejected_at_home(txn.req) && !txn.write_seen) return false;
    switch (txn.kind) {
        case K_COMP:
        case K_ATOMIC:
            return true;
        case K_WRITE_NOSNP:
            return txn.dbid_seen && txn.write_seen;
        case K_READ_HOME:
        case K_READ_RECALL:
            return txn.req.op == REQ_READ_NOSNP;
        default:
            return false;
    }
}

void HomeModel::complete_late(Txn* txn, const Event& event) {
    Event stamped = event;
    if (!stamped.cycle) stamped.cycle = now_;
    const int saved_home_id = txn->home_id;
    if (event.kind == EV_RSP) {
        if (saved_home_id >= 0 && event.rsp.home_id != saved_home_id &&
            !is_line_block(event.rsp.home_id))
            report_.error("%s for %s, earlier messages carried home ID %d",
                          describe(event.rsp).c_str(), name(*txn).c_str(), saved_home_id);
        Rsp rsp = event.rsp;
        if (!is_line_block(rsp.home_id)) txn->home_id = rsp.home_id;
        apply_rsp(*txn, rsp, stamped.cycle);
    } else {
        if (saved_home_id >= 0 && event.delivery.home_id != saved_home_id &&
            !is_line_block(event.delivery.home_id))
            report_.error("data-out for %s carries home ID %d, earlier messages carried %d",
                          name(*txn).c_str(), event.delivery.home_id, saved_home_id);
        if (!is_line_block(event.delivery.home_id)) txn->home_id = event.delivery.home_id;
        apply_data(*txn, event.delivery, true, stamped.cycle);
    }
    if (!txn->completed) return;
    if (txn->kind == K_WRITE_NOSNP && !txn->write_seen)
        report_.error("%s completed without its write data", name(*txn).c_str());
    by_key_.erase(Key{txn->req.src, txn->req.txn});
}

// Held answers become final when the timeout of the last attempt expires.
void HomeModel::expire_holds(Txn& txn) {
    if (txn.rounds == 0 || now_ < hold_until(txn)) return;
    const uint64_t end = hold_until(txn);
    bool last_timeout = txn.rounds >= 2;
    for (auto& [agent, tries] : txn.tries)
        if (tries.sent > 0 && tries.answered.empty() && !quarantined(agent))
            last_timeout = false;
    for (auto& [agent, tries] : txn.tries) {
        const bool held_final = tries.held != A_NONE && txn.answers[agent] == A_NONE;
        if (held_final) {
            settle(txn, agent, tries.held, end);
            txn.expired = true;
        }
        // A held answer of a recall or forward that becomes final with an attempt still
        // unanswered at the timeout of attempt 3: that attempt may have carried dirty data
        // that the home never took. An agent whose final answer is data or FwdDone gave
        // nothing on the missing attempt.
        auto snooped = txn.snoops.find(agent);
        if (!last_timeout || !held_final || snooped == txn.snoops.end() ||
            quarantined(agent) || txn.snoop_lost ||
            static_cast<int>(tries.answered.size()) >= tries.sent ||
            (!is_forward(snooped->second) && snooped->second != SNP_RECALL))
            continue;
        lose_snoop(txn, agent, end);
    }
}

bool HomeModel::retire_ready(const Txn& txn) const {
    if (txn.write_lost && txn.completed && answers_done(txn)) return !holding(txn);
    if (!txn.completed || !answers_done(txn)) return false;
    if (txn.needs_compack && !txn.compack_seen) return false;
    if ((txn.kind == K_WB_DBID || txn.kind == K_WRITE_NOSNP) && !txn.write_seen) return false;
    return !holding(txn);
}

bool HomeModel::every_attempt_answered(const Txn& txn) const {
    for (auto& [agent, tries] : txn.tries)
        if (static_cast<int>(tries.answered.size()) < tries.sent && !quarantined(agent))
            return false;
    return true;
}

// A tracker that resent a snoop keeps its line and home ID until every attempt is
// answered or the last timeout has expired.
bool HomeModel::holding(const Txn& txn) const {
    if (txn.rounds <= 1) return false;
    bool open = false;
    for (auto& [agent, tries] : txn.tries)
        if (static_cast<int>(tries.answered.size()) < tries.sent && !quarantined(agent))
            open = true;
    return open && now_ < hold_until(txn);
}

// After the last resend, each timeout that finds nobody silent but an attempt still
// unanswered sends nothing and advances the attempt, so a job with an open attempt
// ends at the timeout of attempt 3.
uint64_t HomeModel::hold_until(const Txn& txn) const {
    const uint64_t timeout = regs ? regs->snoop_timeout() : 0;
    if (!timeout) return ~0ull;
    if (!txn.rounds) return 0;
    const uint64_t last = txn.round_end[txn.rounds - 1];
    if (txn.rounds == 1) return last + timeout;
    return last + static_cast<uint64_t>(5 - txn.rounds) * timeout;
}

int HomeModel::expiries_before(const Txn& txn, uint64_t cycle) const {
    const uint64_t timeout = regs ? regs->snoop_timeout() : 0;
    if (!timeout || !txn.rounds) return 0;
    const uint64_t last = txn.round_end[txn.rounds - 1];
    const uint64_t end = hold_until(txn);
    int count = 0;
    for (uint64_t expiry = last + timeout; expiry <= std::min(cycle, end); expiry += timeout)
        ++count;
    return count;
}

void HomeModel::check_lost_timing(const Txn& txn, uint64_t cycle, const char* what) {
    if (cycle < txn.lost_after)
        report_.error("%s for %s %llu cycles before the last timeout of its quarantined agent "
                      "expired", what, name(txn).c_str(),
                      static_cast<unsigned long long>(txn.lost_after - cycle));
    const uint64_t due = settle_due(txn, cycle);
    if (due)
        report_.debug("model: %s for %s %lld cycles into its settle bound", what,
                      name(txn).c_str(),
                      static_cast<long long>(cycle + QUARANTINE_SETTLE_BOUND - due));
    if (due && cycle > due)
        report_.error("%s for %s %llu cycles after the last timeout of its quarantined agent "
                      "expired, %llu cycles past the settle bound", what, name(txn).c_str(),
                      static_cast<unsigned long long>(cycle - txn.lost_after),
                      static_cast<unsigned long long>(cycle - due));
}

// The last cycle in which a job lost to a quarantine may still show an end event at
// `cycle`, or 0 when no bound applies. Waits that the quarantine does not end (its own
// memory read, write data from a live writer, the answer of another agent) move the
// start of the bound.
uint64_t HomeModel::settle_due(const Txn& txn, uint64_t cycle) const {
    if (!txn.settle_bounded) return 0;
    uint64_t start = std::max(txn.lost_after, txn.last_answer_cycle);
    if (txn.write_seen && !txn.write_lost) start = std::max(start, txn.write_cycle);
    auto line = lines_.find(txn.line);
    if (line != lines_.end())
        for (const MemRead& read : line->second.reads)
            if (read.issue >= txn.accept_cycle && read.done && read.done <= cycle)
                start = std::max(start, read.done);
    return start + QUARANTINE_SETTLE_BOUND;
}

void HomeModel::quarantine(int agent) {
    owed_[agent][0] = owed_[agent][1] = 0;
    granted_[agent][0] = granted_[agent][1] = 0;
    ras().quarantine(agent);
    ras().raise(IRQ_QUARANTINE);

    // A head whose snoops went out but that has no response yet is still undecided. A
    // snoop to the agent on its line shows that it was accepted, so it is decided here
    // to let its snoops be applied before the agent is marked lost.
    std::vector<uint64_t> undecided;
    for (auto& [addr, line] : lines_) {
        if (line.order.empty() || line.order.front()->decided) continue;
        for (const Event& event : line.events)
            if (event.kind == EV_SNP && event.snp.dest == agent) {
                line.order.front()->decided = true;
                undecided.push_back(addr);
                break;
            }
    }
    for (uint64_t addr : undecided) drain(addr);
    quarantined_.insert(agent);
    quarantine_cycle_[agent] = now_;
    quarantine_effect_[agent] = quarantine_takes_effect(agent);
    for (auto& [key, owned] : by_key_) mark_lost(*owned, agent);
    for (auto& [addr, line] : lines_)
        for (Txn* txn : line.order)
            if (txn->victim) mark_lost(*txn, agent);

    // every CompAck wait on the agent ends now, and a wait that starts later ends at once
    const std::vector<Txn*> waits(compack_waits_.begin(), compack_waits_.end());
    for (Txn* txn : waits)
        if (txn->req.src == agent) {
            release_compack(*txn, now_);
            watch_.insert(txn->line);
        }
    sync_quarantine(agent);
    tick();
}

void HomeModel::begin_compack_wait(Txn& txn) {
    txn.compack_waiting = true;
    if (quarantined(txn.req.src)) {
        release_compack(txn, txn.completion_cycle);
        watch_.insert(txn.line);
        return;
    }
    compack_waits_.insert(&txn);
}

void HomeModel::end_compack_wait(Txn& txn) {
    compack_waits_.erase(&txn);
    txn.compack_waiting = false;
}

void HomeModel::release_compack(Txn& txn, uint64_t cycle) {
    end_compack_wait(txn);
    txn.compack_seen = true;
    ras().count(CNT_QUARANTINE_RELEASE);
    report_.debug("model: quarantine releases the CompAck wait of %s", name(txn).c_str());
    free_line_block(txn, cycle);
}

void HomeModel::recover_compack(Txn& txn, uint64_t cycle) {
    end_compack_wait(txn);
    txn.compack_seen = true;
    ras().count(CNT_WATCHDOG);
    ras().raise(IRQ_WATCHDOG);
    ras().log(REG_RECOVERY_LOG,
              RasRegs::recovery_log(RECOVERY_COMPACK, txn.req.src, carried_home_id(txn)));
    recovered_compacks_.insert({txn.req.src, carried_home_id(txn)});
    report_.debug("model: watchdog recovers the CompAck wait of %s", name(txn).c_str());
    free_line_block(txn, cycle);
}

// The wait starts when the data or Comp is handed to the output arbitration, a few cycles
// before it reaches the port, and is recovered between one and two periods later.
constexpr uint64_t WATCHDOG_EARLY = 64;

bool HomeModel::watchdog_may_act(const Txn& txn, uint64_t cycle) const {
    const uint64_t period = regs ? regs->watchdog() : 0;
    return period && txn.compack_waiting && cycle + WATCHDOG_EARLY >= txn.completion_cycle + period;
}

bool HomeModel::compack_recovered(int agent, int home_id) {
    auto it = recovered_compacks_.find({agent, home_id});
    if (it == recovered_compacks_.end()) return false;
    recovered_compacks_.erase(it);
    return true;
}

// The harness quarantines an agent when it drops the last attempt, and the home one
// timeout later, at the first job whose last timeout expires with the agent silent.
// Nothing that the quarantine causes may show before then. Without such a job (the
// model self-check quarantines by hand) the quarantine acts now.
uint64_t HomeModel::quarantine_takes_effect(int agent) const {
    const uint64_t timeout = regs ? regs->snoop_timeout() : 0;
    uint64_t first = UINT64_MAX;
    auto consider = [&](const Txn& txn) {
        auto tries = txn.tries.find(agent);
        auto answer = txn.answers.find(agent);
        if (tries == txn.tries.end() || tries->second.sent != 4 || !txn.snooped.count(agent) ||
            answer == txn.answers.end() || answer->second != A_NONE)
            return;
        first = std::min(first, txn.round_end[3] + timeout);
    };
    for (auto& [key, owned] : by_key_) consider(*owned);
    for (auto& [addr, line] : lines_)
        for (const Txn* txn : line.order)
            if (txn->victim) consider(*txn);
    return first == UINT64_MAX ? now_ : first;
}

// The model marks a job lost when the harness quarantines the agent, and the home may
// still resend the job's snoop until its own quarantine, and a little after it from its
// queue.
bool HomeModel::resent_before_quarantine(const Txn& txn, const Snp& snp, uint64_t cycle) const {
    auto answer = txn.answers.find(snp.dest);
    return answer != txn.answers.end() && answer->second == A_LOST && quarantined(snp.dest) &&
           cycle <= quarantine_effect(snp.dest) + 64;
}

uint64_t HomeModel::quarantine_effect(int agent) const {
    auto it = quarantine_effect_.find(agent);
    return it == quarantine_effect_.end() ? 0 : it->second;
}

// The job of a request or victim entry waits on an agent that has just been quarantined.
void HomeModel::mark_lost(Txn& txn, int agent) {
    auto snooped = txn.snoops.find(agent);
    if (snooped != txn.snoops.end() && txn.snooped.count(agent) &&
        txn.answers[agent] == A_NONE) {
        txn.answers[agent] = A_LOST;
        txn.waiter_lost = true;
        const int next = txn.tries[agent].sent;
        if (next > 0 && next < 4 && txn.home_id >= 0)
            stale_resends_.insert({txn.home_id, txn.line, agent, next});
        txn.settle_bounded = true;
        txn.lost_after = std::max(txn.lost_after, quarantine_effect(agent));
        if (txn.tries[agent].sent == 4) {
            // the job whose last timeout found the agent silent
            txn.expired = true;
            ras().count(CNT_QUARANTINE);
            ras().log(REG_REQ_ERR_LOG,
                      RasRegs::req_log(REQ_ERR_AGENT_QUARANTINED, agent, txn.home_id));
        }
        if (is_forward(snooped->second) || snooped->second == SNP_RECALL)
            txn.lost_line = true;
        if (!is_forward(snooped->second) && snooped->second != SNP_RECALL)
            golden_.taint(txn.line);
    }
    if (!txn.victim && txn.req.src == agent &&
        (txn.kind == K_WB_DBID || txn.kind == K_WRITE_NOSNP) && txn.looked_up &&
        !txn.write_seen) {
        txn.write_lost = true;
        txn.settle_bounded = true;
        txn.lost_after = std::max(txn.lost_after, quarantine_effect(agent));
    }
    if (!txn.victim && txn.req.src == agent && txn.req.op == REQ_REDUCE && txn.dbid_seen &&
        !txn.write_seen && !txn.completed) {
        txn.operand_abandoned = true;
        txn.settle_bounded = true;
        txn.lost_after = std::max(txn.lost_after, quarantine_effect(agent));
    }
    if (txn.waiter_lost || txn.write_lost) watch_.insert(txn.line);
}

void HomeModel::tick() {
    sync_tick();
    reduce_tick();
    const uint64_t period = regs ? regs->watchdog() : 0;
    if (period && !compack_waits_.empty()) {
        const std::vector<Txn*> waits(compack_waits_.begin(), compack_waits_.end());
        for (Txn* txn : waits)
            if (now_ > txn->completion_cycle + 2 * period + 16) {
                recover_compack(*txn, now_);
                watch_.insert(txn->line);
            }
    }
    if (watch_.empty()) return;
    const std::vector<uint64_t> lines(watch_.begin(), watch_.end());
    for (uint64_t line_addr : lines) {
        drain(line_addr);
        const LineRec& line = rec(line_addr);
        bool special = false;
        for (const Txn* txn : line.order)
            special = special || txn->rounds > 1 || txn->write_lost || txn->waiter_lost;
        if (!special) watch_.erase(line_addr);
    }
}

void HomeModel::reclaim_credit(int agent, int cls) {
    if (granted_[agent][cls] <= 0)
        report_.error("testbench: agent %d holds no granted credit of class %d to reclaim", agent,
                      cls);
    --granted_[agent][cls];
    ras().count(CNT_CREDIT_RECLAIM);
    ras().raise(IRQ_CREDIT_RECLAIM);
    ras().log(REG_RECOVERY_LOG, RasRegs::recovery_log(RECOVERY_CREDIT, agent, 0, cls));
}

void HomeModel::write_data_withheld(uint64_t line_addr) {
    LineRec& line = rec(line_addr);
    if (line.order.empty()) {
        report_.error("testbench: no request on line 0x%llx waits for write data",
                      static_cast<unsigned long long>(line_addr));
        return;
    }
    Txn& head = *line.order.front();
    head.write_lost = true;
    ras().count(CNT_WATCHDOG);
    ras().raise(IRQ_WATCHDOG);
    ras().log(REG_RECOVERY_LOG,
              RasRegs::recovery_log(RECOVERY_WRITE_DATA, head.req.src, head.home_id));
    watch_.insert(line_addr);
    drain(line_addr);
}

void HomeModel::retire(LineRec& line, Txn* txn) {
    ExpectedWrite write;
    bool writes = false;
    if (txn->victim) {
        retire_victim(line, txn);
        return;
    }
    if (txn->kind == K_ATOMIC && !txn->amo_executed) execute_atomic(line, *txn);
    if (txn->kind == K_WB_DBID) {
        write.data = txn->write.data;
        write.strb = txn->write.mask;
        write.cause = "writeback";
        writes = true;
    } else if ((txn->kind == K_FORWARD || txn->kind == K_READ_RECALL) && txn->have_dirty) {
        write.data = txn->dirty.data;
        write.strb = txn->dirty.mask;
        write.cause = txn->kind == K_FORWARD ? "dirty copy of a forward" : "recalled dirty bytes";
        writes = true;
    } else if (txn->kind == K_WRITE_NOSNP && txn->owner_dropped) {
        // The owner's bytes are gone, so the write covers the whole line and poisons
        // every beat it leaves short. Bytes of a poisoned beat are not defined.
        write.cause = "non-coherent write of a lost line";
        write.data = txn->write.data;
        write.strb = full_mask();
        for (int beat = 0; beat < BEATS; ++beat)
            write.data.poison[beat] =
                txn->write.mask[beat] != 0xffffffffu || txn->write.data.poison[beat];
        if (write.data.poison[0] && write.data.poison[1])
            write.any_bytes = true;
        else if (write.data.poison[0] || write.data.poison[1])
            write.loose_beat = write.data.poison[0] ? 0 : 1;
        writes = true;
    } else if (txn->kind == K_WRITE_NOSNP) {
        write.cause = "non-coherent write";
        write.data = txn->have_dirty ? txn->dirty.data : LineData{};
        write.strb = txn->have_dirty ? txn->dirty.mask : LineMask{0, 0};
        for (int beat = 0; beat < BEATS; ++beat) {
            write.data.poison[beat] = txn->have_dirty && txn->dirty.mask[beat] &&
                                      txn->dirty.data.poison[beat];
            write.data.poison[beat] =
                write.data.poison[beat] || (txn->write.mask[beat] && txn->write.data.poison[beat]);
        }
        apply_write(write.data, txn->write.data, txn->write.mask, write.data.poison);
        for (int beat = 0; beat < BEATS; ++beat) write.strb[beat] |= txn->write.mask[beat];
        writes = true;
    } else if (txn->broadcast && txn->have_dirty && txn->kind != K_ATOMIC) {
        write.data = txn->dirty.data;
        write.strb = txn->dirty.mask;
        write.cause = "dirty bytes of a broadcast";
        writes = true;
    }
    // An Evict or stale writeback that meets a lost line writes it with poison as well,
    // and so does a WriteNoSnp whose recall is lost, its own bytes included.
    if ((txn->lost_line && (txn->kind == K_FORWARD || txn->kind == K_READ_RECALL ||
                            txn->kind == K_READ_HOME || txn->kind == K_COMP)) ||
        recall_lost(*txn) || (txn->write_lost && !txn->write_seen)) {
        write = ExpectedWrite{};
        write.strb = full_mask();
        write.data.poison = {true, true};
        write.any_bytes = true;
        write.cause = txn->write_lost       ? "poison for write data that never came"
                      : recall_lost(*txn)   ? "non-coherent write whose recall was lost"
                                            : "lost line";
        write.not_before = txn->lost_after;
        write.due = settle_due(*txn, now_);
        writes = true;
        LineData lost = golden_.get(txn->line);
        lost.poison = {true, true};
        golden_.set(txn->line, lost);
        // The requester holds the forwarded line, and its copy stays the value that its
        // stores and a later recall build on. Memory's bytes are only poisoned ones.
        write.keep_value = txn->kind == K_FORWARD && txn->forwarded && txn->snoop_lost;
        if (!write.keep_value) line.lost_bytes = true;
    }
    if (writes) {
        expect_write(line, write);
        match_writes(txn->line);
    }
    count_resends(*txn);

    // the write takes effect at its place in the line's order
    if (txn->kind == K_WRITE_NOSNP) {
        golden_.write(txn->line, txn->write.data, txn->write.mask, txn->write.data.poison);
        if (txn->lost_line) {
            LineData value = golden_.get(txn->line);
            value.poison = write.data.poison;
            golden_.set(txn->line, value);
        }
        report_.debug("model: %s applied, line now %s", name(*txn).c_str(),
                      hex_line(golden_.get(txn->line)).c_str());
    }

    completions.push_back({txn->retired_early ? now_ : txn->completion_cycle, txn->req.op});
    const bool atomic = txn->kind == K_ATOMIC;
    if (txn->home_id >= 0) {
        auto it = by_home_id_.find(txn->home_id);
        if (it != by_home_id_.end() && it->second == txn) by_home_id_.erase(it);
    }
    end_compack_wait(*txn);
    free_line_block(*txn, now_);
    reduce_retire(*txn);
    line.order.pop_front();
    if (!txn->retired_early) by_key_.erase(Key{txn->req.src, txn->req.txn});
    if (atomic) settle_exits(line);
}

// Attempts left unanswered become orphans, and the job's resends and timeouts are
// counted when it ends.
void HomeModel::count_resends(Txn& txn) {
    for (auto& [agent, tries] : txn.tries)
        for (int attempt = 0; attempt < tries.sent; ++attempt)
            if (!tries.answered.count(attempt) && !quarantined(agent)) {
                if (txn.home_id >= 0) orphans_.insert({txn.home_id, agent, attempt});
                txn.expired = true;
            }
    // A job lost by another job's quarantine also counts a timeout that expired before
    // that quarantine took effect, and the resend that it started, which was still
    // waiting for a snoop credit when the settle dropped it.
    const int dropped = !txn.expired && txn.waiter_lost && txn.rounds > 0 && txn.rounds < 4
                            ? std::min(expiries_before(txn, txn.lost_after), 4 - txn.rounds)
                            : 0;
    if (txn.rounds > 1 || txn.expired || dropped) {
        // every timeout up to attempt 3 when the job ran out, otherwise those that expired
        // before its last answer
        uint64_t end = txn.expired ? hold_until(txn) : txn.answered_cycle;
        if (dropped) end = std::max(end, txn.lost_after);
        const int timeouts = txn.rounds - 1 + expiries_before(txn, end);
        ras().count(CNT_RESEND, static_cast<uint64_t>(txn.rounds - 1 + dropped));
        ras().count(CNT_SNOOP_TIMEOUT, static_cast<uint64_t>(timeouts));
        if (timeouts) ras().raise(IRQ_SNOOP_TIMEOUT);
    }
}

// Memory keeps the bytes of a loose beat like any others, so from here on the golden
// line takes them from the write once it is seen.
void HomeModel::expect_write(LineRec& line, ExpectedWrite write) {
    LineMask loose{};
    for (int beat = 0; beat < BEATS; ++beat)
        if (write.any_bytes || beat == write.loose_beat) loose[beat] = write.strb[beat];
    if (!write.keep_value) write.tag = golden_.forget(line.address, loose);
    line.expected_writes.push_back(write);
}

void HomeModel::match_writes(uint64_t line_addr) {
    LineRec& line = rec(line_addr);
    while (true) {
        if (absorb_cache_write(line)) continue;
        if (line.expected_writes.empty() || line.seen_writes.empty()) break;
        const ExpectedWrite expected = line.expected_writes.front();
        const MemWrite seen = line.seen_writes.front();
        line.expected_writes.pop_front();
        line.seen_writes.pop_front();
        if (seen.cycle < expected.not_before)
            report_.error("memory write (%s) line 0x%llx %llu cycles before the last timeout "
                          "of its quarantined agent expired", expected.cause.c_str(),
                          static_cast<unsigned long long>(line_addr),
                          static_cast<unsigned long long>(expected.not_before - seen.cycle));
        if (expected.due)
            report_.debug("model: memory write (%s) line 0x%llx %lld cycles into its settle "
                          "bound", expected.cause.c_str(),
                          static_cast<unsigned long long>(line_addr),
                          static_cast<long long>(seen.cycle + QUARANTINE_SETTLE_BOUND -
                                                 expected.due));
        if (expected.due && seen.cycle > expected.due)
            report_.error("memory write (%s) line 0x%llx %llu cycles past the settle bound of "
                          "its quarantine", expected.cause.c_str(),
                          static_cast<unsigned long long>(line_addr),
                          static_cast<unsigned long long>(seen.cycle - expected.due));
        for (int beat = 0; beat < BEATS; ++beat) {
            if (seen.strb[beat] != expected.strb[beat]) {
                report_.error("memory write (%s) line 0x%llx beat %d: strobes %08x, expected "
                              "%08x", expected.cause.c_str(),
                              static_cast<unsigned long long>(line_addr), beat, seen.strb[beat],
                              expected.strb[beat]);
                continue;
            }
            if (seen.strb[beat] && seen.data.poison[beat] != expected.data.poison[beat])
                report_.error("memory write (%s) line 0x%llx beat %d: WUSER %d, expected %d",
                              expected.cause.c_str(), static_cast<unsigned long long>(line_addr),
                              beat, seen.data.poison[beat], expected.data.poison[beat]);
            const bool loose = expected.any_bytes || beat == expected.loose_beat;
            for (int i = 0; i < BEAT_BYTES && !loose; ++i) {
                const int index = beat * BEAT_BYTES + i;
                if (((seen.strb[beat] >> i) & 1u) &&
                    seen.data.bytes[index] != expected.data.bytes[index]) {
                    report_.error("memory write (%s) line 0x%llx byte %d: 0x%02x, expected "
                                  "0x%02x", expected.cause.c_str(),
                                  static_cast<unsigned long long>(line_addr), index,
                                  seen.data.bytes[index], expected.data.bytes[index]);
                    break;
                }
            }
        }
        golden_.adopt(line_addr, expected.tag, seen.data, seen.strb);
    }
}

bool HomeModel::idle() const {
    if (!by_key_.empty() || !sync_idle()) return false;
    for (auto& [addr, line] : lines_)
        if (!line.order.empty() || !line.events.empty() || !line.expected_writes.empty() ||
            !line.seen_writes.empty())
            return false;
    return true;
}

void HomeModel::final_check() {
    atomic_final_check();
    sync_final_check();
    for (auto& [addr, line] : lines_) {
        for (Txn* txn : line.order)
            report_.error("%s never %s%s", name(*txn).c_str(),
                          txn->victim ? "finished" : "completed",
                          txn->decided ? "" : " (no response seen at all)");
        if (!line.events.empty())
            report_.error("line 0x%llx: %zu port events never matched a request",
                          static_cast<unsigned long long>(addr), line.events.size());
        for (auto& write : line.expected_writes)
            report_.error("line 0x%llx: memory write (%s) never issued",
                          static_cast<unsigned long long>(addr), write.cause.c_str());
        for (auto& write : line.seen_writes)
            report_.error("line 0x%llx: memory write on id %d that no request explains",
                          static_cast<unsigned long long>(addr), write.id);
    }
    for (auto& [key, txn] : by_key_) {
        if (txn->must_retry)
            report_.error("%s had a payload parity error and was never retried",
                          name(*txn).c_str());
        if (txn->presumed_retried)
            report_.error("%s was overtaken on its line and never retried", name(*txn).c_str());
        if (txn->retired_early)
            report_.error("%s never got its completion", name(*txn).c_str());
    }
    for (int agent = 0; agent < AGENTS; ++agent)
        for (int cls = 0; cls < 2; ++cls) {
            if (owed_[agent][cls] > 0)
                report_.error("agent %d class %d: %d credits still owed at the end", agent, cls,
                              owed_[agent][cls]);
            if (owed_[agent][cls] < 0)
                report_.error("agent %d class %d: %d credit grants that no Retry explains", agent,
                              cls, -owed_[agent][cls]);
            if (granted_[agent][cls])
                report_.error("agent %d class %d: %d granted credits never used", agent, cls,
                              granted_[agent][cls]);
        }
}

void HomeModel::dump_pending() const {
    int shown = 0;
    for (auto& [key, txn] : by_key_) {
        if (!txn->must_retry && !txn->presumed_retried && !txn->retired_early) continue;
        if (++shown > 12) break;
        std::printf("    %s waits for %s\n", name(*txn).c_str(),
                    txn->retired_early ? "its completion or a Retry" : "its Retry");
    }
    shown = 0;
    for (auto& [addr, line] : lines_) {
        if (line.order.empty() && line.events.empty() && line.expected_writes.empty() &&
            line.seen_writes.empty())
            continue;
        if (++shown > 12) {
            std::printf("    ...\n");
            break;
        }
        std::printf("    line 0x%llx dir %s presence %s: %zu requests, %zu events, %zu writes "
                    "due, %zu unexplained\n",
                    static_cast<unsigned long long>(addr), dir_name(line.state),
                    agent_list(line.presence).c_str(), line.order.size(),
                    line.events.size(), line.expected_writes.size(), line.seen_writes.size());
        if (!line.order.empty()) {
            const Txn& head = *line.order.front();
            std::printf("      head %s decided %d completed %d compack %d snoops %zu/%zu home "
                        "%d\n",
                        name(head).c_str(), head.decided, head.completed, head.compack_seen,
                        head.snooped.size(), head.snoops.size(), head.home_id);
        }
    }
}

}  // namespace lhn
