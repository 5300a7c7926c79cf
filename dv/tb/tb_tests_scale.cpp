// Top-level tests: Full scale, range ends and the random soak
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>
#include <cmath>

namespace {

// Profile 1: the short orders of a second venue
void short_profile(u16 lengths[32]) {
    standard_profile(lengths);
    lengths[0] = 32;
    lengths[1] = 48;
    lengths[2] = 64;
    lengths[3] = 40;
    lengths[4] = 32;
    lengths[5] = 56;
}

// Profile 2: long orders only
void long_profile(u16 lengths[32]) {
    standard_profile(lengths);
    lengths[0] = 256;
    lengths[1] = 200;
    lengths[2] = 128;
    lengths[3] = 96;
    lengths[4] = 248;
    lengths[5] = 160;
}

// Users, profiles and sessions of one run
struct Population {
    int sessions = 64;
    std::vector<std::vector<u16>> users;
    bool open[64] = {false};
    SessionSettings settings[64];
};

void program_profiles(Bench& bench) {
    u16 lengths[32];
    standard_profile(lengths);
    bench.program_profile(0, lengths);
    short_profile(lengths);
    bench.program_profile(1, lengths);
    long_profile(lengths);
    bench.program_profile(2, lengths);
}

u16 order_length(Bench& bench, u16 user, u8 type) {
    return bench.profiles.length(bench.users[user].profile, type);
}

// Write every user of the population, with tight buckets on user 4 of each session and on venue 7
void program_users(Bench& bench, Population& population, bool tight) {
    double delay = bench.axil_delay_probability;
    bench.axil_delay_probability = 0.05;
    for (int s = 0; s < population.sessions; s++) {
        if (tight && s == 7) bench.write_bucket(0x10000u | u32(s), kRatePerSecond * 1000000, 8);
        else bench.write_bucket(0x10000u | u32(s), kRateTenMillion * 3, 65535);
        for (u16 user : population.users[size_t(s)]) {
            bench.write_user(user, s, int(user % 3), true);
            if (tight && user == population.users[size_t(s)][4]) bench.write_bucket(user, kRatePerSecond * 200000, 3);
            else bench.write_bucket(user, kRateTenMillion, 65535);
        }
    }
    bench.axil_delay_probability = delay;
}

// Open the listed sessions together and wait for all of them
bool open_sessions(Bench& bench, Population& population, const std::vector<int>& list, double timeout_us) {
    size_t since = bench.events.size();
    for (int s : list) {
        bench.write_session(s, population.settings[s]);
        bench.command(s, 1);
    }
    bool ok = true;
    for (int s : list) {
        bool opened = bench.wait_state(s, 3, timeout_us, since);
        bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps});
        if (!opened) Report::get().fail("session %d did not reach ESTABLISHED", s);
        population.open[s] = opened;
        ok &= opened;
    }
    return ok;
}

// Random session settings with one 4 KiB partition each
SessionSettings random_settings(Bench& bench, int session) {
    const u32 mss_choices[] = {88, 536, 1000, 1460, 1460, 1460};
    const u32 cutoff_choices[] = {0, 100, 500, 2000, 20000};
    const u32 limit_choices[] = {0, 0, 1, 4, 16};
    SessionSettings settings;
    settings.mss = mss_choices[bench.random.below(6)];
    settings.wscale = u32(bench.random.below(15));
    settings.receive_window = settings.wscale == 0 ? 65535 : 262144;
    settings.cutoff = cutoff_choices[bench.random.below(5)];
    settings.order_limit = limit_choices[bench.random.below(5)];
    settings.ctrl = u32(bench.random.below(4));
    settings.partition_base = u32(session);
    settings.partition_size = 1;
    settings.min_rto = u32(bench.random.range(20, 100)) * 1000;
    settings.max_rto = 400000;
    settings.delack = u32(bench.random.range(2, 40)) * 1000;
    return settings;
}

// Orders of random users, session messages and flushes
void push_mix(Bench& bench, Population& population, int count) {
    for (int i = 0; i < count; i++) {
        int session = int(bench.random.below(u64(population.sessions)));
        auto& users = population.users[size_t(session)];
        unsigned pick = unsigned(bench.random.below(100));
        if (pick < 3) {
            bench.push_flush(session);
        } else if (pick < 7) {
            bool status = bench.random.chance(0.5);
            bench.push_session_message(session, status ? 12 : 13, status ? 32 : 40);
        } else {
            u16 user = users[bench.random.below(users.size())];
            u8 type = kOrderTypes[bench.random.below(kOrderTypeCount)];
            bench.push_order(user, type, order_length(bench, user, type));
        }
    }
}

// Register traffic beside the data: counters, status and a cutoff change
void register_traffic(Bench& bench, Population& population, std::vector<std::shared_ptr<Bench::AxiRead>>& reads) {
    int session = int(bench.random.below(u64(population.sessions)));
    reads.push_back(bench.post_read(u16(0x2000 + 64 * session + 4 * bench.random.below(16))));
    reads.push_back(bench.post_read(u16(0x3000 + 4 * session)));
    reads.push_back(bench.post_read(u16(0x0080 + 4 * bench.random.below(16))));
    if (bench.random.chance(0.3)) {
        u32 cutoff = u32(bench.random.range(0, 5)) * 400;
        bench.post_write(u16(0x1000 + 64 * session + 0x1C), cutoff);
        bench.settings[session].cutoff = cutoff;
        population.settings[session].cutoff = cutoff;
    }
}

enum SoakEvent { kNone, kPeerReset, kClose, kMacReset, kCoreReset };

const char* event_name(int event) {
    const char* names[] = {"no reset", "peer reset", "close and reopen", "MAC reset", "core reset"};
    return names[event];
}

// Whole setup, also after a core reset
bool soak_setup(Bench& bench, Population& population) {
    bench.program_globals();
    program_profiles(bench);
    program_users(bench, population, true);
    std::vector<int> all;
    for (int s = 0; s < population.sessions; s++) all.push_back(s);
    return open_sessions(bench, population, all, 2000);
}

int open_session_near(Population& population, int session, int step = 1) {
    for (int i = 0; i < 64 && !population.open[session]; i++) session = (session + step) % 64;
    return session;
}

void run_soak(Bench& bench, u64 seed, int rounds, int orders_per_round) {
    bench.random.reseed(seed);
    Report::get().note("soak seed %llu: %d rounds of %d messages on 64 sessions", (unsigned long long)seed, rounds,
                       orders_per_round);
    bench.watchdog_cycles = 400000000;
    bench.peer->config.tcp.rto_ps = 100000000;
    Population population;
    population.users.resize(64);
    for (int s = 0; s < 64; s++)
        for (int u = 0; u < 6; u++) population.users[size_t(s)].push_back(u16(1 + s * 200 + u * 31));
    for (int s = 0; s < 64; s++) {
        population.settings[s] = random_settings(bench, s);
        bench.queue_may_fill[s] = true;
        if (s % 8 == 3) bench.peer->receive_buffer_of_session[s] = 1024;
    }
    Report::get().note("programming 3 profiles and %d users", 64 * 6);
    if (!soak_setup(bench, population)) return;

    // Draw each reset kind once, the core reset in the middle, and faults and jumps per round
    std::vector<int> resets = {kPeerReset, kClose, kMacReset};
    while (int(resets.size()) < rounds - 1) resets.push_back(kNone);
    for (size_t i = resets.size(); i > 1; i--) std::swap(resets[i - 1], resets[bench.random.below(i)]);
    resets.insert(resets.begin() + rounds / 2, kCoreReset);

    std::vector<std::shared_ptr<Bench::AxiRead>> reads;
    unsigned fault_rounds = 0, zero_windows = 0, jumps_forward = 0, jumps_back = 0, rewrites = 0;
    std::vector<unsigned> small_frames;
    bench.on_engine_frame = [&](const LineFrame& frame) {
        if (frame.bytes.size() < 64 && small_frames.size() < 4) {
            std::string text;
            char hex[4];
            for (u8 byte : frame.bytes) { std::snprintf(hex, sizeof hex, "%02x", byte); text += hex; }
            Report::get().note("frame of %zu bytes starting at %.3f us (core cycle %llu, last core reset release at "
                               "cycle %llu): %s", frame.bytes.size(), frame.start_ps / 1e6,
                               (unsigned long long)bench.core_cycle, (unsigned long long)bench.core_release_cycle,
                               text.c_str());
            small_frames.push_back(unsigned(frame.bytes.size()));
        }
    };
    for (int round = 0; round < rounds; round++) {
        int event = resets[size_t(round)];
        int target = open_session_near(population, int(bench.random.below(64)));
        int quiet = open_session_near(population, int(bench.random.below(8)) * 8 + 3, 8);
        bool faults = event != kCoreReset && bench.random.chance(0.6);
        bool zero_window = quiet != target && population.open[quiet] && bench.random.chance(0.5);
        int jump = bench.random.chance(0.5) ? int(bench.random.below(2)) + 1 : 0;
        bool rewrite = bench.random.chance(0.4);
        bench.ingress_gap = bench.random.chance(0.3) ? 0 : 0.2 + 0.5 * double(bench.random.below(2));
        bench.response_backpressure = double(bench.random.below(4)) * 0.25;
        bench.axil_delay_probability = double(bench.random.below(3)) * 0.25;
        Report::get().note("round %d: %s on session %d, faults %s, zero window %s, time base %s, ingress gap %.1f, "
                           "response backpressure %.2f",
                           round, event_name(event), target, faults ? "on" : "off",
                           zero_window ? std::to_string(quiet).c_str() : "off",
                           jump == 1 ? "forward" : jump == 2 ? "back" : "held", bench.ingress_gap,
                           bench.response_backpressure);
        fault_rounds += faults;
        zero_windows += zero_window;
        jumps_forward += jump == 1;
        jumps_back += jump == 2;

        // Spare the session that is reset or closed from the faults, because its losses are never resent
        if (faults) {
            FaultPlan plan;
            plan.enabled = true;
            plan.drop = 0.02 * double(bench.random.range(1, 3));
            plan.duplicate = 0.03;
            plan.reorder = 0.03;
            plan.corrupt_checksum = 0.015;
            plan.corrupt_fcs = 0.015;
            if (event == kPeerReset || event == kClose) plan.spared.insert(target);
            bench.to_peer.plan = plan;
            bench.to_engine.plan = plan;
        }
        if (zero_window) {
            FaultRecord record;
            record.session = quiet;
            record.time_ps = bench.now_ps;
            record.kind = "zero window";
            for (int direction = 0; direction < 2; direction++) {
                record.direction = direction;
                bench.extra_faults.push_back(record);
            }
            bench.peer->pause(quiet, true);
        }

        // Trickle the orders in and land the reset and the jump in mid-traffic
        size_t first = bench.orders.size();
        Report::get().note("round %d starts at order %zu, %.3f us", round, first, bench.now_ps / 1e6);
        int pushed = 0;
        int event_at = int(bench.random.range(u64(orders_per_round) / 4, u64(orders_per_round) * 3 / 4));
        int jump_at = int(bench.random.below(u64(orders_per_round)));
        int rewrite_at = int(bench.random.below(u64(orders_per_round)));
        size_t since = bench.events.size();
        bool core_reset_now = false;
        while (pushed < orders_per_round || !bench.ingress_idle()) {
            if (pushed < orders_per_round && bench.ingress_pending() < 6) {
                // Send a burst past a tight user's bucket now and then
                if (bench.random.chance(0.05)) {
                    int session = open_session_near(population, int(bench.random.below(64)));
                    u16 user = population.users[size_t(session)][4];
                    for (int i = 0; i < 5; i++) bench.push_order(user, 3, order_length(bench, user, 3));
                    pushed += 5;
                } else {
                    push_mix(bench, population, 1);
                    pushed++;
                }
                if (pushed >= jump_at && jump) {
                    // Let the orders already pushed be decided first, because the model takes an order's
                    // count of backward loads when it is pushed
                    bench.run_until([&] { return bench.ingress_idle(); }, 400, "orders before the jump");
                    bench.run_ns(300);
                    u64 now_tb = bench.timebase.latest(bench.core_cycle);
                    u64 step = u64(bench.random.range(1, 2000)) * 1000000ull;
                    bench.load_timebase(jump == 1 ? now_tb + step : (now_tb > step ? now_tb - step : 0));
                    jump = 0;
                }
                if (pushed >= rewrite_at && rewrite) {
                    // Write a tight user's bucket again between its orders, with the ingress drained as for a jump
                    bench.run_until([&] { return bench.ingress_idle(); }, 400, "orders before the bucket write");
                    bench.run_ns(300);
                    int session = open_session_near(population, int(bench.random.below(64)));
                    u16 user = population.users[size_t(session)][4];
                    bench.write_bucket(user, kRatePerSecond * bench.random.range(50000, 400000),
                                       u32(bench.random.range(1, 6)));
                    rewrites++;
                    rewrite = false;
                }
                if (pushed >= event_at && event != kNone) {
                    if (event == kPeerReset) {
                        bench.unstable_since[target] = bench.now_ps;
                        bench.peer->reset(target, bench.now_ps);
                    } else if (event == kClose) {
                        bench.command(target, 2);
                    } else if (event == kMacReset) {
                        bench.mac_reset(unsigned(bench.random.range(8, 40)));
                    } else if (event == kCoreReset) {
                        core_reset_now = true;
                        break;
                    }
                    event_at = orders_per_round + 1;
                }
            }
            if (bench.random.chance(0.002)) register_traffic(bench, population, reads);
            bench.step();
        }

        // Reset the core with orders in flight, then set everything up again
        if (core_reset_now) {
            // Allow any outcome to orders still waiting, which meet a cleared profile table and closed sessions
            for (size_t i = first; i < bench.orders.size(); i++)
                if (!bench.orders[i].accepted) bench.orders[i].allowed.insert({1, 2, 3, 4, 5, 6, 7});
            u64 reset_ps = bench.now_ps;
            unsigned stale = 0;
            bench.on_response = [&](const ResponseRecord& response) {
                if (response.kind != 1 || response.bytes.size() < 16 || bench.core_in_reset()) return;
                u64 coid = get64le(&response.bytes[8]);
                if (!bench.order_of_coid.count(coid)) return;
                const OrderRecord& order = bench.orders[bench.order_of_coid[coid]];
                if (order.accepted && order.last_ps < reset_ps && stale++ < 4)
                    Report::get().note("reject %d of order %zu, accepted %.3f us before the core reset, delivered "
                                       "%.3f us after it", response.bytes[4], order.index,
                                       (reset_ps - order.last_ps) / 1e6, (response.time_ps - reset_ps) / 1e6);
            };
            bench.core_reset(unsigned(bench.random.range(5, 30)));
            bench.run_until([&] { return !bench.core_in_reset(); }, 5, "core reset release");
            bench.timebase.load(0, bench.core_release_cycle, bench.core_release_cycle + 16);
            for (int s = 0; s < 64; s++) population.open[s] = false;
            bench.run_until([&] { return bench.read(0x0000) == 0x424B0100u; }, 50, "the register port after reset");
            settle(bench, 1000);
            for (int s = 0; s < 64; s++) bench.unstable[s].push_back({reset_ps, bench.now_ps});
            bench.on_response = nullptr;
            TB_CHECK(stale == 0, "%u rejects of orders taken before the core reset were delivered after it", stale);
            for (size_t i = first; i < bench.orders.size(); i++) bench.orders[i].lost_allowed = true;
            Report::get().note("reprogramming after the core reset");
            if (!soak_setup(bench, population)) break;
            continue;
        }
        if (event == kMacReset) {
            bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "MAC reset release");
            bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
        }
        if (event == kPeerReset || event == kClose) {
            bool closed = bench.wait_state(target, 0, 3000, since);
            bench.unstable[target].push_back({bench.unstable_since[target], bench.now_ps + 2000000});
            TB_CHECK(closed, "round %d: session %d did not close after the %s", round, target, event_name(event));
            if (event == kPeerReset)
                for (size_t i = first; i < bench.orders.size(); i++)
                    if (bench.orders[i].session == target) bench.orders[i].lost_allowed = true;
            population.open[target] = false;
        }
        if (zero_window) {
            bench.run_ns(double(bench.random.range(20, 100)) * 1000);
            bench.peer->pause(quiet, false);
        }
        if (faults) {
            bench.run_ns(10000);
            bench.to_peer.plan.enabled = false;
            bench.to_engine.plan.enabled = false;
        }
        settle(bench, 6000);
        if (event == kPeerReset || event == kClose) {
            bench.run_ns(25000);
            open_sessions(bench, population, {target}, 2000);
        }
    }
    bench.on_engine_frame = nullptr;

    // Check the register reads beside the traffic
    unsigned answered = 0, errors = 0;
    for (auto& item : reads) {
        if (item->lost) continue;
        answered += item->done;
        errors += item->done && item->response != 0;
    }
    Report::get().note("register traffic: %zu reads posted, %u answered, %u with an error response", reads.size(),
                       answered, errors);
    TB_CHECK(errors == 0, "%u register reads beside the traffic answered with an error", errors);
    Report::get().note("%u rounds with faults, %u zero windows, %u forward and %u backward time-base jumps, %u bucket "
                       "writes in traffic, faults injected %zu toward the peer and %zu toward the engine",
                       fault_rounds, zero_windows, jumps_forward, jumps_back, rewrites, bench.to_peer.records.size(),
                       bench.to_engine.records.size());
    bench.final_checks();
}

// Every user through the register port, one order each over 64 sessions
void test_scale(Bench& bench) {
    bench.watchdog_cycles = 400000000;
    bench.program_globals();
    program_profiles(bench);
    Report::get().note("writing 16,384 users and their buckets");
    bench.axil_delay_probability = 0;
    for (int s = 0; s < 64; s++) bench.write_bucket(0x10000u | u32(s), kRateTenMillion * 3, 65535);
    for (u32 user = 0; user < 16384; user++) {
        bench.write_user(u16(user), int(user % 64), int((user / 64) % 3), true);
        bench.write_bucket(user, kRateTenMillion, 65535);
        if (user % 2048 == 2047) Report::get().note("%u users written at %.3f us", user + 1, bench.now_ps / 1e6);
    }
    bench.axil_delay_probability = 0.3;

    // Read a sample of entries back
    unsigned wrong = 0;
    for (u32 user = 0; user < 16384; user += 257) {
        bench.write(0x0100, user);
        bench.write(0x0108, 1);
        bench.run_until([&] { return !(bench.read(0x0108) & 0x80000000u); }, 20, "the user table read");
        u32 expected = (user % 64) | (((user / 64) % 3) << 8) | 0x10000u;
        u32 value = bench.read(0x0104);
        if (value != expected && wrong++ < 5)
            Report::get().fail("user %u reads back %08x, expected %08x", user, value, expected);
    }

    Population population;
    std::vector<int> all;
    for (int s = 0; s < 64; s++) {
        population.settings[s].partition_base = u32(s);
        population.settings[s].partition_size = 1;
        population.settings[s].cutoff = 1000;
        bench.queue_may_fill[s] = true;
        all.push_back(s);
    }
    if (!open_sessions(bench, population, all, 2000)) return;

    // Send one order from every user in a shuffled order, and again for those a full queue turned away
    std::vector<u16> pending(16384);
    for (u32 user = 0; user < 16384; user++) pending[user] = u16(user);
    bench.ingress_gap = 0.5;
    for (int pass = 0; pass < 4 && !pending.empty(); pass++) {
        for (size_t i = pending.size(); i > 1; i--) std::swap(pending[i - 1], pending[bench.random.below(i)]);
        Report::get().note("pass %d: orders from %zu users", pass, pending.size());
        std::vector<size_t> sent;
        for (u16 user : pending) {
            u8 type = kOrderTypes[bench.random.below(kOrderTypeCount)];
            sent.push_back(bench.push_order(user, type, order_length(bench, user, type)));
        }
        settle(bench, 20000);
        std::vector<u16> again;
        for (size_t index : sent)
            if (bench.orders[index].rejects && bench.orders[index].reject == kQueueFull)
                again.push_back(bench.orders[index].user);
        pending = again;
    }
    TB_CHECK(pending.empty(), "%zu users still turned away for a full queue after four passes", pending.size());

    // Count the users that heard from the venue
    std::vector<bool> answered(16384, false);
    for (auto& response : bench.responses)
        if (response.kind == 0 && response.dest >= 0 && response.dest < 16384) answered[size_t(response.dest)] = true;
    unsigned silent = unsigned(std::count(answered.begin(), answered.end(), false));
    Report::get().note("%u of 16,384 users received a venue response", 16384 - silent);
    TB_CHECK(silent == 0, "%u users received no venue response", silent);
    bench.final_checks();
}

constexpr double kEngineNsPerHarnessNs = 1.7391304 / 1.739;

// Start of the first frame that carries a client order ID
class OrderWatch {
public:
    explicit OrderWatch(Bench& bench) : bench_(bench) {
        bench.on_engine_frame = [this](const LineFrame& frame) {
            if (!coid_ || start_ps || frame.bytes.size() < 80) return;
            for (size_t i = 54; i + 8 <= frame.bytes.size(); i++)
                if (get64le(&frame.bytes[i]) == coid_) {
                    start_ps = frame.start_ps;
                    return;
                }
        };
    }
    ~OrderWatch() { bench_.on_engine_frame = nullptr; }

    // Nanoseconds from the order's last ingress beat to its frame, negative when it never left
    double send(u16 user, u8 type, double timeout_us, const std::function<void()>& meanwhile = nullptr) {
        start_ps = 0;
        size_t index = bench_.push_order(user, type, type_length(type), &coid_);
        bench_.run_until([&] { return bench_.orders[index].accepted; }, 50, "the order");
        if (meanwhile) meanwhile();
        bench_.run_until([&] { return start_ps != 0; }, timeout_us, "the order's frame");
        coid_ = 0;
        return start_ps ? (double(start_ps) - double(bench_.orders[index].last_ps)) / 1000.0 : -1;
    }
    u64 start_ps = 0;

private:
    Bench& bench_;
    u64 coid_ = 0;
};

SessionSettings partition_settings(u32 base, u32 size) {
    SessionSettings settings;
    settings.partition_base = base;
    settings.partition_size = size;
    return settings;
}

// Cutoff of 0, 1 ns and 1 ms, and a flush that closes a long batch
void test_range_cutoff(Bench& bench) {
    setup_common(bench, 3, 1);
    const u32 cutoffs[] = {0, 1, 1000000};
    for (int s = 0; s < 3; s++) {
        SessionSettings settings = partition_settings(u32(16 * s), 16);
        settings.cutoff = cutoffs[s];
        if (!bench.open_session(s, settings)) return;
    }
    bench.ingress_gap = 0;
    OrderWatch watch(bench);
    for (int s = 0; s < 3; s++) {
        settle(bench, 400, 30);
        // Count the delay on the engine's clock, whose cycle is 1.7391304 ns against the harness's 1.739 ns
        double delay = watch.send(u16(1 + s), 0, 1200) * kEngineNsPerHarnessNs;
        double low = cutoffs[s], high = cutoffs[s] + 1000.0;
        std::printf("range-cutoff: CUTOFF %u ns: order left after %.1f ns of engine time, expected %.0f to %.0f ns\n",
                    cutoffs[s], delay, low, high);
        TB_CHECK(delay >= low && delay <= high, "CUTOFF %u: order left after %.1f ns", cutoffs[s], delay);
    }

    // Flush 10 us into a 1 ms batch
    settle(bench, 400, 30);
    double delay = watch.send(3, 0, 1200, [&] {
        bench.run_ns(10000);
        bench.push_flush(2);
    });
    std::printf("range-cutoff: flush 10 us into a 1 ms batch: order left after %.1f ns\n", delay);
    TB_CHECK(delay >= 10000 && delay <= 11000, "flushed order left after %.1f ns", delay);
    settle(bench, 400);
    bench.final_checks();
}

// MIN_RTO at 10 us and at 1 s
void test_range_rto(Bench& bench) {
    setup_common(bench, 2, 2);
    bench.peer->config.tcp.ack_every_segment = true;
    SessionSettings fast = partition_settings(0, 16);
    fast.cutoff = 0;
    fast.min_rto = 10000;
    fast.max_rto = 1000000;
    SessionSettings slow = partition_settings(16, 16);
    slow.cutoff = 0;
    slow.min_rto = 1000000000;
    slow.max_rto = 1000000000;
    if (!bench.open_session(0, fast) || !bench.open_session(1, slow)) return;
    Report::get().note("RTT samples on both sessions");
    for (int i = 0; i < 40; i++) {
        bench.push_order(u16(1 + i % 2), 3, 32);
        bench.push_order(u16(3 + i % 2), 3, 32);
        bench.run_ns(500);
    }
    settle(bench, 400);

    // Lose one segment of each session, the only one in flight
    u64 lost_ps = 0, resent_ps = 0;
    u32 lost_seq = 0;
    int watched = 0;
    bench.on_engine_frame = [&](const LineFrame& frame) {
        if (frame.bytes.size() < 64 || frame_crc(frame.bytes.data(), frame.bytes.size() - 4) !=
                                           get32le(&frame.bytes[frame.bytes.size() - 4]))
            return;
        ParsedFrame parsed = parse_frame(Bytes(frame.bytes.begin(), frame.bytes.end() - 4));
        if (parsed.kind != ParsedFrame::kTcp || bench.session_of_port(parsed.tcp.source_port) != watched) return;
        if (parsed.tcp.payload.empty()) return;
        if (!lost_ps) {
            lost_ps = frame.start_ps;
            lost_seq = parsed.tcp.seq;
        } else if (!resent_ps && parsed.tcp.seq == lost_seq) {
            resent_ps = frame.start_ps;
        }
    };
    u32 expiries_before = counter(bench, 0, 3);
    bench.to_peer.drop_next_data(0, 1);
    bench.push_order(1, 3, 32);
    bench.run_until([&] { return resent_ps != 0; }, 200, "the resend after a 10 us RTO");
    double gap = (double(resent_ps) - double(lost_ps)) / 1000.0;
    std::printf("range-rto: MIN_RTO 10 us: resend %.1f ns after the original, %u RTO expiries\n", gap,
                counter(bench, 0, 3) - expiries_before);
    TB_CHECK(resent_ps && gap >= 10000 && gap <= 15000, "resend %.1f ns after the original with MIN_RTO 10 us", gap);
    TB_CHECK(counter(bench, 0, 3) - expiries_before == 1, "session 0 counted %u RTO expiries",
             counter(bench, 0, 3) - expiries_before);
    settle(bench, 400);

    // Recover by duplicate ACKs alone with MIN_RTO 1 s
    watched = 1;
    lost_ps = resent_ps = 0;
    expiries_before = counter(bench, 1, 3);
    bench.to_peer.drop_next_data(1, 1);
    bench.push_order(3, 3, 32);
    bench.run_until([&] { return lost_ps != 0; }, 50, "the segment to be lost");
    bench.run_ns(100000);
    TB_CHECK(!resent_ps, "MIN_RTO 1 s: resend after %.1f ns with no duplicate ACK",
             (double(resent_ps) - double(lost_ps)) / 1000.0);
    for (int i = 0; i < 6 && !resent_ps; i++) {
        bench.push_order(3, 3, 32);
        bench.run_ns(2000);
    }
    bench.run_until([&] { return resent_ps != 0; }, 50, "the fast retransmit");
    std::printf("range-rto: MIN_RTO 1 s: no resend for 100 us, then a fast retransmit %.1f us after the original, "
                "%u RTO expiries\n",
                (double(resent_ps) - double(lost_ps)) / 1e6, counter(bench, 1, 3) - expiries_before);
    TB_CHECK(counter(bench, 1, 3) == expiries_before, "MIN_RTO 1 s: %u RTO expiries",
             counter(bench, 1, 3) - expiries_before);
    bench.on_engine_frame = nullptr;
    settle(bench, 400);
    bench.final_checks();
}

// Time-base jumps with data in flight, which must touch neither the cutoff nor a protocol timer
void test_range_timebase(Bench& bench) {
    setup_common(bench, 1, 2);
    SessionSettings settings = partition_settings(0, 16);
    settings.cutoff = 20000;
    settings.min_rto = 50000;
    settings.max_rto = 50000;
    settings.delack = 20000;
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    OrderWatch watch(bench);
    const double jumps_s[] = {0, 1000, -1000, 1000, -999.5};
    u32 expiries_before = counter(bench, 0, 3), resends_before = counter(bench, 0, 2);
    double baseline = 0;
    for (double jump : jumps_s) {
        settle(bench, 400, 30);

        // Hold the peer's ACKs across the jump and open the batch with the watched order
        bench.peer->hold_acks(0, true);
        double delay = watch.send(1, 0, 100, [&] {
            for (int i = 0; i < 20; i++) bench.push_order(2, 0, 64);
            bench.run_ns(5000);
            if (jump == 0) return;
            u64 now_tb = bench.timebase.latest(bench.core_cycle);
            i64 step = i64(jump * 1e9);
            bench.load_timebase(u64(i64(now_tb) + step));
        });
        bench.run_ns(20000);
        bench.peer->hold_acks(0, false);
        if (jump == 0) {
            baseline = delay;
            std::printf("range-timebase: no jump: order left %.1f ns after its last beat, CUTOFF 20,000 ns\n", delay);
            TB_CHECK(delay > 0, "the order without a jump never left");
            continue;
        }
        std::printf("range-timebase: jump of %+.1f s with data in flight: order left %.1f ns after its last beat, "
                    "%+.1f ns from the run without a jump\n", jump, delay, delay - baseline);
        TB_CHECK(std::fabs(delay - baseline) <= 10, "jump of %+.1f s: order left after %.1f ns, %.1f ns without a jump",
                 jump, delay, baseline);
    }
    settle(bench, 400);
    u32 expiries = counter(bench, 0, 3) - expiries_before, resends = counter(bench, 0, 2) - resends_before;
    std::printf("range-timebase: %u RTO expiries and %u resends over the jumps, none expected\n", expiries, resends);
    TB_CHECK(expiries == 0 && resends == 0, "%u RTO expiries and %u resends with no loss", expiries, resends);
    bench.final_checks();
}

// The time base carried out of its low 32 bits with orders at a user's rate. The time base is loaded 20 us
// below a multiple of 2^32 ns and a user at 2.5 million orders per second offers faster than its rate across
// the carry. Each admission must fit the bucket bounds of the final checks, the count over the window must
// stay within the burst plus the refill and fall short of it by at most one order, and the time base read
// back must have carried into its high word.
void test_range_timebase_carry(Bench& bench) {
    const u64 boundary = u64(0x100) << 32;
    const u64 rate = (u64(1) << 40) / 400;
    const u32 burst = 2;
    setup_common(bench, 1, 2);
    SessionSettings settings = partition_settings(0, 16);
    settings.cutoff = 0;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    bench.ingress_gap = 0;
    settle(bench, 400, 10);

    Report::get().note("time base loaded 20 us below %llu ns", (unsigned long long)boundary);
    bench.load_timebase(boundary - 20000);
    bench.write_bucket(1, rate, burst);
    u64 start_tb = bench.bucket_writes.back().early;
    size_t first = bench.orders.size();
    auto read_timebase = [&] {
        u32 low = bench.read(0x0020);
        return (u64(bench.read(0x0024)) << 32) | low;
    };
    u64 before = read_timebase();
    u64 until = bench.now_ps + 40000000;
    while (bench.now_ps < until) {
        if (bench.ingress_pending() < 2) bench.push_order(1, 3, 32);
        bench.step();
    }
    bench.run_until([&] { return bench.ingress_idle(); }, 400, "the orders across the carry");
    u64 after = read_timebase();
    settle(bench, 400, 10);

    // Count the window's outcomes against the burst plus the refill since the write
    size_t last = bench.orders.size() - 1;
    unsigned admitted = 0, rate_rejects = 0;
    for (size_t i = first; i <= last; i++) {
        if (!bench.orders[i].rejects) admitted++;
        else if (bench.orders[i].reject == kUserRate) rate_rejects++;
    }
    u64 end_tb = bench.timebase.latest(bench.orders[last].last_cycle);
    double bound = burst + double(rate) * double(end_tb - start_tb) / 1099511627776.0;
    Report::get().note("time base read %llu before and %llu after, %zu orders: %u admitted, %u rejected for the user "
                       "rate, bound %.2f",
                       (unsigned long long)before, (unsigned long long)after, last + 1 - first, admitted, rate_rejects,
                       bound);
    TB_CHECK(before < boundary && after >= boundary && after - before < 100000,
             "time base read %llu and then %llu, expected a carry past %llu", (unsigned long long)before,
             (unsigned long long)after, (unsigned long long)boundary);
    TB_CHECK(admitted <= bound && admitted + 1 >= bound, "%u orders admitted across the carry, bound %.2f", admitted,
             bound);
    TB_CHECK(rate_rejects > 0, "no order was rejected for the user rate, so the bucket never limited the window");
    bench.final_checks();
}

// Window scale 0 and 14 on both sides, peer windows above 64 KiB, and a window that shrinks
void test_range_wscale(Bench& bench) {
    setup_common(bench, 2, 2);
    bench.peer->receive_buffer_of_session[1] = 256 * 1024;
    SessionSettings narrow = partition_settings(0, 32);
    narrow.wscale = 0;
    narrow.receive_window = 65535;
    narrow.cutoff = 500;
    SessionSettings wide = partition_settings(32, 32);
    wide.wscale = 14;
    wide.receive_window = 1u << 20;
    wide.cutoff = 500;
    bench.peer->config.tcp.wscale = 0;
    if (!bench.open_session(0, narrow)) return;
    bench.peer->config.tcp.wscale = 14;
    if (!bench.open_session(1, wide)) return;
    bench.queue_may_fill[0] = bench.queue_may_fill[1] = true;
    Peer::Connection* first = bench.peer->current(0);
    Peer::Connection* second = bench.peer->current(1);
    if (!first || !second) {
        Report::get().fail("peer connections missing");
        return;
    }
    Report::get().note("shifts seen by the peer: session 0 sends %d receives %d, session 1 sends %d receives %d",
                       first->tcp->send_shift, first->tcp->receive_shift, second->tcp->send_shift,
                       second->tcp->receive_shift);
    TB_CHECK(first->tcp->send_shift == 0 && second->tcp->send_shift == 14,
             "engine window scales %d and %d, set 0 and 14", first->tcp->send_shift, second->tcp->send_shift);
    TB_CHECK(second->tcp->receive_shift == 14, "peer scale 14 not in use on session 1 (%d)",
             second->tcp->receive_shift);
    push_random_orders(bench, 300, 2, 2);
    settle(bench, 2000);
    Report::get().note("engine windows at the peer: %u bytes on session 0, %u bytes on session 1", first->tcp->snd_wnd,
                       second->tcp->snd_wnd);
    TB_CHECK(second->tcp->snd_wnd > 65535, "session 1 window %u is not above 64 KiB", second->tcp->snd_wnd);

    // Stop the peer reading, so that its window narrows under the engine's data
    Report::get().note("peer stops reading on session 1");
    FaultRecord record;
    record.session = 1;
    record.time_ps = bench.now_ps;
    record.kind = "zero window";
    for (int direction = 0; direction < 2; direction++) {
        record.direction = direction;
        bench.extra_faults.push_back(record);
    }
    bench.peer->pause(1, true);
    auto window_bytes = [&] { return second->tcp->advertised_window() << second->tcp->receive_shift; };
    u32 widest = window_bytes(), narrowest = widest;
    for (int i = 0; i < 1400; i++) {
        bench.push_order(u16(3 + i % 2), 2, 256);
        if (i % 50 == 49) {
            bench.run_until([&] { return bench.ingress_pending() < 20; }, 400, "orders");
            narrowest = std::min(narrowest, window_bytes());
        }
    }
    bench.run_until([&] { return bench.ingress_idle(); }, 2000, "orders into a shrinking window");
    bench.run_ns(50000);
    narrowest = std::min(narrowest, window_bytes());
    Report::get().note("peer window on session 1 went from %u to %u bytes", widest, narrowest);
    TB_CHECK(widest > 65535 && narrowest < widest / 4, "peer window went from %u to %u bytes only", widest, narrowest);
    bench.peer->pause(1, false);
    settle(bench, 4000);
    bench.final_checks();
}

// Partitions of 128, 64, 32, 16 and four of 4 KiB fill the 256 KiB, each sent past its wrap, then one of 256 KiB
void test_range_partitions(Bench& bench) {
    setup_common(bench, 9, 2);
    const u32 sizes[] = {32, 16, 8, 4, 1, 1, 1, 1};
    u32 base = 0;
    for (int s = 0; s < 8; s++) {
        SessionSettings settings = partition_settings(base, sizes[s]);
        settings.cutoff = 500;
        base += sizes[s];
        bench.queue_may_fill[s] = true;
        if (!bench.open_session(s, settings)) return;
    }
    Report::get().note("partitions use %u of 64 units", base);
    std::vector<u64> target(8);
    for (int s = 0; s < 8; s++) target[size_t(s)] = u64(sizes[s]) * 4096 * 5 / 4;
    for (int step = 0; step < 4000; step++) {
        bool more = false;
        for (int s = 0; s < 8; s++) {
            if (bench.monitor.sessions[s].stream.size() >= target[size_t(s)]) continue;
            more = true;
            bench.push_order(u16(1 + 2 * s + int(bench.random.below(2))), 2, 256);
        }
        if (!more) break;
        bench.run_until([&] { return bench.ingress_pending() < 16; }, 400, "orders");
        bench.run_ns(300);
    }
    settle(bench, 4000);
    for (int s = 0; s < 8; s++) {
        u64 sent = bench.monitor.sessions[s].stream.size();
        Report::get().note("session %d: partition of %u KiB, %llu bytes sent", s, sizes[s] * 4,
                           (unsigned long long)sent);
        TB_CHECK(sent > u64(sizes[s]) * 4096, "session %d sent %llu bytes, not past its %u KiB partition", s,
                 (unsigned long long)sent, sizes[s] * 4);
    }

    // Open one session over the whole buffer
    Report::get().note("closing, then one session with a partition of 256 KiB");
    size_t since = bench.events.size();
    for (int s = 0; s < 8; s++) bench.command(s, 2);
    for (int s = 0; s < 8; s++) {
        bench.wait_state(s, 0, 800, since);
        bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps + 2000000});
    }
    bench.run_ns(25000);
    SessionSettings whole = partition_settings(0, 64);
    whole.cutoff = 500;
    bench.queue_may_fill[8] = true;
    if (!bench.open_session(8, whole)) return;
    for (int i = 0; i < 1300; i++) {
        bench.push_order(u16(17 + i % 2), 2, 256);
        if (i % 64 == 63) bench.run_until([&] { return bench.ingress_pending() < 64; }, 400, "orders");
    }
    settle(bench, 4000);
    u64 sent = bench.monitor.sessions[8].stream.size();
    Report::get().note("session 8: partition of 256 KiB, %llu bytes sent", (unsigned long long)sent);
    TB_CHECK(sent > 262144, "session 8 sent %llu bytes, not past its 256 KiB partition", (unsigned long long)sent);
    bench.final_checks();
}

// Order-count limits of 1 and 65,535, and queue limits at both ends
void test_range_limits(Bench& bench) {
    setup_common(bench, 4, 1);
    SessionSettings single = partition_settings(0, 8);
    single.cutoff = 1000000;
    single.order_limit = 1;
    SessionSettings largest = partition_settings(8, 8);
    largest.cutoff = 1000000;
    largest.order_limit = 65535;
    SessionSettings tight = partition_settings(16, 8);
    tight.queue_limit = 32;
    tight.cutoff = 0;
    SessionSettings loose = partition_settings(24, 1);
    loose.queue_limit = 0x7FFFF;
    loose.cutoff = 0;
    if (!bench.open_session(0, single) || !bench.open_session(1, largest) || !bench.open_session(2, tight) ||
        !bench.open_session(3, loose))
        return;
    bench.ingress_gap = 0;
    bench.queue_may_fill[2] = bench.queue_may_fill[3] = true;

    // Close each batch at once with a limit of one despite a 1 ms cutoff
    {
        OrderWatch watch(bench);
        double worst = 0;
        for (int i = 0; i < 8; i++) {
            double delay = watch.send(1, i % 2 ? 3 : 2, 100);
            worst = delay < 0 ? 1e9 : std::max(worst, delay);
        }
        std::printf("range-limits: ORDER_LIMIT 1 with a 1 ms cutoff: worst %.1f ns from the last beat to the frame, "
                    "32- and 256-byte orders\n", worst);
        TB_CHECK(worst < 2000, "ORDER_LIMIT 1: an order waited %.1f ns", worst);
    }

    // Leave the MSS to close the batch under the largest limit
    {
        OrderWatch watch(bench);
        double delay = watch.send(2, 3, 100, [&] {
            for (int i = 0; i < 60; i++) bench.push_order(2, 3, 32);
        });
        std::printf("range-limits: ORDER_LIMIT 65,535: 61 orders of 32 bytes, the first left %.1f ns after its beat\n",
                    delay);
        TB_CHECK(delay >= 0 && delay < 1000000, "ORDER_LIMIT 65,535: the MSS did not close a full batch");
        bench.push_flush(1);
        settle(bench, 400);
    }

    // Hold one 32-byte order under QUEUE_LIMIT 32 while the peer keeps its ACKs
    bench.peer->hold_acks(2, true);
    size_t first = bench.orders.size();
    for (int i = 0; i < 4; i++) bench.push_order(3, 3, 32);
    bench.run_until([&] { return bench.ingress_idle(); }, 100, "queue-limit orders");
    bench.run_ns(3000);
    bench.peer->hold_acks(2, false);
    settle(bench, 400);
    unsigned full = 0;
    for (size_t i = first; i < bench.orders.size(); i++) full += bench.orders[i].rejects && bench.orders[i].reject == 4;
    std::printf("range-limits: QUEUE_LIMIT 32: %u of 4 orders of 32 bytes turned away, 3 expected\n", full);
    TB_CHECK(full == 3, "QUEUE_LIMIT 32: %u queue-full rejects, 3 expected", full);

    // Bound by the 4 KiB partition when QUEUE_LIMIT is above it
    bench.peer->hold_acks(3, true);
    first = bench.orders.size();
    for (int i = 0; i < 200; i++) bench.push_order(4, 3, 32);
    bench.run_until([&] { return bench.ingress_idle(); }, 200, "queue-limit orders");
    bench.run_ns(3000);
    bench.peer->hold_acks(3, false);
    settle(bench, 400);
    unsigned admitted = 0;
    for (size_t i = first; i < bench.orders.size(); i++) admitted += !bench.orders[i].rejects;
    std::printf("range-limits: QUEUE_LIMIT 0x7FFFF on a 4 KiB partition: %u of 200 orders of 32 bytes admitted, "
                "128 expected\n", admitted);
    TB_CHECK(admitted == 128, "QUEUE_LIMIT 0x7FFFF: %u orders admitted into 4 KiB", admitted);
    bench.final_checks();
}

// Bucket bound at the corners of rate and burst, over 1,000 s of time base where the line allows
void measure_bucket_range(Bench& bench) {
    SessionSettings settings = partition_settings(0, 64);
    settings.cutoff = 0;
    bench.queue_may_fill[0] = true;
    if (!open_bucket_session(bench, "measure-bucket-range", settings)) return;
    bench.watchdog_cycles = 400000000;
    const std::vector<BucketCorner> corners = {
        {1, 1, 1, 1000, 0},
        {1, 65535, 1000, 1, 0},
        {10000000, 1, 0, 0, 60},
        {10000000, 65535, 0, 0, 1500},
    };

    // Offer until the bucket turns orders away, pacing the ingress to what the line carries
    auto drain = [&](BucketCase& result) {
        size_t start = bench.orders.size();
        unsigned rate_rejects = 0;
        while (rate_rejects < 2) {
            for (int i = 0; i < 64; i++) bench.push_order(result.user, 3, 32);
            bench.run_until([&] { return bench.ingress_pending() < 16; }, 4000, "bucket orders");
            rate_rejects = 0;
            for (size_t i = start; i < bench.orders.size(); i++)
                rate_rejects += bench.orders[i].rejects && bench.orders[i].reject == kUserRate;
        }
        bench.run_until([&] { return bench.ingress_idle(); }, 4000, "bucket orders");
    };
    BucketSweep sweep;
    sweep.settle_us = 6000;
    sweep.prepare = [&](const BucketCorner& corner, BucketCase&) { bench.ingress_gap = corner.burst > 1000 ? 0.85 : 0; };
    sweep.drain = [&](const BucketCorner&, BucketCase& result) { drain(result); };

    // Jump by exactly one token's time when the burst is one, because a bucket at its cap drops any refill
    // beyond it and an order that always waits never sees a longer gap
    sweep.step = [](const BucketCorner& corner, const BucketCase& result) {
        return corner.burst == 1 ? (kTokenOne + result.rate - 1) / result.rate : u64(corner.jump_s * 1e9);
    };
    sweep.after_jump = [&](const BucketCorner& corner, BucketCase& result, int jump) {
        if (corner.jumps > 1) {
            // Offer two orders per jump, one token's worth, and wait for both outcomes
            size_t a = bench.push_order(result.user, 3, 32), b = bench.push_order(result.user, 3, 32);
            bench.run_until([&] { return bench.ingress_idle(); }, 200, "bucket orders");
            bench.run_until([&] { return bench.orders[a].rejects || bench.orders[b].rejects; }, 200,
                            "a reject after the jump");
        } else {
            drain(result);
        }
        if (jump % 250 == 249)
            Report::get().note("%d jumps of %.6f s", jump + 1, double(sweep.step(corner, result)) * 1e-9);
    };
    sweep.reached = [](const BucketCase& result) { return result.rate_rejects > 0; };
    sweep.report = [](const BucketCorner& corner, const BucketCase& result) {
        std::printf("measure-bucket-range: %.0f orders/s burst %u over %.6f s of time base: %u admitted, %u rejected "
                    "by the bucket, %u by a full queue, bound %.2f, shortfall %.2f orders\n",
                    corner.per_second, corner.burst, result.elapsed_ns * 1e-9, result.admitted, result.rate_rejects,
                    result.queue_rejects, result.bound, result.shortfall);
    };
    judge_bucket_corners(bench, "measure-bucket-range", corners, sweep, "a bucket case never reached its bound");
}

// MSS 88 and 9,000 each way: the engine's cap against the peer's own MSS
void test_range_mss(Bench& bench) {
    setup_common(bench, 3, 2);
    struct Pair { u32 engine, peer; };
    const Pair pairs[] = {{88, 9000}, {9000, 88}, {9000, 9000}};
    for (int s = 0; s < 3; s++) {
        SessionSettings settings = partition_settings(u32(16 * s), 16);
        settings.mss = pairs[s].engine;
        settings.cutoff = 20000;
        bench.peer->config.tcp.mss = u16(pairs[s].peer);
        bench.queue_may_fill[s] = true;
        if (!bench.open_session(s, settings)) return;
    }
    unsigned largest_sent[3] = {0}, largest_received[3] = {0};
    bench.peer->on_engine_segment = [&](int session, const TcpSegment& segment, u64) {
        if (session >= 0 && session < 3)
            largest_sent[session] = std::max(largest_sent[session], unsigned(segment.payload.size()));
    };
    bench.on_engine_receive = [&](const Bytes& frame, u64) {
        if (frame.size() < 64) return;
        ParsedFrame parsed = parse_frame(Bytes(frame.begin(), frame.end() - 4));
        int session = parsed.kind == ParsedFrame::kTcp ? bench.session_of_port(parsed.tcp.dest_port) : -1;
        if (session >= 0 && session < 3)
            largest_received[session] = std::max(largest_received[session], unsigned(parsed.tcp.payload.size()));
    };
    bench.ingress_gap = 0;
    for (int i = 0; i < 600; i++) {
        int session = i % 3;
        u8 type = i % 2 ? 2 : kOrderTypes[bench.random.below(kOrderTypeCount)];
        bench.push_order(random_user(bench, session, 2), type, type_length(type));
    }
    settle(bench, 3000);
    bench.peer->on_engine_segment = nullptr;
    bench.on_engine_receive = nullptr;
    for (int s = 0; s < 3; s++) {
        Peer::Connection* connection = bench.peer->current(s);
        int option = -1;
        for (auto& syn : bench.peer->syns)
            if (bench.session_of_port(syn.source_port) == s) option = syn.mss_option;
        u32 limit = std::min(pairs[s].engine, pairs[s].peer);
        std::printf("range-mss: engine cap %u, peer MSS %u: SYN offers %d, largest segment %u bytes sent and %u "
                    "received\n", pairs[s].engine, pairs[s].peer, option, largest_sent[s], largest_received[s]);
        TB_CHECK(option == int(pairs[s].engine), "session %d SYN offers MSS %d, cap %u", s, option, pairs[s].engine);
        TB_CHECK(connection && connection->tcp->send_mss == pairs[s].engine, "peer of session %d sends up to %u bytes",
                 s, connection ? connection->tcp->send_mss : 0);
        TB_CHECK(largest_sent[s] <= limit, "session %d sent a segment of %u bytes over %u", s, largest_sent[s], limit);
        TB_CHECK(largest_received[s] <= pairs[s].engine, "session %d received %u bytes over its cap", s,
                 largest_received[s]);
        TB_CHECK(largest_sent[s] == limit || (limit > 1460 && largest_sent[s] > 1460),
                 "session %d never filled a segment (largest %u of %u)", s, largest_sent[s], limit);
    }
    bench.final_checks();
}

}  // namespace

const std::vector<TestEntry>& scale_tests() {
    static const std::vector<TestEntry> tests = {
        {"soak", [](Bench& bench) { run_soak(bench, bench.options.seed, 10, 400); }},
        {"soak-1", [](Bench& bench) { run_soak(bench, 1, 6, 300); }},
        {"soak-2", [](Bench& bench) { run_soak(bench, 2, 6, 300); }},
        {"soak-3", [](Bench& bench) { run_soak(bench, 3, 6, 300); }},
        {"scale-users", test_scale},
        {"range-cutoff", test_range_cutoff},
        {"range-rto", test_range_rto},
        {"range-timebase", test_range_timebase},
        {"range-timebase-carry", test_range_timebase_carry},
        {"range-wscale", test_range_wscale},
        {"range-partitions", test_range_partitions},
        {"range-limits", test_range_limits},
        {"measure-bucket-range", measure_bucket_range},
        {"range-mss", test_range_mss},
    };
    return tests;
}
