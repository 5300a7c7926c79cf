// Top-level tests: Loss recovery and retransmission
#include "tb_tests.h"

#include "Vbk_toe.h"

const std::vector<TestEntry>& recovery_tests() {
    static const std::vector<TestEntry> tests = {};
    return tests;
}
