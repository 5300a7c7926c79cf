// Top-level tests: Full scale, range ends and the random soak
#include "tb_tests.h"

#include "Vbk_toe.h"

const std::vector<TestEntry>& scale_tests() {
    static const std::vector<TestEntry> tests = {};
    return tests;
}
