// Top-level tests: Speculative fast path, early header emission and order latency
#include "tb_tests.h"

#include "Vbk_toe.h"

const std::vector<TestEntry>& fast_path_tests() {
    static const std::vector<TestEntry> tests = {};
    return tests;
}
