// Harness common types
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdarg>
#include <string>
#include <vector>
#include <deque>
#include <map>
#include <set>
#include <functional>

using u8 = uint8_t;
using u16 = uint16_t;
using u32 = uint32_t;
using u64 = uint64_t;
using i64 = int64_t;
using Bytes = std::vector<u8>;

// Seeded generator
class Random {
public:
    explicit Random(u64 seed = 1) { reseed(seed); }
    void reseed(u64 seed) {
        state_ = seed ^ 0x632BE59BD9B4E019ull;
        state_ = next() ^ (seed << 1);
    }
    u64 next() {
        u64 z = (state_ += 0x9E3779B97F4A7C15ull);
        z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
        z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
        return z ^ (z >> 31);
    }
    u64 below(u64 bound) { return bound ? next() % bound : 0; }
    u64 range(u64 low, u64 high) { return low + below(high - low + 1); }
    bool chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }
private:
    u64 state_;
};

// Test outcome collector
class Report {
public:
    static Report& get() { static Report instance; return instance; }
    void fail(const char* format, ...) {
        char text[1024];
        va_list args;
        va_start(args, format);
        vsnprintf(text, sizeof text, format, args);
        va_end(args);
        failures++;
        if (failures <= limit) std::printf("FAIL %s\n", text);
        if (failures == limit) std::printf("FAIL further failures not printed\n");
        std::fflush(stdout);
    }
    void note(const char* format, ...) {
        char text[1024];
        va_list args;
        va_start(args, format);
        vsnprintf(text, sizeof text, format, args);
        va_end(args);
        std::printf("  %s\n", text);
        std::fflush(stdout);
    }
    unsigned failures = 0;
    unsigned limit = 40;
};

#define TB_CHECK(condition, ...) \
    do { if (!(condition)) Report::get().fail(__VA_ARGS__); } while (0)

inline u16 get16le(const u8* p) { return u16(p[0] | (p[1] << 8)); }
inline u32 get32le(const u8* p) { return u32(p[0]) | (u32(p[1]) << 8) | (u32(p[2]) << 16) | (u32(p[3]) << 24); }
inline u64 get64le(const u8* p) { return u64(get32le(p)) | (u64(get32le(p + 4)) << 32); }
inline void put16le(u8* p, u16 v) { p[0] = u8(v); p[1] = u8(v >> 8); }
inline void put32le(u8* p, u32 v) { for (int i = 0; i < 4; i++) p[i] = u8(v >> (8 * i)); }
inline void put64le(u8* p, u64 v) { for (int i = 0; i < 8; i++) p[i] = u8(v >> (8 * i)); }
inline u16 get16be(const u8* p) { return u16((p[0] << 8) | p[1]); }
inline u32 get32be(const u8* p) { return (u32(p[0]) << 24) | (u32(p[1]) << 16) | (u32(p[2]) << 8) | p[3]; }
inline void put16be(u8* p, u16 v) { p[0] = u8(v >> 8); p[1] = u8(v); }
inline void put32be(u8* p, u32 v) { p[0] = u8(v >> 24); p[1] = u8(v >> 16); p[2] = u8(v >> 8); p[3] = u8(v); }

// Sequence arithmetic of RFC 9293
inline bool seq_lt(u32 a, u32 b) { return int32_t(a - b) < 0; }
inline bool seq_le(u32 a, u32 b) { return int32_t(a - b) <= 0; }
inline bool seq_gt(u32 a, u32 b) { return int32_t(a - b) > 0; }
inline bool seq_ge(u32 a, u32 b) { return int32_t(a - b) >= 0; }

constexpr u64 kPsPerNs = 1000;
constexpr u64 kCorePeriodPs = 1739;
constexpr u64 kMacPeriodPs = 2560;
