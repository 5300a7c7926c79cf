// Transaction-level reference model of the engine
#include "tb_model.h"

#include <fstream>
#include <sstream>

// Bounds follow tokens(i) = min(C, B + R (t(i) - t(w)) - charges, min over j of C - charges(j..i) + R (t(i) - t(j)))
// with C = B + 4R, the write at t(w) and the earlier decisions at t(j)
void BucketBounds::write(u64 new_rate, u32 new_burst, u64 early, u64 late) {
    rate = new_rate;
    burst = new_burst;
    written = true;
    i128 full = i128(burst) << 40;
    low_base_ = full - i128(rate) * i128(late);
    high_base_ = full - i128(rate) * i128(early);
}

i128 BucketBounds::lowest(u64 early) const {
    i128 full = cap();
    i128 value = low_base_ + i128(rate) * i128(early);
    if (value > full) value = full;
    return value < 0 ? 0 : value;
}

i128 BucketBounds::highest(u64 late) const {
    i128 full = cap();
    i128 value = high_base_ + i128(rate) * i128(late);
    return value > full ? full : value;
}

void BucketBounds::decided(bool charged, bool certain, bool possible, u64 early, u64 late) {
    i128 full = cap();
    i128 charge = charged ? i128(kTokenOne) : 0;
    i128 low_candidate = full - i128(rate) * i128(late);
    i128 high_candidate = full - i128(rate) * i128(early);
    if (possible) low_base_ = std::min(low_base_, low_candidate);
    if (certain) high_base_ = std::min(high_base_, high_candidate);
    low_base_ -= charge;
    high_base_ -= charge;
}

void BucketBounds::maybe_charged(u64 late) {
    low_base_ = std::min(low_base_, cap() - i128(rate) * i128(late));
    low_base_ -= i128(kTokenOne);
}

std::vector<RegisterSpec> load_register_table(const std::string& path) {
    std::vector<RegisterSpec> table;
    std::ifstream file(path);
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        std::string address, name, access, reset, mask, locked, sample;
        fields >> address >> name >> access >> reset >> mask >> locked >> sample;
        if (mask.empty()) continue;
        RegisterSpec spec;
        spec.address = u16(std::stoul(address, nullptr, 0));
        spec.name = name;
        spec.access = access;
        spec.reset = u32(std::stoul(reset, nullptr, 0));
        spec.mask = u32(std::stoul(mask, nullptr, 0));
        spec.locked = locked == "locked";
        if (!sample.empty()) spec.sample = u32(std::stoul(sample, nullptr, 0));
        table.push_back(spec);
    }
    return table;
}

const char* reason_name(int reason) {
    static const char* names[] = {"admitted", "malformed", "user disabled", "session down",
                                  "queue full", "user rate", "venue rate", "session closed"};
    return reason >= 0 && reason < 8 ? names[reason] : "unknown";
}
