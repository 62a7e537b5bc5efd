// Top-level environment around lhn_top
#pragma once

#include <functional>
#include <memory>
#include <queue>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "agent.h"
#include "common.h"
#include "ddr_model.h"
#include "home_model.h"
#include "ras_regs.h"

class Vlhn_top;
class VerilatedContext;

namespace lhn {

struct TestAbort : std::runtime_error {
    using std::runtime_error::runtime_error;
};

// Credits of one output channel, as the receiver holds them.
struct Fabric {
    const char* name = "";
    int initial = 0;
    int available = 0;         // credits the home holds
    std::multiset<uint64_t> due;  // cycles at which consumed credits go back
    int return_min = 1, return_max = 1;
    double withhold_chance = 0.0;  // chance per cycle of starting a withheld stretch
    int withhold_min = 20, withhold_max = 200;
    uint64_t withheld_until = 0;
    bool pulse = false;
    uint64_t sent = 0;
    uint64_t zero_credit_cycles = 0;

    void reset() {
        available = initial;
        due.clear();
        withheld_until = 0;
        pulse = false;
    }
};

struct Apb {
    enum Phase { IDLE, SETUP, ACCESS };
    struct Op {
        bool write = false;
        int addr = 0;
        uint32_t data = 0;
        uint32_t strb = 0xf;
        int prot = 0;
        bool slverr = false;  // as completed
    };
    Phase phase = IDLE;
    std::deque<Op> queue;
    Op current;
    uint64_t started = 0;
    int done = 0;
    std::vector<uint32_t> read_data;
    int slverr = 0;
    std::vector<Op> log;  // completed accesses, reads with their data
};

class Env {
public:
    Env(Vlhn_top* top, VerilatedContext* context, uint64_t seed);
    ~Env();

    uint64_t now = 0;
    uint64_t budget = 100000;  // watchdog
    Report report;
    Rng rng;
    Golden golden;
    HomeModel model;
    Ddr ddr;
    std::vector<std::unique_ptr<Agent>> agents;
    Fabric rsp_fabric, snp_fabric, dout_fabric;
    Apb apb;
    RasRegs regs;
    bool irq = false;

    Agent& agent(int index) { return *agents.at(index); }

    // run control
    void cycle();
    void run(uint64_t cycles);
    void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
    void reset_dut(int cycles = 8, bool wait_init = true);
    void wait_init();
    void quiesce(uint64_t limit = 60000);
    void final_checks();

    // per-test settings
    void set_backpressure(double withhold_chance, int return_max);
    void set_axi_stalls(double chance);
    bool check_irq = true;
    bool random_arbitration = true;
    bool profile = false;  // workloads print where their time goes
    std::function<void()> on_cycle;
    std::function<void(const Snp&)> on_snoop;

    // reset and init observations
    bool in_reset = true;
    uint64_t reset_release_cycle = 0;
    uint64_t init_done_cycle = 0;
    bool init_done = false;
    uint64_t last_progress = 0;
    uint64_t req_ready_low_after_init = 0;
    uint64_t req_accepts = 0;
    uint64_t snoop_count = 0;
    uint64_t dout_lines = 0;
    uint64_t rsp_count = 0;

    // services for the agents
    void schedule_forward(int target, const DeliveryLine& delivery, uint64_t line, int delay);
    void touch(uint64_t line) { touched_.insert(line); }
    // moved by every request accepted on the line and every line or completion handed to
    // an agent, so that an agent can tell two jobs of one home ID apart
    uint64_t line_epoch(uint64_t line) const {
        auto it = line_epochs_.find(line);
        return it == line_epochs_.end() ? 0 : it->second;
    }
    void advance_epoch(uint64_t line) { ++line_epochs_[line]; }

    // APB access driven from the next cycle on
    void apb_read(int addr) { apb.queue.push_back({false, addr, 0}); }
    void apb_write(int addr, uint32_t data) { apb.queue.push_back({true, addr, data}); }
    void apb_access(const Apb::Op& op) { apb.queue.push_back(op); }

private:
    struct Forward {
        uint64_t at;
        uint64_t order;
        int target;
        DeliveryLine delivery;
        uint64_t line;
        bool operator>(const Forward& other) const {
            return at != other.at ? at > other.at : order > other.order;
        }
    };

    void drive();
    void drive_req();
    void drive_srsp();
    void drive_din();
    void drive_credits(Fabric& fabric, uint8_t& pin);
    void drive_apb();
    void sample();
    void process();
    void consume_credit(Fabric& fabric);
    void settle_credits(Fabric& fabric);
    void check_invariants();
    void check_presence(uint64_t line);
    void reset_models();
    void diagnose(const char* why);

    Vlhn_top* top_;
    VerilatedContext* context_;

    // what is on the input channels this cycle
    int req_agent_ = -1;
    int srsp_agent_ = -1;
    int srsp_index_ = -1;
    int din_agent_ = -1;
    int din_index_ = -1;
    int req_rr_ = 0, srsp_rr_ = 0, din_rr_ = 0;

    // sampled this cycle
    bool req_fire_ = false, srsp_fire_ = false, din_fire_ = false;
    bool rsp_seen_ = false, snp_seen_ = false, dout_seen_ = false;
    RspMsg rsp_msg_;
    SnpMsg snp_msg_;
    DoutMsg dout_msg_;
    AxiToHome axi_out_;
    bool apb_ready_ = false;
    uint32_t apb_rdata_ = 0;
    bool apb_slverr_ = false;

    // an open data-out line
    bool dout_open_ = false;
    uint64_t dout_open_cycle_ = 0;
    Dout dout_first_;

    std::priority_queue<Forward, std::vector<Forward>, std::greater<Forward>> forwards_;
    uint64_t forward_order_ = 0;
    std::set<uint64_t> touched_;
    std::unordered_map<uint64_t, uint64_t> line_epochs_;
    // the last stretch without snoop credit, kept for a few cycles after a credit returns
    uint64_t snoop_stall_from_ = 0;
    uint64_t snoop_credit_back_ = 0;
    int req_low_idle_ = 0;
    bool first_ready_missing_ = false;
    bool powered_up_ = false;
};

}  // namespace lhn
