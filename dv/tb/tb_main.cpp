// Entry point of the top-level testbench
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vlhn_top.h"
#include "amo_ref.h"
#include "env.h"
#include "tests.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

const char* plusarg(int argc, char** argv, const char* name) {
    const size_t length = std::strlen(name);
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], name, length) == 0) return argv[i] + length;
    return nullptr;
}

uint64_t name_hash(const std::string& text) {
    uint64_t hash = 0xcbf29ce484222325ull;
    for (char c : text) hash = (hash ^ static_cast<unsigned char>(c)) * 0x100000001b3ull;
    return hash;
}

}  // namespace

int main(int argc, char** argv) {
    using namespace lhn;

    if (plusarg(argc, argv, "+list_fp")) {
        for (const auto& test : all_tests())
            if (test.fp_record) std::printf("%s\n", test.name.c_str());
        return 0;
    }
    if (plusarg(argc, argv, "+list")) {
        for (const auto& test : all_tests()) std::printf("%s\n", test.name.c_str());
        return 0;
    }
    const char* name = plusarg(argc, argv, "+test=");
    if (!name) {
        std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+verbose] [+profile] | +list\n", argv[0]);
        return 2;
    }
    const TestCase* test = nullptr;
    for (const auto& candidate : all_tests())
        if (candidate.name == name) test = &candidate;
    if (!test) {
        std::printf("FAIL %s (no such test)\n", name);
        return 2;
    }
    const char* fp_path = plusarg(argc, argv, "+fp_log=");
    if (fp_path && test->fp_record) fp_log_open(fp_path);
    uint64_t seed = test->seed;
    if (const char* text = plusarg(argc, argv, "+seed=")) seed = std::strtoull(text, nullptr, 0);

    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto top = std::make_unique<Vlhn_top>(context.get(), "top");

    Env env(top.get(), context.get(), seed ^ name_hash(test->name));
    env.budget = test->budget;
    env.report.verbose = plusarg(argc, argv, "+verbose") != nullptr;
    env.profile = plusarg(argc, argv, "+profile") != nullptr;
    std::printf("test %s seed %llu\n", test->name.c_str(), static_cast<unsigned long long>(seed));

    try {
        env.reset_dut();
        test->body(env);
        env.quiesce();
        env.final_checks();
    } catch (const TestAbort& abort) {
        std::printf("test stopped: %s\n", abort.what());
    } catch (const std::exception& failure) {
        env.report.error("testbench exception: %s", failure.what());
    }
    top->final();
    fp_log_close();

#if VM_COVERAGE
    context->coveragep()->write();
#endif

    const bool pass = env.report.errors == 0;
    std::printf("%llu cycles, %d errors\n", static_cast<unsigned long long>(env.now),
                env.report.errors);
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", test->name.c_str());
    return pass ? 0 : 1;
}
