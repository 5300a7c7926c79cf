// Top-level tests and measurements
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>
#include <cmath>


// Message lengths of profile 0, host and venue types
void standard_profile(u16 lengths[32]) {
    for (int i = 0; i < 32; i++) lengths[i] = 0;
    lengths[0] = 64;
    lengths[1] = 128;
    lengths[2] = 256;
    lengths[3] = 32;
    lengths[4] = 40;
    lengths[5] = 96;
    lengths[12] = 32;
    lengths[13] = 40;
    lengths[16] = 48;
    lengths[17] = 64;
    lengths[18] = 40;
    lengths[24] = 32;
    lengths[25] = 32;
    lengths[26] = 56;
}

const u8 kOrderTypes[] = {0, 1, 2, 3, 4, 5};
const size_t kOrderTypeCount = sizeof kOrderTypes;

u16 type_length(u8 type) {
    u16 lengths[32];
    standard_profile(lengths);
    return lengths[type];
}

// Globals, profile 0 and users with generous buckets
void setup_common(Bench& bench, int sessions, int users_per_session, bool venue_buckets) {
    Report::get().note("programming globals, profile 0, %d users on %d sessions", sessions * users_per_session, sessions);
    bench.program_globals();
    u16 lengths[32];
    standard_profile(lengths);
    bench.program_profile(0, lengths);
    for (int s = 0; s < sessions; s++) {
        if (venue_buckets) bench.write_bucket(0x10000u | u32(s), kRateTenMillion * 3, 65535);
        for (int u = 0; u < users_per_session; u++) {
            u16 user = u16(1 + s * users_per_session + u);
            bench.write_user(user, s, 0, true);
            bench.write_bucket(user, kRateTenMillion, 65535);
        }
    }
}

u16 random_user(Bench& bench, int session, int users_per_session) {
    return u16(1 + session * users_per_session + int(bench.random.below(u64(users_per_session))));
}

void push_random_orders(Bench& bench, int count, int sessions, int users_per_session) {
    for (int i = 0; i < count; i++) {
        int session = int(bench.random.below(u64(sessions)));
        u8 type = kOrderTypes[bench.random.below(kOrderTypeCount)];
        bench.push_order(random_user(bench, session, users_per_session), type, type_length(type));
    }
}

// Abort session 0 while 300 orders of its first users stream through the throttle, let the orders from the
// first one on be lost, and return that first order's index
size_t abort_under_stream(Bench& bench, int users) {
    size_t first = bench.orders.size();
    for (int i = 0; i < 300; i++) bench.push_order(u16(1 + (i % users)), 3, 32);
    bench.ingress_gap = 0;
    bench.run_until([&] { return bench.orders[first + 40].accepted; }, 100, "orders before the abort");
    size_t since = bench.events.size();
    bench.command(0, 3);
    bench.wait_state(0, 0, 200, since);
    bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
    for (size_t i = first; i < bench.orders.size(); i++) bench.orders[i].lost_allowed = true;
    settle(bench, 400);
    return first;
}

// Wait until every order is resolved and the line is quiet
bool settle(Bench& bench, double timeout_us, double quiet_us) {
    bool ok = bench.run_until([&] { return bench.ingress_idle(); }, timeout_us, "the ingress queue to drain");
    u64 quiet_since = bench.now_ps;
    size_t responses = bench.responses.size();
    size_t frames = bench.monitor.good + bench.monitor.aborted;
    ok &= bench.run_until(
        [&] {
            size_t now_frames = bench.monitor.good + bench.monitor.aborted;
            if (bench.responses.size() != responses || now_frames != frames) {
                responses = bench.responses.size();
                frames = now_frames;
                quiet_since = bench.now_ps;
            }
            bool peer_idle = true;
            for (auto& connection : bench.peer->connections) {
                auto state = connection->tcp->state;
                if (state == TcpEndpoint::kClosed || state == TcpEndpoint::kListen) continue;
                if (connection->tcp->in_flight() || connection->tcp->unsent()) peer_idle = false;
            }

            // Wait for the engine's own recovery too. Its RTO can reach MAX_RTO, far longer than the
            // quiet time, so a lost segment leaves the line quiet with bytes still undelivered. Data
            // seen beyond a hole counts as undelivered, as a frame cut by a MAC reset leaves the
            // peer and the monitor level at the hole until the RTO sends the cut bytes again.
            for (auto& entry : bench.monitor.sessions) {
                Peer::Connection* connection = bench.peer->current(entry.first);
                if (!entry.second.open || !connection || connection->aborted) continue;
                auto state = connection->tcp->state;
                if (state == TcpEndpoint::kClosed || state == TcpEndpoint::kListen) continue;
                if (connection->tcp->stream.size() < entry.second.stream.size()) peer_idle = false;
                if (!entry.second.ahead.empty()) peer_idle = false;
            }
            return peer_idle && bench.now_ps - quiet_since > u64(quiet_us * 1e6);
        },
        timeout_us, "the line and the response stream to go quiet");
    return ok;
}

// Drop the log hooks and run the final checks
void end_test(Bench& bench) {
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

// Peer without unsolicited messages, fills or rejects of its own
void quiet_venue(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.fill_probability = 0;
    bench.peer->config.reject_probability = 0;
}

// Close the venue's side by hand when the engine's RST left it open
void close_venue_side(Peer::Connection* connection) {
    if (connection && connection->tcp->state != TcpEndpoint::kClosed) {
        connection->tcp->state = TcpEndpoint::kClosed;
        connection->aborted = true;
    }
}

// Let a reset session's orders from first on be lost, and its stream be unstable for 2 us more
void release_orders(Bench& bench, int session, size_t first) {
    bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps + 2000000});
    for (size_t i = first; i < bench.orders.size(); i++) bench.orders[i].lost_allowed = true;
}

u32 counter(Bench& bench, int session, int index) {
    return bench.read(u16(0x2000 + 64 * session + 4 * index));
}

unsigned count_rejects(Bench& bench, int reason, int session) {
    unsigned count = 0;
    for (auto& order : bench.orders)
        if (order.rejects && order.reject == reason && (session < 0 || order.session == session)) count++;
    return count;
}

std::vector<Beat> truncate_beats(const Bytes& bytes, size_t keep_beats) {
    std::vector<Beat> beats = Bench::beats_of(bytes);
    beats.resize(keep_beats);
    beats.back().last = true;
    return beats;
}

// Write a fresh user's bucket a second of time base after the last case, with the rate rounded
// down as in the specification's examples
void bucket_case_start(Bench& bench, BucketCase& item) {
    item.rate = u64(std::floor(item.per_second * 1099511627776.0 / 1e9));
    bench.write_user(item.user, 0, 0, true);
    bench.load_timebase(bench.timebase.latest(bench.core_cycle) + 1000000000ull);
    bench.write_bucket(item.user, item.rate, item.burst);
    item.start_tb = bench.bucket_writes.back().early;
    item.first = bench.orders.size();
}

// Count the case's outcomes and its shortfall against the burst plus the refill since the user
// has had an order waiting. Until the first order is offered the bucket sits at its cap and drops
// its refill, as the specification's cap of burst + 4R says, so that time is not counted.
void bucket_case_finish(Bench& bench, BucketCase& item, double settle_us) {
    settle(bench, settle_us, 20);
    size_t last = bench.orders.size() - 1;
    u64 end_tb = bench.timebase.latest(bench.orders[last].last_cycle);
    u64 offer_tb = bench.timebase.earliest(bench.orders[item.first].offer_cycle);
    item.wait_ns = offer_tb > item.start_tb ? double(offer_tb - item.start_tb) : 0;
    item.cycles = bench.orders[last].last_cycle - bench.orders[item.first].first_cycle;
    bool rate_seen = false;
    for (size_t i = item.first; i <= last; i++) {
        const auto& order = bench.orders[i];
        if (!order.rejects) {
            item.admitted++;
            continue;
        }
        item.rejected++;
        if (order.reject == kUserRate) {
            item.rate_rejects++;
            rate_seen = true;
        } else if (order.reject == kQueueFull) {
            item.queue_rejects++;
            item.queue_rejects_late += rate_seen;
        }
    }
    item.elapsed_ns = double(end_tb - std::max(item.start_tb, offer_tb));
    Report::get().note("user %u: first order offered %.0f ns after the bucket write, %u queue-full rejects after "
                       "the first rate reject", item.user, item.wait_ns, item.queue_rejects_late);
    item.bound = item.burst + double(item.rate) * item.elapsed_ns / 1099511627776.0;
    item.shortfall = item.bound - item.admitted;
}

void bucket_verdict(const char* name, double worst, bool measured, const char* unmeasured) {
    std::printf("%s: worst shortfall %.2f orders, target at most 1: %s\n", name, worst,
                worst <= 1.0 && measured ? "met" : "MISSED");
    TB_CHECK(measured, "%s", unmeasured);
    TB_CHECK(worst <= 1.0, "bucket shortfall %.2f orders over one", worst);
}

// Each corner on a fresh user, with the worst shortfall over the corners returned
double run_bucket_corners(Bench& bench, const std::vector<BucketCorner>& corners, const BucketSweep& sweep,
                          bool& measured) {
    double worst = 0;
    u16 user = 2;
    bench.load_timebase(u64(1) << 40);
    for (const BucketCorner& corner : corners) {
        BucketCase result{user++, corner.per_second, corner.burst};
        bucket_case_start(bench, result);
        if (sweep.prepare) sweep.prepare(corner, result);

        // Drain the burst, then jump the time base and offer again after each jump
        if (corner.jumps) {
            sweep.drain(corner, result);
            for (int j = 0; j < corner.jumps; j++) {
                bench.run_ns(200);
                u64 now_tb = bench.timebase.latest(bench.core_cycle);
                u64 step = sweep.step ? sweep.step(corner, result) : u64(corner.jump_s * 1e9);
                bench.load_timebase(now_tb + step);
                sweep.after_jump(corner, result, j);
            }
        } else {
            // Offer faster than the rate for the corner's time
            u64 until = bench.now_ps + u64(corner.offer_us * 1e6);
            while (bench.now_ps < until) {
                if (bench.ingress_pending() < 2) bench.push_order(result.user, 3, 32);
                bench.step();
            }
            bench.run_until([&] { return bench.ingress_idle(); }, 400, "bucket orders");
        }
        bucket_case_finish(bench, result, sweep.settle_us);
        if (!sweep.reached(result)) measured = false;
        worst = std::max(worst, result.shortfall);
        sweep.report(corner, result);
    }
    return worst;
}

// Program one user on one session and open it, or say that nothing was measured
bool open_bucket_session(Bench& bench, const char* name, const SessionSettings& settings) {
    setup_common(bench, 1, 1);
    if (bench.open_session(0, settings)) return true;
    std::printf("%s: not measured, session 0 did not open\n", name);
    return false;
}

// Sweep the corners, judge the worst shortfall and run the final checks
void judge_bucket_corners(Bench& bench, const char* name, const std::vector<BucketCorner>& corners,
                          const BucketSweep& sweep, const char* unmeasured) {
    bool measured = true;
    double worst = run_bucket_corners(bench, corners, sweep, measured);
    bucket_verdict(name, worst, measured, unmeasured);
    bench.final_checks();
}

// First scenario: one session end to end with every local reject
static void test_first(Bench& bench) {
    bench.peer->config.tcp.split_segments = 45;
    setup_common(bench, 1, 8);
    bench.write_user(9, 0, 0, false);
    bench.write_user(10, 1, 0, true);
    bench.write_bucket(10, kRateTenMillion, 100);
    bench.write_bucket(5, kRatePerSecond, 3);
    SessionSettings settings;
    settings.ctrl = 3;
    settings.cutoff = 2000;
    settings.order_limit = 4;
    SessionSettings closed = settings;
    closed.partition_base = 8;
    bench.write_session(1, closed);

    Report::get().note("opening session 0");
    if (!bench.open_session(0, settings)) return;
    bench.push_session_message(0, 12, 32);

    // Orders that are batched, sent and acknowledged
    Report::get().note("sending 80 orders from 7 users");
    for (int i = 0; i < 80; i++) {
        u16 user = u16(1 + bench.random.below(8));
        if (user == 5) user = 6;
        u8 type = kOrderTypes[bench.random.below(kOrderTypeCount)];
        bench.push_order(user, type, type_length(type));
        if (i % 20 == 19) bench.push_flush(0);
    }
    settle(bench, 400);

    // User rate: burst 3 at one order per second
    Report::get().note("user 5 sends 6 orders against a burst of 3");
    for (int i = 0; i < 6; i++) bench.push_order(5, 0, 64);
    settle(bench, 200);
    TB_CHECK(count_rejects(bench, 5) == 3, "user 5 got %u user-rate rejects, expected 3", count_rejects(bench, 5));

    // Venue rate: session bucket of 2
    Report::get().note("session 0 venue bucket of 2 with 4 orders");
    bench.write_bucket(0x10000, kRatePerSecond, 2);
    for (int i = 0; i < 4; i++) bench.push_order(1, 3, 32);
    settle(bench, 200);
    TB_CHECK(count_rejects(bench, 6) == 2, "%u venue-rate rejects, expected 2", count_rejects(bench, 6));
    bench.write_bucket(0x10000, kRateTenMillion * 3, 65535);

    // Disabled user and a session that is down
    Report::get().note("disabled user, closed session and malformed messages");
    bench.push_order(9, 0, 64);
    bench.push_order(10, 0, 64);
    bench.push_session_message(1, 12, 32);

    // Malformed: kind 3, length, type, early tlast, tkeep hole, short header
    Bytes message = bench.make_message(0, 64, bench.next_coid(1));
    bench.push_message(Bench::beats_of(message), 3, 0, message, true, true);
    message = bench.make_message(0, 72, bench.next_coid(2));
    bench.push_message(Bench::beats_of(message), 0, 0, message, true, true);
    message = bench.make_message(6, 64, bench.next_coid(3));
    bench.push_message(Bench::beats_of(message), 0, 0, message, true, true);
    message = bench.make_message(1, 128, bench.next_coid(4));
    bench.push_message(truncate_beats(message, 2), 0, 0, message, true, true);
    message = bench.make_message(0, 64, bench.next_coid(6));
    auto holes = Bench::beats_of(message);
    holes[1].keep = 0xFFFF00FFu;
    bench.push_message(holes, 0, 0, message, true, true);
    Bytes header(8, 0);
    put16le(&header[0], 64);
    std::vector<Beat> short_beats(1);
    for (int i = 0; i < 8; i++) short_beats[0].data[i] = header[i];
    short_beats[0].keep = 0xFF;
    short_beats[0].last = true;
    bench.push_message(short_beats, 0, 0, header, true, false);
    settle(bench, 200);

    // Queue full with the peer holding its ACKs
    Report::get().note("queue limit of 256 bytes while the peer holds its ACKs");
    bench.write(0x1024, 256);
    bench.peer->hold_acks(0, true);
    bench.queue_may_fill[0] = true;
    for (int i = 0; i < 12; i++) bench.push_order(2, 0, 64);
    bench.run_until([&] { return bench.ingress_idle(); }, 100, "queue-full orders");
    bench.run_ns(3000);
    bench.peer->hold_acks(0, false);
    settle(bench, 400);
    TB_CHECK(count_rejects(bench, 4) > 0, "no queue-full reject with a limit of 256 bytes");
    bench.write(0x1024, 0);
    bench.queue_may_fill[0] = false;

    // Counters against the observed outcomes
    unsigned admitted = 0;
    u64 tx_bytes = 0;
    for (auto& order : bench.orders)
        if (order.session == 0 && order.kind <= 1 && order.rejects == 0 && order.accepted && order.readable) admitted++;
    for (auto& connection : bench.peer->connections)
        if (connection->session == 0) tx_bytes = connection->tcp->bytes_received;
    bench.run_ns(2000);
    TB_CHECK(counter(bench, 0, 6) == admitted, "ADMITTED reads %u, %u admitted", counter(bench, 0, 6), admitted);
    TB_CHECK(counter(bench, 0, 7) == count_rejects(bench, 4, 0), "REJ_QUEUE reads %u", counter(bench, 0, 7));
    TB_CHECK(counter(bench, 0, 8) == count_rejects(bench, 5, 0), "REJ_USER_RATE reads %u", counter(bench, 0, 8));
    TB_CHECK(counter(bench, 0, 9) == count_rejects(bench, 6, 0), "REJ_VENUE_RATE reads %u", counter(bench, 0, 9));
    TB_CHECK(counter(bench, 0, 1) >= tx_bytes, "TX_BYTES reads %u, peer received %llu", counter(bench, 0, 1),
             (unsigned long long)tx_bytes);
    TB_CHECK(bench.read(0x80 + 4 * 11) == count_rejects(bench, 1), "IN_MALFORMED reads %u, %u malformed rejects",
             bench.read(0x80 + 4 * 11), count_rejects(bench, 1));
    TB_CHECK(bench.read(0x80 + 4 * 12) == count_rejects(bench, 2), "IN_USER_DISABLED reads %u", bench.read(0x80 + 4 * 12));
    TB_CHECK(bench.read(0x80 + 4 * 13) == count_rejects(bench, 3), "IN_SESSION_DOWN reads %u", bench.read(0x80 + 4 * 13));

    // Interrupt follows status and enable
    u32 status = bench.read(0x0030);
    TB_CHECK((status & 1) && (status & 8), "IRQ_STATUS %x lacks SESSION or IN_ERROR", status);
    TB_CHECK(bench.top->irq, "irq low with IRQ_STATUS %x enabled", status);
    bench.write(0x0038, 0xFFFFFFFFu);
    bench.write(0x003C, 0xFFFFFFFFu);
    bench.write(0x0030, 0xE);
    bench.run_ns(50);
    status = bench.read(0x0030);
    TB_CHECK(status == 0 && !bench.top->irq, "IRQ_STATUS %x and irq %d after clearing", status, bench.top->irq);

    // Session closed: abort while orders stream through the throttle
    Report::get().note("abort session 0 under a stream of orders");
    abort_under_stream(bench, 4);
    TB_CHECK(count_rejects(bench, 7) > 0, "no session-closed reject across an abort with orders in flight");
    for (int reason = 1; reason <= 7; reason++)
        TB_CHECK(count_rejects(bench, reason) > 0, "reject reason %d (%s) never seen", reason, reason_name(reason));
    bench.final_checks();
}

// Registers: reset values, read-back, errors and locks
static void test_registers(Bench& bench) {
    std::string path = std::string(BK_CASES_DIR) + "/registers.txt";
    std::vector<RegisterSpec> table = load_register_table(path);
    if (table.empty()) {
        Report::get().fail("register table %s missing or empty", path.c_str());
        return;
    }

    // Expand per profile and session copies
    std::vector<RegisterSpec> all;
    for (auto& spec : table) {
        if (spec.address >= 0x0200 && spec.address < 0x0220) {
            for (int p = 0; p < 16; p++) { RegisterSpec copy = spec; copy.address = u16(spec.address + 32 * p); all.push_back(copy); }
        } else if (spec.address >= 0x1000 && spec.address < 0x1040) {
            for (int s = 0; s < 64; s++) { RegisterSpec copy = spec; copy.address = u16(spec.address + 64 * s); all.push_back(copy); }
        } else if (spec.address >= 0x2000 && spec.address < 0x2040) {
            for (int s = 0; s < 64; s++) { RegisterSpec copy = spec; copy.address = u16(spec.address + 64 * s); all.push_back(copy); }
        } else if (spec.address == 0x3000) {
            for (int s = 0; s < 64; s++) { RegisterSpec copy = spec; copy.address = u16(spec.address + 4 * s); all.push_back(copy); }
        } else {
            all.push_back(spec);
        }
    }
    Report::get().note("checking reset values of %zu registers", all.size());
    unsigned wrong = 0, unset_counters = 0;
    for (auto& spec : all) {
        u8 response = 0;
        u32 value = spec.name.find("CLOCK") != std::string::npos || spec.name.find("TIMEBASE") != std::string::npos
                        ? spec.reset
                        : bench.read(spec.address, &response);
        if (spec.name.find("CLOCK") != std::string::npos || spec.name.find("TIMEBASE") != std::string::npos) continue;
        if (spec.name == "STATUS") value &= ~1u;
        if (spec.name.rfind("CNT_", 0) == 0 && value != spec.reset) {
            // The specification gives counters no reset value, only a clear at open
            if (unset_counters++ == 0)
                Report::get().note("%s at %04x reads %08x before its session first opens", spec.name.c_str(),
                                   spec.address, value);
            continue;
        }
        if (value != spec.reset || response != 0) {
            if (wrong++ < 10 || bench.options.verbose)
                Report::get().fail("%s at %04x resets to %08x (response %u), expected %08x", spec.name.c_str(),
                                   spec.address, value, response, spec.reset);
        }
    }

    if (unset_counters) Report::get().note("%u session counters read non-zero before any open", unset_counters);

    // Write and read back
    Report::get().note("write and read back");
    const u32 patterns[] = {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x00000000u};
    for (auto& spec : all) {
        if (spec.access != "RW" && spec.access != "RWR") continue;
        bool sample = spec.address < 0x1000 || (spec.address & 0xFC0) == 0 || (spec.address & 0xFC0) == 0xFC0;
        if (!sample) continue;
        std::vector<u32> values(std::begin(patterns), std::end(patterns));
        if (spec.access == "RWR") values = {spec.sample, 0};
        for (u32 pattern : values) {
            u8 response = bench.write(spec.address, pattern);
            u32 value = bench.read(spec.address);
            if (response != 0 || value != (pattern & spec.mask)) {
                Report::get().fail("%s at %04x: wrote %08x (response %u), read %08x, expected %08x", spec.name.c_str(),
                                   spec.address, pattern, response, value, pattern & spec.mask);
                break;
            }
        }
        bench.write(spec.address, spec.reset);
    }

    // Read-only and write-only registers
    Report::get().note("read-only writes, write-only reads, strobes");
    for (auto& spec : all) {
        if (spec.access == "RO" && (spec.address < 0x2000 || (spec.address & 0xFFC) < 0x80 || spec.address >= 0x3000)) {
            if (spec.name.find("CLOCK") != std::string::npos) {
                u8 response = bench.write(spec.address, 0x12345678);
                TB_CHECK(response == 2, "%s write returns %u, expected SLVERR", spec.name.c_str(), response);
                continue;
            }
            u32 before = bench.read(spec.address);
            u8 response = bench.write(spec.address, ~before);
            u32 after = bench.read(spec.address);
            TB_CHECK(response == 2, "%s at %04x: read-only write returns %u, expected SLVERR", spec.name.c_str(),
                     spec.address, response);
            bool counting = spec.name.rfind("CNT_", 0) == 0 || spec.name.rfind("ERR_", 0) == 0 || spec.name == "STATUS";
            TB_CHECK(after == before || counting, "%s at %04x changed to %08x on a write", spec.name.c_str(),
                     spec.address, after);
        }
        if (spec.access == "WO" && (spec.address & 0xFC0) == 0) {
            u8 response = 0;
            TB_CHECK(bench.read(spec.address, &response) == 0 && response == 0, "%s reads non-zero", spec.name.c_str());
        }
    }
    u8 response = bench.write(0x0004, 0x00001122, 0x3);
    TB_CHECK(response == 2 && bench.read(0x0004) == 0x40, "partial strobe write returns %u and changes IP_CONFIG",
             response);

    // Unmapped addresses
    const u16 unmapped[] = {0x001C, 0x0068, 0x007C, 0x00C0, 0x00FC, 0x010C, 0x0128, 0x01FC, 0x0400, 0x0FFC, 0x3100, 0x4000, 0x8000, 0xFFFC};
    for (u16 address : unmapped) {
        u8 read_response = 0;
        u32 value = bench.read(address, &read_response);
        TB_CHECK(value == 0 && read_response == 2, "unmapped %04x reads %08x with response %u", address, value,
                 read_response);
        u8 write_response = bench.write(address, 0xFFFFFFFFu);
        TB_CHECK(write_response == 2, "unmapped %04x write returns %u", address, write_response);
    }

    // IRQ_STATUS bit 0 is read only inside a W1C register
    bench.write(0x0030, 0xF);
    u32 pending_events = bench.read(0x0038) | bench.read(0x003C);
    u32 irq_status = bench.read(0x0030);
    TB_CHECK((irq_status & 1) == (pending_events ? 1u : 0u), "IRQ_STATUS.SESSION %u with SESSION_EVT %08x",
             irq_status & 1, pending_events);

    // Indirect tables
    Report::get().note("user and bucket tables");
    bench.write_user(77, 5, 3, true);
    bench.write(0x0104, 0);
    bench.write(0x0100, 77);
    bench.write(0x0108, 1);
    bench.run_until([&] { return !(bench.read(0x0108) & 0x80000000u); }, 20, "the user table read");
    TB_CHECK(bench.read(0x0104) == 0x10305, "user 77 reads back %08x", bench.read(0x0104));
    bench.write_bucket(123, kRatePerSecond, 777);
    u32 tokens = 0;
    bench.read_bucket(123, tokens);
    TB_CHECK(tokens == 777, "bucket of user 123 holds %u tokens after a write of burst 777", tokens);
    auto first_command = bench.post_write(0x0108, 1);
    auto second_command = bench.post_write(0x0108, 1);
    bench.run_until([&] { return first_command->done && second_command->done; }, 20, "two table commands");
    Report::get().note("back-to-back user commands answered %u and %u", first_command->response, second_command->response);

    // Time base load and the clock
    Report::get().note("time base and clock");
    bench.load_timebase(0x0000012345670000ull);
    u32 low = bench.read(0x0020);
    u32 high = bench.read(0x0024);
    u64 value = (u64(high) << 32) | low;
    u64 cycle = bench.core_cycle;
    TB_CHECK(value >= bench.timebase.earliest(cycle - 40) && value <= bench.timebase.latest(cycle),
             "time base reads %llx, model %llx to %llx", (unsigned long long)value,
             (unsigned long long)bench.timebase.earliest(cycle - 40), (unsigned long long)bench.timebase.latest(cycle));
    auto read_clock = [&](u64& cycle_at) {
        auto low_read = bench.post_read(0x0028);
        bench.run_until([&] { return low_read->done; }, 20, "CLOCK_LO");
        cycle_at = low_read->response_cycle;
        return (u64(bench.read(0x002C)) << 32) | low_read->data;
    };
    u64 first_cycle = 0, second_cycle = 0;
    u64 first_clock = read_clock(first_cycle);
    bench.run_ns(5000);
    u64 second_clock = read_clock(second_cycle);
    double expected_ns = double(second_cycle - first_cycle) * 1.7391304;
    double seen_ns = double(second_clock - first_clock);
    TB_CHECK(std::fabs(seen_ns - expected_ns) < 12, "clock advanced %.0f ns over %.0f ns of cycles", seen_ns,
             expected_ns);

    // Locked settings while open
    Report::get().note("locked settings on an open session");
    setup_common(bench, 1, 1);
    SessionSettings settings;
    if (bench.open_session(0, settings)) {
        const u16 locked[] = {0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x28};
        for (u16 offset : locked) {
            u32 before = bench.read(0x1000 + offset);
            u8 lock_response = bench.write(0x1000 + offset, before ^ 0x5);
            TB_CHECK(lock_response == 2 && bench.read(0x1000 + offset) == before,
                     "locked setting %02x accepted a write while open (response %u)", offset, lock_response);
        }
        u8 cutoff_response = bench.write(0x101C, 777);
        TB_CHECK(cutoff_response == 0 && bench.read(0x101C) == 777, "CUTOFF write while open returns %u",
                 cutoff_response);
        size_t since = bench.events.size();
        bench.command(0, 2);
        bench.wait_state(0, 0, 400, since);
    }
    bench.final_checks(false);
}

// Orders for sessions 0 and 1 while a reset lands
static void feed(Bench& bench, unsigned count) {
    for (unsigned i = 0; i < count; i++) {
        int session = int(bench.random.below(2));
        bench.push_order(random_user(bench, session, 4), 3, 32);
    }
}

static void test_resets(Bench& bench) {
    bench.peer->config.tcp.rto_ps = 100000000;
    setup_common(bench, 2, 4);
    SessionSettings settings;
    settings.cutoff = 500;
    SessionSettings second = settings;
    second.partition_base = 8;
    if (!bench.open_session(0, settings) || !bench.open_session(1, second)) return;

    bench.queue_may_fill[0] = bench.queue_may_fill[1] = true;

    // MAC reset alone in mid-traffic
    Report::get().note("MAC reset under traffic");
    feed(bench, 200);
    bench.run_ns(8000);
    u32 arp_before = bench.read(0x80 + 4 * 15);
    bool probe_sent = false;
    bench.on_mac_release = [&] {
        ArpPacket arp;
        arp.operation = 1;
        arp.sender_mac = MacAddress::from(kGatewayMac);
        arp.sender_ip = venue_ip(0);
        arp.target_ip = kEngineIp;
        Bytes frame = build_arp_frame(MacAddress::from(0xFFFFFFFFFFFFull), MacAddress::from(kGatewayMac), arp);
        append_fcs(frame);
        if (bench.phy_tx.idle()) {
            bench.phy_tx.push(frame, 0, 12);
            bench.receive_in_flight.push_back(frame);
            probe_sent = true;
        }
    };
    size_t events_before = bench.events.size();
    bench.mac_reset(unsigned(bench.random.range(8, 40)));
    bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "MAC reset release");
    bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
    settle(bench, 800);
    u32 arp_after = bench.read(0x80 + 4 * 15);
    Report::get().note("ARP request in the first MAC cycle after reset: %s, RX_ARP %u to %u",
                       probe_sent ? "sent" : "not sent (line busy)", arp_before, arp_after);
    TB_CHECK(bench.events.size() == events_before, "a MAC reset changed a session state");
    TB_CHECK(bench.session_state(0) == 3 && bench.session_state(1) == 3, "sessions left ESTABLISHED over a MAC reset");

    // Core reset alone in mid-traffic, every port used in the first cycle after
    Report::get().note("core reset under traffic");
    feed(bench, 200);
    bench.run_ns(6000);
    unsigned rst_before = bench.monitor.rst_frames;
    bench.core_reset(unsigned(bench.random.range(5, 30)));
    bench.axil_delay_probability = 0;
    bench.ingress_gap = 0;
    bench.response_backpressure = 0;
    bench.users[1] = UserEntry();
    size_t probe = bench.push_order(1, 3, 32);
    auto read_id = bench.post_read(0x0000);
    auto write_enable = bench.post_write(0x0034, 0x5);
    bench.run_until([&] { return !bench.core_in_reset(); }, 5, "core reset release");
    bench.timebase.load(0, bench.core_release_cycle, bench.core_release_cycle + 16);
    bench.run_until([&] { return read_id->done && write_enable->done && bench.orders[probe].rejects; }, 50,
                    "the first accesses after the core reset");
    Report::get().note("first accesses: read ID %08x after %llu cycles, write after %llu cycles, order reject %d",
                       read_id->data, (unsigned long long)(read_id->response_cycle - bench.core_release_cycle),
                       (unsigned long long)(write_enable->response_cycle - bench.core_release_cycle),
                       bench.orders[probe].reject);
    TB_CHECK(read_id->data == 0x424B0100u && read_id->response == 0, "ID read after reset: %08x response %u",
             read_id->data, read_id->response);
    TB_CHECK(write_enable->response == 0 && bench.read(0x0034) == 0x5, "IRQ_ENABLE write after reset not applied");
    bench.axil_delay_probability = 0.3;
    bench.ingress_gap = 0.2;
    bench.response_backpressure = 0.3;
    bench.run_ns(3000);
    TB_CHECK(bench.monitor.rst_frames == rst_before, "core reset sent an RST");
    TB_CHECK(bench.session_state(0) == 0, "session 0 reads state %d after the core reset", bench.session_state(0));

    // Venue buckets come out of a core reset empty
    Report::get().note("reopening after the core reset, venue buckets not yet written");
    setup_common(bench, 2, 4, false);
    if (!bench.open_session(0, settings) || !bench.open_session(1, second)) return;
    size_t empty_venue = bench.push_order(1, 3, 32);
    settle(bench, 400);
    TB_CHECK(bench.orders[empty_venue].reject == 6, "order after a core reset with no venue bucket written: %s",
             reason_name(bench.orders[empty_venue].rejects ? bench.orders[empty_venue].reject : 0));
    bench.write_bucket(0x10000, kRateTenMillion * 3, 65535);
    bench.write_bucket(0x10001, kRateTenMillion * 3, 65535);
    feed(bench, 150);
    settle(bench, 800);
    bench.final_checks();
}

// Loss and recovery with faults both ways
static void test_loss(Bench& bench) {
    setup_common(bench, 2, 4);
    SessionSettings settings;
    settings.cutoff = 300;
    settings.min_rto = 50000;
    settings.max_rto = 400000;
    settings.ctrl = 1;
    SessionSettings second = settings;
    second.partition_base = 8;
    second.ctrl = 3;
    bench.peer->config.tcp.rto_ps = 150000000;
    if (!bench.open_session(0, settings) || !bench.open_session(1, second)) return;
    bench.queue_may_fill[0] = bench.queue_may_fill[1] = true;

    // Directed faults on each session, both ways
    Report::get().note("directed drop, corruption, reorder and duplicate on both sessions");
    for (int round = 0; round < 6; round++) {
        for (int session = 0; session < 2; session++) {
            switch (round) {
            case 0: bench.to_peer.drop_next_data(session, 1); bench.to_engine.drop_next_data(session, 1); break;
            case 1: bench.to_peer.corrupt_next_data(session, false); bench.to_engine.corrupt_next_data(session, false); break;
            case 2: bench.to_peer.corrupt_next_data(session, true); bench.to_engine.corrupt_next_data(session, true); break;
            case 3: bench.to_peer.hold_next_data(session, 3); bench.to_engine.hold_next_data(session, 3); break;
            case 4: bench.to_peer.drop_next_data(session, 3); break;
            default: bench.to_peer.hold_next_data(session, 1); break;
            }
        }
        feed(bench, 60);
        settle(bench, 3000);
    }

    // Random faults
    bench.to_peer.plan.enabled = true;
    bench.to_peer.plan.drop = 0.05;
    bench.to_peer.plan.duplicate = 0.04;
    bench.to_peer.plan.reorder = 0.04;
    bench.to_peer.plan.corrupt_checksum = 0.02;
    bench.to_peer.plan.corrupt_fcs = 0.02;
    bench.to_engine.plan = bench.to_peer.plan;
    Report::get().note("600 orders with random faults both ways");
    feed(bench, 600);
    settle(bench, 4000);
    bench.to_peer.plan.enabled = false;
    bench.to_engine.plan.enabled = false;
    settle(bench, 2000);
    Report::get().note("faults injected: %zu toward the peer, %zu toward the engine", bench.to_peer.records.size(),
                       bench.to_engine.records.size());
    bench.final_checks();
}

// Zero window from the peer, then reopened
static void test_zero_window(Bench& bench) {
    setup_common(bench, 1, 4);

    // Keep the peer's buffer under one MSS. The engine avoids silly windows, so a remainder below
    // both the MSS and half the largest window is never filled and would keep the window open.
    bench.peer->receive_buffer_of_session[0] = 1024;
    SessionSettings settings;
    settings.cutoff = 200;
    if (!bench.open_session(0, settings)) return;
    Report::get().note("peer stops reading, window closes");
    bench.peer->pause(0, true);
    FaultRecord record;
    record.session = 0;
    record.time_ps = bench.now_ps;
    record.kind = "zero window";
    record.direction = 1;
    bench.extra_faults.push_back(record);
    record.direction = 0;
    bench.extra_faults.push_back(record);
    bench.queue_may_fill[0] = true;
    for (int i = 0; i < 200; i++) bench.push_order(random_user(bench, 0, 4), 0, 64);
    bench.run_until([&] { return bench.ingress_idle(); }, 400, "orders into a closed window");
    bench.run_ns(300000);
    Peer::Connection* connection = bench.peer->current(0);
    TB_CHECK(connection && connection->tcp->advertised_window() == 0, "peer window did not close");
    Report::get().note("peer reads again");
    bench.peer->pause(0, false);
    settle(bench, 2000);
    bench.final_checks();
}

// Right edges the peer announced and the engine frames checked against them
struct EdgeWatch {
    struct Edge {
        u64 arrival_ps;
        u32 edge;
        u32 window;
    };
    struct Sent {
        u64 start_ps, end_ps;
        bool data;
        u32 seq, length;
    };
    std::vector<Edge> edges;
    std::vector<Sent> frames;
    unsigned checked = 0, probes = 0, resends = 0, past_edge = 0;
    u32 highest_end = 0;
    bool sent_any = false;
    u32 closest = 0xFFFFFFFFu;

    // Take as the edge in force the newest one that arrived before the reference, or any larger one after it
    bool allowed(u64 reference_ps, u64 start_ps, u32& edge, u32& window) const {
        bool known = false;
        for (const Edge& item : edges) {
            if (item.arrival_ps > start_ps) break;
            if (item.arrival_ps <= reference_ps || !known || seq_gt(item.edge, edge)) {
                edge = item.edge;
                window = item.window;
                known = true;
            }
        }
        return known;
    }
};

// Peer window whose right edge moves back (RFC 9293 section 3.8.6)
static void test_window_shrink(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.tcp.wscale = 0;
    const u32 buffer = 16384;
    bench.peer->receive_buffer_of_session[0] = buffer;
    setup_common(bench, 1, 4);
    SessionSettings settings;
    settings.cutoff = 300;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    settle(bench, 200);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) {
        Report::get().fail("session 0 has no peer connection");
        return;
    }
    const u16 port = bench.session_port(0);

    // Record every right edge that reaches the engine and every frame that leaves it
    EdgeWatch watch;
    bench.on_engine_receive = [&](const Bytes& frame, u64 arrival_ps) {
        if (frame.size() < 64 || frame_crc(frame.data(), frame.size() - 4) != get32le(&frame[frame.size() - 4])) return;
        ParsedFrame parsed = parse_frame(Bytes(frame.begin(), frame.end() - 4));
        if (parsed.kind != ParsedFrame::kTcp || parsed.tcp.dest_port != port) return;
        const TcpSegment& segment = parsed.tcp;
        if (!(segment.flags & kTcpAck) || (segment.flags & (kTcpSyn | kTcpRst))) return;
        u32 window = u32(segment.window) << connection->tcp->receive_shift;
        watch.edges.push_back({arrival_ps, segment.ack + window, window});
    };
    bench.on_engine_frame = [&](const LineFrame& frame) {
        EdgeWatch::Sent sent{frame.start_ps, frame.end_ps, false, 0, 0};
        if (frame.bytes.size() >= 64 &&
            frame_crc(frame.bytes.data(), frame.bytes.size() - 4) == get32le(&frame.bytes[frame.bytes.size() - 4])) {
            ParsedFrame parsed = parse_frame(Bytes(frame.bytes.begin(), frame.bytes.end() - 4));
            if (parsed.kind == ParsedFrame::kTcp && parsed.tcp.source_port == port && !parsed.tcp.payload.empty()) {
                sent.data = true;
                sent.seq = parsed.tcp.seq;
                sent.length = u32(parsed.tcp.payload.size());
            }
        }
        watch.frames.push_back(sent);
    };
    auto record_shrink = [&] {
        FaultRecord record;
        record.session = 0;
        record.time_ps = bench.now_ps;
        record.kind = "zero window";
        for (int direction = 0; direction < 2; direction++) {
            record.direction = direction;
            bench.extra_faults.push_back(record);
        }
    };

    // Move the edge back on an idle session to k bytes past rcv_nxt, or under a stream of orders to
    // below the bytes already in flight
    const u32 idle_room[] = {0, 96, 700, 2000};
    for (int round = 0; round < 8; round++) {
        bool streaming = round % 2 == 1;
        settle(bench, 2000, 20);
        bench.peer->pause(0, true);
        record_shrink();
        u32 old_edge = connection->tcp->rcv_nxt + (connection->tcp->advertised_window() << connection->tcp->receive_shift);
        auto check_moved_back = [&] {
            u32 new_edge = connection->tcp->rcv_nxt + (connection->tcp->advertised_window() << connection->tcp->receive_shift);
            TB_CHECK(seq_lt(new_edge, old_edge), "round %d: the right edge went from %u to %u, not back", round, old_edge,
                     new_edge);
        };
        if (!streaming) {
            u32 room = idle_room[(round / 2) % 4];
            bench.peer->set_receive_buffer(0, u32(connection->tcp->inbox.size()) + room);
            u32 new_edge = connection->tcp->rcv_nxt + room;
            check_moved_back();
            Report::get().note("round %d: idle session, right edge moves back by %u bytes to rcv_nxt + %u, 60 orders follow",
                               round, old_edge - new_edge, room);
            for (int i = 0; i < 60; i++) {
                u8 type = kOrderTypes[bench.random.below(kOrderTypeCount)];
                bench.push_order(random_user(bench, 0, 4), type, type_length(type));
                bench.run_ns(300);
            }
        } else {
            for (int i = 0; i < 120; i++) bench.push_order(random_user(bench, 0, 4), 2, 256);
            size_t target = 4000 + 1000 * size_t(round / 2);
            bench.run_until([&] { return connection->tcp->inbox.size() >= target; }, 400, "the peer to take data");
            u32 cut = u32(bench.random.range(500, 3000));
            u32 held = u32(connection->tcp->inbox.size());
            bench.peer->set_receive_buffer(0, held > cut ? held - cut : 0);
            check_moved_back();
            Report::get().note("round %d: under a stream of 256-byte orders, right edge moves back from rcv_nxt + %u to "
                               "rcv_nxt, %u bytes sent beyond it",
                               round, old_edge - connection->tcp->rcv_nxt,
                               u32(bench.monitor.sessions[0].stream.size()) - u32(connection->tcp->stream.size()));
            for (int i = 0; i < 40; i++) {
                bench.push_order(random_user(bench, 0, 4), 3, 32);
                bench.run_ns(400);
            }
        }
        bench.run_ns(30000);

        // Reopen the window, first to the smaller buffer with the peer reading, then in full
        Report::get().note("round %d: the peer reads again, %zu bytes held", round, connection->tcp->inbox.size());
        bench.peer->pause(0, false);
        bench.run_ns(20000);
        bench.peer->set_receive_buffer(0, buffer);
    }
    settle(bench, 3000);

    // Check each data frame against the newest right edge. A frame may have been granted up to the
    // receive and grant pipeline before its start, or while the frame ahead of it was on the line.
    const u64 margin_ps = 150000;
    for (size_t i = 0; i < watch.frames.size(); i++) {
        const EdgeWatch::Sent& frame = watch.frames[i];
        if (!frame.data) continue;
        u64 reference_ps = frame.start_ps > margin_ps ? frame.start_ps - margin_ps : 0;
        if (i > 0 && watch.frames[i - 1].end_ps + margin_ps >= frame.start_ps) {
            u64 before = watch.frames[i - 1].start_ps;
            reference_ps = std::min(reference_ps, before > margin_ps ? before - margin_ps : 0);
        }
        u32 edge = 0, window = 0;
        if (!watch.allowed(reference_ps, frame.start_ps, edge, window)) continue;
        u32 end = frame.seq + frame.length;
        bool resend = watch.sent_any && seq_lt(frame.seq, watch.highest_end);
        if (!watch.sent_any || seq_gt(end, watch.highest_end)) watch.highest_end = end;
        watch.sent_any = true;
        watch.checked++;
        if (resend) watch.resends++;
        if (seq_le(end, edge)) {
            watch.closest = std::min(watch.closest, edge - end);
            continue;
        }
        if (window == 0 && frame.length == 1 && frame.seq == edge) {
            watch.probes++;
            continue;
        }
        watch.past_edge++;
        Report::get().fail("%s of seq %u, %u bytes, started at %.3f us, ends %u bytes past the newest right edge %u "
                           "(window %u)",
                           resend ? "resend" : "new data", frame.seq, frame.length, frame.start_ps / 1e6, end - edge,
                           edge, window);
    }
    Report::get().note("%u data frames checked against %zu right edges, %u resends, %u zero-window probes, closest "
                       "end %u bytes below its edge",
                       watch.checked, watch.edges.size(), watch.resends, watch.probes, watch.closest);
    TB_CHECK(watch.checked > 100, "only %u data frames checked", watch.checked);
    TB_CHECK(watch.past_edge == 0, "%u frames sent bytes past the newest right edge", watch.past_edge);
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

// Peer resets a session with orders in flight
static void test_peer_reset(Bench& bench) {
    setup_common(bench, 2, 4);
    bench.queue_may_fill[0] = bench.queue_may_fill[1] = true;
    SessionSettings settings;
    settings.cutoff = 1000;
    SessionSettings second = settings;
    second.partition_base = 8;
    if (!bench.open_session(0, settings) || !bench.open_session(1, second)) return;
    Report::get().note("peer resets session 0 under traffic");
    size_t first = bench.orders.size();
    feed(bench, 300);
    bench.run_until([&] { return bench.orders[first + 100].accepted; }, 200, "orders before the reset");
    size_t since = bench.events.size();
    u64 reset_ps = bench.now_ps;
    bench.peer->reset(0, bench.now_ps);
    bench.unstable_since[0] = reset_ps;
    bool closed = bench.wait_state(0, 0, 200, since);
    bench.unstable[0].push_back({reset_ps, bench.now_ps + 2000000});
    for (size_t i = first; i < bench.orders.size(); i++)
        if (bench.orders[i].session == 0) bench.orders[i].lost_allowed = true;
    TB_CHECK(closed, "session 0 did not close after the peer's RST");
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == 0 && bench.events[i].state == 0)
            TB_CHECK(bench.events[i].cause == 2, "close event after a peer RST has cause %d, expected 2 (peer reset)",
                     bench.events[i].cause);
    settle(bench, 2000);
    Report::get().note("session 1 carries on, session 0 reopens");
    feed(bench, 100);
    SessionSettings reopened = settings;
    if (bench.open_session(0, reopened)) feed(bench, 100);
    settle(bench, 2000);
    bench.final_checks();
}

// Receive sequence wrap with venue messages split across segments
static void test_peer_wrap(Bench& bench) {
    setup_common(bench, 1, 4);
    bench.peer->iss_of_session[0] = 0xFFFFFC00u;
    bench.peer->config.tcp.split_segments = 61;
    bench.peer->config.fill_probability = 0.9;
    bench.queue_may_fill[0] = true;
    SessionSettings settings;
    settings.cutoff = 100;
    settings.partition_size = 16;
    if (!bench.open_session(0, settings)) return;
    push_random_orders(bench, 300, 1, 4);
    settle(bench, 2000);
    bench.final_checks();
}

// MSS extremes
static void test_mss(Bench& bench, u32 mss) {
    setup_common(bench, 1, 4);
    bench.peer->config.tcp.mss = u16(mss);
    SessionSettings settings;
    settings.mss = mss;
    settings.cutoff = mss > 1460 ? 20000 : 0;
    settings.ctrl = 2;
    settings.partition_size = 16;
    if (!bench.open_session(0, settings)) return;
    Report::get().note("orders of 32 to 256 bytes at MSS %u", mss);
    for (int i = 0; i < 400; i++) {
        u8 type = i % 3 == 0 ? 2 : kOrderTypes[bench.random.below(kOrderTypeCount)];
        bench.push_order(random_user(bench, 0, 4), type, type_length(type));
    }
    if (mss > 1460) {
        // Venue answers pile up and come back in full segments
        bench.peer->pause(0, true);
        bench.run_until([&] { return bench.ingress_idle(); }, 1000, "orders");
        bench.run_ns(40000);
        bench.peer->pause(0, false);
    }
    settle(bench, 3000);
    auto& session = bench.monitor.sessions[0];
    Report::get().note("segments: %u first transmissions, up to %u orders in one", session.first_segments,
                       session.max_messages);
    Report::get().note("engine counters: %u RTO expiries, %u segments received and dropped, %u of them for want of "
                       "receive ring space",
                       counter(bench, 0, 3), counter(bench, 0, 14), bench.read(0x80 + 4 * 10));
    bench.final_checks();
}

// Sixty-four sessions at once
static void test_sessions64(Bench& bench) {
    setup_common(bench, 64, 2);
    size_t since = bench.events.size();
    for (int s = 0; s < 64; s++) {
        SessionSettings settings;
        settings.partition_base = u32(s);
        settings.partition_size = 1;
        settings.cutoff = 500;
        bench.write_session(s, settings);
        bench.command(s, 1);
    }
    for (int s = 0; s < 64; s++) {
        bench.wait_state(s, 3, 800, since);
        bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps});
    }
    for (int s = 0; s < 64; s++) bench.queue_may_fill[s] = true;
    Report::get().note("64 sessions open, sending 1,500 orders");
    push_random_orders(bench, 1500, 64, 2);
    settle(bench, 4000);
    bench.final_checks();
}

// Line utilization with 64-byte orders on 64 sessions at MSS 1,460
static void measure_line(Bench& bench) {
    setup_common(bench, 64, 1);
    size_t since = bench.events.size();
    for (int s = 0; s < 64; s++) {
        SessionSettings settings;
        settings.partition_base = u32(s);
        settings.partition_size = 1;
        settings.cutoff = 1000;
        settings.receive_window = 65535;
        bench.write_session(s, settings);
        bench.command(s, 1);
        bench.queue_may_fill[s] = true;
    }
    for (int s = 0; s < 64; s++) {
        if (!bench.wait_state(s, 3, 800, since)) {
            std::printf("measure-line: not measured, session %d did not open\n", s);
            return;
        }
        bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps});
    }
    bench.ingress_gap = 0;
    bench.response_backpressure = 0;
    bench.peer->config.fill_probability = 0;
    bench.peer->config.reject_probability = 0;
    bench.peer->config.unsolicited_probability = 0;
    auto top_up = [&] {
        while (bench.ingress_pending() < 64) {
            int session = int(bench.random.below(64));
            bench.push_order(u16(1 + session), 0, 64);
        }
    };
    Report::get().note("saturating 64 sessions");
    u64 warm_end = bench.now_ps + 20000000;
    while (bench.now_ps < warm_end) { top_up(); bench.step(); }
    u64 bytes = 0, frames = 0;
    u64 window_start = bench.now_ps, window_start_mac = bench.mac_cycle;
    bench.on_engine_frame = [&](const LineFrame& frame) {
        if (frame.start_ps >= window_start) { bytes += frame.bytes.size() + 8 + 12; frames++; }
    };
    u64 window_end = bench.now_ps + 40000000;
    while (bench.now_ps < window_end) { top_up(); bench.step(); }
    u64 mac_cycles = bench.mac_cycle - window_start_mac;
    bench.on_engine_frame = nullptr;
    double utilization = mac_cycles ? 100.0 * double(bytes) / double(mac_cycles * 8) : 0;
    std::printf("measure-line: %llu frames, %llu bytes with preamble and gap over %llu MAC cycles (%.2f us): "
                "%.2f%%, target 98%%: %s\n",
                (unsigned long long)frames, (unsigned long long)bytes, (unsigned long long)mac_cycles,
                (window_end - window_start) / 1e6, utilization, utilization >= 98 ? "met" : "MISSED");
    TB_CHECK(frames > 0 && utilization >= 98.0, "line utilization %.2f%% under 98%%", utilization);
    settle(bench, 3000);
    bench.final_checks();
}

// Retransmission start after the third duplicate ACK or RTO expiry, on an idle line and behind each kind of
// frame, with the trigger spread over the phases of the two clocks
namespace {

enum RetxBlocker { kRetxIdle, kRetxNewData, kRetxStaging, kRetxAck, kRetxControl, kRetxBlockers };
const char* const kRetxBlockerNames[kRetxBlockers] = {"idle line", "new-data frame", "staging frame", "pure ACK",
                                                      "control frame"};

struct RetxSample {
    bool by_rto;
    int blocker;
    bool aborted;
    double offset_ns, latency_ns;
    int core_quarter;
};

}  // namespace

static void measure_retx(Bench& bench) {
    const double rto_ns = 20000;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 3, 2);
    SessionSettings lossy;
    lossy.cutoff = 0;
    lossy.min_rto = u32(rto_ns);
    lossy.max_rto = u32(rto_ns);
    SessionSettings batched;
    batched.cutoff = 200;
    batched.partition_base = 8;
    SessionSettings staged;
    staged.cutoff = 0;
    staged.partition_base = 16;
    if (!bench.open_session(0, lossy) || !bench.open_session(1, batched) || !bench.open_session(2, staged)) {
        std::printf("measure-retx: not measured, the sessions did not open\n");
        Report::get().fail("the sessions did not open");
        return;
    }
    bench.queue_may_fill[1] = bench.queue_may_fill[2] = true;
    settle(bench, 400);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) {
        Report::get().fail("session 0 has no peer connection");
        return;
    }
    const u16 port = bench.session_port(0);

    // Frames on the line, and what the peer last told session 0
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    PeerAck peer_ack;
    peer_ack.follow(arrivals, port);
    arrivals.attach(bench);

    // Let the peer acknowledge one order, so that the duplicate ACKs can copy its ACK and window
    bench.push_order(1, 3, 32);
    settle(bench, 400, 5);

    // Start each kind of frame: five orders batched on session 1, one order sent alone on session 2, an
    // out-of-order segment that session 2 answers with a pure ACK, and an ARP request that draws a reply
    const u64 asker = 0x025500000011ull;
    auto stimulate = [&](int blocker) {
        switch (blocker) {
        case kRetxNewData:
            for (int i = 0; i < 5; i++) bench.push_order(3, 2, 256);
            break;
        case kRetxStaging:
            bench.push_order(5, 2, 256);
            break;
        case kRetxAck: {
            TcpSegment ahead = peer_segment(bench, 2, Bytes(48, 0x5A));
            ahead.seq += 4000;
            record_fault(bench, 2, "out of order");
            inject(bench, tcp_to_engine(ahead));
            break;
        }
        case kRetxControl:
            inject(bench, arp_frame(0xFFFFFFFFFFFFull, asker, 1, asker, 0x0A000064, 0, kEngineIp));
            break;
        default:
            break;
        }
    };
    auto is_blocker = [&](const EngineFrame& frame, int blocker) {
        if (frame.parsed.kind == ParsedFrame::kArp) return blocker == kRetxControl;
        if (frame.parsed.kind != ParsedFrame::kTcp) return false;
        const TcpSegment& segment = frame.parsed.tcp;
        int session = bench.session_of_port(segment.source_port);
        if (blocker == kRetxNewData) return session == 1 && !segment.payload.empty();
        if (blocker == kRetxStaging) return session == 2 && !segment.payload.empty();
        if (blocker == kRetxAck) return session == 2 && segment.payload.empty() && segment.flags == kTcpAck;
        return false;
    };
    // An aborted frame is shorter than its IP length says, so tell its kind from the raw header
    auto kind_of = [&](const EngineFrame& frame) {
        for (int blocker = kRetxNewData; blocker < kRetxBlockers; blocker++)
            if (is_blocker(frame, blocker)) return blocker;
        const Bytes& bytes = frame.bytes;
        if (frame.parsed.kind != ParsedFrame::kArp && bytes.size() >= 54 && get16be(&bytes[12]) == kEtherTypeIpv4) {
            int session = bench.session_of_port(get16be(&bytes[34]));
            bool data = get16be(&bytes[16]) > 40;
            if (session == 1 && data) return int(kRetxNewData);
            if (session == 2 && data) return int(kRetxStaging);
        }
        return int(kRetxControl);
    };

    // Learn how long each stimulus takes to put its frame on the line, and a 64-byte frame to arrive
    double lead_ns[kRetxBlockers] = {0, 0, 0, 0, 0}, length_ns[kRetxBlockers] = {0, 0, 0, 0, 0};
    double arrival_lead_ns = 0;
    Report::get().note("timing each kind of frame on an idle line");
    for (int blocker = kRetxNewData; blocker < kRetxBlockers; blocker++) {
        settle(bench, 400, 5);
        size_t from = log.frames.size(), arrived = arrivals.frames.size();
        u64 stimulus_ps = bench.now_ps;
        stimulate(blocker);
        bench.run_until(
            [&] {
                for (size_t i = from; i < log.frames.size(); i++)
                    if (is_blocker(log.frames[i], blocker)) return true;
                return false;
            },
            20, "the frame to time");
        for (size_t i = from; i < log.frames.size(); i++)
            if (is_blocker(log.frames[i], blocker)) {
                lead_ns[blocker] = double(log.frames[i].start_ps - stimulus_ps) / 1000.0;
                length_ns[blocker] = double(log.frames[i].size + 8) * 0.32;
                break;
            }
        if (blocker == kRetxControl && arrivals.frames.size() > arrived)
            arrival_lead_ns = double(arrivals.frames[arrived].last_byte_ps - stimulus_ps) / 1000.0;
        Report::get().note("%s starts %.2f ns after its stimulus and lasts %.2f ns", kRetxBlockerNames[blocker],
                           lead_ns[blocker], length_ns[blocker]);
    }
    TB_CHECK(arrival_lead_ns > 0, "the ARP request was not seen arriving");

    // Lose a segment by an RTO or by three duplicate ACKs for each sample, with the blocker's frame due to start
    // at an offset from the trigger, or for new data due to end there, because a long frame delays the resend
    // most when its last beat has just left bk_tx
    std::vector<RetxSample> samples;
    unsigned dup_rounds = 0;
    auto placed_by_end = [&](int blocker) { return blocker == kRetxNewData ? length_ns[blocker] : 0.0; };
    auto sample = [&](bool by_rto, int blocker, double offset_ns) {
        settle(bench, 400, 5);
        bench.run_ns(double(bench.random.below(8)) * 0.65);
        size_t first = log.frames.size();
        u32 lost_seq = connection->tcp->rcv_nxt;
        u64 trigger_ps = 0;
        auto wait_and = [&](u64 time_ps, const std::function<void()>& action) {
            bench.run_until([&] { return bench.now_ps >= time_ps; }, 60, "the time of a stimulus");
            action();
        };
        if (by_rto) {
            bench.to_peer.drop_next_data(0, 1);
            bench.push_order(1, 3, 32);
            const EngineFrame* original = nullptr;
            bench.run_until(
                [&] {
                    for (size_t i = first; i < log.frames.size() && !original; i++)
                        if (is_tcp_data(log.frames[i], port, lost_seq)) original = &log.frames[i];
                    return original != nullptr;
                },
                50, "the segment to lose");
            if (!original) {
                Report::get().fail("RTO sample: the segment to lose was not sent");
                return;
            }
            trigger_ps = original->start_ps + u64(rto_ns * 1000);
            first = size_t(original - log.frames.data()) + 1;
            if (blocker != kRetxIdle)
                wait_and(u64(double(trigger_ps) + (offset_ns - lead_ns[blocker] - placed_by_end(blocker)) * 1000),
                         [&] { stimulate(blocker); });
            bench.run_until([&] { return bench.now_ps > trigger_ps; }, 60, "the RTO deadline");
        } else {
            // Leave three segments unacknowledged and inject the duplicate ACKs, the third at the trigger
            u32 una = peer_ack.ack;
            u16 window = peer_ack.window;
            lost_seq = una;
            hold_three_segments(bench);
            u16 id = u16(0xE000 + 3 * dup_rounds++);
            std::vector<Bytes> frames = duplicate_acks(bench, una, window, id);
            for (const Bytes& frame : frames) {
                Bytes with_fcs = frame;
                append_fcs(with_fcs);
                peer_ack.crafted_frames.insert(with_fcs);
            }
            record_fault(bench, 0, "duplicate ACKs");
            first = log.frames.size();
            inject(bench, frames[0]);
            inject(bench, frames[1]);
            trigger_ps = bench.now_ps + 1500000;
            u64 third_ps = u64(double(trigger_ps) - arrival_lead_ns * 1000);
            u64 stimulus_ps = u64(double(trigger_ps) + (offset_ns - lead_ns[blocker] - placed_by_end(blocker)) * 1000);
            auto send_third = [&] { inject(bench, frames[2]); };
            if (blocker == kRetxIdle) {
                wait_and(third_ps, send_third);
            } else if (stimulus_ps < third_ps) {
                wait_and(stimulus_ps, [&] { stimulate(blocker); });
                wait_and(third_ps, send_third);
            } else {
                wait_and(third_ps, send_third);
                wait_and(stimulus_ps, [&] { stimulate(blocker); });
            }
            bench.run_until(
                [&] {
                    for (auto it = arrivals.frames.rbegin(); it != arrivals.frames.rend(); ++it)
                        if (it->parsed.kind == ParsedFrame::kTcp && it->parsed.tcp.ip_id == u16(id + 2)) {
                            trigger_ps = it->last_byte_ps;
                            return true;
                        }
                    return false;
                },
                20, "the third duplicate ACK");
        }

        // Find the resend and what held the line between the trigger and its start
        size_t resend_index = 0;
        bench.run_until(
            [&] {
                for (size_t i = first; i < log.frames.size() && !resend_index; i++)
                    if (is_tcp_data(log.frames[i], port, lost_seq)) resend_index = i;
                return resend_index != 0;
            },
            60, "the resend");
        if (!by_rto) bench.peer->hold_acks(0, false);
        bench.run_ns(1000);
        if (!resend_index) {
            Report::get().fail("%s sample: no resend of seq %u", by_rto ? "RTO" : "duplicate ACK", lost_seq);
            return;
        }
        const EngineFrame* resend = &log.frames[resend_index];
        RetxSample result{by_rto, kRetxIdle, false, offset_ns, (double(resend->start_ps) - double(trigger_ps)) / 1000.0,
                          int((trigger_ps % kCorePeriodPs) * 4 / kCorePeriodPs)};
        for (size_t i = first; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (&frame == resend || frame.start_ps >= resend->start_ps) continue;
            u64 end_ps = frame.start_ps + u64(frame.size + 8 + 12) * kMacPeriodPs / 8;
            bool ours = frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port;
            if (end_ps <= trigger_ps || ours) continue;
            result.blocker = kind_of(frame);
            result.aborted = frame.poisoned;
        }
        samples.push_back(result);
        std::printf("measure-retx: %s, %s%s (%s asked at %+.1f ns), core phase %d/4: %.2f ns (%.1f core cycles, %.1f "
                    "MAC cycles)\n",
                    by_rto ? "RTO expiry" : "third duplicate ACK", result.blocker ? "behind a " : "",
                    kRetxBlockerNames[result.blocker], kRetxBlockerNames[blocker], offset_ns, result.core_quarter,
                    result.latency_ns, result.latency_ns / 1.739, result.latency_ns / 2.56);
        std::fflush(stdout);
        if (result.aborted) std::printf("measure-retx:   the frame ahead was aborted\n");
    };

    // Sample the idle line six times, the end of a new-data frame every 2.5 ns from 50 to 115 ns after the
    // trigger, and the start of each short frame at ten offsets around the trigger
    const double starts[] = {-40, -10, 10, 25, 40, 50, 55, 60, 65, 80};
    for (int by_rto = 0; by_rto < 2; by_rto++) {
        for (int i = 0; i < 6; i++) sample(by_rto != 0, kRetxIdle, 0);
        for (double end = 50; end <= 115; end += 2.5)
            sample(by_rto != 0, kRetxNewData, end + double(bench.random.below(5)) * 0.64);
        for (int blocker = kRetxStaging; blocker < kRetxBlockers; blocker++)
            for (double offset : starts) sample(by_rto != 0, blocker, offset + double(bench.random.below(5)) * 0.64);
    }
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;

    // Report the worst and where, and check that every trigger met every kind of frame in every phase
    const RetxSample* worst = nullptr;
    unsigned counts[2][kRetxBlockers] = {}, quarters[2][4] = {};
    for (const RetxSample& item : samples) {
        counts[item.by_rto][item.blocker]++;
        quarters[item.by_rto][item.core_quarter]++;
        if (!worst || item.latency_ns > worst->latency_ns) worst = &item;
    }
    for (int by_rto = 0; by_rto < 2; by_rto++) {
        std::printf("measure-retx: %s:", by_rto ? "RTO expiry" : "third duplicate ACK");
        for (int blocker = 0; blocker < kRetxBlockers; blocker++)
            std::printf(" %u %s", counts[by_rto][blocker], kRetxBlockerNames[blocker]);
        std::printf(", core phases %u %u %u %u\n", quarters[by_rto][0], quarters[by_rto][1], quarters[by_rto][2],
                    quarters[by_rto][3]);
        for (int blocker = 0; blocker < kRetxBlockers; blocker++)
            TB_CHECK(counts[by_rto][blocker] > 0, "no sample after the %s %s", by_rto ? "RTO expiry" : "third duplicate ACK",
                     blocker ? std::string(std::string("behind a ") + kRetxBlockerNames[blocker]).c_str()
                             : "on an idle line");
        for (int quarter = 0; quarter < 4; quarter++)
            TB_CHECK(quarters[by_rto][quarter] > 0, "no %s sample in quarter %d of the core clock",
                     by_rto ? "RTO" : "duplicate ACK", quarter);
    }
    double worst_ns = worst ? worst->latency_ns : 0;
    std::printf("measure-retx: worst %.2f ns over %zu samples, after the %s %s%s, core phase %d/4, target 100 ns: %s\n",
                worst_ns, samples.size(), worst && worst->by_rto ? "RTO expiry" : "third duplicate ACK",
                worst && worst->blocker ? "behind a " : "on an ", worst ? kRetxBlockerNames[worst->blocker] : "",
                worst ? worst->core_quarter : 0, !samples.empty() && worst_ns <= 100 ? "met" : "MISSED");
    TB_CHECK(samples.size() >= 32, "retransmission start measured %zu times, at least 32 asked for", samples.size());
    for (const RetxSample& item : samples)
        TB_CHECK(item.latency_ns <= 100, "resend %.2f ns after the %s %s%s, over the 100 ns target", item.latency_ns,
                 item.by_rto ? "RTO expiry" : "third duplicate ACK", item.blocker ? "behind a " : "on an ",
                 kRetxBlockerNames[item.blocker]);
    settle(bench, 1000);
    bench.final_checks();
}

// Bucket shortfall across the rate range with time-base jumps
static void measure_bucket(Bench& bench) {
    SessionSettings settings;
    settings.cutoff = 0;
    settings.partition_size = 16;
    if (!open_bucket_session(bench, "measure-bucket", settings)) return;
    bench.ingress_gap = 0;
    const std::vector<BucketCorner> corners = {
        {1, 100, 60, 3, 0},
        {1, 1000, 900, 1, 0},
        {100, 50, 0.4, 3, 0},
        {10000, 20, 0.002, 3, 0},
        {1000000, 10, 0, 0, 60},
        {10000000, 5, 0, 0, 60},
        {10000000, 200, 0, 0, 60},
    };

    // Drain the burst, then a rate's worth of orders after each jump
    auto offer = [&](const BucketCase& result, unsigned count) {
        for (unsigned i = 0; i < count; i++) bench.push_order(result.user, 3, 32);
        bench.run_until([&] { return bench.ingress_idle(); }, 2000, "bucket orders");
    };
    BucketSweep sweep;
    sweep.drain = [&](const BucketCorner& corner, BucketCase& result) { offer(result, corner.burst + 2); };
    sweep.after_jump = [&](const BucketCorner& corner, BucketCase& result, int jump) {
        offer(result, unsigned(corner.per_second * corner.jump_s) + 3);
        if (!bench.options.verbose) return;
        u32 tokens = 0;
        bench.read_bucket(result.user, tokens);
        u32 low = bench.read(0x0020);
        u64 value = (u64(bench.read(0x0024)) << 32) | low;
        Report::get().note("jump %d: time base %llu ns (model %llu), %u tokens left", jump, (unsigned long long)value,
                           (unsigned long long)bench.timebase.latest(bench.core_cycle), tokens);
    };
    sweep.reached = [](const BucketCase& result) { return result.rejected > 0; };
    sweep.report = [](const BucketCorner& corner, const BucketCase& result) {
        double nominal = corner.burst + corner.per_second * result.elapsed_ns * 1e-9;
        std::printf("measure-bucket: %.0f orders/s (rate %llu) burst %u over %.6f s of time base (%llu core cycles "
                    "simulated): %u admitted, %u rejected, bound %.2f, shortfall %.2f orders (%.2f from the nominal "
                    "rate)\n",
                    corner.per_second, (unsigned long long)result.rate, corner.burst, result.elapsed_ns * 1e-9,
                    (unsigned long long)result.cycles, result.admitted, result.rejected, result.bound,
                    result.shortfall, nominal - result.admitted);
    };
    judge_bucket_corners(bench, "measure-bucket", corners, sweep,
                         "a bucket case admitted every order, so its bound was never reached");
}

u32 error_counter(Bench& bench, int index) { return bench.read(u16(0x0080 + 4 * index)); }

Bytes venue_message(Bench& bench, u8 type, u16 length) {
    Bytes message(length, 0);
    put16le(&message[0], length);
    message[2] = type;
    put64le(&message[8], bench.random.next());
    for (size_t i = 16; i < message.size(); i++) message[i] = u8(bench.random.next());
    return message;
}

int event_cause(Bench& bench, int session, int state, size_t since) {
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == session && bench.events[i].state == state) return bench.events[i].cause;
    return -1;
}

// First good data frame of a port, or nullptr
const EngineFrame* first_data_frame(const EngineLog& log, size_t from, u16 port) {
    for (size_t i = from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port &&
            !frame.parsed.tcp.payload.empty())
            return &frame;
    }
    return nullptr;
}

// Every good data frame of a port at a sequence number, the original first
std::vector<const EngineFrame*> data_copies(const EngineLog& log, size_t from, u16 port, u32 seq) {
    std::vector<const EngineFrame*> copies;
    for (size_t i = from; i < log.frames.size(); i++)
        if (is_tcp_data(log.frames[i], port, seq)) copies.push_back(&log.frames[i]);
    return copies;
}

// Whether the first data frame of a port has gone again, with its sequence number once it is seen
bool first_data_resent(const EngineLog& log, size_t from, u16 port, u32& first_seq) {
    const EngineFrame* first = first_data_frame(log, from, port);
    if (!first) return false;
    first_seq = first->parsed.tcp.seq;
    return data_copies(log, from, port, first_seq).size() >= 2;
}

// Note the closed window of session 0 as a fault both ways, and let its queue fill
void mark_zero_window(Bench& bench) {
    for (int direction = 0; direction < 2; direction++) {
        FaultRecord record;
        record.direction = direction;
        record.session = 0;
        record.time_ps = bench.now_ps;
        record.kind = "zero window";
        bench.extra_faults.push_back(record);
    }
    bench.queue_may_fill[0] = true;
}

// Pause the venue's reading of session 0 and queue 64-byte orders, then wait up to 400 us for a probe of one byte
// at the venue's RCV.NXT while its window is 0
const EngineFrame* fill_window_to_probe(Bench& bench, const EngineLog& log, u16 port, Peer::Connection* connection,
                                        int orders, const char* what) {
    bench.peer->pause(0, true);
    mark_zero_window(bench);
    size_t from = log.frames.size();
    for (int i = 0; i < orders; i++) bench.push_order(1, 0, 64);
    const EngineFrame* probe = nullptr;
    bench.run_until(
        [&] {
            for (size_t i = from; i < log.frames.size() && !probe; i++) {
                const EngineFrame& frame = log.frames[i];
                if (is_tcp_of(frame, port) && frame.parsed.tcp.payload.size() == 1 &&
                    connection->tcp->advertised_window() == 0 && frame.parsed.tcp.seq == connection->tcp->rcv_nxt)
                    probe = &frame;
            }
            return probe != nullptr;
        },
        400, what);
    return probe;
}

// Program a quiet peer and the users, open the sessions in turn and let the line settle
bool open_quiet(Bench& bench, const std::vector<SessionSettings>& sessions, int users_per_session,
                const std::function<void()>& before_open, double settle_us, double quiet_us) {
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, int(sessions.size()), users_per_session);
    if (before_open) before_open();
    for (size_t session = 0; session < sessions.size(); session++)
        if (!bench.open_session(int(session), sessions[session])) return false;
    settle(bench, settle_us, quiet_us);
    return true;
}

// Session of 9,000-byte segments over sixteen partitions, batched for up to 20 us
SessionSettings jumbo_session() {
    SessionSettings settings;
    settings.mss = 9000;
    settings.cutoff = 20000;
    settings.partition_size = 16;
    return settings;
}

// Segment of a host that has no session with the engine, with random payload bytes
TcpSegment stranger_segment(u16 source_port, u8 flags, u32 seq, u32 ack, size_t length, Random& random,
                            u32 source_ip) {
    TcpSegment segment;
    segment.source_ip = source_ip;
    segment.dest_ip = kEngineIp;
    segment.source_port = source_port;
    segment.dest_port = u16(source_port + 15000);
    segment.seq = seq;
    segment.ack = ack;
    segment.flags = flags;
    segment.window = 4096;
    segment.payload.resize(length);
    for (auto& byte : segment.payload) byte = u8(random.next());
    return segment;
}

// Answers to one segment: engine TCP frames back to its source port from its destination port
std::vector<const EngineFrame*> answers_to(const EngineLog& log, size_t from, const TcpSegment& segment,
                                           bool poisoned) {
    std::vector<const EngineFrame*> list;
    for (size_t i = from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        bool usable = poisoned ? frame.poisoned : frame.good;
        if (!usable || frame.parsed.kind != ParsedFrame::kTcp) continue;
        const TcpSegment& tcp = frame.parsed.tcp;
        if (tcp.dest_port == segment.source_port && tcp.source_port == segment.dest_port &&
            tcp.dest_ip == segment.source_ip)
            list.push_back(&frame);
    }
    return list;
}

// Wait for an engine frame to be a number of MAC cycles on the line
bool in_long_frame(Bench& bench, u64& frame_start_ps, u64 cycles, double timeout_us) {
    u64 start_cycle = 0, start_ps = 0;
    bench.phy_rx.on_start = [&](u64 time_ps, u64 cycle) { start_cycle = cycle, start_ps = time_ps; };
    bool found = bench.run_until(
        [&] { return start_cycle && bench.phy_rx.in_frame() && bench.mac_cycle >= start_cycle + cycles; }, timeout_us,
        "a long engine frame");
    bench.phy_rx.on_start = nullptr;
    frame_start_ps = start_ps;
    return found;
}

// Check one RST against RFC 9293 section 3.10.7.1 and the specification's frame
void check_reset(const char* name, const EngineFrame& frame, const TcpSegment& segment, u64 source_mac, u8 ttl,
                 u8 tos) {
    const TcpSegment& reset = frame.parsed.tcp;
    Report::get().note("%s: answer flags %02x seq %08x ack %08x window %u", name, reset.flags, reset.seq, reset.ack,
                       reset.window);
    TB_CHECK(frame.parsed.dest.value() == source_mac && frame.parsed.source.value() == kEngineMac,
             "%s: RST from %012llx to %012llx, expected from the station to %012llx", name,
             (unsigned long long)frame.parsed.source.value(), (unsigned long long)frame.parsed.dest.value(),
             (unsigned long long)source_mac);
    TB_CHECK(reset.source_ip == kEngineIp && reset.dest_ip == segment.source_ip &&
                 reset.source_port == segment.dest_port && reset.dest_port == segment.source_port,
             "%s: RST addressed from %s:%u to %s:%u", name, ip_text(reset.source_ip).c_str(), reset.source_port,
             ip_text(reset.dest_ip).c_str(), reset.dest_port);
    if (segment.flags & kTcpAck) {
        TB_CHECK(reset.flags == kTcpRst && reset.seq == segment.ack && reset.ack == 0,
                 "%s: expected <SEQ=%08x><CTL=RST> with ack field 0, seen flags %02x seq %08x ack %08x", name,
                 segment.ack, reset.flags, reset.seq, reset.ack);
    } else {
        u32 expected_ack = segment.seq + segment.seq_length();
        TB_CHECK(reset.flags == (kTcpRst | kTcpAck) && reset.seq == 0 && reset.ack == expected_ack,
                 "%s: expected <SEQ=0><ACK=%08x><CTL=RST,ACK>, seen flags %02x seq %08x ack %08x", name, expected_ack,
                 reset.flags, reset.seq, reset.ack);
    }
    const Bytes& bytes = frame.bytes;
    unsigned ip_length = bytes.size() >= 54 ? get16be(&bytes[14 + 2]) : 0;
    unsigned data_offset = bytes.size() >= 54 ? bytes[14 + 20 + 12] >> 4 : 0;
    TB_CHECK(reset.window == 0 && reset.payload.empty() && ip_length == 40 && data_offset == 5 &&
                 reset.mss_option < 0 && reset.wscale_option < 0,
             "%s: RST with window %u, %zu payload bytes, IP length %u, data offset %u", name, reset.window,
             reset.payload.size(), ip_length, data_offset);
    TB_CHECK(reset.ip_checksum_ok && reset.tcp_checksum_ok && reset.ttl == ttl && reset.tos == tos,
             "%s: RST checksums IP %d TCP %d, TTL %u TOS %u, IP_CONFIG gives TTL %u TOS %u", name,
             reset.ip_checksum_ok, reset.tcp_checksum_ok, reset.ttl, reset.tos, ttl, tos);
}

// First good frame of a port from a log position on that acknowledges a sequence number
const EngineFrame* acknowledging(const EngineLog& log, size_t from, u16 port, u32 ack) {
    for (size_t i = from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port &&
            (frame.parsed.tcp.flags & kTcpAck) && seq_ge(frame.parsed.tcp.ack, ack))
            return &frame;
    }
    return nullptr;
}

// Last byte of the last venue data segment of a port that reached the engine, from an arrival position on
u64 venue_data_ps(const ArrivalLog& arrivals, size_t from, u16 port) {
    u64 found = 0;
    for (size_t i = from; i < arrivals.frames.size(); i++) {
        const auto& entry = arrivals.frames[i];
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
            !entry.parsed.tcp.payload.empty())
            found = entry.last_byte_ps;
    }
    return found;
}

// Report a sweep and fail it when it did not reach its premise often enough
void judge_sweep(const char* name, unsigned rounds, unsigned reached, unsigned needed, const char* premise) {
    Report::get().note("%s: %u rounds, premise (%s) reached in %u", name, rounds, premise, reached);
    TB_CHECK(reached >= needed, "%s: the premise (%s) was reached in %u of %u rounds, at least %u needed", name,
             premise, reached, rounds, needed);
}

const char* meeting_name(ResendMeeting meeting, const char* after) {
    switch (meeting) {
    case ResendMeeting::kBefore: return "went whole before the resend";
    case ResendMeeting::kAborted: return "was aborted on the line";
    case ResendMeeting::kAfter: return after;
    default: return "was not seen";
    }
}

// Halve the range between a frame sent whole before the resend and one held behind it, then step across the
// boundary one core cycle at a time
void sweep_meetings(const char* name, const char* frame, const char* after, double low_ns, double high_ns,
                    int half_width, const std::function<ResendMeeting(double)>& play) {
    ResendMeeting low = play(low_ns), high = play(high_ns);
    TB_CHECK(low == ResendMeeting::kBefore && high == ResendMeeting::kAfter,
             "%s: the %s at %+.1f ns %s and at %+.1f ns %s, so the range does not hold the boundary", name, frame,
             low_ns, meeting_name(low, after), high_ns, meeting_name(high, after));
    double below = low_ns, above = high_ns, step = double(kCorePeriodPs) / 1000.0;
    while (above - below > step) {
        double middle = (below + above) / 2;
        ResendMeeting seen = play(middle);
        if (seen == ResendMeeting::kUnseen) break;
        if (seen == ResendMeeting::kAborted) {
            below = above = middle;
        } else if (seen == ResendMeeting::kBefore) {
            below = middle;
        } else {
            above = middle;
        }
    }
    double boundary = (below + above) / 2;
    Report::get().note("%s: stepping across the boundary near %+.1f ns", name, boundary);
    for (int k = -half_width; k <= half_width; k++) play(boundary + k * step);
}

// Lose the next data segment of session 0 toward the venue and send one order into it. Returns the segment's
// first copy on the line, or nullptr when none came within 50 us.
const EngineFrame* lose_next_segment(Bench& bench, const EngineLog& log, u16 port, u32 lost_seq, const char* name,
                                     int round) {
    size_t first = log.frames.size();
    bench.to_peer.drop_next_data(0, 1);
    bench.push_order(1, 3, 32);
    const EngineFrame* original = nullptr;
    bench.run_until(
        [&] {
            for (size_t i = first; i < log.frames.size() && !original; i++)
                if (is_tcp_data(log.frames[i], port, lost_seq)) original = &log.frames[i];
            return original != nullptr;
        },
        50, "the segment to lose");
    if (!original) Report::get().fail("%s round %d: the segment to lose was not sent", name, round);
    return original;
}

// Run to offset_ns from a deadline, less the time the stimulus takes to its frame on an idle line
void run_to_stimulus(Bench& bench, u64 deadline_ps, double offset_ns, u64 lead_ps) {
    u64 at_ps = u64(i64(deadline_ps) + i64(offset_ns * 1000) - i64(lead_ps));
    bench.run_until([&] { return bench.now_ps >= at_ps; }, 50, "the time of the stimulus");
}

// Latest start of a delayed ACK due at a time, from the engine frames logged from a position on
u64 delack_bound_ps(const EngineLog& log, size_t from, u64 due_ps) {
    u64 line_free_ps = due_ps;
    for (size_t i = from; i < log.frames.size(); i++)
        if (log.frames[i].start_ps <= due_ps) line_free_ps = std::max(line_free_ps, frame_end_ps(log.frames[i]));
    return line_free_ps + kDelackFramePs + kDelackMarginPs;
}

// Run until a session event of a state has come since an event index
bool wait_event(Bench& bench, int session, int state, size_t since, double timeout_us) {
    return bench.run_until(
        [&] {
            for (size_t i = since; i < bench.events.size(); i++)
                if (bench.events[i].session == session && bench.events[i].state == state) return true;
            return false;
        },
        timeout_us, "a session event");
}

const EventRecord* find_event(Bench& bench, int session, int state, size_t since) {
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == session && bench.events[i].state == state) return &bench.events[i];
    return nullptr;
}

const EventRecord* last_event(Bench& bench, int session, size_t since) {
    for (size_t i = bench.events.size(); i > since; i--)
        if (bench.events[i - 1].session == session) return &bench.events[i - 1];
    return nullptr;
}

// Tests of this file, then those of the other test files
const std::vector<TestEntry>& test_list() {
    static std::vector<TestEntry> tests = {
        {"first", test_first},
        {"registers", test_registers},
        {"resets", test_resets},
        {"loss", test_loss},
        {"zero-window", test_zero_window},
        {"window-shrink", test_window_shrink},
        {"peer-seq-wrap", test_peer_wrap},
        {"peer-reset", test_peer_reset},
        {"mss88", [](Bench& bench) { test_mss(bench, 88); }},
        {"mss9000", [](Bench& bench) { test_mss(bench, 9000); }},
        {"sessions64", test_sessions64},
        {"measure-line", measure_line},
        {"measure-retx", measure_retx},
        {"measure-bucket", measure_bucket},
    };
    static bool joined = false;
    if (!joined) {
        for (auto* more :
             {&fast_path_tests, &recovery_tests, &link_tests, &scale_tests, &preempt_tests, &settings_tests,
              &send_tests, &conn_tests, &probe_tests, &review_tests, &window_tests, &control_tests,
              &control_fin_tests, &cover_tests, &place_tests})
            for (auto& entry : (*more)()) tests.push_back(entry);
        joined = true;
    }
    return tests;
}
