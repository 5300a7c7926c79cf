// Placement cases at the ports
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>
#include <cmath>

namespace {

constexpr u16 kIssKey0 = 0x0040, kClockLow = 0x0028, kClockHigh = 0x002C;
constexpr int kStateClosed = 0, kStateEstablished = 3;
constexpr u64 kTickNs = 4096;

u32 rotate_left(u32 value, int bits) { return (value << bits) | (value >> (32 - bits)); }

// Keyed part of the ISS, everything but k0 and the tick
u32 iss_mix(const u32 key[4], u32 remote_ip, u32 local_ip, u16 local_port, u16 remote_port) {
    u32 x0 = (remote_ip ^ key[1]) + (local_ip ^ key[2]);
    u32 y0 = ((u32(local_port) << 16) | remote_port) ^ key[3];
    u32 y1 = y0 + rotate_left(x0, 13);
    u32 x2 = x0 + rotate_left(y1 ^ key[1], 7);
    u32 y3 = y1 + rotate_left(x2 ^ key[2], 17);
    u32 x4 = x2 + rotate_left(y3 ^ key[3], 9);
    return x4 ^ rotate_left(y3, 11);
}

u64 read_clock(Bench& bench) {
    u32 low = bench.read(kClockLow);
    u32 high = bench.read(kClockHigh);
    return (u64(high) << 32) | low;
}

// Wait for a tick of at least the target, early enough in it that a command written next is taken in the same
// tick, and return the tick
u32 wait_early_tick(Bench& bench, u64 target_tick) {
    for (;;) {
        u64 clock = read_clock(bench);
        u64 tick = clock / kTickNs, phase = clock % kTickNs;
        if (tick < target_tick) bench.run_ns(double(target_tick * kTickNs - clock + 100));
        else if (phase > 1500) bench.run_ns(double(kTickNs - phase + 100));
        else return u32(tick);
    }
}

// Sequence space end of a good engine frame
u32 sequence_end(const EngineFrame& frame) {
    const TcpSegment& tcp = frame.parsed.tcp;
    return tcp.seq + u32(tcp.payload.size()) + ((tcp.flags & kTcpSyn) ? 1 : 0) + ((tcp.flags & kTcpFin) ? 1 : 0);
}

// One reopen against a stale venue segment. The old connection's snd_max lands offset bytes above the hash ISS
// of the new connection, by writing k0 before the open or, with the key left alone, by the byte count and the
// ticks between the two opens. A natural round of one order first opens with k0 placing the hash after the
// previous connection's end, because the floor otherwise keeps the session 64 KiB ahead of the hash from the
// 64 KiB round on. The stale segment arrives after the SYN, or the open is written open_ns from the segment's
// last byte at the port, as after a late abort.
struct ReopenRound {
    const char* kind;
    long offset;
    bool natural;
    bool race;
    long open_ns;
    unsigned orders;
};

// Old connection placed against the reopen's ISS, the stale segment answered by a RST for the old connection.
// The venue holds each SYN-ACK 4 us, so the engine is still in SYN_SENT when the stale segment arrives after the
// SYN. A RST that lands inside the venue's new window resets its side of the connection. A reopen takes the hash
// ISS only if it is after F, the old connection's end, and F + 1 otherwise.
void test_reopen_stale_rst(Bench& bench) {
    const u64 syn_ack_hold_ps = 4000000;
    const unsigned check_orders = 4;
    quiet_venue(bench);
    bench.peer->config.syn_ack_delay_ps = syn_ack_hold_ps;
    setup_common(bench, 2, 2);
    const u16 port = bench.session_port(0), busy_port = bench.session_port(1), remote_port = u16(kRemotePortBase);
    const u32 remote_ip = venue_ip(0);

    // Program a random key
    u32 key[4];
    for (int i = 0; i < 4; i++) {
        key[i] = u32(bench.random.next());
        bench.write(u16(kIssKey0 + 4 * i), key[i]);
    }
    const u32 mix = iss_mix(key, remote_ip, kEngineIp, port, remote_port);
    Report::get().note("ISS key %08x %08x %08x %08x, mixed 4-tuple %08x", key[0], key[1], key[2], key[3], mix);

    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    u64 stale_arrival_ps = 0;
    u16 stale_id = 0;
    u32 stale_seq = 0;
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.ip_id == stale_id &&
            entry.parsed.tcp.seq == stale_seq)
            stale_arrival_ps = entry.arrival_ps;
    };
    SessionSettings settings;
    settings.cutoff = 0;
    bench.write_session(0, settings);
    SessionSettings busy;
    busy.partition_base = 4;
    if (!bench.open_session(1, busy)) return;
    bench.queue_may_fill[1] = true;

    // End of the sequence space sent by the connection opened at connection_from, its ISS if no SYN-ACK was taken
    u32 tick = 0, open_tick = 0, end_tick = 0;
    bool tick_sure = false, reopened = false;
    size_t connection_from = 0;
    auto connection_end = [&] {
        bool syn_seen = false;
        u32 end = 0;
        for (size_t i = connection_from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp_of(frame, port) || (frame.parsed.tcp.flags & kTcpRst)) continue;
            if (frame.parsed.tcp.flags & kTcpSyn) {
                if (!syn_seen) end = frame.parsed.tcp.seq;
                syn_seen = true;
            } else if (syn_seen && seq_gt(sequence_end(frame), end)) {
                end = sequence_end(frame);
            }
        }
        return end;
    };

    // ISS of a reopen at each tick the open command can have been taken in, against the floor
    auto iss_allowed = [&](u32 iss, u32 floor) {
        for (u32 t = tick; t != end_tick + 1 && t - tick < 64; t++) {
            u32 hash = mix + key[0] + t;
            if (iss == (seq_gt(hash, floor) ? hash : floor + 1)) return true;
        }
        return false;
    };

    // Open early in a tick, so that the tick of the ISS is known. A placed open writes k0 so that the hash lies
    // 64 KiB after the previous connection's end, to restart the clock rounds from a hash ISS.
    const u32 placed_gap = 0x10000;
    auto open_fresh = [&](const char* what, bool place = false) {
        size_t syns = bench.peer->syns.size(), since = bench.events.size();
        u32 floor = connection_end();
        tick = wait_early_tick(bench, 0);
        if (place) {
            key[0] = floor + placed_gap - mix - tick;
            bench.write(kIssKey0, key[0]);
        }
        connection_from = log.frames.size();
        bench.command(0, 1);
        end_tick = u32(read_clock(bench) / kTickNs);
        tick_sure = end_tick == tick;
        open_tick = tick;
        bool open = bench.wait_state(0, kStateEstablished, 50, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        Peer::Connection* connection = bench.peer->current(0);
        open &= bench.run_until([&] { return connection && connection->tcp->state == TcpEndpoint::kEstablished; }, 10,
                                "the venue's side of the connection");
        if (!open || bench.peer->syns.size() <= syns) {
            Report::get().fail("%s did not reach ESTABLISHED on both sides", what);
            return false;
        }

        // Check a reopen against the floor, and a placed one for the hash ISS
        u32 iss = bench.peer->syns.back().seq;
        if (reopened) {
            u32 hash = mix + key[0] + tick;
            Report::get().note("%s at tick %u%s: previous end %08x, hash %08x, ISS %08x", what, tick,
                               tick_sure ? "" : " (tick uncertain)", floor, hash, iss);
            TB_CHECK(iss_allowed(iss, floor), "%s: ISS %08x, the hash %08x at tick %u and the previous end %08x give "
                     "another", what, iss, hash, tick, floor);
            TB_CHECK(!place || (tick_sure && iss == hash), "%s: ISS %08x, not the hash %08x placed after the "
                     "previous end %08x", what, iss, hash, floor);
        }
        reopened = true;
        return true;
    };
    auto abort_session = [&](const char* what) {
        size_t since = bench.events.size();
        bench.command(0, 3);
        bool closed = bench.wait_state(0, kStateClosed, 50, since);
        if (!closed) Report::get().fail("%s did not reach CLOSED", what);
        return closed;
    };

    // Check the first ISS against the formula
    if (!open_fresh("the first open")) return;
    u32 first_iss = bench.peer->syns.back().seq;
    u32 formula = mix + key[0] + tick;
    Report::get().note("first open at tick %u%s: ISS %08x, formula %08x", tick, tick_sure ? "" : " (tick uncertain)",
                       first_iss, formula);
    TB_CHECK(!tick_sure || first_iss == formula, "first open at tick %u: ISS %08x, the formula gives %08x", tick,
             first_iss, formula);

    const ReopenRound rounds[] = {
        {"k0, just above", 1, false, false, 0, 2},
        {"k0, at", 0, false, false, 0, 2},
        {"k0, just below", -1, false, false, 0, 2},
        {"k0, two above", 2, false, false, 0, 2},
        {"k0, 64 KiB above", 65536, false, false, 0, 2},
        {"natural, busy line, open at the arrival", 0, true, true, 0, 40},
        {"natural, busy line, open 3 ns before the arrival", 0, true, true, -3, 40},
        {"natural, busy line, open 6 ns before the arrival", 0, true, true, -6, 40},
        {"natural, busy line, open 9 ns before the arrival", 0, true, true, -9, 40},
        {"natural, busy line, open 12 ns before the arrival", 0, true, true, -12, 40},
        {"natural, busy line, open 15 ns before the arrival", 0, true, true, -15, 40},
        {"natural, busy line, open 18 ns before the arrival", 0, true, true, -18, 40},
        {"natural, just above", 1, true, false, 0, 1},
        {"natural, at", 0, true, false, 0, 1},
        {"natural, just below", -1, true, false, 0, 1},
    };
    unsigned round_number = 0, in_window = 0, resets = 0, below_rule = 0, lost_rounds = 0, floor_rounds = 0;
    u64 arrival_delay_ps = 0;
    for (const ReopenRound& round : rounds) {
        int r = int(round_number++);

        // Start a natural placement from a fresh connection with a hash ISS, so that one order carries it
        bool clock_round = round.natural && !round.race && round.orders == 1;
        if (clock_round) {
            if (!abort_session("the abort before a natural round")) return;
            if (!open_fresh("the open before a natural round", true)) return;
        }
        Peer::Connection* old_connection = bench.peer->current(0);
        if (!old_connection || old_connection->tcp->state != TcpEndpoint::kEstablished) {
            Report::get().fail("round %d: the venue's connection is not ESTABLISHED at the start", r);
            return;
        }
        u32 old_iss = old_connection->tcp->irs;

        // Send the round's orders on the old connection and let them be acknowledged
        for (unsigned i = 0; i < round.orders; i++) bench.push_order(u16(1 + i % 2), 3, 32);
        settle(bench, 200, 3);
        u32 snd_max = old_iss + 1;
        for (size_t i = connection_from; i < log.frames.size(); i++)
            if (is_tcp_of(log.frames[i], port) && seq_gt(sequence_end(log.frames[i]), snd_max))
                snd_max = sequence_end(log.frames[i]);
        TB_CHECK(old_connection->tcp->rcv_nxt == snd_max, "round %d: the venue's rcv_nxt %08x differs from the "
                 "engine's snd_max %08x", r, old_connection->tcp->rcv_nxt, snd_max);

        // Find the tick that places a natural round
        u64 target_tick = 0;
        if (clock_round) {
            u32 now_tick = u32(read_clock(bench) / kTickNs);
            i64 ticks = int32_t(snd_max - u32(round.offset) - mix - key[0] - now_tick);
            if (ticks < 0 || ticks > 100) {
                Report::get().fail("round %d (%s): the tick that places the ISS is %lld ticks away", r, round.kind,
                                   (long long)ticks);
                continue;
            }
            target_tick = u64(now_tick) + u64(ticks);
            Report::get().note("round %d: waiting %lld ticks for tick %llu", r, (long long)ticks,
                               (unsigned long long)target_tick);
        }

        // Abort the old connection and let its RST leave
        size_t abort_from = log.frames.size();
        if (!abort_session("the round's abort")) return;
        bench.run_ns(400);
        unsigned abort_resets = 0;
        for (size_t i = abort_from; i < log.frames.size(); i++)
            abort_resets += is_tcp_of(log.frames[i], port) && (log.frames[i].parsed.tcp.flags & kTcpRst);
        TB_CHECK(abort_resets == 1, "round %d: the abort sent %u RSTs", r, abort_resets);
        u32 floor = connection_end();
        TB_CHECK(floor == snd_max, "round %d: the old connection ends at %08x after the abort, not at snd_max %08x", r,
                 floor, snd_max);

        // Stale venue segment of the old connection, with its ACK at snd_max
        TcpSegment stale;
        stale.source_ip = remote_ip;
        stale.dest_ip = kEngineIp;
        stale.source_port = remote_port;
        stale.dest_port = port;
        stale.seq = old_connection->tcp->snd_nxt;
        stale.ack = old_connection->tcp->rcv_nxt;
        stale.window = 4096;
        stale.flags = kTcpAck | kTcpPsh;
        stale.payload = venue_message(bench, 24, 32);
        stale.ip_id = u16(0x7100 + r);
        Bytes stale_frame = tcp_to_engine(stale);
        stale_id = stale.ip_id;
        stale_seq = stale.seq;
        stale_arrival_ps = 0;
        record_fault(bench, 0, "stale segment of the old connection");
        size_t log_from = log.frames.size(), syns = bench.peer->syns.size(), since = bench.events.size();
        tick = wait_early_tick(bench, target_tick);
        u32 aimed = mix + key[0] + tick;
        if (!round.natural) {
            aimed = snd_max - u32(round.offset);
            key[0] = aimed - mix - tick;
            bench.write(kIssKey0, key[0]);
        }

        // Write the open against the stale segment's arrival, or on its own
        double axil_delay = bench.axil_delay_probability;
        bench.axil_delay_probability = 0;
        u64 inject_ps = bench.now_ps;
        if (round.race) {
            // Keep the line busy with session 1's data, so that the RST and the SYN both wait for it
            size_t busy_from = log.frames.size();
            bench.peer->hold_acks(1, true);
            for (int i = 0; i < 24; i++) bench.push_order(u16(3 + i % 2), 2, 256);
            bench.run_until([&] { return first_data_frame(log, busy_from, busy_port) != nullptr; }, 10,
                            "session 1's data on the line");
            inject_ps = bench.now_ps;
            inject(bench, stale_frame);
            if (round.open_ns < 0 && arrival_delay_ps)
                run_to(bench, inject_ps + arrival_delay_ps - u64(-round.open_ns) * 1000);
            else
                bench.run_until([&] { return stale_arrival_ps != 0; }, 5, "the stale segment");
            if (round.open_ns > 0) bench.run_ns(double(round.open_ns));
        }
        connection_from = log.frames.size();
        u64 open_ps = bench.now_ps;
        bench.unstable_since[0] = bench.now_ps;
        auto open_write = bench.post_write(u16(0x1000 + 0x3C), 1);
        bench.run_until([&] { return open_write->done; }, 5, "the open command");
        bench.axil_delay_probability = axil_delay;
        end_tick = u32(read_clock(bench) / kTickNs);
        tick_sure = end_tick == tick;
        open_tick = tick;

        // Wait for the SYN at the venue, then send the stale segment while the engine waits in SYN_SENT
        if (!bench.run_until([&] { return bench.peer->syns.size() > syns; }, 20, "the reopen's SYN")) {
            Report::get().fail("round %d: no SYN of the reopen", r);
            return;
        }
        u32 iss = bench.peer->syns.back().seq;
        Peer::Connection* connection = bench.peer->current(0);
        if (!round.race) inject(bench, stale_frame);
        bool established = bench.wait_state(0, kStateEstablished, 50, since);
        bench.run_ns(2000);
        bench.peer->hold_acks(1, false);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        if (stale_arrival_ps && round.race && round.open_ns >= 0) arrival_delay_ps = stale_arrival_ps - inject_ps;
        u32 window = connection ? connection->tcp->advertised_window() << connection->tcp->receive_shift : 0;

        // Where the RST for the stale segment landed against the venue's new window
        u64 syn_start_ps = 0;
        for (size_t i = log_from; i < log.frames.size() && !syn_start_ps; i++)
            if (is_tcp_of(log.frames[i], port) && (log.frames[i].parsed.tcp.flags & kTcpSyn))
                syn_start_ps = log.frames[i].start_ps;
        std::string landing = "no RST";
        bool landed_inside = false;
        for (size_t i = log_from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp_of(frame, port) || !(frame.parsed.tcp.flags & kTcpRst)) continue;
            i64 from_window = int32_t(frame.parsed.tcp.seq - (iss + 1));
            bool inside = from_window >= 0 && u64(from_window) < window;
            bool after = frame.start_ps > syn_start_ps;
            landed_inside |= inside && after;
            char text[200];
            std::snprintf(text, sizeof text, "RST seq %08x %.1f ns %s the SYN, %s (%+lld from rcv_nxt)",
                          frame.parsed.tcp.seq, std::fabs(double(frame.start_ps) - double(syn_start_ps)) / 1000.0,
                          after ? "after" : "before", inside ? "inside the window" : "outside the window",
                          (long long)from_window);
            landing = text;
        }
        in_window += landed_inside;

        // Orders admitted after the reopen reach the venue's new connection
        bool reset = !connection || connection->tcp->resets_received > 0 || connection->aborted;
        resets += reset;
        size_t check_from = bench.orders.size();
        std::vector<u64> coids;
        for (unsigned i = 0; i < check_orders; i++) {
            u64 coid = 0;
            bench.push_order(u16(1 + i % 2), 3, 32, &coid);
            coids.push_back(coid);
        }
        auto delivered = [&] {
            unsigned count = 0;
            if (!connection) return 0u;
            for (u64 coid : coids)
                for (const Bytes& message : connection->host_messages)
                    if (message.size() >= 16 && get64le(&message[8]) == coid) {
                        count++;
                        break;
                    }
            return count;
        };
        bench.run_until([&] { return delivered() == check_orders; }, 10, "the orders after the reopen");
        unsigned arrived = delivered();
        unsigned admitted = 0;
        for (size_t i = check_from; i < bench.orders.size(); i++)
            admitted += bench.orders[i].accepted && !bench.orders[i].rejects;

        i64 above = int32_t(iss - snd_max);
        bool rule = seq_gt(iss, snd_max);
        below_rule += !rule;
        bool hash_taken = seq_gt(aimed, floor);
        floor_rounds += !hash_taken;
        double arrival_ns = stale_arrival_ps ? (double(stale_arrival_ps) - double(open_ps)) / 1000.0 : 0;
        Report::get().note("round %d (%s): old ISS %08x, snd_max %08x after %u orders, tick %u%s, aimed ISS %08x, "
                           "%s, new ISS %08x (%+lld from snd_max), stale segment %.1f ns from the open write, %s, "
                           "venue %s, %u of %u orders delivered", r, round.kind, old_iss, snd_max, round.orders, tick,
                           tick_sure ? "" : " (uncertain)", aimed, hash_taken ? "after F" : "not after F", iss,
                           (long long)above, arrival_ns, landing.c_str(), reset ? "reset" : "not reset", arrived,
                           check_orders);
        if (!round.race)
            TB_CHECK(tick_sure && aimed == snd_max - u32(round.offset), "round %d (%s): the hash ISS %08x at tick "
                     "%u%s is not the aimed %+ld from snd_max %08x", r, round.kind, aimed, tick,
                     tick_sure ? "" : " (uncertain)", -round.offset, snd_max);
        TB_CHECK(established, "round %d (%s): the reopen did not reach ESTABLISHED", r, round.kind);
        TB_CHECK(rule, "round %d (%s): the new ISS %08x is not after the old connection's snd_max %08x (%+lld)", r,
                 round.kind, iss, snd_max, (long long)above);
        TB_CHECK(iss_allowed(iss, floor), "round %d (%s): the new ISS %08x is neither the hash %08x, if after F %08x, "
                 "nor F + 1", r, round.kind, iss, aimed, floor);
        TB_CHECK(!reset, "round %d (%s): the venue's new connection was reset (%s)", r, round.kind, landing.c_str());
        TB_CHECK(arrived == check_orders && admitted == check_orders, "round %d (%s): %u of %u orders admitted after "
                 "the reopen, %u delivered", r, round.kind, admitted, check_orders, arrived);

        // Clear a broken round with an abort and a fresh open, its orders already reported as lost
        if (reset || arrived != check_orders || !established) {
            lost_rounds++;
            for (size_t i = check_from; i < bench.orders.size(); i++) bench.orders[i].lost_allowed = true;
            if (!abort_session("the abort after a broken round")) return;
            bench.run_ns(1000);
            if (!open_fresh("the open after a broken round")) return;
            bench.run_ns(5000);
        }
    }
    Report::get().note("%u rounds: hash ISS not after F in %u, new ISS not after the old snd_max in %u, RST inside the "
                       "venue's window after the SYN in %u, venue reset in %u, orders lost in %u", round_number,
                       floor_rounds, below_rule, in_window, resets, lost_rounds);
    settle(bench, 200, 5);
    end_test(bench);
}

// A venue segment of an idle session whose delayed ACK falls due against the start of a full-size frame of a
// streaming session, moved in 2 ns steps. Every round starts at the same phase of both clocks, sends the venue
// message first and the stream's orders later, so that only the placement moves. The ACK must not start before
// DELACK has run from the segment's last byte, and must start within the delayed-ACK bound.
void test_delack_frame_edge(Bench& bench) {
    const int stream = 0, idle = 1;
    const u32 delack_ns = 2000;
    const unsigned orders = 24;
    const u64 spacing_ps = 5 * kCorePeriodPs * kMacPeriodPs, slack_ps = 1000000;
    quiet_venue(bench);
    bench.peer->config.tcp.ack_every_segment = true;
    std::vector<SessionSettings> sessions(2);
    sessions[stream].cutoff = 0;
    sessions[stream].mss = 1460;
    sessions[idle].delack = delack_ns;
    sessions[idle].partition_base = 4;
    if (!open_quiet(bench, sessions, 1, nullptr, 200, 5)) return;
    const u16 stream_port = bench.session_port(stream), idle_port = bench.session_port(idle);
    bench.peer->pause(stream, true);
    bench.peer->pause(idle, true);
    bench.lane4_probability = 0;
    bench.response_backpressure = 0;
    bench.ingress_gap = 0;
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);

    struct Place {
        i64 aim_ps = 0;
        u64 at_ps = 0, data_ps = 0, due_ps = 0, frame_ps = 0, ack_ps = 0, bound_ps = 0;
        size_t frame_bytes = 0;
        bool on_data = false;
    };

    // Send the venue message at the round's start and the orders at an offset, then find the first full frame
    auto run_round = [&](Place& place, u64 order_offset_ps) {
        while (bench.now_ps < place.at_ps) bench.step();
        size_t from = log.frames.size(), arrived = arrivals.frames.size();
        Peer::Connection* connection = bench.peer->current(idle);
        if (!connection) return false;
        bench.peer->send_unsolicited(idle, 24);
        u32 end = connection->tcp->snd_nxt + u32(connection->tcp->unsent());
        while (bench.now_ps < place.at_ps + order_offset_ps) bench.step();
        for (unsigned i = 0; i < orders; i++) bench.push_order(u16(1 + stream), 2, 256);
        bench.run_until([&] { return acknowledging(log, from, idle_port, end) != nullptr; }, 20, "the delayed ACK");
        bench.run_until([&] { return bench.ingress_idle(); }, 20, "the orders");
        bench.run_ns(3000);
        place.data_ps = venue_data_ps(arrivals, arrived, idle_port);
        place.due_ps = place.data_ps + u64(delack_ns) * 1000;
        for (size_t i = from; i < log.frames.size() && !place.frame_ps; i++)
            if (is_tcp_of(log.frames[i], stream_port) && log.frames[i].parsed.tcp.payload.size() == 1460) {
                place.frame_ps = log.frames[i].start_ps;
                place.frame_bytes = log.frames[i].size;
            }
        if (const EngineFrame* ack = acknowledging(log, from, idle_port, end)) {
            place.ack_ps = ack->start_ps;
            place.on_data = !ack->parsed.tcp.payload.empty();
        }
        place.bound_ps = delack_bound_ps(log, from, place.due_ps);
        return place.data_ps && place.frame_ps && place.ack_ps;
    };

    // Measure where the first full frame starts with the orders 1 us after the venue message
    u64 first_ps = (bench.now_ps / spacing_ps + 2) * spacing_ps;
    Place calibration;
    calibration.at_ps = first_ps;
    if (!run_round(calibration, slack_ps)) {
        Report::get().fail("calibration: venue message %s, full frame %s, ACK %s", calibration.data_ps ? "seen" : "lost",
                           calibration.frame_ps ? "seen" : "missing", calibration.ack_ps ? "seen" : "missing");
        return;
    }
    i64 natural_ps = i64(calibration.due_ps) - i64(calibration.frame_ps);
    Report::get().note("calibration: message's last byte %.3f ns into the round, first 1,460-byte frame (%zu bytes) "
                       "%.3f ns, deadline %.3f ns from its start", (calibration.data_ps - calibration.at_ps) / 1000.0,
                       calibration.frame_bytes, (calibration.frame_ps - calibration.at_ps) / 1000.0,
                       natural_ps / 1000.0);

    // Sweep the deadline from 20 ns before to 20 ns after the frame's start
    std::vector<Place> places;
    unsigned reached = 0, late = 0, over_one_us = 0;
    for (int k = 0; k <= 20; k++) {
        Place place;
        place.aim_ps = -20000 + 2000 * k;
        place.at_ps = first_ps + u64(k + 1) * spacing_ps;
        i64 offset_ps = i64(slack_ps) + natural_ps - place.aim_ps;
        if (offset_ps < 0) {
            Report::get().fail("round %d: the orders would have to come before the venue message", k);
            break;
        }
        bool seen = run_round(place, u64(offset_ps));
        i64 placed = i64(place.due_ps) - i64(place.frame_ps);
        i64 delay = i64(place.ack_ps) - i64(place.due_ps);
        Report::get().note("round %d: deadline %+.3f ns from the full frame's start (aimed %+.0f), ACK %.3f ns after "
                           "the deadline%s, bound %.3f ns after it", k, placed / 1000.0, place.aim_ps / 1000.0,
                           delay / 1000.0, place.on_data ? " on data" : "",
                           (double(place.bound_ps) - double(place.due_ps)) / 1000.0);
        TB_CHECK(seen, "round %d: venue message %s, full frame %s, ACK %s", k, place.data_ps ? "seen" : "lost",
                 place.frame_ps ? "seen" : "missing", place.ack_ps ? "seen" : "missing");
        if (!seen) continue;
        reached += std::llabs(placed - place.aim_ps) <= 4000;
        TB_CHECK(delay > 0, "round %d: the ACK started %.3f ns before DELACK had run from the message's last byte", k,
                 -delay / 1000.0);
        TB_CHECK(place.ack_ps <= place.bound_ps, "round %d: the ACK started %.3f ns after its deadline, %.3f ns past "
                 "the delayed-ACK bound", k, delay / 1000.0, (double(place.ack_ps) - double(place.bound_ps)) / 1000.0);
        late += place.ack_ps > place.bound_ps;
        over_one_us += delay > 1000000;
        places.push_back(place);
    }
    i64 worst = 0;
    for (const Place& place : places) worst = std::max(worst, i64(place.ack_ps) - i64(place.due_ps));
    Report::get().note("%zu rounds: worst ACK %.3f ns after its deadline, %u past the delayed-ACK bound, %u later than "
                       "DELACK + 1 us", places.size(), worst / 1000.0, late, over_one_us);
    judge_sweep("delack-frame-edge", unsigned(places.size()), reached, 16,
                "deadline within 4 ns of its aim against the full frame's start");
    bench.peer->pause(stream, false);
    bench.peer->pause(idle, false);
    settle(bench, 200, 5);
    end_test(bench);
}

// The rejection of a speculative order of session 1 swept against the fast retransmit of session 0. Session 0
// holds three unacknowledged segments, and the test sends two duplicate ACKs, then the third at a fixed time and the
// order of a user without tokens at an offset, so that the speculative frame's start moves against the resend in
// 5 ns steps. The resend must start within 100 ns of the third duplicate ACK's last byte, the order must be
// rejected for the user rate and counted once in SPEC_ABORTS, and its frame must be absent from the line or end
// with a poisoned FCS.
void test_spec_abort_retx_sweep(Bench& bench) {
    const int resender = 0, speculator = 1;
    const u16 spent_user = 4;
    const int kSpecAborts = 11, kUserRate = 5;
    const u64 third_at_ps = 300000;
    quiet_venue(bench);
    bench.peer->config.tcp.ack_every_segment = true;
    std::vector<SessionSettings> sessions(2);
    sessions[resender].cutoff = 0;
    sessions[speculator].cutoff = 0;
    sessions[speculator].ctrl = 2;
    sessions[speculator].partition_base = 4;
    if (!open_quiet(bench, sessions, 2, nullptr, 200, 5)) return;
    bench.write_bucket(spent_user, kRatePerSecond, 1);
    bench.ingress_gap = 0;
    const u16 resend_port = bench.session_port(resender), spec_port = bench.session_port(speculator);
    EngineLog log;
    ArrivalLog arrivals;
    PeerAck peer_ack;
    if (!learn_venue_ack(bench, log, arrivals, peer_ack, resend_port, 100, 5)) {
        Report::get().fail("the venue's ACK of session 0 was not seen");
        return;
    }

    // Spend the user's only token, then learn how long a rejected order takes from its push to its frame's start
    size_t spend = bench.push_order(spent_user, 0, 64);
    settle(bench, 100, 5);
    TB_CHECK(!bench.orders[spend].rejects, "the order that spends the token was rejected for %s",
             reason_name(bench.orders[spend].reject));
    size_t from = log.frames.size();
    u64 pushed_ps = bench.now_ps;
    size_t probe = bench.push_order(spent_user, 0, 64);
    settle(bench, 100, 5);
    // Tell the session's frames by the raw source port, as a frame cut short may not parse
    auto of_speculator = [&](const EngineFrame& frame) {
        return frame.bytes.size() >= 36 && get16be(&frame.bytes[34]) == spec_port;
    };
    u64 lead_ps = 0;
    for (size_t i = from; i < log.frames.size() && !lead_ps; i++)
        if (of_speculator(log.frames[i])) lead_ps = log.frames[i].start_ps - pushed_ps;
    if (!lead_ps || !bench.orders[probe].rejects) {
        Report::get().fail("calibration: order %s, %s speculative frame among %zu frames", bench.orders[probe].rejects ?
                           reason_name(bench.orders[probe].reject) : "admitted", lead_ps ? "a" : "no",
                           log.frames.size() - from);
        return;
    }
    Report::get().note("calibration: a rejected speculative frame starts %.3f ns after the order is pushed",
                       lead_ps / 1000.0);

    // Coid bytes of an order inside a frame
    auto holds = [](const EngineFrame& frame, u64 coid) {
        for (size_t i = 0; i + 8 <= frame.bytes.size(); i++)
            if (get64le(&frame.bytes[i]) == coid) return true;
        return false;
    };

    std::vector<int> offsets;
    for (int offset = -100; offset < -44; offset += 5) offsets.push_back(offset);
    for (int offset = -44; offset < -14; offset += 2) offsets.push_back(offset);
    for (int offset = -10; offset <= 30; offset += 10) offsets.push_back(offset);
    unsigned rounds = 0, reached = 0, absent = 0, poisoned = 0, withdrawn = 0;
    u64 third_lead_ps = 30000, resend_latency_ps = 60000;
    double worst_ns = 0;
    for (int offset : offsets) {
        settle(bench, 200, 5);
        u16 id = u16(0xE000 + 3 * rounds);
        DuplicateAcks dup = inject_two_duplicate_acks(bench, peer_ack, id);
        u32 spec_aborts = counter(bench, speculator, kSpecAborts);
        size_t log_from = log.frames.size(), arrived_from = arrivals.frames.size();

        // Aim the speculative frame's start at the offset from the expected resend
        u64 third_ps = bench.now_ps + third_at_ps;
        u64 resend_ps = third_ps + third_lead_ps + resend_latency_ps;
        u64 push_ps = u64(i64(resend_ps) + i64(offset) * 1000 - i64(lead_ps));
        size_t order = 0;
        u64 coid = 0;
        auto push = [&] {
            while (bench.now_ps < push_ps) bench.step();
            order = bench.push_order(spent_user, 0, 64, &coid);
        };
        auto third = [&] {
            while (bench.now_ps < third_ps) bench.step();
            inject(bench, dup.frames[2]);
        };
        if (push_ps < third_ps) push(), third();
        else third(), push();

        // Wait for the third duplicate ACK, the resend and the verdict
        const ArrivalLog::Entry* trigger = nullptr;
        const EngineFrame* resend = nullptr;
        bench.run_until(
            [&] {
                for (size_t i = arrived_from; i < arrivals.frames.size() && !trigger; i++)
                    if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                        arrivals.frames[i].parsed.tcp.ip_id == u16(id + 2))
                        trigger = &arrivals.frames[i];
                for (size_t i = log_from; i < log.frames.size() && trigger && !resend; i++)
                    if (is_tcp_data(log.frames[i], resend_port, dup.una) && log.frames[i].start_ps > third_ps)
                        resend = &log.frames[i];
                return trigger && resend && bench.orders[order].rejects;
            },
            60, "the third duplicate ACK, the resend and the verdict");

        // Keep the times, because the logs grow and move while the round settles
        const bool trigger_seen = trigger, resend_seen = resend;
        const u64 trigger_last_ps = trigger ? trigger->last_byte_ps : 0;
        const u64 resend_start_ps = resend ? resend->start_ps : 0;
        trigger = nullptr;
        resend = nullptr;
        bench.peer->hold_acks(resender, false);
        bench.run_ns(1000);
        rounds++;
        if (!trigger_seen || !resend_seen) {
            Report::get().fail("offset %+d ns: the third duplicate ACK or the resend of seq %u was not seen", offset,
                               dup.una);
            break;
        }
        third_lead_ps = trigger_last_ps - third_ps;
        resend_latency_ps = resend_start_ps - trigger_last_ps;

        // Find the speculative frame, good or poisoned
        const EngineFrame* spec = nullptr;
        unsigned good_copies = 0;
        for (size_t i = log_from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!of_speculator(frame) || (frame.good && !holds(frame, coid))) continue;
            if (!spec) spec = &frame;
            good_copies += frame.good;
        }
        u32 counted = counter(bench, speculator, kSpecAborts) - spec_aborts;
        const OrderRecord& record = bench.orders[order];
        double latency = (double(resend_start_ps) - double(trigger_last_ps)) / 1000.0;
        worst_ns = std::max(worst_ns, latency);
        u64 spec_ps = spec ? spec->start_ps : push_ps + lead_ps;
        double placed = (double(spec_ps) - double(resend_start_ps)) / 1000.0;
        reached += std::fabs(placed) <= 60;
        absent += !spec;
        withdrawn += !spec && counted == 1;
        poisoned += spec && spec->poisoned;
        Report::get().note("offset %+d ns: speculative frame %s %+.1f ns from the resend, resend %.2f ns after the "
                           "third duplicate ACK's last byte, order %s, SPEC_ABORTS +%u", offset,
                           !spec ? "absent, due" : spec->good ? "good" : spec->poisoned ? "poisoned" : "bad",
                           placed, latency, record.rejects ? reason_name(record.reject) : "admitted", counted);
        TB_CHECK(latency <= 100, "offset %+d ns: resend %.2f ns after the third duplicate ACK's last byte, 100 ns "
                 "allowed", offset, latency);
        TB_CHECK(record.rejects && record.reject == kUserRate, "offset %+d ns: the order was %s, expected a reject "
                 "for the user rate", offset, record.rejects ? reason_name(record.reject) : "admitted");
        TB_CHECK(good_copies == 0, "offset %+d ns: the rejected order left in %u good frames", offset, good_copies);
        TB_CHECK(!spec || spec->poisoned, "offset %+d ns: the rejected speculative frame ended with an FCS that is "
                 "neither good nor poisoned", offset);
        // An order that met a pending resend may never have started speculatively, and is then not counted
        TB_CHECK(spec ? counted == 1 : counted <= 1, "offset %+d ns: SPEC_ABORTS moved by %u for one rejected order "
                 "whose frame was %s", offset, counted, spec ? "on the line" : "absent");
    }
    Report::get().note("%u rounds: speculative frame absent in %u (%u of them counted in SPEC_ABORTS), poisoned in %u, "
                       "worst resend %.2f ns after the third duplicate ACK's last byte", rounds, absent, withdrawn,
                       poisoned, worst_ns);
    judge_sweep("spec-abort-retx-sweep", rounds, reached, 10, "speculative frame within 60 ns of the resend's start");
    judge_sweep("spec-abort-retx-sweep", rounds, withdrawn, 1, "a counted speculative frame that never reached the line");
    settle(bench, 200, 5);
    end_test(bench);
}

// Segments with an unacceptable ACK sent to a session in SYN_SENT while the venue holds its SYN-ACK. Each
// draws <SEQ=SEG.ACK><CTL=RST> and leaves the session in SYN_SENT, one with RST set draws nothing, and the held
// SYN-ACK then opens the session. The last round is a venue whose old connection survived the engine's abort
// and which answers the new SYN with a challenge ACK (RFC 5961 section 4). The engine's RST must end that
// connection, so that the SYN retry opens the new one.
void test_syn_sent_bad_ack(Bench& bench) {
    const int kStateSynSent = 2;
    const u16 kSynRto = 0x0050;
    const u64 syn_ack_hold_ps = 12000000;
    const u32 retry_ns = 20000;
    const unsigned check_orders = 4;
    quiet_venue(bench);
    setup_common(bench, 1, 2);
    const u16 port = bench.session_port(0), remote_port = u16(kRemotePortBase);
    EngineLog log;
    log.attach(bench);
    SessionSettings settings;
    settings.cutoff = 0;
    auto is_reset = [](const TcpSegment& segment) { return (segment.flags & kTcpRst) != 0; };

    // Send orders and wait until the venue's connection holds all of them
    auto deliver_orders = [&](const char* what) {
        Peer::Connection* connection = bench.peer->current(0);
        std::vector<u64> coids;
        for (unsigned i = 0; i < check_orders; i++) {
            u64 coid = 0;
            bench.push_order(u16(1 + i % 2), 3, 32, &coid);
            coids.push_back(coid);
        }
        auto delivered = [&] {
            unsigned count = 0;
            if (!connection) return 0u;
            for (u64 coid : coids)
                for (const Bytes& message : connection->host_messages)
                    if (message.size() >= 16 && get64le(&message[8]) == coid) {
                        count++;
                        break;
                    }
            return count;
        };
        bench.run_until([&] { return delivered() == check_orders; }, 20, what);
        unsigned arrived = delivered();
        Report::get().note("%s: %u of %u orders delivered", what, arrived, check_orders);
        TB_CHECK(arrived == check_orders, "%s: %u of %u orders delivered", what, arrived, check_orders);
    };
    auto abort_session = [&](const char* what) {
        size_t since = bench.events.size();
        bench.command(0, 3);
        bool closed = bench.wait_state(0, kStateClosed, 50, since);
        bench.run_ns(2000);
        if (!closed) Report::get().fail("%s: the session did not reach CLOSED", what);
        return closed;
    };

    struct Round {
        const char* kind;
        u8 flags;
        i64 ack_from_iss;
        size_t payload;
        bool answered;
    };
    const Round rounds[] = {
        {"pure ACK at the ISS", kTcpAck, 0, 0, true},
        {"pure ACK two past the ISS, beyond SND.NXT", kTcpAck, 2, 0, true},
        {"ACK with 32 bytes, 4,096 below the ISS", kTcpAck | kTcpPsh, -4096, 32, true},
        {"ACK and RST, five past the ISS", kTcpAck | kTcpRst, 5, 0, false},
    };
    bench.peer->config.syn_ack_delay_ps = syn_ack_hold_ps;
    unsigned round_number = 0;
    for (const Round& round : rounds) {
        int r = int(round_number++);
        Report::get().note("round %d: %s", r, round.kind);

        // Open against a venue that holds its SYN-ACK
        size_t syns = bench.peer->syns.size(), since = bench.events.size();
        bench.unstable_since[0] = bench.now_ps;
        bench.write_session(0, settings);
        bench.command(0, 1);
        if (!bench.run_until([&] { return bench.peer->syns.size() > syns; }, 20, "the SYN")) {
            Report::get().fail("round %d: no SYN", r);
            return;
        }
        u32 iss = bench.peer->syns.back().seq;
        Peer::Connection* connection = bench.peer->current(0);
        u64 syn_seen_ps = bench.now_ps;
        bench.run_ns(500);
        int state = bench.session_state(0);
        TB_CHECK(state == kStateSynSent, "round %d: the session is in state %d before the segment, not SYN_SENT", r,
                 state);

        // Keep the engine's answer from the venue, whose half-open connection it does not concern
        bench.to_peer.drop_matching(0, is_reset, 1);
        TcpSegment segment;
        segment.source_ip = venue_ip(0);
        segment.dest_ip = kEngineIp;
        segment.source_port = remote_port;
        segment.dest_port = port;
        segment.seq = connection ? connection->tcp->iss + 1 : 0x5000;
        segment.ack = u32(i64(iss) + round.ack_from_iss);
        segment.window = 4096;
        segment.flags = round.flags;
        segment.ip_id = u16(0x7A00 + r);
        for (size_t i = 0; i < round.payload; i++) segment.payload.push_back(u8(bench.random.next()));
        record_fault(bench, 0, "segment with an unacceptable ACK in SYN_SENT");
        size_t log_from = log.frames.size();
        inject(bench, tcp_to_engine(segment));
        bench.run_ns(2000);
        bench.to_peer.clear_matches();

        // Check the answer and the state before the SYN-ACK comes
        std::vector<const EngineFrame*> answers = answers_to(log, log_from, segment);
        std::vector<const EngineFrame*> resets;
        for (const EngineFrame* frame : answers)
            if (frame->parsed.tcp.flags & kTcpRst) resets.push_back(frame);
        state = bench.session_state(0);
        const EventRecord* event = last_event(bench, 0, since);
        Report::get().note("round %d: ISS %08x, segment ack %08x (%+lld from the ISS), %zu RSTs, %zu frames in all, "
                           "state %d, %.1f us after the SYN", r, iss, segment.ack, (long long)round.ack_from_iss,
                           resets.size(), answers.size(), state, (bench.now_ps - syn_seen_ps) / 1e6);
        if (round.answered) {
            TB_CHECK(resets.size() == 1, "round %d (%s): %zu RSTs, expected <SEQ=%08x><CTL=RST>", r, round.kind,
                     resets.size(), segment.ack);
            if (resets.size() == 1) check_reset(round.kind, *resets[0], segment, kGatewayMac, 64, 0);
        } else {
            TB_CHECK(answers.empty(), "round %d (%s): %zu frames answered a segment with RST set", r, round.kind,
                     answers.size());
        }
        TB_CHECK(state == kStateSynSent && event && event->state == kStateSynSent, "round %d (%s): the session left "
                 "SYN_SENT (state %d, last event state %d)", r, round.kind, state, event ? event->state : -1);

        // Let the held SYN-ACK open the session and carry orders
        bool established = bench.wait_state(0, kStateEstablished, 30, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        bool venue_open = connection && bench.run_until([&] {
            return connection->tcp->state == TcpEndpoint::kEstablished;
        }, 10, "the venue's side of the connection");
        TB_CHECK(established && venue_open, "round %d (%s): the held SYN-ACK did not open the session (engine %s, "
                 "venue %s)", r, round.kind, established ? "ESTABLISHED" : "not ESTABLISHED",
                 venue_open ? "ESTABLISHED" : "not ESTABLISHED");
        if (!established || !venue_open) return;
        char what[120];
        std::snprintf(what, sizeof what, "round %d, after the SYN-ACK", r);
        deliver_orders(what);
        settle(bench, 100, 3);
        bench.unstable_since[0] = bench.now_ps;
        if (!abort_session(what)) return;
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
    }
    bench.to_peer.clear_matches();
    bench.peer->config.syn_ack_delay_ps = 0;

    // Open a connection whose abort RST the venue never sees
    Report::get().note("round 4: venue with a surviving connection answers the SYN with a challenge ACK");
    bench.write(kSynRto, retry_ns);
    size_t since = bench.events.size();
    bench.unstable_since[0] = bench.now_ps;
    if (!bench.open_session(0, settings)) return;
    deliver_orders("round 4, old connection");
    settle(bench, 100, 3);
    Peer::Connection* old_connection = bench.peer->current(0);
    if (!old_connection || old_connection->tcp->state != TcpEndpoint::kEstablished) {
        Report::get().fail("round 4: the venue's old connection is not ESTABLISHED");
        return;
    }
    bench.to_peer.drop_matching(0, is_reset, 1);
    record_fault(bench, 0, "abort RST lost");
    if (!abort_session("round 4, lost abort")) return;
    TB_CHECK(old_connection->tcp->state == TcpEndpoint::kEstablished, "round 4: the venue's old connection did not "
             "survive the lost RST");
    u32 old_rcv_nxt = old_connection->tcp->rcv_nxt, old_snd_nxt = old_connection->tcp->snd_nxt;

    // Reopen, and find the challenge ACK, the engine's RST and the retried SYN
    ArrivalLog arrivals;
    arrivals.attach(bench);
    size_t log_from = log.frames.size(), syns = bench.peer->syns.size();
    u64 open_ps = bench.now_ps;
    since = bench.events.size();
    bench.unstable_since[0] = bench.now_ps;
    record_fault(bench, 0, "challenge ACK of a surviving connection");
    bench.command(0, 1);
    bool established = bench.wait_state(0, kStateEstablished, 40.0 * retry_ns / 1000.0, since);
    bench.run_ns(2000);
    bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
    u32 iss = bench.peer->syns.size() > syns ? bench.peer->syns[syns].seq : 0;
    const ArrivalLog::Entry* challenge = nullptr;
    for (const ArrivalLog::Entry& entry : arrivals.frames)
        if (!challenge && entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
            entry.parsed.tcp.flags == kTcpAck)
            challenge = &entry;
    std::vector<const EngineFrame*> resets;
    unsigned syn_count = 0;
    for (size_t i = log_from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!is_tcp_of(frame, port)) continue;
        if (frame.parsed.tcp.flags & kTcpRst) resets.push_back(&frame);
        syn_count += (frame.parsed.tcp.flags & kTcpSyn) != 0;
    }
    Peer::Connection* connection = bench.peer->current(0);
    bool fresh = connection && connection != old_connection;
    Report::get().note("round 4: old RCV.NXT %08x SND.NXT %08x, new ISS %08x, challenge ACK %s (seq %08x ack %08x), "
                       "%zu RSTs (first seq %08x flags %02x), %u SYNs, old connection %s, engine %s %.1f us after the "
                       "open", old_rcv_nxt, old_snd_nxt, iss, challenge ? "seen" : "not seen",
                       challenge ? challenge->parsed.tcp.seq : 0, challenge ? challenge->parsed.tcp.ack : 0,
                       resets.size(), resets.empty() ? 0 : resets[0]->parsed.tcp.seq,
                       resets.empty() ? 0 : resets[0]->parsed.tcp.flags, syn_count,
                       old_connection->tcp->state == TcpEndpoint::kClosed ? "reset" : "still open",
                       established ? "ESTABLISHED" : "not ESTABLISHED", (bench.now_ps - open_ps) / 1e6);
    TB_CHECK(challenge && challenge->parsed.tcp.ack == old_rcv_nxt && challenge->parsed.tcp.seq == old_snd_nxt,
             "round 4: the venue's challenge ACK was not seen at the engine");
    TB_CHECK(challenge && iss && challenge->parsed.tcp.ack != iss + 1, "round 4: the challenge ACK's ack %08x "
             "is acceptable for the new ISS %08x", challenge ? challenge->parsed.tcp.ack : 0, iss);
    TB_CHECK(!resets.empty(), "round 4: the challenge ACK (ack %08x) drew no RST", old_rcv_nxt);
    if (!resets.empty() && challenge)
        check_reset("challenge ACK", *resets[0], challenge->parsed.tcp, kGatewayMac, 64, 0);
    TB_CHECK(old_connection->tcp->state == TcpEndpoint::kClosed, "round 4: the venue's old connection is still %s",
             old_connection->tcp->state_name().c_str());
    TB_CHECK(established && fresh && connection->tcp->state == TcpEndpoint::kEstablished, "round 4: the retried SYN "
             "did not open a new connection (engine %s, %s)", established ? "ESTABLISHED" : "not ESTABLISHED",
             fresh ? "new venue connection" : "no new venue connection");
    if (established && fresh) deliver_orders("round 4, new connection");
    else
        for (size_t i = 0; i < bench.orders.size(); i++) bench.orders[i].lost_allowed = true;
    arrivals.also = nullptr;
    bench.write(kSynRto, 1000000);
    settle(bench, 200, 5);
    end_test(bench);
}

// The third duplicate ACK of session 0 swept in steps of one core cycle from about 66 ns before to 7 ns after
// the start of session 2's pure ACK, which waits behind the tail of session 1's long frame with session 0's own
// delayed ACK granted just behind it. Each round holds three segments of session 0, starts session 1's stream,
// and sends session 0 a venue message and session 2 an out-of-order segment during the stream's first frame.
// The resend must start within 100 ns of the third duplicate ACK's last byte, session 2's owed ACK must go whole
// exactly once, session 0's venue message must be acknowledged by a pure ACK or a segment that carries its ack,
// and every byte must reach the venue. The test fails if fewer than five rounds reach the placement.
void test_retx_header_stall_sweep(Bench& bench) {
    const int resender = 0, streamer = 1, acker = 2;
    const u32 delack_ns = 60;
    const u64 message_into_ps = 150000, full_frame_ps = (1518 + 8) * kLinePsPerByte;
    const int first_step = -38, last_step = 4;
    quiet_venue(bench);
    std::vector<SessionSettings> sessions(3);
    sessions[resender].cutoff = 0;
    sessions[resender].delack = delack_ns;
    sessions[streamer].cutoff = 200;
    sessions[streamer].partition_base = 8;
    sessions[acker].cutoff = 0;
    sessions[acker].partition_base = 16;
    if (!open_quiet(bench, sessions, 2, nullptr, 200, 5)) return;
    bench.queue_may_fill[streamer] = true;
    bench.lane4_probability = 0;
    bench.ingress_gap = 0;
    const u16 resend_port = bench.session_port(resender), stream_port = bench.session_port(streamer),
              ack_port = bench.session_port(acker);
    EngineLog log;
    ArrivalLog arrivals;
    PeerAck peer_ack;
    if (!learn_venue_ack(bench, log, arrivals, peer_ack, resend_port, 200, 5)) {
        Report::get().fail("the venue's ACK of session 0 was not seen");
        return;
    }
    const u16 message_length = bench.peer->config.profile.length[24];

    struct Outcome {
        bool seen = false, reached = false;
        double latency_ns = 0, offset_ns = 0;
        u64 start_ps = 0, ack_ps = 0;
    };
    u64 third_lead_ps = 30000, ack_from_start_ps = full_frame_ps + 8000;
    unsigned round_number = 0;

    // Run one round with the third duplicate ACK's last byte aimed at an offset from session 2's ACK start
    auto run_round = [&](double aim_ns, bool calibration) {
        Outcome outcome;
        int r = int(round_number++);
        u16 id = u16(0xD000 + 4 * r);
        DuplicateAcks dup = inject_two_duplicate_acks(bench, peer_ack, id);
        size_t log_from = log.frames.size(), arrived_from = arrivals.frames.size();

        // Start the stream and find its first frame
        u64 start_ps = 0, pushed_ps = bench.now_ps;
        bench.phy_rx.on_start = [&](u64 time_ps, u64) {
            if (!start_ps) start_ps = time_ps;
        };
        for (int i = 0; i < 12; i++) bench.push_order(u16(3 + i % 2), 2, 256);
        bench.run_until([&] { return start_ps != 0; }, 20, "the stream's first frame");
        bench.phy_rx.on_start = nullptr;
        if (!start_ps) {
            Report::get().fail("round %d: the stream did not start", r);
            return outcome;
        }

        // Venue message to session 0 that carries snd_una, then an out-of-order segment to session 2
        bench.run_until([&] { return bench.now_ps >= start_ps + message_into_ps; }, 5, "the time of the segments");
        Peer::Connection* connection = bench.peer->current(resender);
        Bytes message = venue_message(bench, 24, message_length);
        TcpSegment data = peer_segment(bench, resender, message);
        data.ack = dup.una;
        data.window = peer_ack.window;
        data.ip_id = u16(id + 3);
        peer_ack.crafted_ids.insert(data.ip_id);
        connection->venue_messages.push_back(message);
        connection->tcp->send(message);
        connection->tcp->snd_nxt += u32(message.size());
        u32 message_end = data.seq + u32(message.size());
        TcpSegment ahead = peer_segment(bench, acker, Bytes(48, 0x5A));
        u32 gap_start = ahead.seq, acker_next = ahead.ack;
        ahead.seq += 4000;
        ahead.ip_id = u16(0xB800 + r);
        record_fault(bench, acker, "out of order");
        inject(bench, tcp_to_engine(data));
        inject(bench, tcp_to_engine(ahead));

        // Build the third duplicate ACK again at the new snd_nxt, as the first one is now below rcv_nxt
        Bytes third_frame = duplicate_acks(bench, dup.una, peer_ack.window, u16(id + 2))[0];

        // Third duplicate ACK
        u64 third_ps = calibration ? start_ps + full_frame_ps + 600000
                                   : u64(i64(start_ps + ack_from_start_ps) + i64(aim_ns * 1000) - i64(third_lead_ps));
        bench.run_until([&] { return bench.now_ps >= third_ps; }, 10, "the time of the third duplicate ACK");
        u64 third_pushed_ps = bench.now_ps;
        inject(bench, third_frame);
        const ArrivalLog::Entry* trigger = nullptr;
        const EngineFrame* resend = nullptr;
        bench.run_until(
            [&] {
                for (size_t i = arrived_from; i < arrivals.frames.size() && !trigger; i++)
                    if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                        arrivals.frames[i].parsed.tcp.ip_id == u16(id + 2))
                        trigger = &arrivals.frames[i];
                for (size_t i = log_from; i < log.frames.size() && trigger && !resend; i++)
                    if (is_tcp_data(log.frames[i], resend_port, dup.una) && log.frames[i].start_ps > third_pushed_ps)
                        resend = &log.frames[i];
                return trigger && resend;
            },
            60, "the third duplicate ACK and the resend");
        bench.peer->hold_acks(resender, false);
        if (!trigger || !resend) {
            Report::get().fail("round %d: the third duplicate ACK %s, the resend of seq %u %s", r,
                               trigger ? "seen" : "not seen", dup.una, resend ? "seen" : "not seen");
            settle(bench, 200, 5);
            return outcome;
        }

        // Keep times rather than entries, as the logs grow while the round settles
        outcome.seen = true;
        u64 last_byte_ps = trigger->last_byte_ps, resend_ps = resend->start_ps;
        u32 resend_ack = resend->parsed.tcp.ack;
        third_lead_ps = last_byte_ps - third_pushed_ps;
        settle(bench, 200, 5);
        u64 message_ps = 0;
        for (size_t i = arrived_from; i < arrivals.frames.size() && !message_ps; i++)
            if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                arrivals.frames[i].parsed.tcp.ip_id == data.ip_id)
                message_ps = arrivals.frames[i].last_byte_ps;
        u64 due_ps = message_ps + u64(delack_ns) * 1000;

        // Copies of the pure ACKs of sessions 0 and 2, whole or cut, and what the resend carried
        const EngineFrame *own_first = nullptr, *acker_first = nullptr;
        unsigned own_whole = 0, own_cut = 0, acker_whole = 0, acker_cut = 0, other_cut = 0;
        for (size_t i = log_from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            u16 source = frame.bytes.size() >= 36 ? get16be(&frame.bytes[34]) : 0;
            bool pure = frame.size <= 64 && frame.parsed.kind == ParsedFrame::kTcp &&
                        frame.parsed.tcp.payload.empty() && !(frame.parsed.tcp.flags & (kTcpSyn | kTcpFin | kTcpRst));
            bool whole = frame.good && pure;
            bool cut = !frame.good;
            if (source == resend_port && (pure || cut) && (cut || frame.parsed.tcp.ack == message_end)) {
                if (!own_first) own_first = &frame;
                own_whole += whole;
                own_cut += cut;
            } else if (source == ack_port && (pure || cut)) {
                if (!acker_first) acker_first = &frame;
                acker_whole += whole;
                acker_cut += cut;
                if (whole)
                    TB_CHECK(frame.parsed.tcp.ack == gap_start && frame.parsed.tcp.seq == acker_next, "round %d: "
                             "session 2's ACK carries seq %08x ack %08x, expected seq %08x ack %08x", r,
                             frame.parsed.tcp.seq, frame.parsed.tcp.ack, acker_next, gap_start);
            } else if (cut) {
                other_cut++;
            }
        }
        const EngineFrame* acknowledged = acknowledging(log, log_from, resend_port, message_end);

        // List the line around the placement while calibrating
        if (calibration)
            for (size_t i = log_from; i < log.frames.size() && log.frames[i].start_ps < last_byte_ps + 1000000; i++) {
                const EngineFrame& frame = log.frames[i];
                u16 source = frame.bytes.size() >= 36 ? get16be(&frame.bytes[34]) : 0;
                Report::get().note("calibration: frame of port %u, %zu bytes, %s, %+.2f ns from the stream's start",
                                   source, frame.size, frame.good ? "good" : frame.poisoned ? "poisoned" : "bad",
                                   (double(frame.start_ps) - double(start_ps)) / 1000.0);
            }
        bool carried = resend_ack == message_end ||
                       (acknowledged && !acknowledged->parsed.tcp.payload.empty());

        // Judge the round
        outcome.latency_ns = (double(resend_ps) - double(last_byte_ps)) / 1000.0;
        outcome.start_ps = start_ps;
        outcome.ack_ps = acker_first ? acker_first->start_ps : 0;
        outcome.offset_ns = acker_first ? (double(last_byte_ps) - double(acker_first->start_ps)) / 1000.0 : 0;
        outcome.reached = acker_first && message_ps && due_ps <= last_byte_ps && outcome.offset_ns <= 30 &&
                          (!own_first || (own_first->start_ps > acker_first->start_ps &&
                                          own_first->start_ps > last_byte_ps));
        Report::get().note("round %d%s: trigger %+.2f ns from session 2's ACK start (aimed %+.2f), delayed ACK due "
                           "%.1f ns before it, resend %.2f ns after the trigger's last byte; session 2's ACK %u whole "
                           "%u cut, session 0's ACK %u whole %u cut%s, %u other frames cut", r,
                           calibration ? " (calibration)" : "", outcome.offset_ns, aim_ns,
                           message_ps ? (double(last_byte_ps) - double(due_ps)) / 1000.0 : 0.0, outcome.latency_ns,
                           acker_whole, acker_cut, own_whole, own_cut, carried ? ", resend carries its ack" : "",
                           other_cut);
        bool acker_ahead = false;
        for (size_t i = log_from; i < log.frames.size(); i++)
            acker_ahead |= is_tcp_of(log.frames[i], ack_port) && log.frames[i].parsed.tcp.payload.empty() &&
                           log.frames[i].start_ps > last_byte_ps && log.frames[i].start_ps < resend_ps;
        if (!calibration)
            TB_CHECK(outcome.latency_ns <= 100, "round %d: resend %.2f ns after the third duplicate ACK's last byte, "
                     "100 ns allowed (trigger %+.2f ns from session 2's ACK start, %s)", r, outcome.latency_ns,
                     outcome.offset_ns, acker_ahead ? "that ACK went whole ahead of the resend" : "no ACK ahead of it");
        TB_CHECK(acker_whole == 1, "round %d: session 2's owed ACK went whole %u times (%u cut copies)", r,
                 acker_whole, acker_cut);
        TB_CHECK(own_whole <= 1, "round %d: session 0's pure ACK went whole %u times", r, own_whole);
        TB_CHECK(acknowledged, "round %d: no segment of session 0 acknowledged the venue message (ack %08x)", r,
                 message_end);
        TB_CHECK(own_whole == 1 || carried || !own_cut, "round %d: session 0's cut ACK was neither sent again nor "
                 "paid off by a segment that carries its ack", r);
        return outcome;
    };

    // Learn where session 2's ACK starts with the third duplicate ACK well after it
    Outcome calibration = run_round(0, true);
    if (!calibration.seen || !calibration.ack_ps) {
        Report::get().fail("calibration: session 2's ACK %s", calibration.ack_ps ? "seen" : "not seen");
        end_test(bench);
        return;
    }
    ack_from_start_ps = calibration.ack_ps - calibration.start_ps;
    Report::get().note("calibration: session 2's ACK starts %.3f ns after the stream's first frame",
                       ack_from_start_ps / 1000.0);

    // Sweep the trigger in core cycles
    unsigned rounds = 0, reached = 0, late = 0;
    double worst_ns = 0;
    for (int step = first_step; step <= last_step; step++) {
        Outcome outcome = run_round(double(step) * double(kCorePeriodPs) / 1000.0, false);
        if (!outcome.seen) break;
        rounds++;
        reached += outcome.reached;
        late += outcome.latency_ns > 100;
        worst_ns = std::max(worst_ns, outcome.latency_ns);
    }
    Report::get().note("%u rounds: %u reached the placement, %u resends later than 100 ns, worst %.2f ns", rounds,
                       reached, late, worst_ns);
    judge_sweep("retx-header-stall-sweep", rounds, reached, 5,
                "session 0's delayed ACK waiting behind session 2's ACK, trigger at most 30 ns into that ACK");
    arrivals.also = nullptr;
    settle(bench, 200, 5);
    end_test(bench);
}

}  // namespace

const std::vector<TestEntry>& place_tests() {
    static std::vector<TestEntry> tests = {
        {"reopen-stale-rst", test_reopen_stale_rst},
        {"delack-frame-edge", test_delack_frame_edge},
        {"spec-abort-retx-sweep", test_spec_abort_retx_sweep},
        {"syn-sent-bad-ack", test_syn_sent_bad_ack},
        {"retx-header-stall-sweep", test_retx_header_stall_sweep},
    };
    return tests;
}
