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

    // Each reset kind once, the core reset in the middle, faults and jumps drawn per round
    std::vector<int> resets = {kPeerReset, kClose, kMacReset};
    while (int(resets.size()) < rounds - 1) resets.push_back(kNone);
    for (size_t i = resets.size(); i > 1; i--) std::swap(resets[i - 1], resets[bench.random.below(i)]);
    resets.insert(resets.begin() + rounds / 2, kCoreReset);

    std::vector<std::shared_ptr<Bench::AxiRead>> reads;
    unsigned fault_rounds = 0, zero_windows = 0, jumps_forward = 0, jumps_back = 0;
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

        // Faults spare the session that is reset or closed, whose losses are never resent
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

        // Orders trickle in, the reset and the jump land in mid-traffic
        size_t first = bench.orders.size();
        Report::get().note("round %d starts at order %zu, %.3f us", round, first, bench.now_ps / 1e6);
        int pushed = 0;
        int event_at = int(bench.random.range(u64(orders_per_round) / 4, u64(orders_per_round) * 3 / 4));
        int jump_at = int(bench.random.below(u64(orders_per_round)));
        size_t since = bench.events.size();
        bool core_reset_now = false;
        while (pushed < orders_per_round || !bench.ingress_idle()) {
            if (pushed < orders_per_round && bench.ingress_pending() < 6) {
                // A tight user now and then sends a burst past its bucket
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

        // Core reset with orders in flight, then everything again
        if (core_reset_now) {
            // Orders still waiting meet a cleared profile table and closed sessions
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

    // Register reads must all have been answered
    unsigned answered = 0, errors = 0;
    for (auto& item : reads) {
        if (item->lost) continue;
        answered += item->done;
        errors += item->done && item->response != 0;
    }
    Report::get().note("register traffic: %zu reads posted, %u answered, %u with an error response", reads.size(),
                       answered, errors);
    TB_CHECK(errors == 0, "%u register reads beside the traffic answered with an error", errors);
    Report::get().note("%u rounds with faults, %u zero windows, %u forward and %u backward time-base jumps, faults "
                       "injected %zu toward the peer and %zu toward the engine",
                       fault_rounds, zero_windows, jumps_forward, jumps_back, bench.to_peer.records.size(),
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

    // One order from every user in a shuffled order, and again for those the queue turned away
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

    // Every user heard from the venue
    std::vector<bool> answered(16384, false);
    for (auto& response : bench.responses)
        if (response.kind == 0 && response.dest >= 0 && response.dest < 16384) answered[size_t(response.dest)] = true;
    unsigned silent = unsigned(std::count(answered.begin(), answered.end(), false));
    Report::get().note("%u of 16,384 users received a venue response", 16384 - silent);
    TB_CHECK(silent == 0, "%u users received no venue response", silent);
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
    };
    return tests;
}
