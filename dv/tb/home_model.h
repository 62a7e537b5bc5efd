// Transaction-level model of the home and the scoreboard built on it
#pragma once

#include <deque>
#include <map>
#include <memory>
#include <set>
#include <tuple>
#include <vector>

#include "amo_ref.h"
#include "presence.h"
#include "common.h"
#include "ras_regs.h"

namespace lhn {

enum DirState { DIR_I = 0, DIR_S = 1, DIR_O = 2 };

// an atomic with a reserved op or a misaligned address, or a malformed Sync request:
// it keeps its place in the line order and is answered with status error
bool rejected_at_home(const Req& req);

// entries of the waiter table
#if defined(LHN_BUILD_LHN128)
constexpr int SYNC_WAITERS = 128;
#elif defined(LHN_BUILD_LAYOUT)
constexpr int SYNC_WAITERS = 16;
#else
constexpr int SYNC_WAITERS = 64;
#endif

// a data-in message, both beats, as the home saw it
struct DinLine {
    int kind = 0;
    int src = 0;
    int owner = 0;
    int attempt = 0;
    LineData data;
    LineMask mask{};
    std::array<bool, BEATS> dropped{};  // beats the home dropped for header parity
};

// what the sender of a request or answer knows and the home cannot
struct ReqMeta {
    bool bad_header = false;
    bool bad_payload = false;
};

struct DeliveryLine {
    int dest = 0;
    int txn = 0;
    int home_id = 0;
    int grant = 0;
    LineData data;
};

// Only the head of a line acts, so every port event of a line is checked against its
// head, in the order the home accepted the requests.
class HomeModel {
public:
    HomeModel(Report& report, Golden& golden, const uint64_t& now)
        : report_(report), golden_(golden), now_(now) {}

    // inputs, at their handshake
    void on_req(const Req& req, const ReqMeta& meta);
    void on_srsp(const Srsp& srsp, uint64_t line, bool expected_by_sender);
    void on_din(const DinLine& din, uint64_t line, bool expected_by_sender);

    // outputs
    void on_rsp(const Rsp& rsp);
    // `waited_from` is the start of the stretch without snoop credit that ended just
    // before this snoop, and 0 when the snoop did not wait for a credit
    void on_snp(const Snp& snp, uint64_t waited_from = 0);
    void on_dout(const DeliveryLine& line);

    // agent-to-agent data of a forward, when it reaches the requester
    void on_forward_data(const DeliveryLine& delivery, uint64_t line);

    // broadcast sets, as the tests plant uncorrectable entries and clear them
    void mark_broadcast_set(int set);
    void clear_broadcast_set(int set);
    void set_global_broadcast(bool on) { global_broadcast_ = on; }
    bool broadcast_possible(uint64_t line) const;

    // an agent's copy must be in the presence set or still wait for a snoop answer
    bool presence_covers(uint64_t line, int agent) const;

    // memory writes seen on AXI, in issue order
    void on_mem_write(const MemWrite& write);

    // memory reads seen on AXI, each named by the memory model's serial number: address
    // accepted, last beat taken, error response
    void on_mem_read(uint64_t line, uint64_t serial);
    void on_mem_read_done(uint64_t line, uint64_t serial);
    void on_mem_read_error(uint64_t line, uint64_t serial);

    void reset();
    bool idle() const;
    void final_check();
    void dump_pending() const;

    // statistics
    struct Completion {
        uint64_t cycle;
        int op;
    };
    std::vector<Completion> completions;
    int retries[2] = {0, 0};
    int grants[2] = {0, 0};
    int credit_misuse = 0;
    int early_grants = 0;
    // completions that left after the next request on their line had started
    int late_completions = 0;
    int forwards_no_copy = 0;
    int stale_writebacks = 0;
    std::map<std::string, int> rows;  // table rows exercised
    std::vector<uint64_t> home_lines;  // cycle of every line a request got on data-out
    int victims = 0;
    int victims_dirty = 0;
    int victims_before_request = 0;  // victim taken ahead of a request already accepted
    int victim_crossings = 0;        // victim that met an Evict of one of its sharers
    int broadcasts = 0;
    int broadcasts_with_requester = 0;
    std::map<int, int> broadcasts_per_set;

    // directory state of a line, for directed tests
    DirState dir_state(uint64_t line) const;
    AgentSet dir_presence(uint64_t line) const;
    bool dir_coarse(uint64_t line) const;

    // Atomics as seen at the ports. Home time is acceptance to response less the union
    // of the snoop round trip and the memory read.
    struct AtomicRecord {
        int agent = 0;
        int op = 0;
        bool size64 = false;
        bool posted = false;
        int status = 0;
        bool from_cache = false;
        bool recalled = false;
        uint64_t accept_cycle = 0;
        uint64_t response_cycle = 0;
        uint64_t snoop_cycle = 0, answer_cycle = 0;   // 0 without a snoop
        uint64_t read_cycle = 0, read_done_cycle = 0; // 0 without a memory read
        int64_t home_time = 0;
    };
    std::vector<AtomicRecord> atomics;
    int atomic_cache_writes = 0;  // flushes and evictions of the line cache
    int atomics_after_drop = 0;   // served from memory after a RAM error dropped their line
    int error_reads_taken = 0;    // failed memory reads tied to the request that used them
    bool line_cached(uint64_t line) const;
    const std::set<uint64_t>& atomic_lines() const { return atomic_lines_; }
    // An uncorrectable error planted in the line cache RAM under one word of a cached
    // line. The next cached atomic on that word finds its beat poisoned.
    void cache_ram_error(uint64_t line, int word) { cache_ram_errors_[line] = word; }

    // timeouts, resends and quarantine
    RasRegs* regs = nullptr;
    void quarantine(int agent);
    void release(int agent) { quarantined_.erase(agent); }
    bool quarantined(int agent) const { return quarantined_.count(agent) != 0; }
    // the head of the line waits for write data that will never come
    void write_data_withheld(uint64_t line);
    // the watchdog freed a tracker held for a granted credit
    void reclaim_credit(int agent, int cls);
    // retires heads whose hold or lost write ends without a port event
    void tick();
    // the response port in this cycle, with the credits the home held at its start
    void response_port(bool sent, int credits);
    // A CompAck whose wait the watchdog has recovered is unexpected when it comes. The
    // harness asks before the CompAck crosses the port, and each answer is used once.
    bool compack_recovered(int agent, int home_id);
    int resends = 0;
    int late_answers_dropped = 0;
    int lost_lines = 0;
    int poisoned_waiters = 0;
    int lost_atomics = 0;  // atomics whose recall ended with the owner quarantined

    // Cycles within which a job lost to a quarantine ends, from the nominal expiry of the
    // quarantining timeout or from the end of a memory read, write data or another
    // agent's answer that the job still waits for, as the specification's Quarantine
    // section bounds it.
    static constexpr uint64_t QUARANTINE_SETTLE_BOUND = 46;
    int rejected_requests = 0;

    // line reductions, in home_reduce.cpp
    struct ReduceRecord {
        int agent = 0;
        int txn = 0;
        uint64_t line = 0;
        int op = 0;
        bool size64 = false;
        int status = 0;
        int cause = -1;           // REDUCE_ERR_LOG cause, or -1 when it executed
        bool from_cache = false;  // the line was in the line cache when it looked up
        bool recalled = false;
        uint64_t accept_cycle = 0;
        uint64_t dbid_cycle = 0;     // 0 without a DBID
        uint64_t operand_cycle = 0;  // last operand beat in, 0 without one
        uint64_t comp_cycle = 0;
    };
    std::vector<ReduceRecord> reductions;
    // the value a plain read of the line returns now, in the home's order
    LineData expected_line(uint64_t line) { return golden_.get(line); }

    // barrier and queue-lock unit, in home_sync.cpp
    // SYNC_CANCEL as written by a test, of one word (byte address) or of every word
    void sync_cancel(bool every_word, uint64_t word_address);
    int sync_entries() const { return sync_taken(); }
    int sync_parks = 0, sync_wakes = 0, sync_not_queued = 0;
    // a cancel that met a handover and whose order the answers settled
    int sync_open_orders = 0;

private:
    enum Kind {
        K_READ_HOME,     // data from memory after any invalidations
        K_FORWARD,       // owner sends data unless it has no copy
        K_CU_COMP,       // dataless completion after invalidations
        K_WB_DBID,       // CompDBID, then write data
        K_COMP,          // plain completion (stale writeback, Evict)
        K_READ_RECALL,   // ReadNoSnp of an owned line
        K_WRITE_NOSNP,   // DBID, data, completion after data and answers
        K_ATOMIC,
        K_VICTIM         // back-invalidation of an evicted entry, no request
    };

    enum Answer { A_NONE, A_INV_ACK, A_NO_COPY, A_FWD_DONE, A_DATA, A_LOST };

    // attempts of one snoop to one agent
    struct Tries {
        int sent = 0;
        std::set<int> answered;
        Answer held = A_NONE;  // a no-data answer waiting for the earlier attempts
    };

    struct Txn {
        uint64_t serial = 0;
        Req req;
        uint64_t line = 0;
        int cls = 0;
        uint64_t accept_cycle = 0;
        uint64_t open_at_accept = 0;  // response_open_ when the port took it
        bool decided = false;
        bool misuse = false;
        bool must_retry = false;
        bool presumed_retried = false;
        bool retired_early = false;
        bool looked_up = false;
        uint64_t read_serial = 0;    // the memory read it used
        uint64_t read_floor = 0;     // its own read was issued at or after this cycle
        bool relooked = false;       // looked up again behind a victim entry

        bool events_applied = false;
        DirState state_before = DIR_I;
        AgentSet presence_before = 0;
        int owner_before = -1;

        // victim entry
        bool victim = false;
        AgentSet optional = 0;     // sharers that an Evict crossing the victim may take out
        Txn* crossing = nullptr;   // that Evict, queued behind the victim

        // broadcast set: the lookup may hit, or miss and snoop every agent
        bool bcast_open = false;
        bool broadcast = false;
        AgentSet bcast_targets = 0;


        Kind kind = K_COMP;
        int grant = GRANT_I;
        bool needs_compack = false;
        std::map<int, int> snoops;  // agent -> expected snoop
        std::set<int> snooped;
        std::map<int, Answer> answers;
        uint64_t last_answer_cycle = 0;
        bool have_dirty = false;
        DinLine dirty;
        int home_id = -1;
        uint64_t bind_cycle = 0;
        int block_id = -1;  // line block that waits for the CompAck, or -1
        uint64_t block_cycle = 0;
        bool block_owed = false;  // its tracker's home ID was reused before its completion

        bool completed = false;
        uint64_t completion_cycle = 0;
        bool dbid_seen = false;
        bool write_seen = false;
        uint64_t write_cycle = 0;
        DinLine write;
        bool compack_seen = false;
        bool compack_waiting = false;  // its data or Comp has left and no CompAck has come
        std::string row;

        // atomics
        bool amo_bad = false;       // reserved op or misaligned, touches nothing
        bool sync_parked = false;   // a Sync request that parked, answered through the table
        bool amo_cached = false;    // served by the atomic line cache
        bool amo_executed = false;
        int amo_status = STATUS_OK;
        uint64_t amo_result = 0;
        uint64_t first_snoop_cycle = 0;

        std::map<int, Tries> tries;
        uint64_t round_end[4] = {};  // when the last snoop of each attempt left
        int rounds = 0;
        bool lost_line = false;      // its owner was quarantined, at lookup or during a snoop
        bool owner_dropped = false;  // the lookup found the owner already quarantined
        bool waiter_lost = false;    // an agent it waits for was quarantined
        bool write_lost = false;     // its write data will never come
        uint64_t lost_after = 0;     // quarantine acts only after the last timeout
        bool rejected = false;       // from a quarantined agent, answered with an error
        bool expired = false;        // the last timeout ended the job
        bool settle_bounded = false; // lost while it waited, so it ends within the bound
        bool snoop_lost = false;     // a recall or forward lost a data beat or an attempt
        bool forwarded = false;      // the requester got its line from the owner
        uint64_t answered_cycle = 0; // the last answer of any attempt

        // reductions: the DBID in dbid_seen and the operand in write, write_seen, write_cycle
        uint64_t dbid_cycle = 0;
        int dbid_home_id = -1;
        bool operand_abandoned = false;  // its requester was quarantined while it waited
        bool overdue_reported = false;
        int reduce_cause = -1;
    };

    enum EventKind { EV_SNP, EV_RSP, EV_DOUT, EV_FWD_DATA, EV_SRSP, EV_DIN };

    struct Event {
        EventKind kind;
        uint64_t cycle = 0;
        Snp snp;
        Rsp rsp;
        DeliveryLine delivery;
        Srsp srsp;
        DinLine din;
    };

    struct ExpectedWrite {
        LineData data;
        LineMask strb{};
        std::string cause;
        bool any_bytes = false;  // a poisoned line whose bytes are not defined
        int loose_beat = -1;     // a beat poisoned by a RAM error, its bytes not defined
        uint64_t tag = 0;        // the golden bytes that this write defines when seen
        uint64_t not_before = 0;  // a write of a lost line waits for the last timeout
        uint64_t due = 0;         // and one of a job lost to a quarantine comes by then
        bool keep_value = false;  // any_bytes, but a requester holds the line's value
    };

    // the memory read of a request, by the poison merge rule
    struct ReadOutcome {
        bool error = false;
        std::array<bool, BEATS> poison{};
    };

    // the line's value after each atomic executed on it in the line cache
    struct Version {
        uint64_t serial = 0;
        uint64_t accept_cycle = 0;
        uint64_t completion_cycle = 0;  // 0 until the completion is seen
        LineData value;
    };

    struct MemRead {
        uint64_t serial = 0;
        uint64_t issue = 0;
        uint64_t done = 0;
        bool error = false;
        uint64_t user = 0;  // serial of the request whose data came from it
    };

    struct LineRec {
        DirState state = DIR_I;
        AgentSet presence = 0;
        bool coarse = false;  // lhn128 group vector
        int owner = -1;
        std::deque<Txn*> order;
        std::deque<Event> events;
        std::deque<ExpectedWrite> expected_writes;
        std::deque<MemWrite> seen_writes;

        uint64_t address = 0;

        // atomic line cache
        bool cached = false;
        bool flush_due = false;     // a non-atomic head found the line cached
        LineData flush_value;
        std::deque<MemWrite> exits; // evictions waiting for their value check
        uint64_t last_install_accept = 0;  // last atomic that left the line cached
        uint64_t reinstall_read = 0;       // read of an atomic that cached the line after an eviction
        bool cache_may_write = false;      // an atomic cached the line since its last cache write
        std::deque<Version> versions;
        std::deque<MemRead> reads;
        // A RAM error closes a cached line. Atomics already in the operation queue
        // finish in the cache, and the rest are served from memory after the drop.
        bool closing = false;
        uint64_t closed_cycle = 0;      // response of the atomic that found the error
        int closed_beat = -1;           // the beat the error poisoned
        uint64_t closed_tag = 0;        // its bytes, defined by the drop write
        uint64_t last_served_read = 0;  // memory read of the last atomic served from memory
        // A lost line was written whole with poison, so its poisoned beats hold bytes that
        // no request defined.
        bool lost_bytes = false;
    };

    using Key = std::pair<int, int>;

    LineRec& rec(uint64_t line) {
        LineRec& entry = lines_[line];
        entry.address = line;
        return entry;
    }
    void drain(uint64_t line);
    enum Decision { D_DECIDED, D_GONE, D_WAIT };
    Decision decide_head(LineRec& rec);
    void lookup(LineRec& rec, Txn& txn);
    void apply(LineRec& rec, Txn& txn, const Event& event);
    void apply_snp(Txn& txn, const Snp& snp, uint64_t cycle);
    void apply_rsp(Txn& txn, const Rsp& rsp, uint64_t cycle);
    void apply_data(Txn& txn, const DeliveryLine& delivery, bool from_home, uint64_t cycle);
    void apply_srsp(Txn& txn, const Srsp& srsp, uint64_t cycle);
    void apply_din(Txn& txn, const DinLine& din, uint64_t cycle);
    void bind_home_id(Txn& txn, int home_id, const char* where, uint64_t cycle);
    bool answers_done(const Txn& txn) const;
    bool retire_ready(const Txn& txn) const;
    bool only_completion_missing(const Txn& txn) const;
    void complete_late(Txn* txn, const Event& event);
    void retire(LineRec& rec, Txn* txn);
    void match_writes(uint64_t line);
    void expect_write(LineRec& line, ExpectedWrite write);

    // victim entries and broadcast lookups
    bool victim_at_front(LineRec& line);
    bool before_snoop(LineRec& line, Txn& txn, const Snp& snp, uint64_t cycle);
    bool crossing_completion(LineRec& line);
    void start_victim(LineRec& line, const Snp& snp, Txn* behind);
    void undo_lookup(LineRec& line, Txn& txn);
    void open_broadcast(const LineRec& line, Txn& txn);
    bool broadcast_snoop(LineRec& line, Txn& txn, const Snp& snp, uint64_t cycle);
    void settle_broadcast(LineRec& line, Txn& txn, bool broadcast);
    void retire_victim(LineRec& line, Txn* txn);
    bool lost_victim(LineRec& line);
    void enqueue(uint64_t line, const Event& event);
    std::string name(const Txn& txn) const;

    // atomics, in home_atomic.cpp
    void lookup_atomic(LineRec& line, Txn& txn, std::string& row);
    void begin_flush(LineRec& line, const Txn& txn);
    bool same_as_cache(const MemWrite& write, const LineData& value) const;
    void execute_atomic(LineRec& line, Txn& txn, uint64_t end_cycle = 0);
    const MemRead* take_read(LineRec& line, Txn& txn, uint64_t end_cycle);
    ReadOutcome read_outcome(LineRec& line, Txn& txn, uint64_t end_cycle);
    bool error_read_open(const LineRec& line) const;
    void expect_read_poison(LineRec& line, Txn& txn, const DeliveryLine& delivery,
                            uint64_t cycle);
    void atomic_response(Txn& txn, const Rsp& rsp, uint64_t cycle);
    bool absorb_cache_write(LineRec& line);
    void take_dropped_bytes(LineRec& line, const MemWrite& write);
    void take_drop_before(LineRec& line, uint64_t read_cycle);
    void settle_exits(LineRec& line);
    void defer_behind_atomic(uint64_t line, int agent, int txn);
    void atomic_final_check();
    void expect_merged_write(LineRec& line, Txn& txn, const LineData& value,
                             const std::array<bool, BEATS>& poison, const ReadOutcome& read);

    // line reductions, in home_reduce.cpp
    std::map<int, Txn*> reduce_by_home_id_;  // reductions that hold a DBID, by its home ID
    void reduce_dbid(Txn& txn, const Rsp& rsp);
    bool reduce_operand(const DinLine& din);
    void execute_reduce(LineRec& line, Txn& txn, uint64_t end_cycle);
    void reduce_error(const Txn& txn, int cause);
    void reduce_record(const Txn& txn, uint64_t cycle);
    void reduce_retire(const Txn& txn);
    void reduce_tick();
    bool malformed_overtakes(LineRec& line);

    // the waiter table, in home_sync.cpp
    struct SyncAnswer {
        int status = STATUS_OK;
        uint64_t result = 0;
    };
    struct SyncWaiter {
        int agent = 0;
        int txn = 0;
        uint64_t word = 0;      // byte address
        uint64_t line = 0;
        uint64_t order = 0;     // park order over the whole table
        uint64_t found = 0;     // the word when it parked
        bool lock = false;
        int holder = -1;        // recorded holder of a lock waiter
        bool ready = false;     // its answer is due
        uint64_t ready_cycle = 0;
        bool left = false;      // egress has taken its answer, which may still be held
        uint64_t left_cycle = 0;
        SyncAnswer answer;
        int counter = -1;       // counted when the answer is taken, or -1
        bool handed = false;    // handed the lock by a LockRelease
        // The other order of a cancel and a handover on its word, taken when the
        // answer shows it: the answer and the word the line then holds.
        bool alternative = false;
        SyncAnswer other;
        uint64_t other_word = 0;
        int other_counter = -1;
    };
    struct SyncPlan {
        int status = STATUS_OK;
        bool done = false;
        bool park = false;
        bool writes = false;
        uint64_t value = 0;
        bool handover = false;   // to the head waiter of the word
        bool wake_all = false;   // barrier completion
        bool poison_waiters = false;
        int cause = -1;          // SYNC_ERR_LOG cause, or -1
        int holder = -1;         // recorded with a parked lock waiter
    };
    struct SyncCancelRecord {
        uint64_t cycle = 0;
        bool every_word = false;
        uint64_t word = 0;
        std::vector<uint64_t> removed;  // park order of the waiters it answered
    };
    std::deque<SyncWaiter> sync_table_;
    std::vector<std::pair<Rsp, uint64_t>> sync_early_;  // answers before the model woke them
    std::set<uint64_t> sync_lines_;
    std::vector<SyncCancelRecord> sync_cancels_;
    std::set<int> sync_quarantine_applied_;
    uint64_t sync_order_ = 0;
    bool sync_full_forced_ = false;
    // cycles in which the response channel could have carried a Retry and carried nothing
    uint64_t response_open_ = 0;
    bool sync_quarantined(int agent, uint64_t cycle) const;
    void sync_apply_quarantines(uint64_t cycle);
    void sync_quarantine(int agent);
    bool sync_accepted(LineRec& line, Txn& txn);
    void sync_progress(LineRec& line, Txn& txn);
    bool sync_response(Txn& txn, const Rsp& rsp, uint64_t cycle);
    bool sync_answer(const Rsp& rsp, uint64_t cycle);
    bool sync_poison_peek(LineRec& line, const Txn& txn);
    SyncPlan plan_sync(const Txn& txn, uint64_t old, uint64_t cycle) const;
    AmoOutcome execute_sync(LineRec& line, Txn& txn, uint64_t old, uint64_t cycle);
    void sync_poisoned(LineRec& line, Txn& txn, uint64_t cycle);
    // `waker` is the Sync request whose execution makes the answer, or null
    void sync_wake(SyncWaiter& waiter, int status, bool done, int counter, uint64_t cycle,
                   const Txn* waker = nullptr);
    void sync_poison_word(uint64_t word, uint64_t cycle, const Txn* waker = nullptr);
    void sync_occupancy();
    void sync_settle_early();
    bool sync_line_open(uint64_t address, uint64_t cycle);
    int sync_taken(uint64_t cycle = ~0ull) const;
    void sync_tick();
    void sync_reset();
    bool sync_idle() const;
    void sync_final_check();

    Report& report_;
    Golden& golden_;
    const uint64_t& now_;
    uint64_t serial_ = 0;
    std::vector<std::unique_ptr<Txn>> victim_entries_;
    std::set<int> broadcast_sets_;
    bool global_broadcast_ = false;

    std::map<uint64_t, LineRec> lines_;
    std::map<Key, std::unique_ptr<Txn>> by_key_;
    std::map<int, Txn*> by_home_id_;
    // Holds of each line block home ID by the cycle of the first message that carried
    // it. Events held behind an undecided head on one line are applied after later
    // events of other lines, so holds are checked by cycle, not in the order applied.
    struct BlockHold {
        Txn* txn = nullptr;  // while the CompAck is outstanding
        std::string name;
        bool acked = false;
        uint64_t ack_cycle = 0;
    };
    std::map<int, std::map<uint64_t, BlockHold>> block_holds_;
    bool bind_line_block(Txn& txn, int home_id, const char* where, uint64_t cycle);
    void free_line_block(Txn& txn, uint64_t cycle);

    // CompAck waits, ended by the CompAck, a quarantine of the requester or the watchdog
    std::set<Txn*> compack_waits_;
    std::multiset<std::pair<int, int>> recovered_compacks_;  // (agent, home ID carried)
    void begin_compack_wait(Txn& txn);
    void end_compack_wait(Txn& txn);
    void release_compack(Txn& txn, uint64_t cycle);
    void recover_compack(Txn& txn, uint64_t cycle);
    bool watchdog_may_act(const Txn& txn, uint64_t cycle) const;
    int carried_home_id(const Txn& txn) const {
        return txn.block_id >= 0 ? txn.block_id : txn.home_id;
    }
    std::set<Key> dropped_keys_;
    std::set<int> quarantined_;
    std::map<int, uint64_t> quarantine_cycle_;
    std::map<int, uint64_t> quarantine_effect_;  // earliest cycle the home can act on it
    uint64_t quarantine_takes_effect(int agent) const;
    uint64_t quarantine_effect(int agent) const;
    bool resent_before_quarantine(const Txn& txn, const Snp& snp, uint64_t cycle) const;
    // attempts left unanswered when their tracker retired: (home ID, agent, attempt)
    std::multiset<std::tuple<int, int, int>> orphans_;
    // resends that a quarantine may have caught waiting for a snoop credit: (home ID,
    // line, agent, attempt)
    std::set<std::tuple<int, uint64_t, int, int>> stale_resends_;
    std::set<uint64_t> watch_;

    RasRegs& ras();
    void expire_holds(Txn& txn);
    bool holding(const Txn& txn) const;
    bool every_attempt_answered(const Txn& txn) const;
    uint64_t hold_until(const Txn& txn) const;
    int expiries_before(const Txn& txn, uint64_t cycle) const;
    void settle(Txn& txn, int agent, Answer answer, uint64_t cycle);
    void check_lost_timing(const Txn& txn, uint64_t cycle, const char* what);
    uint64_t settle_due(const Txn& txn, uint64_t cycle) const;
    void lost_atomic(LineRec& line, Txn& txn, uint64_t end_cycle);
    // a WriteNoSnp whose recall is marked lost, not one whose lookup dropped the owner
    static bool recall_lost(const Txn& txn) {
        return txn.kind == K_WRITE_NOSNP && txn.lost_line && !txn.owner_dropped;
    }
    void mark_lost(Txn& txn, int agent);
    void lose_snoop(Txn& txn, int agent, uint64_t cycle);
    void count_resends(Txn& txn);

    std::set<uint64_t> atomic_lines_;
    std::map<uint64_t, int> cache_ram_errors_;  // line -> word, until an atomic reads it

    int owed_[AGENTS][2] = {};
    int granted_[AGENTS][2] = {};
    // read grants passed out while a writeback credit stays owed
    int read_grants_over_writeback_ = 0;
};

}  // namespace lhn
