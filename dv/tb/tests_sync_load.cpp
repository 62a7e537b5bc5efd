// Lock and barrier workloads at the top level, and the handover and barrier targets
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>

#include "sync_load.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn::syncload {

using namespace steps;

namespace {

constexpr uint64_t WAIT = 20000;
// Over twice the worst mixed lock section of either seed (2,260 cycles), as a hang watchdog
constexpr uint64_t MIXED_SECTION_WAIT = 5000;
constexpr int LOCK_OFFSET = 0;
constexpr int BARRIER_OFFSET = 8;
constexpr int READER = AGENTS - 1;  // non-coherent in every build

const char* sync_name(int op) {
    switch (op) {
        case SYNC_LOCK_ACQUIRE: return "LockAcquire";
        case SYNC_LOCK_RELEASE: return "LockRelease";
        case SYNC_BARRIER_ARRIVE: return "BarrierArrive";
        default: return "Sync";
    }
}

std::string describe_call(const Call& call) {
    char text[160];
    std::snprintf(text, sizeof text, "%s of agent %d on line 0x%llx (accepted at cycle %llu)",
                  call.sync >= 0 ? sync_name(call.sync) : req_op_name(call.op), call.agent,
                  hex(call.line), hex(call.accepted()));
    return text;
}

bool lock_malformed(uint64_t value) { return (value >> 8) != 0 || (value & 0xff) > AGENTS; }

}  // namespace

uint64_t word_at(const LineData& data, int offset) {
    uint64_t value = 0;
    for (int i = 7; i >= 0; --i) value = (value << 8) | data.bytes[offset + i];
    return value;
}

SyncLoad::SyncLoad(Env& env) : env_(env) {
    env_.on_cycle = [this] {
        poll();
        if (drive) drive();
    };
}

SyncLoad::~SyncLoad() { env_.on_cycle = nullptr; }

void SyncLoad::word(uint64_t line, int offset, uint64_t value) {
    Word& state = words_[line];
    state.offset = offset;
    state.value = value;
}

int SyncLoad::sync(int agent, uint64_t line, int op, uint32_t participants,
                   uint64_t not_before) {
    Call call;
    call.agent = agent;
    call.op = REQ_SYNC;
    call.sync = op;
    call.line = line;
    call.offset = words_.at(line).offset;
    call.participants = participants;
    IssueOptions options = sync_op(op, call.offset, participants);
    options.not_before = not_before;
    call.handle = start(env_, agent, REQ_SYNC, line, options);
    calls.push_back(call);
    pending_.push_back(static_cast<int>(calls.size()) - 1);
    return static_cast<int>(calls.size()) - 1;
}

int SyncLoad::plain(int agent, int op, uint64_t line, const IssueOptions& options) {
    Call call;
    call.agent = agent;
    call.op = op;
    call.line = line;
    call.offset = words_.at(line).offset;
    call.handle = start(env_, agent, op, line, options);
    calls.push_back(call);
    pending_.push_back(static_cast<int>(calls.size()) - 1);
    return static_cast<int>(calls.size()) - 1;
}

bool SyncLoad::done(int call) const {
    return env_.agent(calls[call].agent).done(calls[call].handle);
}

const Agent::Request& SyncLoad::request(int call) const {
    return env_.agent(calls[call].agent).request(calls[call].handle);
}

bool SyncLoad::granted(int call) const {
    if (!done(call)) return false;
    const Agent::Request& answer = request(call);
    return answer.status == STATUS_OK && (answer.result & DONE) != 0;
}

bool SyncLoad::outstanding_sync() const {
    for (int index : pending_) {
        const Call& call = calls[index];
        if (call.sync != SYNC_LOCK_RELEASE && call.sync >= 0 && !call.handshakes.empty())
            return true;
    }
    return false;
}

// A request leaves QUEUED when the port takes it, and a Retry puts it back there before
// its resend, so the last such step is the handshake that counts.
void SyncLoad::poll() {
    for (size_t i = 0; i < pending_.size();) {
        Call& call = calls[pending_[i]];
        const Agent::Stage stage = env_.agent(call.agent).request(call.handle).stage;
        if (call.last_stage == Agent::QUEUED && stage != Agent::QUEUED)
            call.handshakes.push_back(env_.now - 1);
        call.last_stage = stage;
        if (stage == Agent::DONE) {
            pending_[i] = pending_.back();
            pending_.pop_back();
        } else {
            ++i;
        }
    }
}

// reference

void SyncLoad::settle() {
    poll();
    std::vector<int> order;
    for (size_t i = 0; i < calls.size(); ++i) {
        if (calls[i].handshakes.empty()) {
            env_.report.error("%s never reached the request port",
                              describe_call(calls[i]).c_str());
            continue;
        }
        if (!calls[i].placed) order.push_back(static_cast<int>(i));
    }
    std::sort(order.begin(), order.end(),
              [&](int a, int b) { return calls[a].accepted() < calls[b].accepted(); });
    for (size_t i = 1; i < order.size(); ++i)
        if (calls[order[i]].accepted() == calls[order[i - 1]].accepted())
            env_.report.error("testbench: two requests taken by the request port in cycle %llu",
                              hex(calls[order[i]].accepted()));
    for (int index : order) place(index);

    check_answers();
    handovers.clear();
    barrier_times.clear();
    for (auto& [line, word] : words_) {
        check_tenures(word);
        check_phases(word);
    }
}

void SyncLoad::place(int index) {
    Call& call = calls[index];
    call.placed = true;
    placed_.push_back(index);
    Word& word = words_.at(call.line);
    if (call.sync < 0) {
        call.word = word.value;
        return;
    }
    switch (call.sync) {
        case SYNC_LOCK_ACQUIRE: lock_acquire(word, index); break;
        case SYNC_LOCK_RELEASE: lock_release(word, index); break;
        case SYNC_BARRIER_ARRIVE: barrier_arrive(word, index); break;
        default: env_.report.error("testbench: sync operation %d", call.sync);
    }
}

void SyncLoad::lock_acquire(Word& word, int index) {
    Call& call = calls[index];
    const uint64_t found = word.value;
    if (lock_malformed(found)) {
        env_.report.error("testbench: %s meets the malformed word 0x%llx",
                          describe_call(call).c_str(), hex(found));
        return;
    }
    if (found == 0 && word.waiters.empty()) {
        word.value = static_cast<uint64_t>(call.agent + 1);
        call.result = DONE | found;
        word.tenures.push_back({index, -1, -1});
        return;
    }
    if (found == 0) {
        env_.report.error("testbench: %s meets a free lock with waiters, which no workload "
                          "makes", describe_call(call).c_str());
        return;
    }
    call.result = found;
    park(word, index);
}

void SyncLoad::lock_release(Word& word, int index) {
    Call& call = calls[index];
    const uint64_t found = word.value;
    if (lock_malformed(found)) {
        env_.report.error("testbench: %s meets the malformed word 0x%llx",
                          describe_call(call).c_str(), hex(found));
        return;
    }
    if (found == static_cast<uint64_t>(call.agent + 1)) {
        call.result = DONE | found;
        if (word.tenures.empty() || calls[word.tenures.back().grant].agent != call.agent)
            env_.report.error("testbench: %s ends no tenure", describe_call(call).c_str());
        else
            word.tenures.back().release = index;
        if (word.waiters.empty())
            word.value = 0;
        else
            hand_over(word, index);
        return;
    }
    // release error, and a free lock still goes to its head waiter
    call.status = STATUS_ERROR;
    call.result = 0;
    if (found == 0 && !word.waiters.empty()) hand_over(word, index);
}

void SyncLoad::barrier_arrive(Word& word, int index) {
    Call& call = calls[index];
    const uint64_t found = word.value;
    if (found >> 33) {
        env_.report.error("testbench: %s meets the malformed word 0x%llx",
                          describe_call(call).c_str(), hex(found));
        return;
    }
    const uint64_t count = found & 0xffffffffull;
    const uint64_t generation = found & GENERATION;
    if (call.participants == 0 || count >= call.participants) {
        call.status = STATUS_ERROR;
        call.result = 0;
        return;
    }
    if (word.phases.empty() || word.phases.back().last >= 0) word.phases.push_back({});
    Phase& phase = word.phases.back();
    phase.arrivals.push_back(index);
    if (count + 1 < call.participants) {
        word.value = generation | (count + 1);
        call.result = found;
        park(word, index);
        return;
    }
    call.result = DONE | found;
    word.value = generation ^ GENERATION;
    phase.last = index;
    for (int waiter : word.waiters) calls[waiter].woken = true;
    word.waiters.clear();
}

void SyncLoad::park(Word& word, int index) {
    Call& call = calls[index];
    if (table_full(index)) {
        call.not_queued = true;
        ++not_queued;
        return;
    }
    call.parked = true;
    call.result |= DONE;
    word.waiters.push_back(index);
    ++parks;
}

void SyncLoad::hand_over(Word& word, int release) {
    const int head = word.waiters.front();
    word.waiters.pop_front();
    calls[head].woken = true;
    word.value = static_cast<uint64_t>(calls[head].agent + 1);
    word.tenures.push_back({head, -1, release});
}

// An entry is surely free for a request once its answer left before the request was
// taken, because the request executes later. An answer still on its way leaves the
// outcome open, and no workload may depend on it.
bool SyncLoad::table_full(int index) const {
    const uint64_t at = calls[index].accepted();
    int taken = 0;
    bool in_flight = false;
    for (int other : placed_) {
        const Call& waiter = calls[other];
        if (!waiter.parked) continue;
        const Agent::Request& answer = request(other);
        if (answer.stage == Agent::DONE && answer.done_cycle < at) continue;
        ++taken;
        in_flight = in_flight || waiter.woken;
    }
    if (taken < TABLE_ENTRIES) return false;
    if (in_flight)
        env_.report.error("testbench: %s meets a waiter table that may still be full",
                          describe_call(calls[index]).c_str());
    return true;
}

// checks

void SyncLoad::check_answers() {
    for (int index : placed_) {
        const Call& call = calls[index];
        const Agent::Request& answer = request(index);
        const std::string what = describe_call(call);
        if (answer.stage != Agent::DONE) {
            env_.report.error("%s was never answered", what.c_str());
            continue;
        }
        if (call.sync < 0) {
            if ((call.op == REQ_READ_NOSNP || call.op == REQ_READ_UNIQUE) && answer.got_data) {
                const uint64_t seen = word_at(answer.received, call.offset);
                check(env_, seen == call.word, "%s returned the sync word as 0x%llx, expected "
                      "0x%llx", what.c_str(), hex(seen), hex(call.word));
            }
            continue;
        }
        check(env_, answer.last_rsp == RSP_AMO_RESULT, "%s was answered with %s", what.c_str(),
              rsp_op_name(answer.last_rsp));
        check(env_, answer.status == call.status && answer.result == call.result,
              "%s was answered with status %d and result 0x%llx, expected status %d and 0x%llx",
              what.c_str(), answer.status, hex(answer.result), call.status, hex(call.result));
        if (call.parked)
            check(env_, answer.home_id == 0, "%s was answered from the waiter table with home "
                  "ID %d", what.c_str(), answer.home_id);
    }
}

// Each grant must reach the response port after the release that ended the tenure before
// it was taken at the request port, and the grants come in the order the reference made
// them, which is park order for every handover.
void SyncLoad::check_tenures(const Word& word) {
    for (size_t k = 0; k < word.tenures.size(); ++k) {
        const Tenure& tenure = word.tenures[k];
        if (!done(tenure.grant)) continue;
        const Agent::Request& grant = request(tenure.grant);
        if (k > 0 && done(word.tenures[k - 1].grant)) {
            const Tenure& before = word.tenures[k - 1];
            const Agent::Request& previous = request(before.grant);
            check(env_, grant.done_cycle > previous.done_cycle,
                  "the lock went to agent %d at cycle %llu, ahead of agent %d at cycle %llu, "
                  "which parked first", calls[tenure.grant].agent, hex(grant.done_cycle),
                  calls[before.grant].agent, hex(previous.done_cycle));
            if (before.release >= 0)
                check(env_, grant.done_cycle > calls[before.release].accepted(),
                      "two holders: agent %d got the lock at cycle %llu, before agent %d's "
                      "LockRelease was taken at cycle %llu", calls[tenure.grant].agent,
                      hex(grant.done_cycle), calls[before.release].agent,
                      hex(calls[before.release].accepted()));
        }
        if (tenure.handed_by >= 0 && grant.done_cycle > calls[tenure.handed_by].accepted())
            handovers.push_back(grant.done_cycle - calls[tenure.handed_by].accepted());
    }
}

// Nobody leaves a generation before its last arrival, and the waiters of a generation
// are answered in park order.
void SyncLoad::check_phases(const Word& word) {
    uint64_t previous_last_in = 0;
    for (size_t p = 0; p < word.phases.size(); ++p) {
        const Phase& phase = word.phases[p];
        if (phase.last < 0) continue;
        const uint64_t last_in = calls[phase.last].accepted();
        uint64_t last_out = 0, first_out = ~0ull, waiter_out = 0;
        for (int index : phase.arrivals) {
            const Call& call = calls[index];
            if (!done(index) || call.not_queued) continue;
            const uint64_t out = request(index).done_cycle;
            last_out = std::max(last_out, out);
            first_out = std::min(first_out, out);
            if (index == phase.last) continue;
            check(env_, out > last_in, "agent %d left generation %zu at cycle %llu, before the "
                  "last arrival was taken at cycle %llu", call.agent, p, hex(out), hex(last_in));
            check(env_, out > waiter_out, "agent %d's answer in generation %zu at cycle %llu is "
                  "out of park order", call.agent, p, hex(out));
            waiter_out = out;
        }
        check(env_, first_out > previous_last_in, "generation %zu answered at cycle %llu, before "
              "the last arrival of the one before at cycle %llu", p, hex(first_out),
              hex(previous_last_in));
        previous_last_in = last_in;
        if (last_out >= last_in) barrier_times.push_back(last_out - last_in);
    }
}

// workloads

void clear_word(Env& env, SyncLoad& load, uint64_t line, int offset) {
    const int handle =
        complete(env, READER, REQ_ATOMIC, line, amo(AMO_SWAP, true, false, offset, 0), WAIT);
    expect_ok(env, env.agent(READER).request(handle), "the swap of zero into a sync word");
    load.word(line, offset, 0);
    check(env, env.model.line_cached(line), "line 0x%llx is not in the atomic line cache after "
          "the swap", hex(line));
}

namespace {

// a non-coherent read of the line, whose sync word the reference checks
void read_back(Env& env, SyncLoad& load, uint64_t line) {
    const int call = load.plain(READER, REQ_READ_NOSNP, line);
    env.run_until([&] { return load.done(call); }, WAIT, "the read of a sync line");
}

uint64_t worst_of(const std::vector<uint64_t>& values) {
    return values.empty() ? 0 : *std::max_element(values.begin(), values.end());
}

double mean_of(const std::vector<uint64_t>& values) {
    if (values.empty()) return 0.0;
    double sum = 0;
    for (uint64_t value : values) sum += static_cast<double>(value);
    return sum / static_cast<double>(values.size());
}

// Random traffic of every agent on lines of its own sets, with a share of atomics on
// more lines than the atomic line cache holds, so that sync lines are evicted from it.
struct Background {
    std::vector<uint64_t> lines, atomics;

    Background(Env& env, int base_set) {
        for (int s = 0; s < 6; ++s)
            for (int k = 0; k < 8; ++k) lines.push_back(line_in_set((base_set + s * 41) % SETS, k));
        for (int k = 0; k < 24; ++k)
            atomics.push_back(line_in_set((base_set + 300 + k * 13) % SETS, 20));
        for (auto& agent : env.agents) {
            agent->snoop_delay_max = 10;
            Traffic& traffic = agent->traffic;
            traffic.enabled = true;
            traffic.lines = &lines;
            traffic.atomic_lines = &atomics;
            traffic.atomic_share = 0.3;
            traffic.rate = 0.02;
            traffic.max_outstanding = 2;
            traffic.capacity = 16;
        }
    }

    void stop(Env& env) {
        for (auto& agent : env.agents) agent->traffic.enabled = false;
    }
};

// Plain requests on a sync line while requests wait on its word: non-coherent reads,
// which flush it from the atomic line cache, non-coherent writes of its other words, and
// L2s that take the line, may store to another word and give it up by Evict, by
// writeback or to the next request's recall.
struct Disturber {
    struct Holder {
        int agent;
        int call;
        bool read_done;
        uint64_t at;
    };

    Env& env;
    SyncLoad& load;
    uint64_t line;
    int offset;
    std::vector<Holder> holders;
    int reads = 0, writes = 0, owned = 0, dirtied = 0, evicts = 0, writebacks = 0;

    Disturber(Env& env, SyncLoad& load, uint64_t line, int offset)
        : env(env), load(load), line(line), offset(offset) {}

    void tick() {
        for (auto it = holders.begin(); it != holders.end();) {
            Agent& agent = env.agent(it->agent);
            if (!it->read_done) {
                if (load.done(it->call)) {
                    it->read_done = true;
                    it->at = env.now + static_cast<uint64_t>(env.rng.range(0, 16));
                    if (agent.state(line) == Agent::E && env.rng.chance(0.6)) {
                        std::vector<uint8_t> bytes(8);
                        for (auto& byte : bytes) byte = static_cast<uint8_t>(env.rng.next());
                        agent.store(line, 16 + 8 * env.rng.range(0, 5), bytes);
                        ++dirtied;
                    }
                }
                ++it;
                continue;
            }
            if (env.now < it->at || agent.busy(line)) {
                ++it;
                continue;
            }
            const Agent::State state = agent.state(line);
            if (state == Agent::E) {
                load.plain(it->agent, REQ_EVICT, line);
                ++evicts;
            } else if (state == Agent::M && env.rng.chance(0.5)) {
                load.plain(it->agent, REQ_WRITEBACK_FULL, line);
                ++writebacks;
            }
            it = holders.erase(it);
        }

        if (!load.outstanding_sync() || !env.rng.chance(1.0 / 40)) return;
        std::vector<int> noncoherent, coherent;
        for (int agent = 0; agent < AGENTS; ++agent) {
            const Agent& candidate = env.agent(agent);
            if (candidate.busy(line)) continue;
            if (agent >= COHERENT_AGENTS)
                noncoherent.push_back(agent);
            else if (candidate.state(line) == Agent::I &&
                     std::none_of(holders.begin(), holders.end(),
                                  [&](const Holder& holder) { return holder.agent == agent; }))
                coherent.push_back(agent);
        }
        const int choice = env.rng.range(0, 2);
        if (choice < 2 && !noncoherent.empty()) {
            const int agent = env.rng.pick(noncoherent);
            if (choice == 0) {
                load.plain(agent, REQ_READ_NOSNP, line);
                ++reads;
                return;
            }
            IssueOptions options = partial_write(env, static_cast<uint32_t>(env.rng.next()),
                                                 static_cast<uint32_t>(env.rng.next()));
            options.mask[offset / BEAT_BYTES] &= ~(0xffu << (offset % BEAT_BYTES));
            options.mask[1] |= 1u << 31;
            load.plain(agent, REQ_WRITE_NOSNP, line, options);
            ++writes;
            return;
        }
        if (choice < 2 || coherent.empty()) return;
        const int agent = env.rng.pick(coherent);
        holders.push_back({agent, load.plain(agent, REQ_READ_UNIQUE, line), false, 0});
        ++owned;
    }

    void report() const {
        env.report.info("plain requests on the sync line: %d reads, %d writes, %d taken by an "
                        "L2 (%d dirtied), %d Evicts, %d writebacks, %d line cache writes",
                        reads, writes, owned, dirtied, evicts, writebacks,
                        env.model.atomic_cache_writes);
        check(env, reads > 0 && writes > 0 && owned > 0, "the sync line was not read, written "
              "and taken by an L2 while requests waited");
    }
};

// Where the time of a critical section goes, from port events and the home model's view
// of the line cache. A section runs from the LockRelease that handed the lock over to the
// holder's own LockRelease, both as taken by the request port.
struct SectionProfile {
    struct Section {
        int agent = -1;
        int grant = -1;      // call of the granted LockAcquire
        int read = -1;       // agent handle of the counter's ReadUnique
        int writeback = -1;  // agent handle of the counter's writeback
        int release = -1;    // call of the LockRelease
    };

    struct Figure {
        const char* name;
        std::vector<uint64_t> values;
    };

    Env& env;
    SyncLoad& load;
    uint64_t lock;
    std::vector<Section> sections;
    std::vector<int> open;
    std::vector<uint64_t> leaves, installs, snoops;
    bool cached = false;

    SectionProfile(Env& env, SyncLoad& load, uint64_t lock, int requesters)
        : env(env), load(load), lock(lock), open(requesters, -1) {
        cached = env.model.line_cached(lock);
        env.on_snoop = [this](const Snp& snp) {
            if (snp.line == this->lock) snoops.push_back(this->env.now);
        };
    }
    ~SectionProfile() { env.on_snoop = nullptr; }

    void tick() {
        const bool now_cached = env.model.line_cached(lock);
        if (now_cached != cached) (now_cached ? installs : leaves).push_back(env.now);
        cached = now_cached;
    }

    void granted(int agent, int call) {
        open[agent] = static_cast<int>(sections.size());
        sections.push_back({agent, call, -1, -1, -1});
    }
    Section& current(int agent) { return sections.at(open[agent]); }

    static size_t count_in(const std::vector<uint64_t>& cycles, uint64_t from, uint64_t to) {
        return static_cast<size_t>(std::count_if(cycles.begin(), cycles.end(),
                                                 [&](uint64_t at) { return at > from && at <= to; }));
    }

    static void print(const char* test, const Figure& figure) {
        const auto& values = figure.values;
        if (values.empty()) {
            std::printf("%s profile: %-34s no samples\n", test, figure.name);
            return;
        }
        double sum = 0;
        for (uint64_t value : values) sum += static_cast<double>(value);
        std::printf("%s profile: %-34s min %6llu  mean %8.1f  max %6llu  (%zu)\n", test,
                    figure.name, hex(*std::min_element(values.begin(), values.end())),
                    sum / static_cast<double>(values.size()),
                    hex(*std::max_element(values.begin(), values.end())), values.size());
    }

    // Run after settle, so that the tenures are known.
    void report(const char* test) {
        Figure handover{"handover", {}}, to_data{"grant to counter data", {}},
            read_wait{"  ReadUnique issue to accept", {}}, read_time{"  ReadUnique accept to data", {}},
            kept{"  counter kept from last section", {}}, to_release{"counter data to release", {}},
            writeback{"  writeback issue to done", {}}, release_wait{"  release issue to accept", {}},
            think{"  harness steps", {}}, section{"section", {}},
            leave{"line cache leaves in handover", {}}, install{"line cache installs in handover", {}},
            recall{"lock line snoops in handover", {}}, plain{"plain lock line requests ahead", {}},
            retried{"retries of the release", {}}, quiet{"handover, line stayed cached", {}},
            disturbed{"handover, line left the cache", {}};

        Agent::Request none;
        const Word& word = load.word_state(lock);
        for (const Tenure& tenure : word.tenures) {
            if (tenure.handed_by < 0 || tenure.release < 0 || !load.done(tenure.grant)) continue;
            auto it = std::find_if(sections.begin(), sections.end(),
                                   [&](const Section& one) { return one.grant == tenure.grant; });
            if (it == sections.end() || it->release != tenure.release) continue;
            const Agent& holder = env.agent(it->agent);
            const uint64_t start = load.calls[tenure.handed_by].accepted();
            const uint64_t grant = load.request(tenure.grant).done_cycle;
            const uint64_t end = load.calls[tenure.release].accepted();
            const Agent::Request& read = it->read >= 0 ? holder.request(it->read) : none;
            const uint64_t data = it->read >= 0 ? read.data_cycle : grant;
            const Agent::Request& back = it->writeback >= 0 ? holder.request(it->writeback) : none;
            const Agent::Request& release = load.request(tenure.release);

            handover.values.push_back(grant - start);
            to_data.values.push_back(data - grant);
            if (it->read >= 0) {
                read_wait.values.push_back(read.accept_cycle - read.issue_cycle);
                read_time.values.push_back(read.data_cycle - read.accept_cycle);
            } else {
                kept.values.push_back(0);
            }
            to_release.values.push_back(end - data);
            const uint64_t back_time = it->writeback >= 0 ? back.done_cycle - back.issue_cycle : 0;
            if (it->writeback >= 0) writeback.values.push_back(back_time);
            const uint64_t release_time = end - release.issue_cycle;
            release_wait.values.push_back(release_time);
            think.values.push_back(end - data - back_time - release_time);
            section.values.push_back(end - start);

            const size_t left = count_in(leaves, start, grant);
            leave.values.push_back(left);
            install.values.push_back(count_in(installs, start, grant));
            recall.values.push_back(count_in(snoops, start, grant));
            retried.values.push_back(static_cast<uint64_t>(release.retries));
            uint64_t ahead = 0;
            for (size_t k = 0; k < load.calls.size(); ++k) {
                const Call& call = load.calls[k];
                if (call.sync >= 0 || call.line != lock || call.handshakes.empty()) continue;
                if (call.accepted() < start && load.done(static_cast<int>(k)) &&
                    load.request(static_cast<int>(k)).done_cycle > start)
                    ++ahead;
            }
            plain.values.push_back(ahead);
            (left ? disturbed : quiet).values.push_back(grant - start);
        }

        for (const Figure* figure : {&handover, &quiet, &disturbed, &to_data, &read_wait,
                                     &read_time, &kept, &to_release, &writeback, &release_wait,
                                     &think, &section, &leave, &install, &recall, &plain, &retried})
            print(test, *figure);
        std::printf("%s profile: lock line left the line cache %zu times and was installed %zu "
                    "times, %zu snoops of it\n", test, leaves.size(), installs.size(),
                    snoops.size());
    }
};

}  // namespace

void lock_handover(Env& env, int requesters, int rounds, const char* name) {
    env.random_arbitration = false;
    SyncLoad load(env);
    Lines lines;
    lines.base_set = 1930 % SETS;
    const uint64_t line = lines.fresh();
    clear_word(env, load, line, LOCK_OFFSET);

    std::vector<int> last(requesters, -1), tenures(requesters, 0);
    last[0] = load.sync(0, line, SYNC_LOCK_ACQUIRE);
    env.run_until([&] { return load.done(last[0]); }, WAIT, "the first LockAcquire");
    check(env, load.granted(last[0]), "a LockAcquire on a free lock was not granted");

    // one acquire per cycle, so they park in agent order
    for (int agent = 1; agent < requesters; ++agent)
        last[agent] = load.sync(agent, line, SYNC_LOCK_ACQUIRE, 0,
                                env.now + 2 + static_cast<uint64_t>(agent));
    env.run_until(
        [&] {
            for (int agent = 1; agent < requesters; ++agent)
                if (!load.accepted(last[agent])) return false;
            return true;
        },
        WAIT, "the LockAcquires at the request port");
    env.run(60);
    for (int agent = 1; agent < requesters; ++agent)
        check(env, !load.done(last[agent]), "agent %d was answered while the lock was held",
              agent);

    // every holder releases at once, and acquires again once its release is answered
    bool refused = false;
    load.drive = [&] {
        for (int agent = 0; agent < requesters; ++agent) {
            const int call = last[agent];
            if (!load.done(call)) continue;
            if (load.calls[call].sync == SYNC_LOCK_ACQUIRE) {
                if (!load.granted(call)) {
                    refused = true;
                    continue;
                }
                ++tenures[agent];
                last[agent] = load.sync(agent, line, SYNC_LOCK_RELEASE);
            } else if (tenures[agent] < rounds) {
                last[agent] = load.sync(agent, line, SYNC_LOCK_ACQUIRE);
            }
        }
    };
    env.run_until(
        [&] {
            if (refused) return true;
            for (int agent = 0; agent < requesters; ++agent)
                if (tenures[agent] < rounds || !load.done(last[agent])) return false;
            return true;
        },
        static_cast<uint64_t>(requesters * rounds) * 200 + WAIT, "the handovers");
    load.drive = nullptr;
    check(env, !refused, "a LockAcquire was answered without the lock");

    read_back(env, load, line);
    load.settle();
    const uint64_t worst = worst_of(load.handovers);
    env.report.info("handovers took %llu to %llu cycles",
                    hex(load.handovers.empty() ? 0 : *std::min_element(load.handovers.begin(),
                                                                       load.handovers.end())),
                    hex(worst));
    std::printf("%s: at most %llu cycles from a LockRelease at the request port to the next "
                "holder's AtomicResult, mean %.2f, over %zu handovers (target %llu)\n",
                name, hex(worst), mean_of(load.handovers), load.handovers.size(),
                hex(HANDOVER_TARGET));
    check(env, load.handovers.size() + static_cast<size_t>(requesters) >=
                   static_cast<size_t>(requesters * rounds),
          "only %zu of %d tenures began with a handover", load.handovers.size(),
          requesters * rounds);
    check(env, worst <= HANDOVER_TARGET, "a handover took %llu cycles, the target is %llu",
          hex(worst), hex(HANDOVER_TARGET));
    flush_atomic_lines(env);
}

void barrier_together(Env& env, int participants, int phases, const char* name,
                      uint64_t target) {
    SyncLoad load(env);
    Lines lines;
    lines.base_set = 1950 % SETS;
    const uint64_t line = lines.fresh();
    clear_word(env, load, line, BARRIER_OFFSET);

    for (int phase = 0; phase < phases; ++phase) {
        std::vector<int> arrivals;
        for (int agent = 0; agent < participants; ++agent)
            arrivals.push_back(load.sync(agent, line, SYNC_BARRIER_ARRIVE,
                                         static_cast<uint32_t>(participants)));
        env.run_until(
            [&] {
                for (int call : arrivals)
                    if (!load.done(call)) return false;
                return true;
            },
            WAIT, "the barrier's answers");
        env.run(20);
    }

    read_back(env, load, line);
    load.settle();
    check(env, load.barrier_times.size() == static_cast<size_t>(phases),
          "%zu of %d generations completed", load.barrier_times.size(), phases);
    std::string each;
    for (uint64_t time : load.barrier_times) each += " " + std::to_string(time);
    env.report.info("last arrival to last answer per generation:%s", each.c_str());
    check(env, load.final_word(line) == (phases % 2 ? GENERATION : 0),
          "the barrier word ends as 0x%llx", hex(load.final_word(line)));
    const uint64_t worst = worst_of(load.barrier_times);
    std::printf("%s: the last of %d answers at most %llu cycles after the last arrival at the "
                "request port, mean %.2f, over %zu generations%s",
                name, participants, hex(worst), mean_of(load.barrier_times),
                load.barrier_times.size(), target ? "" : "\n");
    if (target) {
        std::printf(" (target %llu)\n", hex(target));
        check(env, worst <= target, "a barrier of %d took %llu cycles, the target is %llu",
              participants, hex(worst), hex(target));
    }
    flush_atomic_lines(env);
}

// Each critical section reads the counter line unique (or keeps it from the last one),
// adds one through the L2 and gives the line up by writeback or to the next holder's
// forward.
void lock_counter(Env& env, int requesters, int sections, bool mixed) {
    SyncLoad load(env);
    Lines lines;
    lines.base_set = 1990 % SETS;
    const uint64_t lock = lines.fresh(), counter = lines.fresh();
    clear_word(env, load, lock, LOCK_OFFSET);
    own(env, 0, counter, false, WAIT);
    env.agent(0).store(counter, 0, std::vector<uint8_t>(8, 0));
    complete(env, 0, REQ_WRITEBACK_FULL, counter, {}, WAIT);

    enum Step { IDLE, ACQUIRE, READ, WRITEBACK, RELEASE_READY, RELEASE, FINISHED };
    struct Worker {
        Step step = IDLE;
        int call = -1;
        int handle = -1;
        uint64_t ready_at = 0;
        int sections = 0;
    };
    std::vector<Worker> workers(requesters);
    for (auto& worker : workers) worker.ready_at = env.now + static_cast<uint64_t>(env.rng.range(0, 40));
    std::vector<uint64_t> values;

    std::unique_ptr<Background> background;
    std::unique_ptr<Disturber> disturber;
    if (mixed) {
        background = std::make_unique<Background>(env, 400 % SETS);
        disturber = std::make_unique<Disturber>(env, load, lock, LOCK_OFFSET);
    }
    std::unique_ptr<SectionProfile> profile;
    if (env.profile) profile = std::make_unique<SectionProfile>(env, load, lock, requesters);

    auto increment = [&](int agent, Worker& worker) {
        const Agent::CacheLine* copy = env.agent(agent).copy(counter);
        const uint64_t value = copy ? word_at(copy->data, 0) : ~0ull;
        check(env, value == values.size(), "critical section %zu of agent %d read the counter "
              "as %llu", values.size(), agent, hex(value));
        values.push_back(value);
        std::vector<uint8_t> bytes(8);
        for (int i = 0; i < 8; ++i) bytes[i] = static_cast<uint8_t>((value + 1) >> (8 * i));
        env.agent(agent).store(counter, 0, bytes);
        if (env.rng.chance(0.5)) {
            worker.handle = start(env, agent, REQ_WRITEBACK_FULL, counter);
            worker.step = WRITEBACK;
            if (profile) profile->current(agent).writeback = worker.handle;
        } else {
            worker.step = RELEASE_READY;
        }
    };

    load.drive = [&] {
        if (disturber) disturber->tick();
        if (profile) profile->tick();
        for (int agent = 0; agent < requesters; ++agent) {
            Worker& worker = workers[agent];
            Agent& requester = env.agent(agent);
            switch (worker.step) {
                case IDLE:
                    if (env.now < worker.ready_at || requester.busy(lock)) break;
                    worker.call = load.sync(agent, lock, SYNC_LOCK_ACQUIRE);
                    worker.step = ACQUIRE;
                    break;
                case ACQUIRE: {
                    if (!load.done(worker.call)) break;
                    if (!load.granted(worker.call)) {
                        env.report.error("agent %d's LockAcquire was answered without the lock",
                                         agent);
                        worker.step = FINISHED;
                        break;
                    }
                    if (profile) profile->granted(agent, worker.call);
                    const Agent::State state = requester.state(counter);
                    if (state == Agent::E || state == Agent::M) {
                        increment(agent, worker);
                    } else {
                        worker.handle = start(env, agent, REQ_READ_UNIQUE, counter);
                        worker.step = READ;
                        if (profile) profile->current(agent).read = worker.handle;
                    }
                    break;
                }
                case READ:
                    if (requester.done(worker.handle)) increment(agent, worker);
                    break;
                case WRITEBACK:
                    if (requester.done(worker.handle)) worker.step = RELEASE_READY;
                    break;
                case RELEASE_READY:
                    if (requester.busy(lock)) break;
                    worker.call = load.sync(agent, lock, SYNC_LOCK_RELEASE);
                    worker.step = RELEASE;
                    if (profile) profile->current(agent).release = worker.call;
                    break;
                case RELEASE:
                    if (!load.done(worker.call)) break;
                    ++worker.sections;
                    worker.step = worker.sections == sections ? FINISHED : IDLE;
                    worker.ready_at = env.now + static_cast<uint64_t>(env.rng.range(0, 24));
                    break;
                case FINISHED:
                    break;
            }
        }
    };
    env.run_until(
        [&] {
            return std::all_of(workers.begin(), workers.end(),
                               [](const Worker& worker) { return worker.step == FINISHED; });
        },
        static_cast<uint64_t>(requesters * sections) * (mixed ? MIXED_SECTION_WAIT : 400) + WAIT,
        "the critical sections");

    if (background) background->stop(env);
    load.drive = [&] {
        if (disturber) disturber->tick();
    };
    env.quiesce(WAIT);
    load.drive = nullptr;

    const int read = complete(env, READER, REQ_READ_NOSNP, counter, {}, WAIT);
    const uint64_t total = word_at(env.agent(READER).request(read).received, 0);
    check(env, total == static_cast<uint64_t>(requesters * sections), "the counter reads %llu "
          "after %d critical sections", hex(total), requesters * sections);
    read_back(env, load, lock);
    load.settle();
    check(env, load.final_word(lock) == 0, "the lock word ends as 0x%llx",
          hex(load.final_word(lock)));
    env.report.info("%zu critical sections, %d parked, %zu handovers, mean %.2f and at most "
                    "%llu cycles", values.size(), load.parks, load.handovers.size(),
                    mean_of(load.handovers), hex(worst_of(load.handovers)));
    check(env, load.parks > 0, "no LockAcquire parked");
    if (disturber) disturber->report();
    if (profile) profile->report(mixed ? "lock_counter_mixed" : "lock_counter");
    profile.reset();
    flush_atomic_lines(env);
}

// Every participant arrives again as soon as it has left the last generation, after a
// short random delay. Beside random traffic two non-coherent agents take part, so that
// two L2 agents and two non-coherent ones are left to disturb the line.
void barrier_phases(Env& env, int participants, int phases, bool mixed) {
    SyncLoad load(env);
    Lines lines;
    lines.base_set = 2010 % SETS;
    const uint64_t line = lines.fresh();
    clear_word(env, load, line, BARRIER_OFFSET);

    struct Member {
        int call = -1;
        int arrivals = 0;
        bool answered = true;
        uint64_t ready_at = 0;
    };
    std::vector<Member> members(participants);
    std::vector<int> agents(participants);
    for (int k = 0; k < participants; ++k)
        agents[k] = mixed && k >= participants - 2 ? COHERENT_AGENTS + k - (participants - 2) : k;
    bool refused = false;

    std::unique_ptr<Background> background;
    std::unique_ptr<Disturber> disturber;
    if (mixed) {
        background = std::make_unique<Background>(env, 600 % SETS);
        disturber = std::make_unique<Disturber>(env, load, line, BARRIER_OFFSET);
    }

    load.drive = [&] {
        if (disturber) disturber->tick();
        for (int k = 0; k < participants; ++k) {
            const int agent = agents[k];
            Member& member = members[k];
            if (!member.answered) {
                if (!load.done(member.call)) continue;
                member.answered = true;
                if (!load.granted(member.call)) refused = true;
                member.ready_at = env.now + static_cast<uint64_t>(env.rng.range(0, 30));
            }
            if (member.arrivals == phases || env.now < member.ready_at ||
                env.agent(agent).busy(line))
                continue;
            member.call = load.sync(agent, line, SYNC_BARRIER_ARRIVE,
                                    static_cast<uint32_t>(participants));
            member.answered = false;
            ++member.arrivals;
        }
    };
    env.run_until(
        [&] {
            if (refused) return true;
            return std::all_of(members.begin(), members.end(), [&](const Member& member) {
                return member.arrivals == phases && member.answered;
            });
        },
        static_cast<uint64_t>(phases) * 2000 + WAIT, "the barrier generations");
    check(env, !refused, "a BarrierArrive was answered without done");

    if (background) background->stop(env);
    load.drive = [&] {
        if (disturber) disturber->tick();
    };
    env.quiesce(WAIT);
    load.drive = nullptr;

    read_back(env, load, line);
    load.settle();
    check(env, load.word_state(line).phases.size() == static_cast<size_t>(phases) &&
                   load.barrier_times.size() == static_cast<size_t>(phases),
          "%zu generations started and %zu completed, expected %d",
          load.word_state(line).phases.size(), load.barrier_times.size(), phases);
    check(env, load.final_word(line) == (phases % 2 ? GENERATION : 0),
          "the barrier word ends as 0x%llx", hex(load.final_word(line)));
    env.report.info("%d generations of %d, last arrival to last answer mean %.2f and at most "
                    "%llu cycles", phases, participants, mean_of(load.barrier_times),
                    hex(worst_of(load.barrier_times)));
    if (disturber) disturber->report();
    flush_atomic_lines(env);
}

// Parked waiters fill the table, from every agent of the build on a first lock and the
// rest on a second. The next acquire and a barrier arrival that would park are answered
// at once without done, and the arrival's count is still written. The locks are then
// released and handed on in park order.
void table_full(Env& env) {
    env.random_arbitration = false;
    SyncLoad load(env);
    Lines lines;
    lines.base_set = 2030 % SETS;
    const uint64_t first = lines.fresh(), second = lines.fresh(), barrier = lines.fresh();
    clear_word(env, load, first, LOCK_OFFSET);
    clear_word(env, load, second, LOCK_OFFSET);
    clear_word(env, load, barrier, BARRIER_OFFSET);

    const int held_first = load.sync(0, first, SYNC_LOCK_ACQUIRE);
    const int held_second = load.sync(1, second, SYNC_LOCK_ACQUIRE);
    env.run_until([&] { return load.done(held_first) && load.done(held_second); }, WAIT,
                  "the holders' LockAcquires");
    check(env, load.granted(held_first) && load.granted(held_second),
          "a LockAcquire on a free lock was not granted");

    // one waiter per cycle, the first lock before the second
    const int on_first = std::min(AGENTS - 1, TABLE_ENTRIES);
    std::vector<int> waiters;
    uint64_t at = env.now + 2;
    for (int agent = 1; agent <= on_first; ++agent)
        waiters.push_back(load.sync(agent, first, SYNC_LOCK_ACQUIRE, 0, at++));
    for (int agent = 0, left = TABLE_ENTRIES - on_first; left > 0; ++agent) {
        if (agent == 1) continue;
        waiters.push_back(load.sync(agent, second, SYNC_LOCK_ACQUIRE, 0, at++));
        --left;
    }
    env.run_until(
        [&] {
            for (int call : waiters)
                if (!load.accepted(call)) return false;
            return true;
        },
        WAIT, "the waiters at the request port");
    env.run(100);
    for (int call : waiters)
        check(env, !load.done(call), "agent %d was answered while its lock was held",
              load.calls[call].agent);
    const uint32_t occupancy = reg_read(env, OCCUPANCY_REG);
    check(env, (occupancy & 0xffff) == static_cast<uint32_t>(TABLE_ENTRIES),
          "SYNC_OCCUPANCY reads %u entries taken with the table full", occupancy & 0xffff);

    auto idle_on = [&](uint64_t line, int skip) {
        for (int agent = 0; agent < AGENTS; ++agent)
            if (agent != skip && !env.agent(agent).busy(line)) return agent;
        throw TestAbort("no agent is free for the line");
    };
    const int extra_agent = idle_on(second, 1);
    const int arrival_agent = idle_on(barrier, -1);
    const int extra = load.sync(extra_agent, second, SYNC_LOCK_ACQUIRE);
    env.run_until([&] { return load.done(extra); }, WAIT, "the LockAcquire past a full table");
    const Agent::Request& refused = load.request(extra);
    check(env, refused.status == STATUS_OK && refused.result == 2,
          "the LockAcquire past a full table got status %d and result 0x%llx, expected OK, "
          "done clear and holder 1", refused.status, hex(refused.result));
    const int lone = load.sync(arrival_agent, barrier, SYNC_BARRIER_ARRIVE, 2);
    env.run_until([&] { return load.done(lone); }, WAIT, "the BarrierArrive past a full table");
    check(env, load.request(lone).status == STATUS_OK && load.request(lone).result == 0,
          "the BarrierArrive past a full table got status %d and result 0x%llx, expected OK, "
          "done clear and count 0", load.request(lone).status, hex(load.request(lone).result));

    // each holder releases as soon as its lock is granted
    std::vector<bool> released;
    load.drive = [&] {
        released.resize(load.calls.size(), false);
        for (size_t i = 0; i < load.calls.size(); ++i) {
            const Call& call = load.calls[i];
            if (released[i] || call.sync != SYNC_LOCK_ACQUIRE || !load.granted(static_cast<int>(i)))
                continue;
            if (env.agent(call.agent).busy(call.line)) continue;
            released[i] = true;
            load.sync(call.agent, call.line, SYNC_LOCK_RELEASE);
        }
    };
    env.run_until(
        [&] {
            for (size_t i = 0; i < load.calls.size(); ++i)
                if (!load.done(static_cast<int>(i))) return false;
            for (int call : waiters)
                if (static_cast<size_t>(call) >= released.size() || !released[call]) return false;
            return true;
        },
        static_cast<uint64_t>(TABLE_ENTRIES) * 200 + WAIT, "the handovers");
    load.drive = nullptr;

    // the arrival that was not queued still counted, so one more completes the barrier
    const int closing = load.sync(idle_on(barrier, arrival_agent), barrier, SYNC_BARRIER_ARRIVE, 2);
    env.run_until([&] { return load.done(closing); }, WAIT, "the closing BarrierArrive");
    env.run(40);
    const uint32_t after = reg_read(env, OCCUPANCY_REG);
    check(env, (after & 0xffff) == 0, "SYNC_OCCUPANCY reads %u entries taken after every "
          "handover", after & 0xffff);

    for (uint64_t line : {first, second, barrier}) read_back(env, load, line);
    load.settle();
    check(env, load.parks == TABLE_ENTRIES && load.not_queued == 2,
          "%d parked and %d not queued, expected %d and 2", load.parks, load.not_queued,
          TABLE_ENTRIES);
    check(env, load.final_word(barrier) == GENERATION, "the barrier word ends as 0x%llx",
          hex(load.final_word(barrier)));
    env.report.info("%zu handovers, mean %.2f and at most %llu cycles", load.handovers.size(),
                    mean_of(load.handovers), hex(worst_of(load.handovers)));
    flush_atomic_lines(env);
}

}  // namespace lhn::syncload

namespace lhn {

std::vector<TestCase> sync_load_tests() {
    using namespace syncload;
    std::vector<TestCase> list = {
        {"sync_lock_handover_time", 1, 200000,
         [](Env& env) { lock_handover(env, 32, 8, "sync_lock_handover_time"); }},
        {"sync_barrier_32_time", 1, 100000,
         [](Env& env) { barrier_together(env, 32, 8, "sync_barrier_32_time", BARRIER_TARGET); }},
        {"sync_lock_counter_32", 1, 200000, [](Env& env) { lock_counter(env, 32, 4, false); }},
        {"sync_barrier_phases_32", 1, 200000,
         [](Env& env) { barrier_phases(env, 32, 12, false); }},
    };
    for (uint64_t seed : {1, 2}) {
        list.push_back({"sync_lock_counter_mixed." + std::to_string(seed), seed, 700000,
                        [](Env& env) { lock_counter(env, 32, 4, true); }});
        list.push_back({"sync_barrier_phases_mixed." + std::to_string(seed), seed, 400000,
                        [](Env& env) { barrier_phases(env, 32, 24, true); }});
    }
    return list;
}

}  // namespace lhn
