#include "env.h"

#include <algorithm>
#include <cstdio>

#include "Vlhn_top.h"
#include "ras_account.h"
#include "verilated.h"

namespace lhn {

namespace {

static_assert(sizeof(Vlhn_top::req_msg) == 4 * words_of(REQ_MSG_W), "req_msg width");
static_assert(sizeof(Vlhn_top::rsp_msg) == 4 * words_of(RSP_MSG_W), "rsp_msg width");
static_assert(sizeof(Vlhn_top::snp_msg) == 4 * words_of(SNP_MSG_W), "snp_msg width");
// the layout build's 16-bit snoop response is a short port
constexpr int port_bytes(int width) { return width <= 16 ? 2 : 4 * words_of(width); }
static_assert(sizeof(Vlhn_top::srsp_msg) == port_bytes(SRSP_MSG_W), "srsp_msg width");
static_assert(sizeof(Vlhn_top::din_msg) == 4 * words_of(DIN_MSG_W), "din_msg width");
static_assert(sizeof(Vlhn_top::dout_msg) == 4 * words_of(DOUT_MSG_W), "dout_msg width");

constexpr uint64_t STALL_LIMIT = 30000;
constexpr int INIT_CYCLES_MIN = SETS / 4;

template <std::size_t N>
void put_port(VlWide<N>& port, const BitVec& bits) {
    bits.to_words(port);
}

inline void put_port(IData& port, const BitVec& bits) { port = bits.word(0); }

inline void put_port(SData& port, const BitVec& bits) { port = static_cast<SData>(bits.word(0)); }

template <std::size_t N>
BitVec get_port(const VlWide<N>& port, int width) {
    BitVec bits(width);
    bits.from_words(port);
    return bits;
}

Beat beat_from_port(const VlWide<8>& port) {
    Beat beat;
    for (int i = 0; i < BEAT_BYTES; ++i) beat[i] = static_cast<uint8_t>(port[i / 4] >> (8 * (i % 4)));
    return beat;
}

void beat_to_port(VlWide<8>& port, const Beat& beat) {
    for (int word = 0; word < 8; ++word) {
        uint32_t value = 0;
        for (int i = 3; i >= 0; --i) value = (value << 8) | beat[word * 4 + i];
        port[word] = value;
    }
}

}  // namespace

Env::Env(Vlhn_top* top, VerilatedContext* context, uint64_t seed)
    : rng(seed), golden(report), model(report, golden, now), ddr(report, rng, now), top_(top),
      context_(context) {
    report.clock = &now;
    model.regs = &regs;
    for (int index = 0; index < AGENTS; ++index)
        agents.push_back(std::make_unique<Agent>(*this, index));
    rsp_fabric.name = "response";
    rsp_fabric.initial = RSP_CREDITS;
    snp_fabric.name = "snoop";
    snp_fabric.initial = SNP_CREDITS;
    dout_fabric.name = "data-out";
    dout_fabric.initial = DOUT_CREDITS;
    for (Fabric* fabric : {&rsp_fabric, &snp_fabric, &dout_fabric}) fabric->reset();

    ddr.on_write = [this](const MemWrite& write) { model.on_mem_write(write); };
    ddr.on_read_error = [this](uint64_t line, int, int resp) {
        golden.taint(line);
        model.on_mem_read_error(line, ddr.current_read());
        regs.memory_error(false, resp, line);
    };
    ddr.on_read = [this](uint64_t line) { model.on_mem_read(line, ddr.newest_read()); };
    ddr.on_read_done = [this](uint64_t line) {
        model.on_mem_read_done(line, ddr.current_read());
    };
    ddr.on_write_error = [this](uint64_t line, int resp) { regs.memory_error(true, resp, line); };
    context_->fatalOnError(false);

    // A falling edge on rst_n before the first clock edge resets the random start state,
    // as the asynchronous reset does on silicon.
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    context_->timeInc(1);
    top_->rst_n = 0;
    top_->eval();
    context_->timeInc(1);
    context_->gotError(false);
    context_->gotFinish(false);
}

Env::~Env() = default;

void Env::set_backpressure(double withhold_chance, int return_max) {
    for (Fabric* fabric : {&rsp_fabric, &snp_fabric, &dout_fabric}) {
        fabric->withhold_chance = withhold_chance;
        fabric->return_max = std::max(1, return_max);
    }
}

void Env::set_axi_stalls(double chance) {
    ddr.config.aw_stall = ddr.config.w_stall = ddr.config.ar_stall = chance;
    ddr.config.r_stall = ddr.config.b_stall = chance;
}

// cycle

void Env::cycle() {
    if (now >= budget) {
        report.error("watchdog: the test did not finish in its budget of %llu cycles",
                     static_cast<unsigned long long>(budget));
        diagnose("cycle budget");
        throw TestAbort("watchdog");
    }
    drive();
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    sample();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    if (context_->gotError()) {
        if (!powered_up_) {
            // Two-state simulation has no edge on an internal reset that starts low, so
            // flops keep their random start values until the first clock edge. Checkers
            // that fire on those values before the first reset completes are not design
            // failures.
            context_->gotError(false);
            context_->gotFinish(false);
        } else {
            report.error("an assertion in the design failed");
            throw TestAbort("assertion");
        }
    }
    process();
    ++now;
    if (on_cycle) on_cycle();

    if (now - last_progress > STALL_LIMIT) {
        bool idle = model.idle() && ddr.idle() && forwards_.empty();
        for (auto& agent : agents) idle = idle && agent->idle();
        if (!idle && init_done) {
            report.error("no progress at the ports for %llu cycles with work outstanding",
                         static_cast<unsigned long long>(STALL_LIMIT));
            diagnose("stall");
            throw TestAbort("stall");
        }
        last_progress = now;
    }
}

void Env::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) cycle();
}

void Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
    const uint64_t start = now;
    while (!done()) {
        if (now - start >= limit) {
            report.error("timed out after %llu cycles waiting for %s",
                         static_cast<unsigned long long>(limit), what);
            diagnose(what);
            throw TestAbort("timeout");
        }
        cycle();
    }
}

// reset

void Env::reset_models() {
    for (auto& agent : agents) agent->reset();
    ddr.reset();
    model.reset();
    golden.reset();
    for (Fabric* fabric : {&rsp_fabric, &snp_fabric, &dout_fabric}) fabric->reset();
    while (!forwards_.empty()) forwards_.pop();
    req_agent_ = srsp_agent_ = din_agent_ = -1;
    srsp_index_ = din_index_ = -1;
    dout_open_ = false;
    touched_.clear();
    line_epochs_.clear();
    snoop_stall_from_ = snoop_credit_back_ = 0;
    apb.phase = Apb::IDLE;
    apb.queue.clear();
    regs.reset();
}

void Env::reset_dut(int cycles, bool wait) {
    in_reset = true;
    init_done = false;
    reset_models();
    for (int i = 0; i < cycles; ++i) cycle();
    in_reset = false;
    powered_up_ = true;
    reset_release_cycle = now;
    last_progress = now;
    if (wait) wait_init();
}

void Env::wait_init() {
    run_until([this] { return init_done; }, 4 * INIT_CYCLES_MIN + 200, "the directory init walk");
}

void Env::quiesce(uint64_t limit) {
    for (auto& agent : agents) agent->traffic.enabled = false;
    auto settled = [this] {
        if (!model.idle() || !ddr.idle() || !forwards_.empty() || dout_open_) return false;
        for (auto& agent : agents)
            if (!agent->idle()) return false;
        for (Fabric* fabric : {&rsp_fabric, &snp_fabric, &dout_fabric})
            if (!fabric->due.empty()) return false;
        return true;
    };
    run_until(settled, limit, "all traffic to drain");
    run(20);
}

void Env::final_checks() {
    model.final_check();
    if (ddr.read_errors)
        report.info("%d memory read errors, %d of them tied to the request that used the read",
                    ddr.read_errors, model.error_reads_taken);

    std::set<uint64_t> lines;
    for (auto& [line, data] : golden.lines()) lines.insert(line);
    for (auto& [line, data] : ddr.contents()) lines.insert(line);
    int mismatches = 0;
    for (uint64_t line : lines) {
        const LineData expected = golden.get(line);
        bool dirty_elsewhere = false;
        for (int index = 0; index < COHERENT_AGENTS; ++index) {
            const Agent::CacheLine* copy = agents[index]->copy(line);
            if (copy && copy->state == Agent::M) {
                dirty_elsewhere = true;
                if (copy->data.bytes != expected.bytes)
                    report.error("agent %d holds line 0x%llx dirty with a value that is not the "
                                 "last write", index, static_cast<unsigned long long>(line));
            }
        }
        check_presence(line);
        if (dirty_elsewhere) continue;
        const LineData memory = ddr.read_line(line);
        for (int beat = 0; beat < BEATS; ++beat) {
            bool bad = false;
            if (expected.poison[beat])
                bad = !memory.poison[beat];
            else if (memory.poison[beat])
                bad = !golden.tainted(line);
            else
                for (int i = 0; i < BEAT_BYTES; ++i)
                    bad = bad || memory.bytes[beat * BEAT_BYTES + i] !=
                                     expected.bytes[beat * BEAT_BYTES + i];
            if (bad && ++mismatches <= 8)
                report.error("memory line 0x%llx beat %d differs from the last write\n"
                             "    expected %s\n    memory   %s",
                             static_cast<unsigned long long>(line), beat,
                             hex_line(expected).c_str(), hex_line(memory).c_str());
        }
    }
    if (mismatches > 8) report.error("%d memory beats differ in all", mismatches);
}

// drive

void Env::drive() {
    top_->rst_n = in_reset ? 0 : 1;
    drive_req();
    drive_srsp();
    drive_din();
    drive_credits(rsp_fabric, top_->rsp_credit_return);
    drive_credits(snp_fabric, top_->snp_credit_return);
    drive_credits(dout_fabric, top_->dout_credit_return);

    axi_out_ = in_reset ? AxiToHome{} : ddr.drive();
    top_->m_axi_awready = axi_out_.awready;
    top_->m_axi_wready = axi_out_.wready;
    top_->m_axi_arready = axi_out_.arready;
    top_->m_axi_bvalid = axi_out_.bvalid;
    top_->m_axi_bid = axi_out_.bid;
    top_->m_axi_bresp = axi_out_.bresp;
    top_->m_axi_rvalid = axi_out_.rvalid;
    top_->m_axi_rid = axi_out_.rid;
    top_->m_axi_rresp = axi_out_.rresp;
    top_->m_axi_rlast = axi_out_.rlast;
    top_->m_axi_ruser = axi_out_.ruser;
    beat_to_port(top_->m_axi_rdata, axi_out_.rdata);

    drive_apb();
}

void Env::drive_req() {
    top_->req_valid = 0;
    if (in_reset) return;
    if (req_agent_ < 0) {
        std::vector<int> ready;
        for (int index = 0; index < AGENTS; ++index) {
            const auto& queue = agents[index]->req_out;
            if (!queue.empty() && queue.front().ready_at <= now) ready.push_back(index);
        }
        if (ready.empty()) return;
        if (random_arbitration) {
            req_agent_ = rng.pick(ready);
        } else {
            auto next = std::lower_bound(ready.begin(), ready.end(), req_rr_);
            req_agent_ = next == ready.end() ? ready.front() : *next;
            req_rr_ = (req_agent_ + 1) % AGENTS;
        }
    }
    put_port(top_->req_msg, pack(agents[req_agent_]->req_out.front().msg));
    top_->req_valid = 1;
}

void Env::drive_srsp() {
    top_->srsp_valid = 0;
    if (in_reset) return;
    if (srsp_agent_ < 0) {
        uint64_t best = ~0ull;
        for (int step = 0; step < AGENTS; ++step) {
            const int index = (srsp_rr_ + step) % AGENTS;
            const auto& queue = agents[index]->srsp_out;
            for (size_t i = 0; i < queue.size(); ++i) {
                if (queue[i].ready_at <= now && queue[i].ready_at < best) {
                    best = queue[i].ready_at;
                    srsp_agent_ = index;
                    srsp_index_ = static_cast<int>(i);
                }
            }
        }
        if (srsp_agent_ < 0) return;
        srsp_rr_ = (srsp_agent_ + 1) % AGENTS;
    }
    put_port(top_->srsp_msg, pack(agents[srsp_agent_]->srsp_out[srsp_index_].msg));
    top_->srsp_valid = 1;
}

void Env::drive_din() {
    top_->din_valid = 0;
    if (in_reset) return;
    if (din_agent_ < 0) {
        std::vector<std::pair<int, int>> ready;
        for (int index = 0; index < AGENTS; ++index) {
            const auto& queue = agents[index]->din_out;
            for (size_t i = 0; i < queue.size(); ++i)
                if (queue[i].ready_at <= now && queue[i].next_beat < queue[i].beats_to_send)
                    ready.push_back({index, static_cast<int>(i)});
        }
        if (ready.empty()) return;
        // beats of different messages interleave when several are ready
        const auto choice = random_arbitration ? rng.pick(ready) : ready.front();
        din_agent_ = choice.first;
        din_index_ = choice.second;
    }
    const OutDin& out = agents[din_agent_]->din_out[din_index_];
    put_port(top_->din_msg, pack(out.beats[out.next_beat]));
    top_->din_valid = 1;
}

void Env::drive_credits(Fabric& fabric, uint8_t& pin) {
    fabric.pulse = false;
    pin = 0;
    if (in_reset) return;
    bool withheld = now < fabric.withheld_until;
    if (!withheld && fabric.withhold_chance > 0 && rng.chance(fabric.withhold_chance)) {
        fabric.withheld_until =
            now + static_cast<uint64_t>(rng.range(fabric.withhold_min, fabric.withhold_max));
        withheld = true;
    }
    if (!withheld && !fabric.due.empty() && *fabric.due.begin() <= now) {
        fabric.due.erase(fabric.due.begin());
        fabric.pulse = true;
    }
    pin = fabric.pulse;
}

void Env::drive_apb() {
    if (apb.phase == Apb::IDLE && !apb.queue.empty() && !in_reset) {
        apb.current = apb.queue.front();
        apb.queue.pop_front();
        apb.phase = Apb::SETUP;
    }
    top_->apb_psel = apb.phase != Apb::IDLE;
    top_->apb_penable = apb.phase == Apb::ACCESS;
    top_->apb_pwrite = apb.current.write;
    top_->apb_paddr = static_cast<SData>(apb.current.addr);
    top_->apb_pwdata = apb.current.data;
    top_->apb_pstrb = apb.current.strb;
    top_->apb_pprot = apb.current.prot;
}

// sample

void Env::sample() {
    const bool req_ready = top_->req_ready;
    const bool srsp_ready = top_->srsp_ready;
    const bool din_ready = top_->din_ready;
    req_fire_ = top_->req_valid && req_ready;
    srsp_fire_ = top_->srsp_valid && srsp_ready;
    din_fire_ = top_->din_valid && din_ready;

    if (in_reset) {
        if (now >= 2 && (req_ready || srsp_ready || din_ready))
            report.error("ready high during reset (req %d, snoop response %d, data-in %d)",
                         req_ready, srsp_ready, din_ready);
        if (now >= 2 && (top_->rsp_valid || top_->snp_valid || top_->dout_valid ||
                         top_->m_axi_awvalid || top_->m_axi_wvalid || top_->m_axi_arvalid))
            report.error("an output valid is high during reset");
        rsp_seen_ = snp_seen_ = dout_seen_ = false;
        return;
    }

    if (!init_done) {
        if (top_->rsp_valid || top_->snp_valid || top_->dout_valid || top_->m_axi_awvalid ||
            top_->m_axi_wvalid || top_->m_axi_arvalid)
            report.error("an output valid is high before the init walk ended");
        if (req_ready || srsp_ready || din_ready) {
            if (!(req_ready && srsp_ready && din_ready))
                report.error("input readies do not rise together (req %d, snoop response %d, "
                             "data-in %d)", req_ready, srsp_ready, din_ready);
            first_ready_missing_ = !(req_ready && srsp_ready && din_ready);
            init_done = true;
            init_done_cycle = now;
            const uint64_t waited = now - reset_release_cycle;
            if (waited < static_cast<uint64_t>(INIT_CYCLES_MIN))
                report.error("inputs ready %llu cycles after reset, before the init walk of %d "
                             "cycles can have ended", static_cast<unsigned long long>(waited),
                             INIT_CYCLES_MIN);
            report.debug("inputs ready %llu cycles after reset",
                         static_cast<unsigned long long>(waited));
        }
    }
    if (init_done) {
        if (first_ready_missing_ && req_ready) {
            report.info("req_ready rose %llu cycles after the other readies",
                        static_cast<unsigned long long>(now - init_done_cycle));
            first_ready_missing_ = false;
        }
        if (!srsp_ready || !din_ready)
            report.error("snoop-response ready %d, data-in ready %d after init; both must stay "
                         "high", srsp_ready, din_ready);
        if (!req_ready) ++req_ready_low_after_init;
        // with every response credit back home, a full retry queue would drain, so a
        // long low ready here means requests are held for some other reason
        if (!req_ready && rsp_fabric.available == rsp_fabric.initial) {
            if (++req_low_idle_ == 16)
                report.error("req_ready low for 16 cycles while the response channel holds "
                             "all its credits");
        } else {
            req_low_idle_ = 0;
        }
    }

    rsp_seen_ = top_->rsp_valid;
    snp_seen_ = top_->snp_valid;
    dout_seen_ = top_->dout_valid;
    if (rsp_seen_) rsp_msg_ = unpack_rsp(get_port(top_->rsp_msg, RSP_MSG_W));
    if (snp_seen_) snp_msg_ = unpack_snp(get_port(top_->snp_msg, SNP_MSG_W));
    if (dout_seen_) dout_msg_ = unpack_dout(get_port(top_->dout_msg, DOUT_MSG_W));

    AxiFromHome in;
    in.awid = top_->m_axi_awid;
    in.awaddr = top_->m_axi_awaddr;
    in.awlen = top_->m_axi_awlen;
    in.awsize = top_->m_axi_awsize;
    in.awburst = top_->m_axi_awburst;
    in.awvalid = top_->m_axi_awvalid;
    in.wdata = beat_from_port(top_->m_axi_wdata);
    in.wstrb = top_->m_axi_wstrb;
    in.wlast = top_->m_axi_wlast;
    in.wuser = top_->m_axi_wuser;
    in.wvalid = top_->m_axi_wvalid;
    in.bready = top_->m_axi_bready;
    in.arid = top_->m_axi_arid;
    in.araddr = top_->m_axi_araddr;
    in.arlen = top_->m_axi_arlen;
    in.arsize = top_->m_axi_arsize;
    in.arburst = top_->m_axi_arburst;
    in.arvalid = top_->m_axi_arvalid;
    in.rready = top_->m_axi_rready;
    ddr.sample(in, axi_out_);

    apb_ready_ = top_->apb_pready;
    apb_rdata_ = top_->apb_prdata;
    apb_slverr_ = top_->apb_pslverr;
    irq = top_->irq;

    if (check_irq && top_->irq) {
        report.error("irq raised in a test without injected errors");
        check_irq = false;
    }
}

// process

void Env::consume_credit(Fabric& fabric) {
    ++fabric.sent;
    if (fabric.available <= 0)
        report.error("%s channel: message sent without a credit", fabric.name);
    --fabric.available;
    fabric.due.insert(now + static_cast<uint64_t>(rng.range(fabric.return_min, fabric.return_max)));
}

void Env::settle_credits(Fabric& fabric) {
    if (fabric.pulse) ++fabric.available;
    if (fabric.available == 0) ++fabric.zero_credit_cycles;
}

void Env::schedule_forward(int target, const DeliveryLine& delivery, uint64_t line, int delay) {
    if (target < 0 || target >= AGENTS) {
        report.error("forward names agent %d", target);
        return;
    }
    forwards_.push({now + 1 + static_cast<uint64_t>(delay), ++forward_order_, target, delivery,
                    line});
}

void Env::process() {
    if (in_reset) return;
    ddr.update();

    const int response_credits = rsp_fabric.available;
    if (rsp_seen_) {
        const Rsp& rsp = rsp_msg_.rsp;
        last_progress = now;
        ++rsp_count;
        consume_credit(rsp_fabric);
        if (rsp_parity(rsp) != rsp_msg_.parity)
            report.error("response parity error on %s", describe(rsp).c_str());
        report.debug("rsp  %s", describe(rsp).c_str());
        if (rsp.dest >= AGENTS) {
            report.error("%s names no agent", describe(rsp).c_str());
        } else {
            model.on_rsp(rsp);
            agents[rsp.dest]->on_rsp(rsp);
        }
    }

    if (snp_seen_) {
        const Snp& snp = snp_msg_.snp;
        last_progress = now;
        ++snoop_count;
        consume_credit(snp_fabric);
        if (snp_parity(snp) != snp_msg_.parity)
            report.error("snoop parity error on %s", describe(snp).c_str());
        report.debug("snp  %s", describe(snp).c_str());
        if (snp.dest >= AGENTS) {
            report.error("%s names no agent", describe(snp).c_str());
        } else {
            // the snoops that waited for a credit leave within a few cycles of its return
            const bool waited = snoop_credit_back_ && now <= snoop_credit_back_ + SNP_CREDITS;
            model.on_snp(snp, waited ? snoop_stall_from_ : 0);
            if (on_snoop) on_snoop(snp);
            agents[snp.dest]->receive_snoop(snp);
        }
    }

    if (dout_seen_) {
        const Dout& dout = dout_msg_.dout;
        last_progress = now;
        consume_credit(dout_fabric);
        if (dout_header_parity(dout) != dout_msg_.header_parity ||
            dout_payload_parity(dout) != dout_msg_.payload_parity)
            report.error("data-out parity error, dest %d txn %d beat %d", dout.dest, dout.txn,
                         dout.beat);
        if (dout.beat == 0) {
            if (dout_open_)
                report.error("data-out beat 0 while the line to agent %d txn %d waits for beat 1",
                             dout_first_.dest, dout_first_.txn);
            dout_open_ = true;
            dout_open_cycle_ = now;
            dout_first_ = dout;
        } else if (!dout_open_ || dout_open_cycle_ + 1 != now) {
            report.error("data-out beat 1 to agent %d txn %d without beat 0 in the cycle before",
                         dout.dest, dout.txn);
            dout_open_ = false;
        } else {
            dout_open_ = false;
            if (dout.dest != dout_first_.dest || dout.txn != dout_first_.txn ||
                dout.home_id != dout_first_.home_id || dout.grant != dout_first_.grant)
                report.error("data-out beats of one line differ in header (agent %d/%d txn "
                             "%d/%d)", dout_first_.dest, dout.dest, dout_first_.txn, dout.txn);
            DeliveryLine delivery;
            delivery.dest = dout.dest;
            delivery.txn = dout.txn;
            delivery.home_id = dout.home_id;
            delivery.grant = dout.grant;
            delivery.data.set_beat(0, dout_first_.data);
            delivery.data.set_beat(1, dout.data);
            delivery.data.poison[0] = dout_first_.poison;
            delivery.data.poison[1] = dout.poison;
            ++dout_lines;
            report.debug("dout agent %d txn %d home %d grant %s", dout.dest, dout.txn,
                         dout.home_id, grant_name(dout.grant));
            if (dout.dest >= AGENTS) {
                report.error("data-out names agent %d", dout.dest);
            } else {
                model.on_dout(delivery);
                agents[dout.dest]->on_data(delivery, true);
            }
        }
    } else if (dout_open_ && dout_open_cycle_ < now) {
        report.error("data-out beat 1 to agent %d txn %d missing in the cycle after beat 0",
                     dout_first_.dest, dout_first_.txn);
        dout_open_ = false;
    }

    if (req_fire_) {
        last_progress = now;
        ++req_accepts;
        Agent& agent = *agents[req_agent_];
        const OutReq out = agent.req_out.front();
        agent.req_out.pop_front();
        req_agent_ = -1;
        report.debug("req  %s", describe(out.msg.req).c_str());
        advance_epoch(line_of(out.msg.req.addr));
        model.on_req(out.msg.req, out.meta);
        agent.on_req_accepted(out);
    }

    if (srsp_fire_) {
        OutSrsp& out = agents[srsp_agent_]->srsp_out[srsp_index_];
        const Srsp& srsp = out.msg.srsp;
        if (out.expected && srsp.op == SRSP_COMP_ACK && !agents[srsp_agent_]->quarantined &&
            model.compack_recovered(srsp.src, srsp.owner))
            out.expected = false;
    }
    if (srsp_fire_ || din_fire_)
        account_answers(*this, srsp_fire_ ? agents[srsp_agent_].get() : nullptr,
                        srsp_fire_ ? &agents[srsp_agent_]->srsp_out[srsp_index_] : nullptr,
                        din_fire_ ? agents[din_agent_].get() : nullptr,
                        din_fire_ ? &agents[din_agent_]->din_out[din_index_] : nullptr);

    if (srsp_fire_) {
        last_progress = now;
        Agent& agent = *agents[srsp_agent_];
        const OutSrsp out = agent.srsp_out[srsp_index_];
        agent.srsp_out.erase(agent.srsp_out.begin() + srsp_index_);
        srsp_agent_ = srsp_index_ = -1;
        report.debug("srsp %s", describe(out.msg.srsp).c_str());
        model.on_srsp(out.msg.srsp, out.line, out.expected);
        agent.on_srsp_sent(out);
    }

    if (din_fire_) {
        last_progress = now;
        Agent& agent = *agents[din_agent_];
        OutDin& out = agent.din_out[din_index_];
        const DinMsg& sent = out.beats[out.next_beat];
        out.header_dropped[out.next_beat] = din_header_parity(sent.din) != sent.header_parity;
        if (++out.next_beat == BEATS) {
            DinLine line;
            const Din& first = out.beats[0].din;
            line.kind = first.kind;
            line.src = first.src;
            line.owner = first.owner;
            line.attempt = first.attempt;
            for (int beat = 0; beat < BEATS; ++beat) {
                const Din& din = out.beats[beat].din;
                line.data.set_beat(beat, din.data);
                line.mask[beat] = din.mask;
                line.data.poison[beat] = din.poison || out.bad_payload[beat];
                line.dropped[beat] = out.header_dropped[beat];
            }
            const uint64_t address = out.line;
            const bool expected = out.expected;
            agent.din_out.erase(agent.din_out.begin() + din_index_);
            report.debug("din  kind %d src %d owner %d attempt %d mask %08x/%08x%s", line.kind,
                         line.src, line.owner, line.attempt, line.mask[0], line.mask[1],
                         expected ? "" : " (must be dropped)");
            model.on_din(line, address, expected);
        }
        din_agent_ = din_index_ = -1;
    }

    while (!forwards_.empty() && forwards_.top().at <= now) {
        const Forward forward = forwards_.top();
        forwards_.pop();
        model.on_forward_data(forward.delivery, forward.line);
        agents[forward.target]->on_data(forward.delivery, false);
    }

    for (Fabric* fabric : {&rsp_fabric, &snp_fabric, &dout_fabric}) settle_credits(*fabric);
    if (snp_fabric.available == 0) {
        if (!snoop_stall_from_) snoop_stall_from_ = now;
        snoop_credit_back_ = 0;
    } else if (snoop_stall_from_ && !snoop_credit_back_) {
        snoop_credit_back_ = now;
    } else if (snoop_stall_from_ && now > snoop_credit_back_ + SNP_CREDITS) {
        snoop_stall_from_ = snoop_credit_back_ = 0;
    }

    // APB
    if (apb.phase == Apb::ACCESS) {
        if (apb_ready_) {
            ++apb.done;
            if (!apb.current.write) apb.read_data.push_back(apb_rdata_);
            if (apb_slverr_) ++apb.slverr;
            Apb::Op done = apb.current;
            if (!done.write) done.data = apb_rdata_;
            done.slverr = apb_slverr_;
            apb.log.push_back(done);
            apb.phase = Apb::IDLE;
        } else if (now - apb.started > 16) {
            report.error("APB access to 0x%03x never completed", apb.current.addr);
            apb.phase = Apb::IDLE;
        }
    } else if (apb.phase == Apb::SETUP) {
        apb.phase = Apb::ACCESS;
        apb.started = now;
    }

    for (auto& agent : agents) agent->tick();
    model.response_port(rsp_seen_, response_credits);
    model.tick();
    check_invariants();
}

void Env::check_invariants() {
    for (uint64_t line : touched_) {
        int owners = 0, sharers = 0;
        for (int index = 0; index < COHERENT_AGENTS; ++index) {
            const Agent::State state = agents[index]->state(line);
            if (state == Agent::E || state == Agent::M) ++owners;
            if (state == Agent::S) ++sharers;
        }
        if (owners > 1 || (owners == 1 && sharers > 0)) {
            std::string holders;
            for (int index = 0; index < COHERENT_AGENTS; ++index) {
                const Agent::State state = agents[index]->state(line);
                if (state != Agent::I)
                    holders += " " + std::to_string(index) + ":" + state_name(state);
            }
            report.error("line 0x%llx has %d owners and %d sharers:%s",
                         static_cast<unsigned long long>(line), owners, sharers, holders.c_str());
        }
        check_presence(line);
    }
    touched_.clear();
}

void Env::check_presence(uint64_t line) {
    for (int index = 0; index < COHERENT_AGENTS; ++index)
        if (agents[index]->state(line) != Agent::I && !model.presence_covers(line, index))
            report.error("agent %d holds line 0x%llx in %s outside the directory's presence set",
                         index, static_cast<unsigned long long>(line),
                         state_name(agents[index]->state(line)));
}

void Env::diagnose(const char* why) {
    std::printf("---- state at %s, cycle %llu\n", why, static_cast<unsigned long long>(now));
    std::printf("  readies: req %d srsp %d din %d, credits held by the home: rsp %d snp %d "
                "dout %d\n", top_->req_ready, top_->srsp_ready, top_->din_ready,
                rsp_fabric.available, snp_fabric.available, dout_fabric.available);
    std::printf("  memory model idle %d, reads %d writes %d\n", ddr.idle(), ddr.reads_done,
                ddr.writes_done);
    int shown = 0;
    for (auto& agent : agents) {
        if (agent->idle()) continue;
        if (++shown > 8) break;
        std::printf("  agent %d: %d lines busy, %zu requests queued, %zu answers, %zu data "
                    "messages\n", agent->id, agent->outstanding(), agent->req_out.size(),
                    agent->srsp_out.size(), agent->din_out.size());
    }
    model.dump_pending();
}

}  // namespace lhn
