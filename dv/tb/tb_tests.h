// Helpers shared by the top-level test files
#pragma once

#include "tb_bench.h"

constexpr u64 kRatePerSecond = 1099;             // 2^-40 tokens per ns for one order per second
constexpr u64 kRateTenMillion = 10995116277ull;   // ten million orders per second

extern const u8 kOrderTypes[];
extern const size_t kOrderTypeCount;

void standard_profile(u16 lengths[32]);
u16 type_length(u8 type);
void setup_common(Bench& bench, int sessions, int users_per_session, bool venue_buckets = true);
u16 random_user(Bench& bench, int session, int users_per_session);
void push_random_orders(Bench& bench, int count, int sessions, int users_per_session);
bool settle(Bench& bench, double timeout_us, double quiet_us = 60);
u32 counter(Bench& bench, int session, int index);
unsigned count_rejects(Bench& bench, int reason, int session = -1);
std::vector<Beat> truncate_beats(const Bytes& bytes, size_t keep_beats);

// One rate and burst of a bucket bound measurement, and what its orders came to
struct BucketCase {
    u16 user;
    double per_second;
    u32 burst;
    u64 rate = 0;
    u64 start_tb = 0;
    size_t first = 0;
    u64 cycles = 0;
    unsigned admitted = 0, rejected = 0, rate_rejects = 0, queue_rejects = 0;
    double elapsed_ns = 0, bound = 0, shortfall = 0;
};
void bucket_case_start(Bench& bench, BucketCase& item);
void bucket_case_finish(Bench& bench, BucketCase& item, double settle_us);
void bucket_verdict(const char* name, double worst, bool measured, const char* unmeasured);

// Test lists of the other test files, joined into test_list()
const std::vector<TestEntry>& fast_path_tests();
const std::vector<TestEntry>& recovery_tests();
const std::vector<TestEntry>& link_tests();
const std::vector<TestEntry>& scale_tests();
