// Top-level test runner
#include "tb_bench.h"

#include "verilated.h"

#include <algorithm>
#include <map>
#include <cstring>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>


static void usage() {
    std::printf("usage: Vbk_toe [--seed N] [--out DIR] [--assert-limit N] [--known TEST] [--jobs N] [-v] [--list] TEST...\n");
}

int main(int argc, char** argv) {
    Options options;
    std::vector<std::string> names;
    std::vector<std::string> known;
    unsigned jobs = 1;
    for (int i = 1; i < argc; i++) {
        std::string argument = argv[i];
        if (argument == "--seed" && i + 1 < argc) options.seed = std::strtoull(argv[++i], nullptr, 0);
        else if (argument == "--out" && i + 1 < argc) options.out = argv[++i];
        else if (argument == "--assert-limit" && i + 1 < argc) options.assertion_limit = unsigned(std::strtoul(argv[++i], nullptr, 0));
        else if (argument == "--known" && i + 1 < argc) known.push_back(argv[++i]);
        else if (argument == "--jobs" && i + 1 < argc) jobs = std::max(1u, unsigned(std::strtoul(argv[++i], nullptr, 0)));
        else if (argument == "-v") options.verbose = true, Report::get().limit = 400;
        else if (argument == "--list") {
            for (auto& test : test_list()) std::printf("%s\n", test.name);
            return 0;
        } else if (argument.rfind("+", 0) == 0) continue;
        else if (argument == "-h" || argument == "--help") { usage(); return 0; }
        else names.push_back(argument);
    }
    if (names.empty()) {
        usage();
        return 2;
    }

    // Run each test in its own process so that a fatal stop ends only that test.
    // Up to --jobs tests run at once, each writing its own log, which is printed
    // when the test ends.
    mkdir(options.out.c_str(), 0755);
    unsigned passed = 0, failed = 0, known_failed = 0;
    std::map<pid_t, std::string> running;
    size_t next = 0;
    auto finish_one = [&]() {
        int status = 0;
        pid_t child = wait(&status);
        if (child <= 0) return;
        std::string name = running[child];
        running.erase(child);
        std::string log_path = options.out + "/" + name + ".log";
        if (FILE* log = std::fopen(log_path.c_str(), "r")) {
            char line[4096];
            while (std::fgets(line, sizeof line, log)) std::fputs(line, stdout);
            std::fclose(log);
        }
        bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
        if (!WIFEXITED(status)) std::printf("FAIL %s: test process ended by signal %d\n", name.c_str(), WTERMSIG(status));
        bool is_known = std::find(known.begin(), known.end(), name) != known.end();
        std::printf("%s %s%s\n", ok ? "PASS" : "FAIL", name.c_str(), !ok && is_known ? " (known issue)" : "");
        std::fflush(stdout);
        if (ok) passed++;
        else failed++;
        if (!ok && is_known) known_failed++;
    };
    while (next < names.size() || !running.empty()) {
        if (next < names.size() && running.size() < jobs) {
            const std::string& name = names[next++];
            const TestEntry* entry = nullptr;
            for (auto& test : test_list())
                if (name == test.name) entry = &test;
            if (!entry) {
                std::printf("FAIL %s: no such test\n", name.c_str());
                failed++;
                continue;
            }
            std::printf("top: running %s, seed %llu\n", name.c_str(), (unsigned long long)options.seed);
            std::fflush(stdout);
            pid_t child = fork();
            if (child == 0) {
                std::string log_path = options.out + "/" + name + ".log";
                if (FILE* log = std::freopen(log_path.c_str(), "w", stdout)) dup2(fileno(log), 2);
                Verilated::commandArgs(argc, argv);
                Options test_options = options;
                test_options.test = name;
                int code = run_bench_test(test_options, entry->body);
                std::fflush(stdout);
                _exit(code);
            }
            running[child] = name;
        } else {
            finish_one();
        }
    }

    // Failures listed as known issues are reported but do not fail the run
    std::printf("top: %u passed, %u failed\n", passed, failed);
    if (known_failed) std::printf("top: %u of the failures are listed known issues\n", known_failed);
    return failed > known_failed ? 1 : 0;
}
