// Transaction-level reference model of the engine
#pragma once

#include "tb_common.h"

#include <algorithm>

using i128 = __int128;

constexpr u64 kTokenOne = u64(1) << 40;
constexpr u64 kDtMax = (u64(1) << 46) - 1;

// Exact bucket of the specification
struct Bucket {
    u64 rate = 0;      // 2^-40 tokens per ns, 34 bits
    u32 burst = 0;
    u64 tokens = 0;    // 16.40
    u64 stamp = 0;
    void write(u64 new_rate, u32 new_burst, u64 now) {
        rate = new_rate & ((u64(1) << 34) - 1);
        burst = new_burst & 0xFFFF;
        tokens = u64(burst) << 40;
        stamp = now;
    }
    void refill(u64 now) {
        u64 dt = now > stamp ? now - stamp : 0;
        if (dt > kDtMax) dt = kDtMax;
        unsigned __int128 total = (unsigned __int128)tokens + (unsigned __int128)rate * dt;
        // The cap holds one decision period (4 ns) of refill past the burst
        unsigned __int128 cap = ((unsigned __int128)burst << 40) + 4 * (unsigned __int128)rate;
        tokens = u64(total > cap ? cap : total);
        stamp = now;
    }
    bool has_token() const { return tokens >= kTokenOne; }
    void charge() { tokens -= kTokenOne; }
};

// Bounds on a bucket whose decision times are known only to a window
class BucketBounds {
public:
    void write(u64 rate, u32 burst, u64 early, u64 late);
    // Tokens before a decision in [early, late], in 2^-40 units
    i128 lowest(u64 early) const;
    i128 highest(u64 late) const;
    // A refill that certainly or possibly took place adds a cap point
    void decided(bool charged, bool certain, bool possible, u64 early, u64 late);
    // An order whose outcome was lost, for example to a core reset, may have taken a token
    void maybe_charged(u64 late);
    bool written = false;
    unsigned backward = 0;   // backward time-base loads before the write
    u64 rate = 0;
    u32 burst = 0;
private:
    i128 cap() const { return (i128(burst) << 40) + 4 * i128(rate); }
    i128 low_base_ = 0, high_base_ = 0;
};

// Time base with the per-cycle increment of the specification, over its loads
class TimeBaseModel {
public:
    u64 increment = (u64(1) << 32) | 0xBD37A6F5ull;   // 32.32 ns per cycle
    void load(u64 value_ns, u64 cycle_early, u64 cycle_late) { loads_.push_back({value_ns, cycle_early, cycle_late}); }
    void clear() { loads_.clear(); }
    u64 earliest(u64 cycle) const { return bound(cycle, int(loads_.size()) - 1, false); }
    u64 latest(u64 cycle) const { return bound(cycle, int(loads_.size()) - 1, true); }
private:
    struct Load {
        u64 value, early, late;
    };
    u64 advance(u64 value, u64 from, u64 cycle) const {
        if (cycle <= from) return value;
        return value + u64(((unsigned __int128)(cycle - from) * increment) >> 32);
    }
    u64 bound(u64 cycle, int index, bool high) const {
        while (index >= 0 && loads_[size_t(index)].early > cycle) index--;
        if (index < 0) return high ? advance(0, 0, cycle) : 0;
        const Load& load = loads_[size_t(index)];
        if (cycle >= load.late) return high ? advance(load.value, load.early, cycle) : advance(load.value, load.late, cycle);
        // The load may not have happened yet
        u64 before = bound(cycle, index - 1, high);
        u64 after = high ? advance(load.value, load.early, cycle) : load.value;
        return high ? std::max(before, after) : std::min(before, after);
    }
    std::vector<Load> loads_;
};

// Register file expectations
struct RegisterSpec {
    u16 address;
    std::string name;
    std::string access;   // RW RO W1C WO
    u32 reset;
    u32 mask;             // writable and readable bits
    bool locked = false;
    u32 sample = 0;       // in-range value of a setting with a stated range
};
std::vector<RegisterSpec> load_register_table(const std::string& path);

// Profile tables
struct ProfileModel {
    u8 units[16][32] = {{0}};
    u16 length(int profile, int type) const {
        u8 value = units[profile & 15][type & 31];
        if (value < 4 || value > 32) return 0;
        return u16(value) * 8;
    }
    u32 register_word(int profile, int group) const {
        u32 word = 0;
        for (int i = 0; i < 4; i++) word |= u32(units[profile][4 * group + i]) << (8 * i);
        return word;
    }
};

struct UserEntry {
    int session = 0;
    int profile = 0;
    bool enabled = false;
    bool written = false;
};

// Local reject reasons
enum Reason {
    kAdmitted = 0, kMalformed = 1, kUserDisabled = 2, kSessionDown = 3, kQueueFull = 4,
    kUserRate = 5, kVenueRate = 6, kSessionClosed = 7
};
const char* reason_name(int reason);
