// Snoop answers and write data that an agent loses or delays on command
#pragma once

#include <cstdint>
#include <map>
#include <utility>

namespace lhn {

struct AnswerFault {
    bool lose = false;
    int delay = 0;        // extra cycles before the answer may leave
    int beats = 2;        // write data: beats sent, the rest withheld
    int bad_header_beat = -1;  // snoop data: this beat goes out with a header parity error
    bool bad_parity = false;   // snoop response: parity error
};

struct AnswerFaults {
    // snoop answers by line and attempt, attempt -1 for every attempt
    std::map<std::pair<uint64_t, int>, AnswerFault> snoop;
    // write data by line, for the next data message of the line
    std::map<uint64_t, AnswerFault> write;
    // snoops held in the mesh before they reach the agent, by line and attempt, or lost
    // on the way (a hold of -1)
    std::map<std::pair<uint64_t, int>, int> hold;
    void lose_snoops(uint64_t line, int first, int last) {
        for (int attempt = first; attempt <= last; ++attempt) hold[{line, attempt}] = -1;
    }
    // credit grants the agent keeps without resending its request
    bool ignore_grants = false;
    int grants_ignored = 0;

    int snoops_lost = 0;
    int writes_lost = 0;

    // a fault for one attempt is used once, so a later job of the line is not touched
    bool take_snoop(uint64_t line, int attempt, AnswerFault& fault) {
        auto it = snoop.find({line, attempt});
        if (it != snoop.end()) {
            fault = it->second;
            snoop.erase(it);
            return true;
        }
        it = snoop.find({line, -1});
        if (it == snoop.end()) return false;
        fault = it->second;
        return true;
    }

    void lose_snoop(uint64_t line, int attempt = -1) { snoop[{line, attempt}].lose = true; }
    void delay_snoop(uint64_t line, int attempt, int cycles) {
        snoop[{line, attempt}].delay = cycles;
    }
    void break_data_header(uint64_t line, int attempt, int beat) {
        snoop[{line, attempt}].bad_header_beat = beat;
    }
    void break_answer_parity(uint64_t line, int attempt) {
        snoop[{line, attempt}].bad_parity = true;
    }
    void clear() {
        snoop.clear();
        write.clear();
        hold.clear();
    }
};

}  // namespace lhn
