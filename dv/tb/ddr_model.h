// AXI4 memory model behind the home
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <unordered_map>
#include <vector>

#include "common.h"

namespace lhn {

// home outputs, sampled before the clock edge
struct AxiFromHome {
    int awid = 0;
    uint64_t awaddr = 0;
    int awlen = 0, awsize = 0, awburst = 0;
    bool awvalid = false;
    Beat wdata{};
    uint32_t wstrb = 0;
    bool wlast = false, wuser = false, wvalid = false;
    bool bready = false;
    int arid = 0;
    uint64_t araddr = 0;
    int arlen = 0, arsize = 0, arburst = 0;
    bool arvalid = false;
    bool rready = false;
};

// home inputs, driven by the model
struct AxiToHome {
    bool awready = false, wready = false, arready = false;
    int bid = 0, bresp = 0;
    bool bvalid = false;
    int rid = 0, rresp = 0;
    Beat rdata{};
    bool rlast = false, ruser = false, rvalid = false;
};

struct DdrConfig {
    int latency = 40;
    int jitter = 0;           // extra random cycles per transaction, reorders across IDs
    double aw_stall = 0.0;    // probability that a ready or valid is held low in a cycle
    double w_stall = 0.0;
    double ar_stall = 0.0;
    double r_stall = 0.0;
    double b_stall = 0.0;
    double read_error = 0.0;  // per read burst
    double write_error = 0.0; // per write burst
};

// Read queueing inside the model, summed since the last clear: the wait of a read that
// is due (its latency has passed) until its burst starts, the time from burst start to
// its last beat taken, and the cycles in which R is shown without RREADY.
struct DdrReadStats {
    uint64_t reads = 0;
    uint64_t due_wait = 0;
    uint64_t burst = 0;
    uint64_t issue_to_last = 0;
    uint64_t r_valid_cycles = 0;
    uint64_t r_refused_cycles = 0;
    uint64_t due_queue = 0;  // reads due and waiting, summed over cycles
    uint64_t cycles = 0;
    std::vector<uint64_t> due_waits;
    void clear() { *this = DdrReadStats{}; }
};

extern DdrReadStats ddr_read_stats;

class Ddr {
public:
    Ddr(Report& report, Rng& rng, const uint64_t& now) : report_(report), rng_(rng), now_(now) {}

    DdrConfig config;

    // hooks toward the scoreboard and golden values
    std::function<void(const MemWrite&)> on_write;
    std::function<void(uint64_t line, int beat_mask, int resp)> on_read_error;
    // read address taken, and last read beat taken
    std::function<void(uint64_t line)> on_read;
    std::function<void(uint64_t line)> on_read_done;
    std::function<void(uint64_t line, int resp)> on_write_error;  // at the B response
    // both sides of the port in every cycle, before the handshakes are applied
    std::function<void(const AxiFromHome& in, const AxiToHome& out)> on_sample;

    // Every read burst has a serial number, from its address to its last beat, so that
    // the hooks can name the read: the newest address taken, and the burst on R.
    uint64_t newest_read() const { return read_serial_; }
    uint64_t current_read() const { return r_serial_; }

    // forced errors for directed tests: next read (or write) of a line gets this response
    void force_read_error(uint64_t line, int resp, int beat_mask) {
        forced_read_[line] = {resp, beat_mask};
    }
    void force_write_error(uint64_t line, int resp) { forced_write_[line] = resp; }

    AxiToHome drive();
    void sample(const AxiFromHome& in, const AxiToHome& out);
    void update();
    void reset();

    bool idle() const;
    LineData read_line(uint64_t line) const;
    void write_line(uint64_t line, const LineData& data) { memory_[line] = data; }
    const std::unordered_map<uint64_t, LineData>& contents() const { return memory_; }

    int reads_done = 0;
    int writes_done = 0;
    int read_errors = 0;
    int write_errors = 0;
    int max_reads_outstanding = 0;
    int max_writes_outstanding = 0;

private:
    struct ReadTxn {
        int id;
        uint64_t line;
        uint64_t ready_at;
        uint64_t issued;
    };
    struct WriteAddr {
        int id;
        uint64_t line;
    };
    struct WriteTxn {
        int id;
        uint64_t line;
        LineData data;
        LineMask strb;
        uint64_t ready_at;
        int resp;
    };
    struct ForcedError {
        int resp;
        int beat_mask;
    };

    void check_burst(const char* channel, uint64_t addr, int len, int size, int burst);
    void start_read_burst();
    void start_write_response();

    Report& report_;
    Rng& rng_;
    const uint64_t& now_;

    std::unordered_map<uint64_t, LineData> memory_;
    std::map<uint64_t, ForcedError> forced_read_;
    std::map<uint64_t, int> forced_write_;

    // per-ID queues keep the in-order rule inside one ID
    std::map<int, std::deque<ReadTxn>> reads_;
    std::map<int, std::deque<uint64_t>> read_serials_;
    uint64_t read_serial_ = 0;
    uint64_t r_serial_ = 0;
    std::map<int, std::deque<WriteTxn>> writes_;
    std::deque<WriteAddr> write_addrs_;
    std::deque<std::pair<Beat, std::pair<uint32_t, bool>>> write_beats_;
    std::deque<bool> write_lasts_;
    int reads_outstanding_ = 0;
    int writes_outstanding_ = 0;
    std::multimap<uint64_t, int> writes_in_flight_;  // line -> AWID, until B

    // current R burst
    bool r_active_ = false;
    int r_id_ = 0;
    uint64_t r_line_ = 0;
    int r_beat_ = 0;
    uint64_t r_issued_ = 0, r_started_ = 0;
    LineData r_data_;
    int r_resp_[BEATS] = {0, 0};

    // current B
    bool b_active_ = false;
    WriteTxn b_txn_{};

    // this cycle's stall decisions and handshakes
    bool aw_ready_ = false, w_ready_ = false, ar_ready_ = false;
    bool r_hold_ = false, b_hold_ = false;
    bool r_shown_ = false, b_shown_ = false;
    bool aw_fire_ = false, w_fire_ = false, ar_fire_ = false, r_fire_ = false, b_fire_ = false;
    AxiFromHome in_;
};

}  // namespace lhn
