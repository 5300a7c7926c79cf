// Top-level tests: Connections, the link, counters and interrupts
#include "tb_tests.h"

#include "Vbk_toe.h"

const std::vector<TestEntry>& link_tests() {
    static const std::vector<TestEntry> tests = {};
    return tests;
}
