#include "ddr_model.h"

namespace lhn {

DdrReadStats ddr_read_stats;

namespace {
constexpr int AXI_BURST_INCR = 1;
constexpr int AXI_SIZE_32B = 5;
constexpr int AXI_RESP_OKAY = 0;
constexpr int AXI_RESP_SLVERR = 2;
constexpr int AXI_RESP_DECERR = 3;
}  // namespace

void Ddr::reset() {
    memory_.clear();
    forced_read_.clear();
    forced_write_.clear();
    reads_.clear();
    read_serials_.clear();
    writes_.clear();
    write_addrs_.clear();
    write_beats_.clear();
    write_lasts_.clear();
    reads_outstanding_ = 0;
    writes_outstanding_ = 0;
    writes_in_flight_.clear();
    r_active_ = false;
    b_active_ = false;
    r_shown_ = false;
    b_shown_ = false;
}

bool Ddr::idle() const {
    return reads_outstanding_ == 0 && writes_outstanding_ == 0 && write_addrs_.empty() &&
           write_beats_.empty() && !r_active_ && !b_active_;
}

LineData Ddr::read_line(uint64_t line) const {
    auto it = memory_.find(line);
    return it == memory_.end() ? pattern_line(line) : it->second;
}

AxiToHome Ddr::drive() {
    AxiToHome out;
    if (!r_active_) start_read_burst();
    if (!b_active_) start_write_response();

    aw_ready_ = !rng_.chance(config.aw_stall);
    w_ready_ = !rng_.chance(config.w_stall);
    ar_ready_ = !rng_.chance(config.ar_stall);
    // a valid once shown stays up until its handshake
    r_hold_ = !r_shown_ && rng_.chance(config.r_stall);
    b_hold_ = !b_shown_ && rng_.chance(config.b_stall);

    out.awready = aw_ready_;
    out.wready = w_ready_;
    out.arready = ar_ready_;

    if (r_active_ && !r_hold_) {
        out.rvalid = true;
        out.rid = r_id_;
        out.rdata = r_data_.beat(r_beat_);
        out.rresp = r_resp_[r_beat_];
        out.ruser = r_data_.poison[r_beat_];
        out.rlast = r_beat_ == BEATS - 1;
    }
    if (b_active_ && !b_hold_) {
        out.bvalid = true;
        out.bid = b_txn_.id;
        out.bresp = b_txn_.resp;
    }
    return out;
}

void Ddr::start_read_burst() {
    std::vector<int> candidates;
    for (auto& [id, queue] : reads_)
        if (!queue.empty() && queue.front().ready_at <= now_) candidates.push_back(id);
    if (candidates.empty()) return;

    const int id = rng_.pick(candidates);
    ReadTxn txn = reads_[id].front();
    reads_[id].pop_front();
    ddr_read_stats.due_wait += now_ - txn.ready_at;
    ddr_read_stats.due_waits.push_back(now_ - txn.ready_at);
    r_issued_ = txn.issued;
    r_started_ = now_;
    r_active_ = true;
    r_id_ = id;
    r_line_ = txn.line;
    r_serial_ = read_serials_[id].front();
    read_serials_[id].pop_front();
    r_beat_ = 0;
    r_data_ = read_line(txn.line);
    r_resp_[0] = r_resp_[1] = AXI_RESP_OKAY;

    int error_beats = 0;
    int resp = AXI_RESP_OKAY;
    auto forced = forced_read_.find(txn.line);
    if (forced != forced_read_.end()) {
        resp = forced->second.resp;
        error_beats = forced->second.beat_mask;
        forced_read_.erase(forced);
    } else if (rng_.chance(config.read_error)) {
        resp = rng_.chance(0.5) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        error_beats = rng_.range(1, 3);
    }
    if (error_beats) {
        for (int beat = 0; beat < BEATS; ++beat)
            if ((error_beats >> beat) & 1) r_resp_[beat] = resp;
        ++read_errors;
        if (on_read_error) on_read_error(txn.line, error_beats, resp);
    }
}

void Ddr::start_write_response() {
    std::vector<int> candidates;
    for (auto& [id, queue] : writes_)
        if (!queue.empty() && queue.front().ready_at <= now_) candidates.push_back(id);
    if (candidates.empty()) return;

    const int id = rng_.pick(candidates);
    b_txn_ = writes_[id].front();
    writes_[id].pop_front();
    b_active_ = true;
}

void Ddr::check_burst(const char* channel, uint64_t addr, int len, int size, int burst) {
    if (len != BEATS - 1 || size != AXI_SIZE_32B || burst != AXI_BURST_INCR)
        report_.error("AXI %s: burst len %d size %d type %d, expected a two-beat INCR burst of "
                      "32 bytes", channel, len, size, burst);
    if (addr & (LINE_BYTES - 1))
        report_.error("AXI %s: address 0x%llx is not line aligned", channel,
                      static_cast<unsigned long long>(addr));
}

void Ddr::sample(const AxiFromHome& in, const AxiToHome& out) {
    in_ = in;
    aw_fire_ = in.awvalid && out.awready;
    w_fire_ = in.wvalid && out.wready;
    ar_fire_ = in.arvalid && out.arready;
    r_fire_ = out.rvalid && in.rready;
    b_fire_ = out.bvalid && in.bready;
    r_shown_ = out.rvalid && !r_fire_;
    b_shown_ = out.bvalid && !b_fire_;

    // reads due and not started, counted before this cycle's burst start
    ++ddr_read_stats.cycles;
    for (auto& [id, queue] : reads_)
        for (const ReadTxn& txn : queue)
            if (txn.ready_at <= now_) ++ddr_read_stats.due_queue;
    if (out.rvalid) ++ddr_read_stats.r_valid_cycles;
    if (out.rvalid && !in.rready) ++ddr_read_stats.r_refused_cycles;
    if (on_sample) on_sample(in, out);
}

void Ddr::update() {
    if (ar_fire_) {
        check_burst("AR", in_.araddr, in_.arlen, in_.arsize, in_.arburst);
        const uint64_t line = line_of(in_.araddr);
        report_.debug("AR   id %d line 0x%llx", in_.arid, static_cast<unsigned long long>(line));
        read_serials_[in_.arid].push_back(++read_serial_);
        if (writes_in_flight_.count(line))
            report_.error("AXI AR id %d line 0x%llx issued while a write to the line waits for "
                          "its response", in_.arid, static_cast<unsigned long long>(line));
        reads_[in_.arid].push_back(
            {in_.arid, line, now_ + config.latency + static_cast<uint64_t>(rng_.range(0, config.jitter)),
             now_});
        if (on_read) on_read(line);
        ++reads_outstanding_;
        if (reads_outstanding_ > max_reads_outstanding) max_reads_outstanding = reads_outstanding_;
        if (reads_outstanding_ > AXI_READS)
            report_.error("AXI: %d reads outstanding, the limit is %d", reads_outstanding_,
                          AXI_READS);
    }

    if (aw_fire_) {
        check_burst("AW", in_.awaddr, in_.awlen, in_.awsize, in_.awburst);
        const uint64_t line = line_of(in_.awaddr);
        report_.debug("AW   id %d line 0x%llx", in_.awid, static_cast<unsigned long long>(line));
        auto range = writes_in_flight_.equal_range(line);
        for (auto it = range.first; it != range.second; ++it)
            if (it->second != in_.awid)
                report_.error("AXI AW line 0x%llx on id %d while a write to it is in flight on "
                              "id %d, so the two may land out of order",
                              static_cast<unsigned long long>(line), in_.awid, it->second);
        writes_in_flight_.emplace(line, in_.awid);
        write_addrs_.push_back({in_.awid, line});
        ++writes_outstanding_;
        if (writes_outstanding_ > max_writes_outstanding)
            max_writes_outstanding = writes_outstanding_;
        if (writes_outstanding_ > AXI_WRITES)
            report_.error("AXI: %d writes outstanding, the limit is %d", writes_outstanding_,
                          AXI_WRITES);
    }

    if (w_fire_) {
        write_beats_.push_back({in_.wdata, {in_.wstrb, in_.wuser}});
        write_lasts_.push_back(in_.wlast);
    }

    // a write is complete once its address and both beats are in
    while (!write_addrs_.empty() && write_beats_.size() >= BEATS) {
        WriteAddr addr = write_addrs_.front();
        write_addrs_.pop_front();
        WriteTxn txn{};
        txn.id = addr.id;
        txn.line = addr.line;
        for (int beat = 0; beat < BEATS; ++beat) {
            auto [data, strb_user] = write_beats_.front();
            write_beats_.pop_front();
            const bool last = write_lasts_.front();
            write_lasts_.pop_front();
            if (last != (beat == BEATS - 1))
                report_.error("AXI W id %d line 0x%llx beat %d: WLAST %d", txn.id,
                              static_cast<unsigned long long>(txn.line), beat, last);
            txn.data.set_beat(beat, data);
            txn.strb[beat] = strb_user.first;
            txn.data.poison[beat] = strb_user.second;
        }
        txn.ready_at = now_ + config.latency + static_cast<uint64_t>(rng_.range(0, config.jitter));
        txn.resp = AXI_RESP_OKAY;
        auto forced = forced_write_.find(txn.line);
        if (forced != forced_write_.end()) {
            txn.resp = forced->second;
            forced_write_.erase(forced);
        } else if (rng_.chance(config.write_error)) {
            txn.resp = rng_.chance(0.5) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        }
        if (txn.resp != AXI_RESP_OKAY) ++write_errors;
        if (on_write) on_write({txn.line, txn.id, txn.data, txn.strb, now_});
        writes_[txn.id].push_back(txn);
    }

    if (r_fire_) {
        if (++r_beat_ == BEATS) {
            ++ddr_read_stats.reads;
            ddr_read_stats.burst += now_ - r_started_;
            ddr_read_stats.issue_to_last += now_ - r_issued_;
            if (on_read_done) on_read_done(r_line_);
            r_active_ = false;
            --reads_outstanding_;
            ++reads_done;
        }
    }

    // an error response still lands the data, so later reads stay checkable
    if (b_fire_) {
        report_.debug("B    id %d line 0x%llx resp %d", b_txn_.id,
                      static_cast<unsigned long long>(b_txn_.line), b_txn_.resp);
        LineData value = read_line(b_txn_.line);
        apply_write(value, b_txn_.data, b_txn_.strb, b_txn_.data.poison);
        memory_[b_txn_.line] = value;
        auto range = writes_in_flight_.equal_range(b_txn_.line);
        for (auto it = range.first; it != range.second; ++it) {
            if (it->second == b_txn_.id) {
                writes_in_flight_.erase(it);
                break;
            }
        }
        b_active_ = false;
        --writes_outstanding_;
        ++writes_done;
        if (b_txn_.resp != AXI_RESP_OKAY && on_write_error) on_write_error(b_txn_.line, b_txn_.resp);
    }
}

}  // namespace lhn
