// Snoop recovery when a snoop-data beat or a FwdDone is dropped for parity
#include <cstdio>
#include <string>
#include <vector>

#include "amo_ref.h"
#include "env.h"
#include "test_steps.h"
#include "tests.h"

namespace lhn {

namespace {

using steps::check;
using steps::complete;
using steps::expect_registers;
using steps::expect_state;
using steps::hex;
using steps::own;
using steps::reg_read;
using steps::reg_write;
using steps::start;
using steps::wait_done;

constexpr uint64_t WAIT = 20000;
constexpr int OWNER = 5, REQUESTER = 6;
constexpr int READER = COHERENT_AGENTS;

enum Snoop { FWD_SHARED, FWD_UNIQUE, RECALL, ATOMIC };

const char* snoop_name(Snoop snoop) {
    switch (snoop) {
        case FWD_SHARED: return "forward-shared";
        case FWD_UNIQUE: return "forward-unique";
        case RECALL: return "recall";
        default: return "atomic recall";
    }
}

int request_op(Snoop snoop) {
    switch (snoop) {
        case FWD_SHARED: return REQ_READ_SHARED;
        case FWD_UNIQUE: return REQ_READ_UNIQUE;
        case RECALL: return REQ_READ_NOSNP;
        default: return REQ_ATOMIC;
    }
}

uint64_t fresh_line(int index) { return steps::line_in_set(300 + 17 * index, 5); }

bool poisoned(const LineData& data) { return data.poison[0] && data.poison[1]; }

uint64_t word_at(const LineData& data, int offset) {
    uint64_t word = 0;
    for (int i = 7; i >= 0; --i) word = (word << 8) | data.bytes[offset + i];
    return word;
}

void store_word(Env& env, int agent, uint64_t line, int offset, uint64_t word) {
    std::vector<uint8_t> bytes(8);
    for (int i = 0; i < 8; ++i) bytes[i] = static_cast<uint8_t>(word >> (8 * i));
    env.agent(agent).store(line, offset, bytes);
}

uint32_t counter(Env& env, int index) { return reg_read(env, counter_offset(index)); }

struct Counts {
    uint32_t header_parity, srsp_parity, timeouts, resends;
    explicit Counts(Env& env)
        : header_parity(counter(env, CNT_DIN_HEADER_PARITY)),
          srsp_parity(counter(env, CNT_SRSP_PARITY)),
          timeouts(counter(env, CNT_SNOOP_TIMEOUT)),
          resends(counter(env, CNT_RESEND)) {}
};

void expect_counts(Env& env, const Counts& before, uint32_t header_parity, uint32_t srsp_parity,
                   uint32_t timeouts, uint32_t resends) {
    const Counts after(env);
    check(env, after.header_parity - before.header_parity == header_parity,
          "DIN_HEADER_PARITY_COUNT moved by %u, expected %u",
          after.header_parity - before.header_parity, header_parity);
    check(env, after.srsp_parity - before.srsp_parity == srsp_parity,
          "SRSP_PARITY_COUNT moved by %u, expected %u", after.srsp_parity - before.srsp_parity,
          srsp_parity);
    check(env, after.timeouts - before.timeouts == timeouts,
          "SNOOP_TIMEOUT_COUNT moved by %u, expected %u", after.timeouts - before.timeouts,
          timeouts);
    check(env, after.resends - before.resends == resends, "RESEND_COUNT moved by %u, expected %u",
          after.resends - before.resends, resends);
}

// the log holds the dropped beat's header as it was received
void expect_answer_log(Env& env, int cause, int message, int op, int attempt) {
    const uint32_t log = reg_read(env, REG_ANSWER_ERR_LOG);
    const uint32_t expected = RasRegs::answer_log(cause, message, op, OWNER, 0, attempt);
    const uint32_t owner_field = 0x7fu << 16;
    check(env, (log & ~owner_field) == (expected & ~owner_field) && (log & 1u),
          "ANSWER_ERR_LOG reads 0x%08x, expected cause %d message %d op %d agent %d attempt %d",
          log, cause, message, op, OWNER, attempt);
}

void setup(Env& env, uint32_t timeout) {
    env.check_irq = false;
    reg_write(env, REG_SNOOP_TIMEOUT, timeout);
    reg_write(env, REG_ANSWER_ERR_LOG, 1u);
}

// A memory read of the line must come back poisoned in both beats.
void expect_read_poisoned(Env& env, uint64_t line, int offset, uint64_t stale, const char* what) {
    const LineData read = steps::read_line(env, line, READER, WAIT);
    const int beat = offset / BEAT_BYTES;
    check(env, poisoned(read), "%s: a later ReadNoSnp got poison %d/%d, expected both beats",
          what, read.poison[0], read.poison[1]);
    check(env, read.poison[beat] || word_at(read, offset) != stale,
          "%s: a later ReadNoSnp returned memory's stale word 0x%llx as good", what, hex(stale));
    const LineData memory = env.ddr.read_line(line);
    check(env, poisoned(memory), "%s: memory holds the line with poison %d/%d", what,
          memory.poison[0], memory.poison[1]);
}

// Agent 5 holds the line in M with a dirty word in the beat that its answer loses. The
// snoop is marked lost, so the line reaches memory and a requester that the home serves
// poisoned. A forward's requester already has the line from agent 5, and we hold back
// agent 5's data answer so that the requester's CompAck is in before it.
void data_beat_lost(Env& env, Snoop snoop, int lost_beat) {
    const uint32_t timeout = 60;
    setup(env, timeout);
    const uint64_t line = fresh_line(4 * snoop + lost_beat);
    const int offset = lost_beat == 0 ? 0 : 40;
    const uint64_t stale = word_at(env.model.expected_line(line), offset);
    const uint64_t dirty = 0x0123456789abcdefull ^ (line << 8);
    const bool forward = snoop == FWD_SHARED || snoop == FWD_UNIQUE;
    std::string what = std::string(snoop_name(snoop)) + " losing beat " + std::to_string(lost_beat);

    own(env, OWNER, line, false, WAIT);
    store_word(env, OWNER, line, offset, dirty);
    env.agent(OWNER).faults.break_data_header(line, 0, lost_beat);
    env.agent(OWNER).forward_delay_for_line[line] = 0;
    env.agent(OWNER).snoop_delay_for_line[line] = forward ? 30 : 0;
    env.agent(REQUESTER).ack_delay_min = env.agent(REQUESTER).ack_delay_max = 0;
    const Counts before(env);
    const int lost_atomics = env.model.lost_atomics;

    // the request that snoops the owner
    IssueOptions options;
    if (snoop == ATOMIC) options = steps::amo(AMO_CODE_ADD, true, false, offset, 0x10);
    const int handle = start(env, REQUESTER, request_op(snoop), line, options);
    wait_done(env, REQUESTER, handle, 8 * timeout + 4000);
    const Agent::Request& request = env.agent(REQUESTER).request(handle);
    if (forward) {
        check(env, request.got_data && !request.received.poison[0] &&
                   !request.received.poison[1] && word_at(request.received, offset) == dirty,
              "%s: the requester did not get the owner's line with the dirty word", what.c_str());
        expect_state(env, REQUESTER, line, snoop == FWD_SHARED ? Agent::S : Agent::E);
    } else if (snoop == RECALL) {
        check(env, request.got_data && poisoned(request.received),
              "%s: the requester got poison %d/%d, expected both beats", what.c_str(),
              request.received.poison[0], request.received.poison[1]);
    } else {
        steps::expect_status(env, request, STATUS_POISON, "atomic whose recall lost a beat");
        check(env, env.model.lost_atomics == lost_atomics + 1, "%s: the model saw %d lost "
              "atomics, expected one", what.c_str(), env.model.lost_atomics - lost_atomics);
        check(env, !env.model.line_cached(line), "%s: the line was installed", what.c_str());
    }
    env.quiesce(WAIT);

    // Beat 1 lost: attempt 0 stays open, the resend is answered NoCopy and held, and the
    // timeouts run up to attempt 3.
    expect_counts(env, before, 1, 0, lost_beat == 1 ? 4 : 0, lost_beat == 1 ? 1 : 0);
    expect_answer_log(env, ANSWER_DIN_HEADER, MSG_SNOOP_DATA,
                      snoop == RECALL || snoop == ATOMIC ? DIN_SNOOP : DIN_SNOOP_FWD, 0);
    expect_registers(env, "after the lost snoop-data beat");
    expect_read_poisoned(env, line, offset, stale, what.c_str());
    expect_registers(env, "after the read back");
    if (snoop == ATOMIC) steps::flush_atomic_lines(env);
}

// Agent 5 serves a forward from E and its FwdDone is dropped for parity. The resend finds
// it without the line, so its NoCopy is held and the timeouts run to attempt 3. The
// requester's CompAck is in by then, so the home sends no line and only writes the line
// to memory poisoned.
void forward_done_lost(Env& env, Snoop snoop, bool store) {
    const uint32_t timeout = 50;
    setup(env, timeout);
    const uint64_t line = fresh_line(20 + 2 * snoop + store);
    std::string what = std::string(snoop_name(snoop)) + (store ? " with a store" : "");

    own(env, OWNER, line, false, WAIT);
    const LineData value = env.model.expected_line(line);
    env.agent(OWNER).faults.break_answer_parity(line, 0);
    env.agent(REQUESTER).ack_delay_min = env.agent(REQUESTER).ack_delay_max = 0;
    const Counts before(env);

    const int handle = complete(env, REQUESTER, request_op(snoop), line, {}, WAIT);
    const Agent::Request& request = env.agent(REQUESTER).request(handle);
    const uint64_t data_cycle = request.data_cycle;
    check(env, request.got_data && !request.received.poison[0] && !request.received.poison[1] &&
               request.received.bytes == value.bytes,
          "%s: the requester did not get the owner's line", what.c_str());
    const uint64_t word = 0xfeedc0de00000000ull | (line & 0xffffffffu);
    if (store) store_word(env, REQUESTER, line, 0, word);

    // Past the timeout of attempt 3 a second line would have come by now, and the harness
    // reports it at the requester.
    env.run(6 * timeout + 200);
    env.quiesce(WAIT);
    check(env, request.data_cycle == data_cycle, "%s: the requester got a second line at cycle "
          "%llu", what.c_str(), static_cast<unsigned long long>(request.data_cycle));
    expect_state(env, REQUESTER, line,
                 store ? Agent::M : snoop == FWD_SHARED ? Agent::S : Agent::E);
    if (store) {
        const Agent::CacheLine* copy = env.agent(REQUESTER).copy(line);
        check(env, copy && word_at(copy->data, 0) == word, "%s: the requester lost its store",
              what.c_str());
    }
    expect_counts(env, before, 0, 1, 4, 1);
    expect_answer_log(env, ANSWER_SRSP_PARITY, MSG_SNOOP_RESPONSE, SRSP_FWD_DONE, 0);
    const LineData memory = env.ddr.read_line(line);
    check(env, poisoned(memory), "%s: memory holds the line with poison %d/%d", what.c_str(),
          memory.poison[0], memory.poison[1]);
    expect_registers(env, "after the lost FwdDone");

    // The stored word is merged over a poisoned beat, which stays poisoned.
    const LineData read = steps::read_line(env, line, READER, WAIT);
    check(env, poisoned(read), "%s: a later ReadNoSnp got poison %d/%d, expected both beats",
          what.c_str(), read.poison[0], read.poison[1]);
    expect_registers(env, "after the read back");
}

}  // namespace

std::vector<TestCase> snoop_recovery_tests() {
    std::vector<TestCase> list;
    const struct {
        const char* name;
        Snoop snoop;
    } cases[] = {{"fwd_shared", FWD_SHARED}, {"fwd_unique", FWD_UNIQUE}, {"recall", RECALL}};
    for (const auto& entry : cases)
        for (int beat : {0, 1}) {
            const Snoop snoop = entry.snoop;
            list.push_back({std::string("snoop_data_beat_lost_") + entry.name + "_beat" +
                                std::to_string(beat),
                            1, 40000, [snoop, beat](Env& env) { data_beat_lost(env, snoop, beat); }});
        }
    list.push_back({"snoop_data_beat_lost_atomic_beat0", 1, 40000,
                    [](Env& env) { data_beat_lost(env, ATOMIC, 0); }});
    list.push_back({"forward_done_lost_one_line_shared", 1, 40000,
                    [](Env& env) { forward_done_lost(env, FWD_SHARED, false); }});
    list.push_back({"forward_done_lost_one_line_unique", 1, 40000,
                    [](Env& env) { forward_done_lost(env, FWD_UNIQUE, false); }});
    list.push_back({"forward_done_lost_store_no_stale_line", 1, 40000,
                    [](Env& env) { forward_done_lost(env, FWD_UNIQUE, true); }});
    return list;
}

}  // namespace lhn
