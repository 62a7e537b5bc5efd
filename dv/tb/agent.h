// Requester models for the 36 agents
#pragma once

#include <deque>
#include <map>
#include <tuple>
#include <unordered_map>
#include <vector>

#include "answer_faults.h"
#include "common.h"
#include "home_model.h"

namespace lhn {

class Env;

struct OutReq {
    ReqMsg msg;
    ReqMeta meta;
    int handle = -1;
    uint64_t ready_at = 0;
};

struct OutSrsp {
    SrspMsg msg;
    uint64_t line = 0;
    bool expected = true;
    uint64_t ready_at = 0;
    int handle = -1;  // request whose CompAck this is
};

struct OutDin {
    std::array<DinMsg, BEATS> beats;
    std::array<bool, BEATS> bad_payload{};
    std::array<bool, BEATS> header_dropped{};  // seen at the port with a header parity error
    uint64_t line = 0;
    bool expected = true;
    uint64_t ready_at = 0;
    int next_beat = 0;
    int beats_to_send = BEATS;  // beats past this are withheld
    int handle = -1;            // request whose write data this is
    bool abandoned = false;     // its reduction has ended, so the withheld beats never go
};

// Line reductions. issue(REQ_REDUCE, line, options) sends a ReduceLine with amo_op,
// amo_size64, posted (set it, steps::reduce does) and offset (nonzero for a misaligned
// one). When the DBID comes the agent sends operand_line as two write-data beats to its
// home ID, under operand_mask and with the beat poison in operand_line.poison, after
// operand_delay cycles. Beats past operand_beats are never sent, so 0 withholds the whole
// operand and 1 sends beat 0 alone. write_bad_payload breaks the payload parity of a beat.
// The Comp ends the request: its status is in Request::status and the DBIDs and Comps
// it got in dbids and comps. The agent reports a second DBID or Comp, a result other than
// 0, and a Comp with status OK before its operand left. Operand beats still queued at
// the Comp are sent later as unexpected write data. The model's value of a line is
// HomeModel::expected_line, and steps::read_line reads it back with a ReadNoSnp.
struct IssueOptions {
    bool bad_payload = false;     // payload parity error, must be retried
    bool claim_credit = false;    // credit_used without a grant
    uint64_t not_before = 0;      // hold in the agent until this cycle
    // non-coherent write data
    bool given_data = false;
    LineData data;
    LineMask mask{};
    // payload parity error on write-data beats (the beat is poisoned)
    std::array<bool, BEATS> write_bad_payload{};
    // atomics
    int amo_op = AMO_ADD;
    uint64_t operand = 0;
    int offset = 0;
    bool amo_size64 = true;
    bool posted = false;
    uint64_t compare = 0;
    // line reductions, with amo_op, amo_size64, posted and offset as above
    LineData operand_line;       // poison per beat in operand_line.poison
    LineMask operand_mask{};
    uint64_t operand_delay = 0;  // cycles from the DBID to the first operand beat
    int operand_beats = BEATS;   // beats past this are never sent
};

struct Traffic {
    bool enabled = false;
    double rate = 0.2;           // chance per cycle of trying a new action
    int max_outstanding = 4;
    const std::vector<uint64_t>* lines = nullptr;
    const std::vector<uint64_t>* hot = nullptr;
    double hot_share = 0.2;
    int capacity = 64;           // lines held before the L2 prefers to give some up
    double write_share = 0.5;    // non-coherent agents
    bool reads_only = false;     // non-coherent agents
    double atomic_share = 0.0;   // chance that an action is an atomic
    const std::vector<uint64_t>* atomic_lines = nullptr;  // atomics go here when set
    double bad_atomic_share = 0.0;  // reserved op or misaligned address
};

class Agent {
public:
    enum State { I, S, E, M };

    struct CacheLine {
        State state = I;
        LineData data;
        LineMask dirty{};
    };

    enum Stage { QUEUED, WAIT_RSP, RETRIED, WAIT_COMP, WAIT_ACK, DONE };

    struct Request {
        int handle = -1;
        int op = 0;
        uint64_t line = 0;
        int txn = 0;
        int cls = 0;
        Stage stage = QUEUED;
        IssueOptions options;
        LineData data;
        LineMask mask{};
        uint64_t issue_cycle = 0;
        uint64_t accept_cycle = 0;
        uint64_t done_cycle = 0;
        uint64_t data_cycle = 0;
        int retries = 0;
        int home_id = -1;
        int status = 0;
        int last_rsp = -1;
        int grant = -1;
        LineData received;
        bool got_data = false;
        uint64_t result = 0;
        // reductions
        int dbids = 0;
        uint64_t dbid_cycle = 0;
        int dbid_home_id = -1;
        int comps = 0;
    };

    Agent(Env& env, int id);

    const int id;
    const bool coherent;

    // stimulus
    int issue(int op, uint64_t line, const IssueOptions& options = {});
    void issue_dropped(int op, uint64_t line, bool bad_header);
    void store(uint64_t line, int offset, const std::vector<uint8_t>& bytes);
    void store_random(uint64_t line);
    void poison_copy(uint64_t line, int beat);
    void forget(uint64_t line);
    void send_bogus_srsp(int op, int owner, int attempt, uint64_t line, bool bad_parity);
    void send_bogus_din(int kind, int owner, int attempt, uint64_t line, bool bad_header);
    // keep granted credits unspent until released, so a retried request waits
    void hold_resends(bool hold);

    bool busy(uint64_t line) const { return by_line_.count(line) != 0; }
    bool done(int handle) const;
    bool accepted(int handle) const;
    const Request& request(int handle) const { return requests_.at(handle); }
    int outstanding() const { return static_cast<int>(by_line_.size()); }
    State state(uint64_t line) const;
    const CacheLine* copy(uint64_t line) const;
    bool idle() const;
    // Sync requests accepted and not yet answered, parked or still on their way
    int parked_syncs() const;

    // answer timing, in cycles
    int snoop_delay_min = 0, snoop_delay_max = 4;
    int forward_delay_min = 0, forward_delay_max = 4;
    int ack_delay_min = 0, ack_delay_max = 2;
    std::map<uint64_t, int> snoop_delay_for_line;
    std::map<uint64_t, int> forward_delay_for_line;
    // corrupted copies of snoop answers next to the real ones (must be dropped)
    bool corrupt_answer_copies = false;

    // lost and delayed answers, and quarantine after the last attempt is lost
    AnswerFaults faults;
    bool quarantined = false;
    uint64_t quarantine_cycle = 0;
    void quarantine();
    void release_quarantine() { quarantined = false; }
    void drop_withheld_data();
    void spend_ignored_grant(int cls);
    std::vector<std::pair<uint64_t, Snp>> held_snoops;

    Traffic traffic;

    // queues the channel drivers take from
    std::deque<OutReq> req_out;
    std::vector<OutSrsp> srsp_out;
    std::vector<OutDin> din_out;

    // from the channels
    void on_req_accepted(const OutReq& out);
    void on_rsp(const Rsp& rsp);
    void receive_snoop(const Snp& snp);
    void on_snp(const Snp& snp);
    void on_data(const DeliveryLine& delivery, bool from_home);
    void on_srsp_sent(const OutSrsp& out);

    void tick();
    void reset();

    std::vector<Snp> snoops_seen;

    // every snoop as it left the home, before the mesh holds or loses it
    struct Arrival {
        uint64_t cycle = 0;
        Snp snp;
    };
    std::vector<Arrival> snoops_received;
    int snoops_received_since(uint64_t cycle, uint64_t line, int owner, int attempt) const;

    // snoop answers and CompAcks as they crossed the port, with the line they were for
    struct SentAnswer {
        uint64_t cycle = 0;
        uint64_t line = 0;
        Srsp srsp;
    };
    std::vector<SentAnswer> answers_sent;

    // statistics
    int retries = 0;
    int completed = 0;

private:
    Request* by_txn(int txn, const char* what);
    int allocate_txn();
    void release(Request& request);
    void present(Request& request, bool credit_used);
    void answer(const Snp& snp, int op);
    void lose_answer(const Snp& snp);
    void answer_data(const Snp& snp, int kind, const CacheLine& line);
    void send_write_data(Request& request);
    void send_operand(Request& request);
    void end_reduction(Request& request, const Rsp& rsp);
    void queue_compack(Request& request);
    void use_grants(int cls);
    void set_state(uint64_t line, State state);
    void generate();
    void generate_coherent(uint64_t line);
    void generate_noncoherent(uint64_t line);
    void generate_atomic(uint64_t line);
    int delay(int low, int high);

    Env& env_;
    std::unordered_map<uint64_t, CacheLine> cache_;
    std::map<int, Request> requests_;
    std::map<int, int> by_txn_;
    std::map<uint64_t, int> by_line_;
    std::deque<int> retried_[2];
    int spare_grants_[2] = {0, 0};
    bool hold_resends_ = false;
    std::vector<int> free_txns_;
    int next_handle_ = 0;
    int held_lines_ = 0;
    // line epoch of the last snoop per home ID, line and attempt
    std::map<std::tuple<int, uint64_t, int>, uint64_t> snoop_epochs_;
};

const char* state_name(Agent::State state);

}  // namespace lhn
