// Connections, receive path, commands and MAC resets at the ports
#include "tb_tests.h"

#include "Vbk_toe.h"
#include "verilated.h"

#include <algorithm>

namespace {

// Register addresses and indices
constexpr u16 kSynRto = 0x0050, kRetries = 0x0054, kTimeWait = 0x0058, kStatus = 0x0060, kIrqStatus = 0x0030;
constexpr int kMacTxUnderrun = 4, kRxUnmatched = 7, kRspBadLength = 14;
constexpr int kRxSegments = 12, kRxDropped = 14;
constexpr int kClosed = 0, kEstablished = 3, kTimeWaitState = 7, kCloseWait = 8;

u16 command_address(int session) { return u16(0x1000 + 64 * session + 0x3C); }

bool is_tcp(const EngineFrame& frame) { return frame.good && frame.parsed.kind == ParsedFrame::kTcp; }

// Wait for a session to report one of two states
bool wait_either(Bench& bench, int session, int first, int second, double timeout_us, size_t since) {
    return bench.run_until(
        [&] {
            const EventRecord* event = last_event(bench, session, since);
            return event && (event->state == first || event->state == second);
        },
        timeout_us, "a session state");
}

// Push one 32-byte order and clear its way through the ingress at once
size_t push_now(Bench& bench, u16 user) {
    double gap = bench.ingress_gap;
    bench.ingress_gap = 0;
    size_t index = bench.push_order(user, 3, 32);
    bench.run_until([&] { return bench.orders[index].accepted; }, 5, "the order to enter");
    bench.ingress_gap = gap;
    return index;
}

// Session commands written back to back, paced by their write responses or 20 to 40 ns apart. Every write
// must be answered OKAY and every command must take effect.
void test_cmd_back_to_back(Bench& bench) {
    const int sessions = 16;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, sessions, 1);
    bench.write(kTimeWait, 3000);
    for (int s = 0; s < sessions; s++) {
        SessionSettings settings;
        settings.partition_base = u32(4 * s);
        settings.partition_size = 4;
        settings.cutoff = 0;
        bench.write_session(s, settings);
    }

    auto value_of_state = [](int state) { return state == kEstablished ? 1u : 3u; };

    // Post one command per session, each write after the previous response or spaced in time
    auto issue = [&](int first, int count, u32 value, double spacing_ns, const char* name) {
        bench.axil_delay_probability = 0;
        std::vector<std::shared_ptr<Bench::AxiWrite>> writes;
        for (int s = first; s < first + count; s++) {
            bench.unstable_since[s] = bench.now_ps;
            writes.push_back(bench.post_write(command_address(s), value));
            if (spacing_ns > 0) bench.run_ns(spacing_ns);
            else bench.run_until([&] { return writes.back()->done; }, 50, "a command write response");
        }
        bench.run_until([&] { return writes.back()->done; }, 50, "the last command write response");
        bench.axil_delay_probability = 0.3;
        u64 first_issue = writes.front()->issue_cycle, last_issue = writes.back()->issue_cycle;
        Report::get().note("%s: %d commands issued over %llu core cycles", name, count,
                           (unsigned long long)(last_issue - first_issue));
        for (size_t i = 0; i < writes.size(); i++)
            TB_CHECK(writes[i]->done && writes[i]->response == 0, "%s: write to session %d answered %u", name,
                     first + int(i), writes[i]->response);
    };
    auto expect = [&](int first, int count, int state, size_t since, const char* name) {
        auto in_state = [&](int s) {
            const EventRecord* event = last_event(bench, s, since);
            return event && event->state == state;
        };
        bench.run_until(
            [&] {
                for (int s = first; s < first + count; s++)
                    if (!in_state(s)) return false;
                return true;
            },
            100, "every session's new state");
        int reached = 0;
        for (int s = first; s < first + count; s++) {
            bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps + 2000000});
            reached += in_state(s);
            TB_CHECK(in_state(s), "%s: session %d never reached state %d, reads %d", name, s, state,
                     bench.session_state(s));
        }
        Report::get().note("%s: %d of %d sessions in state %d", name, reached, count, state);

        // Bring the others there one command at a time, so that the next step starts from every session
        for (int s = first; s < first + count; s++) {
            if (in_state(s)) continue;
            size_t again = bench.events.size();
            bench.command(s, value_of_state(state));
            bench.wait_state(s, state, 100, again);
            bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps + 2000000});
        }
    };

    // Open eight sessions, each write after the previous response
    Report::get().note("CMD open of sessions 0 to 7, each write after the previous response");
    size_t since = bench.events.size();
    issue(0, 8, 1, 0, "opens paced by the responses");
    expect(0, 8, kEstablished, since, "opens paced by the responses");

    // Open eight more, 20 ns apart
    Report::get().note("CMD open of sessions 8 to 15 20 ns apart");
    since = bench.events.size();
    issue(8, 8, 1, 20, "opens 20 ns apart");
    expect(8, 8, kEstablished, since, "opens 20 ns apart");
    for (int s = 0; s < sessions; s++) bench.queue_may_fill[s] = true;
    settle(bench, 200);

    // Abort all sixteen, paced by the responses and 20 ns apart
    Report::get().note("CMD abort of sessions 0 to 7 paced by the responses and 8 to 15 20 ns apart");
    since = bench.events.size();
    issue(0, 8, 3, 0, "aborts paced by the responses");
    issue(8, 8, 3, 20, "aborts 20 ns apart");
    expect(0, sessions, kClosed, since, "aborts");
    settle(bench, 400);

    // Open eight 40 ns apart and abort them paced by the responses
    Report::get().note("CMD open of sessions 0 to 7 40 ns apart, then CMD abort of them paced by the responses");
    since = bench.events.size();
    issue(0, 8, 1, 40, "opens 40 ns apart");
    expect(0, 8, kEstablished, since, "opens 40 ns apart");
    settle(bench, 200);
    since = bench.events.size();
    issue(0, 8, 3, 0, "aborts paced by the responses");
    expect(0, 8, kClosed, since, "aborts paced by the responses");
    settle(bench, 400);

    // Open all sixteen again, then close them with orders waiting
    Report::get().note("CMD open of sessions 0 to 15 paced by the responses");
    since = bench.events.size();
    issue(0, sessions, 1, 0, "opens of sixteen");
    expect(0, sessions, kEstablished, since, "opens of sixteen");
    settle(bench, 200);
    Report::get().note("CMD close of sessions 0 to 15 paced by the responses, with orders of every session waiting");
    for (int s = 0; s < sessions; s++) bench.peer->hold_acks(s, true);
    for (int i = 0; i < 4 * sessions; i++) bench.push_order(u16(1 + i % sessions), 3, 32);
    bench.run_until([&] { return bench.ingress_idle(); }, 100, "the orders");
    bench.run_ns(500);
    for (int s = 0; s < sessions; s++) bench.peer->hold_acks(s, false);
    since = bench.events.size();
    issue(0, sessions, 2, 0, "closes of sixteen");
    expect(0, sessions, kClosed, since, "closes of sixteen");
    settle(bench, 400);
    end_test(bench);
}


// Order of a session that reaches the ingress as TIME-WAIT runs out, or as LAST-ACK ends at the peer's ACK of
// our FIN. The order is swept across the end of each state in steps of a few nanoseconds, and it must be
// rejected while the session is torn down with every checker quiet.
void test_clear_with_order(Bench& bench) {
    const u32 time_wait_ns = 3000;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    bench.write(kTimeWait, time_wait_ns);
    SessionSettings settings;
    settings.cutoff = 0;
    EngineLog log;
    log.attach(bench);
    const u16 port = bench.session_port(0);
    unsigned rounds = 0, rejected = 0;

    // Judge one round's order and the session's end
    auto judge = [&](const char* name, double offset_ns, size_t order, size_t since) {
        bool closed = bench.wait_state(0, kClosed, 50, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        settle(bench, 100, 5);
        const OrderRecord& record = bench.orders[order];
        rounds++;
        rejected += record.rejects > 0;
        Report::get().note("%s, order %+.0f ns: %s, reason %d, session %s", name, offset_ns,
                           record.rejects ? "rejected" : (record.stream_copies ? "sent" : "no outcome"), record.reject,
                           closed ? "CLOSED" : "not closed");
        TB_CHECK(closed, "%s, order %+.0f ns: session 0 never reached CLOSED", name, offset_ns);
        TB_CHECK(record.rejects == 1 && (record.reject == 3 || record.reject == 7),
                 "%s, order %+.0f ns: the order was %s with reason %d, expected a reject for a session not "
                 "ESTABLISHED", name, offset_ns, record.rejects ? "rejected" : "not rejected", record.reject);
    };

    // End TIME-WAIT after our close and the peer's FIN
    for (int step = 0; step < 16; step++) {
        double offset_ns = -40 + 8.0 * step;
        if (!bench.open_session(0, settings)) return;
        settle(bench, 100, 5);
        size_t since = bench.events.size();
        bench.command(0, 2);
        if (!bench.wait_state(0, kTimeWaitState, 50, since)) return;
        u64 entered_ps = last_event(bench, 0, since)->time_ps;
        run_to(bench, entered_ps + u64((time_wait_ns + offset_ns) * 1000));
        size_t order = push_now(bench, 1);
        judge("TIME-WAIT end", offset_ns, order, since);
    }

    // End LAST-ACK after the peer's FIN and our close, the peer acknowledging our FIN at once
    for (int step = 0; step < 16; step++) {
        double offset_ns = -30 + 10.0 * step;
        if (!bench.open_session(0, settings)) return;
        settle(bench, 100, 5);
        size_t since = bench.events.size();
        bench.unstable_since[0] = bench.now_ps;
        bench.peer->current(0)->tcp->close();
        if (!bench.wait_state(0, kCloseWait, 50, since)) return;
        bench.run_ns(200);
        u64 fin_end_ps = 0;
        log.also = [&](const EngineFrame& frame) {
            if (is_tcp(frame) && frame.parsed.tcp.source_port == port && (frame.parsed.tcp.flags & kTcpFin) &&
                !fin_end_ps)
                fin_end_ps = bench.now_ps;
        };
        bench.command(0, 2);
        if (!bench.run_until([&] { return fin_end_ps != 0; }, 20, "our FIN in CLOSE-WAIT")) return;
        log.also = nullptr;
        run_to(bench, fin_end_ps + u64(std::max(0.0, offset_ns) * 1000));
        size_t order = push_now(bench, 1);
        judge("LAST-ACK end", offset_ns, order, since);
    }
    Report::get().note("%u rounds, %u orders rejected", rounds, rejected);
    end_test(bench);
}

// CMD close that meets a pure ACK due or the peer's ACK of the last data. With congestion control off and a
// cutoff of 0, one order goes and the peer acknowledges it with a pure ACK 500 ns later, and the close follows
// that ACK by 10 to 69 ns, then once more by 26 to 46 ns in finer steps. With congestion control on and a
// delayed-ACK timeout of 2,111 ns, venue data arrives as our data segment starts, and the close is swept across
// the moment its delayed ACK falls due. Every close must end in a FIN after the last byte and a CLOSED session,
// with every checker quiet.
void test_close_meets_ack(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    bench.write(kTimeWait, 3000);
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    unsigned rounds = 0;

    // Close at a time and judge the end of the connection
    auto close_at = [&](const char* name, double offset_ns, u64 at_ps) {
        run_to(bench, at_ps);
        size_t since = bench.events.size();
        Peer::Connection* connection = bench.peer->current(0);
        bench.unstable_since[0] = bench.now_ps;
        auto write = bench.post_write(command_address(0), 2);
        bench.run_until([&] { return write->done; }, 5, "the close command");
        bool closed = bench.wait_state(0, kClosed, 100, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        std::string states;
        for (size_t i = since; i < bench.events.size(); i++)
            if (bench.events[i].session == 0) states += " " + std::to_string(bench.events[i].state);
        rounds++;
        Report::get().note("%s, close %+.0f ns: states%s, peer %s", name, offset_ns, states.c_str(),
                           connection->tcp->state_name().c_str());
        TB_CHECK(write->response == 0, "%s, close %+.0f ns: CMD write answered %u", name, offset_ns,
                 write->response);
        TB_CHECK(closed, "%s, close %+.0f ns: session 0 never reached CLOSED (states%s)", name, offset_ns,
                 states.c_str());
        TB_CHECK(connection->tcp->fin_received, "%s, close %+.0f ns: the peer never received our FIN", name,
                 offset_ns);
        settle(bench, 100, 5);
    };

    // Close after the peer's pure ACK of one order, congestion control off
    bench.peer->config.tcp.delack_ps = 500000;
    SessionSettings plain;
    plain.cutoff = 0;
    for (int step = 0; step < 88; step++) {
        double offset_ns = step < 48 ? 10 + 1.25 * step : 26 + 0.5 * (step - 48);
        if (!bench.open_session(0, plain)) return;
        settle(bench, 100, 5);
        Peer::Connection* connection = bench.peer->current(0);
        size_t from = arrivals.frames.size();
        bench.peer->pause(0, true);
        bench.push_order(1, 0, 64);
        u64 ack_ps = 0;
        bench.run_until(
            [&] {
                for (size_t i = from; i < arrivals.frames.size() && !ack_ps; i++) {
                    const auto& entry = arrivals.frames[i];
                    if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                        entry.parsed.tcp.payload.empty() && connection->tcp->stream.size() >= 64 &&
                        entry.parsed.tcp.ack == connection->tcp->rcv_nxt)
                        ack_ps = entry.last_byte_ps;
                }
                return ack_ps != 0;
            },
            20, "the peer's ACK of the order");
        if (!ack_ps) return;
        close_at("pure ACK of the order", offset_ns, ack_ps + u64(offset_ns * 1000));
        bench.peer->pause(0, false);
    }

    // Close as the delayed ACK of venue data falls due, congestion control on
    bench.peer->config.tcp.delack_ps = 20000000;
    SessionSettings delayed;
    delayed.ctrl = 1;
    delayed.cutoff = 0;
    delayed.delack = 2111;
    for (int lead = 2; lead < 5; lead++) {
        for (int step = 0; step < 16; step++) {
            double offset_ns = 2112 + 5.0 * step;
            if (!bench.open_session(0, delayed)) return;
            settle(bench, 100, 5);
            size_t from = arrivals.frames.size(), sent_from = log.frames.size();
            bench.peer->send_unsolicited(0, 26);
            bench.peer->send_unsolicited(0, 26);
            u32 venue_end = bench.peer->current(0)->tcp->snd_nxt;
            bench.run_ns(20.0 * lead);
            bench.push_order(1, 0, 64);
            u64 data_ps = 0;
            bench.run_until(
                [&] {
                    for (size_t i = from; i < arrivals.frames.size() && !data_ps; i++) {
                        const auto& entry = arrivals.frames[i];
                        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp &&
                            entry.parsed.tcp.dest_port == port && !entry.parsed.tcp.payload.empty())
                            data_ps = entry.last_byte_ps;
                    }
                    return data_ps != 0;
                },
                20, "the venue data");
            if (!data_ps) return;
            bench.run_until([&] { return bench.monitor.good > 0 && log.frames.size() > sent_from; }, 5,
                            "our data segment");
            const EngineFrame* ours = nullptr;
            for (size_t i = sent_from; i < log.frames.size() && !ours; i++)
                if (is_tcp(log.frames[i]) && log.frames[i].parsed.tcp.source_port == port &&
                    !log.frames[i].parsed.tcp.payload.empty())
                    ours = &log.frames[i];
            if (ours)
                Report::get().note("order %d ns after the venue data was sent: our segment starts %+.1f ns from the "
                                   "venue data's last byte and %s it", 20 * lead,
                                   (double(ours->start_ps) - double(data_ps)) / 1000.0,
                                   ours->parsed.tcp.ack == venue_end ? "acknowledges" : "does not acknowledge");
            close_at("delayed ACK due", offset_ns, data_ps + u64(offset_ns * 1000));
        }
    }
    Report::get().note("%u closes", rounds);
    end_test(bench);
}

// Venue message 8 bytes longer than its profile allows, sent as two segments, the second holding its last 2,
// 10 or 40 bytes. The peer sends them back to back, or the testbench puts the second 0 to 150 ns behind the
// first, so that it reaches the engine while the session is being reset for the first. The response stream is
// held for 0 to 500 ns from the first segment on, which delays the handling of both. The session is opened
// again, and the new connection must deliver the venue's next six messages, with one count of the forbidden
// length. A round that fails resets the connection before the next one.
void test_bad_length_reopen(Bench& bench) {
    const u16 allowed = 200, sent = 208;
    SessionSettings settings;
    settings.cutoff = 0;
    settings.receive_profile = 1;
    auto program = [&] {
        u16 lengths[32];
        standard_profile(lengths);
        lengths[23] = allowed;
        bench.program_profile(1, lengths);
    };
    if (!open_quiet(bench, {settings}, 1, program, 100, 5)) return;
    const unsigned tails[] = {2, 10, 40};
    unsigned rounds = 0, lost_rounds = 0;

    const double extra_blocks[] = {150, 200, 300, 350};
    for (int round = 0; round < 48; round++) {
        unsigned tail = tails[round % 3];
        bool by_peer = round >= 36 || (round / 3) % 2 == 0;
        double gap_ns = by_peer ? 0 : 30.0 * (round / 6);
        double blocked_ns = round >= 36 ? extra_blocks[(round - 36) / 3] : 250.0 * ((round / 6) % 3);
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection || connection->tcp->state != TcpEndpoint::kEstablished) {
            Report::get().fail("round %d: the peer's connection is not ESTABLISHED", round);
            return;
        }

        // Send the forbidden message in two segments, the second holding its last bytes
        Bytes bad(sent, 0);
        put16le(&bad[0], sent);
        bad[2] = 23;
        put64le(&bad[8], bench.random.next());
        for (size_t i = 16; i < bad.size(); i++) bad[i] = u8(bench.random.next());
        TcpSegment head = peer_segment(bench, 0, Bytes(bad.begin(), bad.end() - tail));
        TcpSegment rest = peer_segment(bench, 0, Bytes(bad.end() - tail, bad.end()));
        rest.seq = head.seq + u32(sent - tail);
        head.ip_id = u16(0x6000 + 2 * round);
        rest.ip_id = u16(0x6001 + 2 * round);
        u32 bad_length = error_counter(bench, kRspBadLength);
        size_t since = bench.events.size();
        bench.unstable_since[0] = bench.now_ps;
        if (blocked_ns > 0) bench.response_backpressure = 1;
        if (by_peer) {
            u32 mss = connection->tcp->send_mss, start = connection->tcp->snd_nxt;
            connection->tcp->send_mss = sent - tail;
            connection->tcp->send(bad);
            bench.run_until([&] { return connection->tcp->snd_nxt - start >= sent; }, 2, "the peer's two segments");
            connection->tcp->send_mss = mss;
        } else {
            record_fault(bench, 0, "forbidden venue length");
            inject(bench, tcp_to_engine(head));
            bench.run_ns(gap_ns);
            inject(bench, tcp_to_engine(rest));
        }
        run_to(bench, bench.now_ps + u64(blocked_ns * 1000));
        bench.response_backpressure = 0.3;
        bool closed = bench.wait_state(0, kClosed, 50, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        const EventRecord* event = last_event(bench, 0, since);
        int cause = event ? event->cause : -1;
        bench.run_ns(3000);
        close_venue_side(connection);
        TB_CHECK(closed && cause == 6, "round %d, last %u bytes %.0f ns later: session closed %d with cause %d, "
                 "expected 6", round, tail, gap_ns, closed, cause);
        settle(bench, 100, 5);

        // Open again and take six valid messages
        if (!bench.open_session(0, settings)) return;
        size_t opened = bench.events.size();
        size_t responses = bench.responses.size();
        connection = bench.peer->current(0);
        bench.run_until([&] { return connection->tcp->state == TcpEndpoint::kEstablished; }, 10,
                        "the peer's side of the new connection");
        size_t messages = connection->venue_messages.size();
        for (int i = 0; i < 6; i++) bench.peer->send_unsolicited(0, 26);
        TB_CHECK(connection->venue_messages.size() == messages + 6, "round %d: the peer sent %zu venue messages, not 6",
                 round, connection->venue_messages.size() - messages);
        settle(bench, 100, 5);
        unsigned delivered = 0;
        for (size_t i = responses; i < bench.responses.size(); i++)
            delivered += bench.responses[i].kind == 2 && bench.responses[i].dest == 0 &&
                         bench.responses[i].bytes.size() > 2 && bench.responses[i].bytes[2] == 26;
        const EventRecord* after = last_event(bench, 0, opened);
        u32 counted = error_counter(bench, kRspBadLength) - bad_length;
        rounds++;
        lost_rounds += delivered != 6;
        Report::get().note("round %d, last %u bytes %.0f ns later%s, responses held %.0f ns: %u of 6 messages "
                           "delivered, RSP_BAD_LENGTH +%u, state %d", round, tail, gap_ns, by_peer ? " (peer)" : "",
                           blocked_ns, delivered, counted,
                           bench.session_state(0));
        TB_CHECK(delivered == 6, "round %d, last %u bytes %.0f ns later: the next connection delivered %u of 6 venue "
                 "messages", round, tail, gap_ns, delivered);
        TB_CHECK(counted == 1, "round %d, last %u bytes %.0f ns later: RSP_BAD_LENGTH moved by %u for one forbidden "
                 "message", round, tail, gap_ns, counted);
        TB_CHECK(!after && bench.session_state(0) == kEstablished,
                 "round %d, last %u bytes %.0f ns later: the next connection left ESTABLISHED (state %d, cause %d)",
                 round, tail, gap_ns, after ? after->state : -1, after ? after->cause : -1);
        if (delivered == 6 && counted == 1 && !after && bench.session_state(0) == kEstablished) continue;

        // Reset the connection, whose clear empties the reassembly, so that the next round starts clean
        since = bench.events.size();
        bench.unstable_since[0] = bench.now_ps;
        if (bench.session_state(0) != kClosed) {
            bench.command(0, 3);
            bench.wait_state(0, kClosed, 50, since);
        }
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        bench.run_ns(3000);
        close_venue_side(connection);
        settle(bench, 100, 5);
        if (!bench.open_session(0, settings)) return;
        settle(bench, 100, 5);
    }
    Report::get().note("%u rounds, %u with venue messages lost", rounds, lost_rounds);
    end_test(bench);
}

// Pure ACKs from the peer whose sequence number lies beyond a gap in its data, inside the receive window. They
// are acceptable, so each counts in RX_SEGMENTS and none in RX_DROPPED, and none draws an ACK.
void test_ack_beyond_gap(Bench& bench) {
    SessionSettings settings;
    settings.cutoff = 0;
    if (!open_quiet(bench, {settings}, 1, nullptr, 100, 5)) return;
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);

    // Lose one venue message on its way to the engine
    Peer::Connection* connection = bench.peer->current(0);
    u32 gap_start = connection->tcp->snd_nxt;
    bench.to_engine.drop_next_data(0, 1);
    bench.peer->send_unsolicited(0, 26);
    bench.run_until([&] { return connection->tcp->snd_nxt != gap_start && bench.phy_tx.idle(); }, 10,
                    "the venue message to be lost");
    bench.run_ns(500);
    u32 segments_before = counter(bench, 0, kRxSegments), dropped_before = counter(bench, 0, kRxDropped);
    size_t sent_from = log.frames.size(), arrived_from = arrivals.frames.size();
    Report::get().note("venue bytes %u to %u lost, the peer's next sequence number is %u", gap_start,
                       connection->tcp->snd_nxt, connection->tcp->snd_nxt);

    // Send pure ACKs at the peer's next sequence number, alone and after orders of ours
    for (int i = 0; i < 4; i++) {
        TcpSegment ack = peer_segment(bench, 0, Bytes());
        ack.ip_id = u16(0x5100 + i);
        inject(bench, tcp_to_engine(ack));
        bench.run_ns(1500);
    }
    // Hold the venue's answers, which would be data beyond the gap, so that the peer acknowledges our orders
    // with pure ACKs only
    bench.peer->pause(0, true);
    connection->tcp->config().delack_ps = 1000000;
    for (int i = 0; i < 3; i++) {
        bench.push_order(1, 3, 32);
        bench.run_ns(3000);
    }
    bench.run_until([&] { return bench.phy_tx.idle(); }, 20, "the peer's ACKs");
    bench.run_ns(2000);
    u32 segments = counter(bench, 0, kRxSegments) - segments_before;
    u32 dropped = counter(bench, 0, kRxDropped) - dropped_before;

    // Count what arrived and what the engine answered
    unsigned pure_acks = 0, beyond = 0, filled = 0;
    u64 fill_ps = ~0ull;
    for (size_t i = arrived_from; i < arrivals.frames.size(); i++) {
        const auto& entry = arrivals.frames[i];
        if (!entry.good || entry.parsed.kind != ParsedFrame::kTcp || entry.parsed.tcp.dest_port != port) continue;
        if (!entry.parsed.tcp.payload.empty() && entry.parsed.tcp.seq == gap_start) {
            filled++;
            fill_ps = std::min(fill_ps, entry.arrival_ps);
        }
        if (!entry.parsed.tcp.payload.empty() || entry.parsed.tcp.flags != kTcpAck) continue;
        pure_acks++;
        beyond += seq_gt(entry.parsed.tcp.seq, gap_start);
    }

    // Count the engine's ACKs without data before the peer resent the lost bytes
    unsigned answers = 0;
    for (size_t i = sent_from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (is_tcp(frame) && frame.parsed.tcp.source_port == port && frame.parsed.tcp.payload.empty() &&
            !(frame.parsed.tcp.flags & (kTcpSyn | kTcpFin | kTcpRst)) && frame.start_ps < fill_ps)
            answers++;
    }
    if (filled) Report::get().note("the peer resent the lost bytes within the window");
    Report::get().note("%u pure ACKs from the peer, %u beyond the gap: RX_SEGMENTS +%u, RX_DROPPED +%u, %u ACKs "
                       "without data from the engine", pure_acks, beyond, segments, dropped, answers);
    TB_CHECK(pure_acks >= 4 && beyond == pure_acks, "only %u pure ACKs, %u of them beyond the gap", pure_acks, beyond);
    TB_CHECK(segments == pure_acks + filled, "RX_SEGMENTS moved by %u over %u acceptable pure ACKs and %u resent "
             "segments", segments, pure_acks, filled);
    TB_CHECK(dropped == 0, "RX_DROPPED moved by %u over %u acceptable pure ACKs", dropped, pure_acks);
    TB_CHECK(answers == 0, "%u ACKs without data answered %u acceptable pure ACKs", answers, pure_acks);

    // Let the peer's retransmission fill the gap
    bench.peer->pause(0, false);
    connection->tcp->config().delack_ps = 20000000;
    settle(bench, 600, 5);
    TB_CHECK(!seq_lt(connection->tcp->snd_una, connection->tcp->snd_nxt), "the gap in the venue's data was never "
             "filled");
    end_test(bench);
}


// Two segments for no session, a SYN and an ACK from two hosts, arriving 28 ns apart while a 9,000-byte data
// frame is on the line and no retransmission is pending. The pair is placed at five points of the frame. Both
// RSTs must go ahead of every new-data frame granted after they were held.
void test_rst_two_held(Bench& bench) {
    bench.peer->config.tcp.mss = 9000;
    if (!open_quiet(bench, {jumbo_session()}, 2, nullptr, 100, 5)) return;
    bench.queue_may_fill[0] = true;
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    const u64 places[] = {40, 250, 500, 800, 1050};
    unsigned rounds = 0, late = 0;

    for (int round = 0; round < 5; round++) {
        for (int i = 0; i < 150; i++) bench.push_order(u16(1 + i % 2), 2, 256);

        // Wait for a long frame to be a set number of MAC cycles on the line
        u64 long_start_ps = 0;
        if (!in_long_frame(bench, long_start_ps, places[round])) return;

        // Send the pair back to back
        TcpSegment pair[2] = {stranger_segment(u16(6300 + 2 * round), kTcpSyn, 0x31000000u + u32(round), 0, 0,
                                               bench.random, 0x0A0101C1u),
                              stranger_segment(u16(6301 + 2 * round), kTcpAck, 0x32000000u + u32(round),
                                               0x33000000u + u32(round), 0, bench.random, 0x0A0101C2u)};
        u32 unmatched = error_counter(bench, kRxUnmatched);
        size_t first = log.frames.size(), arrived_from = arrivals.frames.size();
        for (auto& segment : pair) inject(bench, tcp_to_engine(segment));
        bench.run_until([&] { return bench.phy_tx.idle(); }, 20, "the two segments");
        bench.run_until(
            [&] { return !answers_to(log, first, pair[0]).empty() && !answers_to(log, first, pair[1]).empty(); }, 20,
            "both RSTs");
        u32 counted = error_counter(bench, kRxUnmatched) - unmatched;

        // Count the session's data frames that started between the two RSTs
        u64 second_ps = 0;
        for (size_t i = arrived_from; i < arrivals.frames.size(); i++)
            if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                arrivals.frames[i].parsed.tcp.source_port == pair[1].source_port)
                second_ps = arrivals.frames[i].last_byte_ps;
        auto first_answers = answers_to(log, first, pair[0]);
        auto second_answers = answers_to(log, first, pair[1]);
        rounds++;
        if (first_answers.size() != 1 || second_answers.size() != 1) {
            Report::get().fail("round %d: the SYN drew %zu RSTs and the ACK %zu, expected one each", round,
                               first_answers.size(), second_answers.size());
            continue;
        }
        const EngineFrame* early = first_answers[0];
        const EngineFrame* later = second_answers[0];
        if (later->start_ps < early->start_ps) std::swap(early, later);
        unsigned between = 0;
        for (size_t i = first; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (is_tcp(frame) && frame.parsed.tcp.source_port == port && !frame.parsed.tcp.payload.empty() &&
                frame.start_ps > early->start_ps && frame.start_ps < later->start_ps)
                between++;
        }
        late += between > 0;
        Report::get().note("round %d, %llu MAC cycles into the frame: RSTs %.3f and %.3f us after the second segment, "
                           "%u data frames between them, RX_UNMATCHED +%u", round, (unsigned long long)places[round],
                           (double(early->start_ps) - double(second_ps)) / 1e6,
                           (double(later->start_ps) - double(second_ps)) / 1e6, between, counted);
        TB_CHECK(between == 0, "round %d: %u new-data frames went between the two held RSTs", round, between);
        TB_CHECK(counted == 2, "round %d: RX_UNMATCHED moved by %u over two segments for no session", round, counted);
        TB_CHECK((first_answers[0]->parsed.tcp.flags & kTcpRst) && (second_answers[0]->parsed.tcp.flags & kTcpRst) &&
                     second_answers[0]->parsed.tcp.seq == pair[1].ack,
                 "round %d: the answers are not the RSTs of RFC 9293 section 3.10.7.1", round);
        settle(bench, 400, 5);
    }
    Report::get().note("%u rounds, %u with a data frame between the RSTs", rounds, late);
    end_test(bench);
}

// SYN-ACK that reaches the engine from 220 ns before to 150 ns after the SYN timeout, with no SYN retries and a
// SYN timeout of 3 us, one open of a fresh session per placement. Either the session opens, or it closes with
// cause 3 and the SYN-ACK, which then matches no session, is answered with <SEQ=SEG.ACK><CTL=RST> and counted
// in RX_UNMATCHED.
void test_syn_ack_at_timeout(Bench& bench) {
    const int placements = 38;
    const u32 syn_rto_ns = 3000;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, placements, 1);
    bench.write(kRetries, 0x00000830u);
    bench.write(kSynRto, syn_rto_ns);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    unsigned opened = 0, answered = 0, silent = 0;

    for (int session = 0; session < placements; session++) {
        double delay_ns = 2780 + 10.0 * session;
        bench.peer->config.syn_ack_delay_ps = u64(delay_ns * 1000);
        SessionSettings settings;
        settings.partition_base = u32(session);
        settings.partition_size = 1;
        settings.cutoff = 0;
        bench.write_session(session, settings);
        const u16 port = bench.session_port(session);
        u32 unmatched = error_counter(bench, kRxUnmatched);
        size_t since = bench.events.size(), sent_from = log.frames.size(), arrived_from = arrivals.frames.size();
        bench.command(session, 1);
        bool settled = wait_either(bench, session, kEstablished, kClosed, 20, since);
        const EventRecord* event = last_event(bench, session, since);
        bool open = settled && event->state == kEstablished;

        // Find the SYN, the peer's SYN-ACK and any answer to it
        const ArrivalLog::Entry* syn_ack = nullptr;
        bench.run_until(
            [&] {
                for (size_t i = arrived_from; i < arrivals.frames.size() && !syn_ack; i++)
                    if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                        arrivals.frames[i].parsed.tcp.dest_port == port &&
                        arrivals.frames[i].parsed.tcp.flags == (kTcpSyn | kTcpAck))
                        syn_ack = &arrivals.frames[i];
                return syn_ack != nullptr;
            },
            10, "the peer's SYN-ACK");
        bench.run_ns(3000);
        bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps + 2000000});
        const EngineFrame* syn = nullptr;
        std::vector<const EngineFrame*> resets;
        for (size_t i = sent_from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp(frame) || frame.parsed.tcp.source_port != port) continue;
            if (frame.parsed.tcp.flags == kTcpSyn && !syn) syn = &frame;
            if (frame.parsed.tcp.flags & kTcpRst) resets.push_back(&frame);
        }
        u32 counted = error_counter(bench, kRxUnmatched) - unmatched;
        double arrival_ns = syn && syn_ack ? (double(syn_ack->last_byte_ps) - double(syn->start_ps)) / 1000.0 : -1;
        int cause = event ? event->cause : -1;
        Report::get().note("session %d: SYN-ACK's last byte %.1f ns after the SYN started, %s (cause %d), %zu RSTs, "
                           "RX_UNMATCHED +%u", session, arrival_ns, open ? "ESTABLISHED" : "CLOSED", cause,
                           resets.size(), counted);
        if (!settled || !syn || !syn_ack) {
            Report::get().fail("session %d: no outcome of the open (state reached %d, SYN %d, SYN-ACK %d)", session,
                               settled, syn != nullptr, syn_ack != nullptr);
            continue;
        }
        if (open) {
            opened++;
            TB_CHECK(resets.empty() && counted == 0, "session %d opened, yet %zu RSTs went and RX_UNMATCHED moved by "
                     "%u", session, resets.size(), counted);
            continue;
        }
        bool reset_ok = resets.size() == 1 && resets[0]->parsed.tcp.seq == syn_ack->parsed.tcp.ack &&
                        resets[0]->parsed.tcp.flags == kTcpRst;
        answered += reset_ok && counted == 1;
        silent += resets.empty();
        TB_CHECK(cause == 3, "session %d closed with cause %d, expected 3", session, cause);
        TB_CHECK(reset_ok, "session %d closed at its SYN timeout and the SYN-ACK %.1f ns after the SYN drew %zu RSTs, "
                 "expected one <SEQ=SEG.ACK><CTL=RST>", session, arrival_ns, resets.size());
        TB_CHECK(counted == 1, "session %d closed at its SYN timeout and RX_UNMATCHED moved by %u for its SYN-ACK",
                 session, counted);
        close_venue_side(bench.peer->current(session));
    }
    bench.peer->config.syn_ack_delay_ps = 0;
    Report::get().note("%d placements: %u opened, %u closed and answered with a RST, %u closed with no RST",
                       placements, opened, answered, silent);
    TB_CHECK(opened > 0 && answered > 0, "the sweep did not cross the SYN timeout: %u opened, %u answered", opened,
             answered);
    settle(bench, 200, 5);
    end_test(bench);
}

// Short MAC reset on an idle line after one real underrun. The underrun is made by holding the core clock for
// 1.5 us while a 9,000-byte frame is on the line, a core clock slower than the MAC's. The rate and crossing
// checkers assume the stated clocks, so assertions are off from the hold until 1 us after it. Each later MAC
// reset holds mac_rst_n low for 0.5 to 9 ns and must count no underrun and leave IRQ_STATUS.TX_UNDERRUN clear.
void test_mac_reset_after_underrun(Bench& bench) {
    bench.peer->config.tcp.mss = 9000;
    SessionSettings settings = jumbo_session();
    settings.min_rto = 10000;
    settings.max_rto = 20000;
    if (!open_quiet(bench, {settings}, 2, nullptr, 100, 5)) return;
    bench.queue_may_fill[0] = true;
    EngineLog log;
    log.attach(bench);
    u32 underruns = error_counter(bench, kMacTxUnderrun);
    bench.write(kIrqStatus, 0x4);

    // Hold the core clock in the middle of a long frame
    for (int i = 0; i < 40; i++) bench.push_order(u16(1 + i % 2), 2, 256);
    u64 long_start_ps = 0;
    if (!in_long_frame(bench, long_start_ps, 200)) return;
    FaultRecord record;
    record.session = -1;
    record.time_ps = bench.now_ps;
    record.kind = "core clock held";
    record.direction = 0;
    bench.extra_faults.push_back(record);
    record.direction = 1;
    bench.extra_faults.push_back(record);
    bench.monitor.sessions[0].hole_allowed = true;
    size_t poisoned_from = log.frames.size();
    Verilated::assertOn(false);
    bench.core_hold_until_ps = bench.now_ps + 1500000;
    bench.run_until([&] { return !bench.phy_rx.in_frame(); }, 10, "the end of the held frame");
    run_to(bench, bench.core_hold_until_ps + 1000000);
    Verilated::assertOn(true);
    unsigned poisoned = 0;
    for (size_t i = poisoned_from; i < log.frames.size(); i++) poisoned += log.frames[i].poisoned;
    u32 first_count = error_counter(bench, kMacTxUnderrun) - underruns;
    u32 status = bench.read(kIrqStatus);
    Report::get().note("core clock held 1.5 us in a long frame: %u poisoned frames, MAC_TX_UNDERRUN +%u, "
                       "IRQ_STATUS %x", poisoned, first_count, status);
    if (first_count != 1 || !(status & 0x4)) {
        Report::get().fail("no single underrun to start from: MAC_TX_UNDERRUN +%u, IRQ_STATUS %x", first_count, status);
        return;
    }

    // Wait for the recovery to bring every byte to the peer
    Peer::Connection* connection = bench.peer->current(0);
    bench.run_until([&] { return connection->tcp->stream.size() >= 40 * 256; }, 300,
                    "the peer to receive every order after the underrun");
    settle(bench, 600, 5);
    bench.run_until([&] { return !bench.phy_rx.in_frame() && bench.phy_tx.idle(); }, 50, "an idle line");

    // Reset the MAC briefly on an idle line, at several phases of mac_clk
    unsigned rounds = 0, counted_rounds = 0;
    for (int round = 0; round < 12; round++) {
        bench.write(kIrqStatus, 0x4);
        u32 before = error_counter(bench, kMacTxUnderrun);
        bench.run_ns(100 + 0.4 * round);
        TB_CHECK(!bench.phy_rx.in_frame(), "round %d: the line is not idle at the MAC reset", round);
        u64 fall_ps = bench.now_ps;
        bench.mac_reset(unsigned(round % 4));
        bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "the MAC reset release");
        double low_ns = (double(bench.mac_release_ps) - double(fall_ps)) / 1000.0;
        bench.run_until([&] { return (bench.read(kStatus) & 1) != 0; }, 50, "STATUS.MAC_UP");
        bench.run_ns(2000);
        u32 moved = error_counter(bench, kMacTxUnderrun) - before;
        u32 irq = bench.read(kIrqStatus);
        rounds++;
        counted_rounds += moved > 0 || (irq & 0x4);
        Report::get().note("round %d: mac_rst_n low %.2f ns, MAC_TX_UNDERRUN +%u, IRQ_STATUS %x", round, low_ns, moved,
                           irq);
        TB_CHECK(moved == 0, "round %d: a MAC reset of %.2f ns on an idle line counted %u underruns", round, low_ns,
                 moved);
        TB_CHECK(!(irq & 0x4), "round %d: a MAC reset of %.2f ns on an idle line set IRQ_STATUS.TX_UNDERRUN", round,
                 low_ns);
    }
    Report::get().note("%u short MAC resets, %u counted an underrun", rounds, counted_rounds);
    settle(bench, 600, 5);
    end_test(bench);
}

// Source port of each TCP data frame that the engine starts on the 25GMII, read once its header is out
struct DataStartSniffer {
    Bytes bytes;
    bool active = false;
    u64 start_ps = 0, last_cycle = 0;
    std::function<void(u16, u64)> on_data;

    void sample(Bench& bench) {
        if (bench.mac_cycle == last_cycle) return;
        last_cycle = bench.mac_cycle;
        u64 data = bench.top->xgmii_txd;
        u8 control = bench.top->xgmii_txc;
        for (int lane = 0; lane < 8; lane++) {
            u8 byte = u8(data >> (8 * lane));
            if ((control >> lane) & 1) {
                active = byte == kXgStart;
                if (active) bytes.assign(1, byte), start_ps = bench.now_ps;
                continue;
            }
            if (!active) continue;
            bytes.push_back(byte);

            // Take EtherType, protocol, IP length and source port, 8 line bytes behind the frame's own
            if (bytes.size() < 44) continue;
            active = false;
            if (get16be(&bytes[20]) == 0x0800 && bytes[31] == 6 && get16be(&bytes[24]) > 60 && on_data)
                on_data(get16be(&bytes[42]), start_ps);
        }
    }
};

// Aborts and closes of one session after another while 48 sessions keep the line busy with 64-byte orders.
// An abort's RST waits at most for the frame on the line and the one in the transmit engine's next slot, each
// of up to 1,538 bytes at MSS 1,460, because control frames rank above data. Three microseconds, six such frame
// times, therefore bound the time from the command's write response to the CLOSED event, and the time from the
// open written at that event to ESTABLISHED. The last eight aborts are written back to back, and the RSTs ahead of
// the last one add about 0.2 us. A close must first send up to 4 KiB of admitted orders at its share
// of the line, about one 1,460-byte segment per round of 48 sessions (24 us), then its FIN and TIME_WAIT, so
// 120 us bound it.
void test_abort_under_traffic(Bench& bench) {
    const int sessions = 48, spaced = 16, burst = 8, operations = spaced + burst;
    const u64 order_spacing_ps = 16000, command_spacing_ps = 4000000, warm_ps = 20000000;
    const u64 abort_bound_ps = 3000000, close_bound_ps = 120000000, open_bound_ps = 3000000;
    const u64 give_up_ps = 400000000, rst_after_event_ps = 300000;
    const int kClearing = 11;
    quiet_venue(bench);
    setup_common(bench, sessions, 1);
    bench.write(kTimeWait, 5000);
    std::vector<SessionSettings> settings(sessions);
    size_t since = bench.events.size();
    for (int s = 0; s < sessions; s++) {
        settings[size_t(s)].partition_base = u32(s);
        settings[size_t(s)].partition_size = 1;
        settings[size_t(s)].cutoff = 1000;
        settings[size_t(s)].receive_window = 65535;
        bench.write_session(s, settings[size_t(s)]);
        bench.command(s, 1);
        bench.queue_may_fill[s] = true;
    }
    for (int s = 0; s < sessions; s++) {
        if (!bench.wait_state(s, kEstablished, 800, since)) {
            Report::get().fail("session %d did not reach ESTABLISHED", s);
            return;
        }
        bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps});
    }
    Report::get().note("%d sessions open, one 64-byte order every %.0f ns", sessions, order_spacing_ps / 1000.0);

    // Pick the sessions, every fourth of them closed rather than aborted
    std::vector<int> picks;
    for (int s = 0; s < sessions; s++) picks.push_back(s);
    for (int i = sessions - 1; i > 0; i--) std::swap(picks[size_t(i)], picks[bench.random.below(u64(i + 1))]);
    struct Operation {
        int session;
        bool close;
        u64 due_ps;
        int phase = 0;
        size_t since = 0;
        std::shared_ptr<Bench::AxiWrite> write;
        u64 command_ps = 0, taken_ps = 0, clearing_ps = 0, closed_ps = 0, open_ps = 0, established_ps = 0;
        int clearing_cause = -1, closed_cause = -1;
        size_t log_from = 0;
        bool in_own_frame = false;
        u64 placed_ps = 0;
    };
    std::vector<Operation> plan;
    bench.response_backpressure = 0;
    bench.ingress_gap = 0;
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    u64 phase_start_ps = bench.now_ps + warm_ps;
    for (int k = 0; k < spaced; k++)
        plan.push_back({picks[size_t(k)], k % 4 == 3, phase_start_ps + u64(k) * command_spacing_ps});

    // Write the last aborts back to back, so that their RSTs and clears meet
    for (int k = spaced; k < operations; k++)
        plan.push_back({picks[size_t(k)], false, phase_start_ps + u64(spaced) * command_spacing_ps});

    // Offer orders to every session, those being closed or aborted included
    u64 next_order_ps = bench.now_ps;
    auto offer = [&] {
        if (bench.now_ps < next_order_ps || bench.ingress_pending() >= 8) return;
        int s = int(bench.random.below(u64(sessions)));
        bench.push_order(u16(1 + s), 0, 64);
        next_order_ps += order_spacing_ps;
        if (next_order_ps < bench.now_ps) next_order_ps = bench.now_ps;
    };

    // Place every other abort 0 to 400 ns into a data frame of its own session, so that the frame is in flight
    DataStartSniffer sniffer;
    sniffer.on_data = [&](u16 port, u64 start_ps) {
        for (auto& item : plan)
            if (item.in_own_frame && item.phase == 0 && !item.placed_ps && bench.now_ps >= item.due_ps &&
                port == bench.session_port(item.session))
                item.placed_ps = start_ps + bench.random.below(400001);
    };
    for (size_t k = 0; k < size_t(spaced); k++) plan[k].in_own_frame = !plan[k].close && k % 2 == 0;

    // Step each operation through its command, the CLOSED event, the open and ESTABLISHED
    auto advance = [&](Operation& item) {
        int s = item.session;
        bool placed = !item.in_own_frame || (item.placed_ps && bench.now_ps >= item.placed_ps) ||
                      bench.now_ps >= item.due_ps + 60000000;
        if (item.phase == 0 && bench.now_ps >= item.due_ps && placed) {
            item.since = bench.events.size();
            item.log_from = log.frames.size();
            item.command_ps = bench.now_ps;
            bench.unstable_since[s] = bench.now_ps;
            item.write = bench.post_write(command_address(s), item.close ? 2 : 3);
            item.phase = 1;
        } else if (item.phase == 1) {
            if (!item.taken_ps && item.write->done) item.taken_ps = bench.now_ps;
            const EventRecord* clearing = find_event(bench, s, kClearing, item.since);
            if (clearing && !item.clearing_ps) item.clearing_ps = clearing->time_ps, item.clearing_cause = clearing->cause;
            const EventRecord* closed = find_event(bench, s, kClosed, item.since);
            if (closed && item.taken_ps) {
                item.closed_ps = closed->time_ps;
                item.closed_cause = closed->cause;
                item.since = bench.events.size();
                item.open_ps = bench.now_ps;
                item.write = bench.post_write(command_address(s), 1);
                item.phase = 2;
            } else if (bench.now_ps > item.command_ps + give_up_ps) {
                item.phase = 4;
            }
        } else if (item.phase == 2) {
            const EventRecord* established = find_event(bench, s, kEstablished, item.since);
            if (established && item.write->done) {
                item.established_ps = established->time_ps;
                bench.unstable[s].push_back({item.command_ps, bench.now_ps + 2000000});
                item.phase = 3;
            } else if (bench.now_ps > item.open_ps + give_up_ps) {
                item.phase = 4;
            }
        }
    };
    auto all_done = [&] {
        for (auto& item : plan)
            if (item.phase < 3) return false;
        return true;
    };

    // Warm up, then run the commands with the orders still coming
    while (bench.now_ps < phase_start_ps) {
        offer();
        bench.step();
    }
    u64 last_progress_ps = bench.now_ps;
    size_t phase_log_from = log.frames.size();
    while (!all_done()) {
        offer();
        for (auto& item : plan) advance(item);
        bench.step();
        sniffer.sample(bench);
        if (bench.now_ps - last_progress_ps >= 20000000) {
            unsigned done = 0;
            for (auto& item : plan) done += item.phase >= 3;
            Report::get().note("%.0f us: %u of %d commands done", bench.now_ps / 1e6, done, operations);
            last_progress_ps = bench.now_ps;
        }
    }
    u64 phase_end_ps = bench.now_ps;
    size_t phase_log_to = log.frames.size();

    // Give the last handshakes time to reach the venue
    while (bench.now_ps < phase_end_ps + 5000000) {
        offer();
        bench.step();
    }

    // Line use and other sessions' data over the command phase
    u64 line_bytes = 0, longest_idle_ps = 0, previous_end_ps = phase_start_ps;
    std::map<u16, std::vector<u64>> data_starts;
    for (size_t i = phase_log_from; i < phase_log_to; i++) {
        const EngineFrame& frame = log.frames[i];
        line_bytes += frame.size + 8 + 12;
        if (frame.start_ps > previous_end_ps) longest_idle_ps = std::max(longest_idle_ps, frame.start_ps - previous_end_ps);
        previous_end_ps = std::max(previous_end_ps, frame.start_ps + u64(frame.size + 8 + 12) * 320);
        if (is_tcp(frame) && !frame.parsed.tcp.payload.empty())
            data_starts[frame.parsed.tcp.source_port].push_back(frame.start_ps);
    }
    double use = 100.0 * double(line_bytes) * 320.0 / double(phase_end_ps - phase_start_ps);
    std::set<int> commanded;
    for (auto& item : plan) commanded.insert(item.session);
    unsigned silent = 0;
    u64 longest_wait_ps = 0;
    for (int s = 0; s < sessions; s++) {
        if (commanded.count(s)) continue;
        auto& starts = data_starts[bench.session_port(s)];
        if (starts.empty()) {
            silent++;
            continue;
        }
        u64 last = phase_start_ps;
        for (u64 at : starts)
            if (at > last) longest_wait_ps = std::max(longest_wait_ps, at - last), last = at;
        longest_wait_ps = std::max(longest_wait_ps, phase_end_ps - last);
    }
    Report::get().note("command phase of %.1f us: line %.1f%% busy, longest idle %.1f ns, %zu sessions left alone, "
                       "%u of them sent no data, longest wait between data frames of one %.1f us",
                       (phase_end_ps - phase_start_ps) / 1e6, use, longest_idle_ps / 1000.0,
                       size_t(sessions) - commanded.size(), silent, longest_wait_ps / 1e6);
    TB_CHECK(use >= 90.0, "the line was %.1f%% busy over the command phase, so the premise of a continuously busy "
             "line was not reached", use);
    TB_CHECK(silent == 0, "%u sessions that took no command sent no data over the command phase", silent);

    // Judge each command
    unsigned aborts = 0, with_frames = 0, placed = 0, placed_with_frames = 0;
    u64 worst_abort_ps = 0;
    for (auto& item : plan) {
        int s = item.session;
        const u16 port = bench.session_port(s);
        const char* name = item.close ? "close" : "abort";
        if (item.phase == 4 && !item.closed_ps) {
            Report::get().fail("session %d: %s written at %.3f us, no CLOSED event within %.0f us (state %d)", s, name,
                               item.command_ps / 1e6, give_up_ps / 1e6, bench.session_state(s));
            continue;
        }
        double closed_us = (double(item.closed_ps) - double(item.taken_ps)) / 1e6;
        double opened_us = item.established_ps ? (double(item.established_ps) - double(item.open_ps)) / 1e6 : -1;

        // Find the RST or FIN, any frame after the RST and before the new SYN, and the new SYN
        const EngineFrame *reset = nullptr, *fin = nullptr, *syn = nullptr;
        unsigned resets = 0, after_reset = 0, ahead = 0;
        for (size_t i = item.log_from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp_of(frame, port)) continue;
            u8 flags = frame.parsed.tcp.flags;
            if (flags & kTcpSyn) {
                syn = &frame;
                break;
            }
            if (flags & kTcpRst) {
                resets++;
                if (!reset) reset = &frame;
            } else if (reset) {
                after_reset++;
            } else if (!frame.parsed.tcp.payload.empty() && frame.start_ps + u64(frame.size + 8) * 320 > item.command_ps) {
                ahead++;
            }
            if ((flags & kTcpFin) && !fin) fin = &frame;
        }
        u64 reset_end_ps = reset ? reset->start_ps + u64(reset->size + 8) * 320 : 0;

        // Find RSTs after the new SYN and the venue segment of the old connection each one answers. Each must
        // lie below the venue's new window, which starts at the new ISS + 1.
        unsigned stale = 0, in_window = 0;
        for (size_t i = syn ? size_t(syn - log.frames.data()) + 1 : log.frames.size(); i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp_of(frame, port) || !(frame.parsed.tcp.flags & kTcpRst)) continue;
            stale++;
            const ArrivalLog::Entry* answered = nullptr;
            for (const ArrivalLog::Entry& entry : arrivals.frames)
                if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                    (entry.parsed.tcp.flags & kTcpAck) && entry.parsed.tcp.ack == frame.parsed.tcp.seq &&
                    entry.arrival_ps < frame.start_ps)
                    answered = &entry;
            const bool below = seq_lt(frame.parsed.tcp.seq, syn->parsed.tcp.seq + 1);
            in_window += !(answered && below);
            Report::get().note("session %d: RST seq %u ack %u at %.3f us, %.3f us after the new SYN, %d below the "
                               "new ISS + 1%s", s, frame.parsed.tcp.seq, frame.parsed.tcp.ack, frame.start_ps / 1e6,
                               (double(frame.start_ps) - double(syn->start_ps)) / 1e6,
                               int(int32_t(syn->parsed.tcp.seq + 1 - frame.parsed.tcp.seq)),
                               answered ? "" : ", answering no venue segment seen");
            if (answered)
                Report::get().note("session %d: it answers the venue segment seq %u ack %u with %zu bytes whose last "
                                   "byte reached the engine at %.3f us, %+.3f us from the command's write response "
                                   "and %+.3f us from the CLOSED event", s, answered->parsed.tcp.seq,
                                   answered->parsed.tcp.ack, answered->parsed.tcp.payload.size(),
                                   answered->last_byte_ps / 1e6,
                                   (double(answered->last_byte_ps) - double(item.taken_ps)) / 1e6,
                                   (double(answered->last_byte_ps) - double(item.closed_ps)) / 1e6);
        }
        // Check that the new ISS lies after every sequence number the old connection put on the line, FIN included
        bool have_end = false;
        u32 old_end = 0;
        for (size_t i = 0; syn && i < size_t(syn - log.frames.data()); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp_of(frame, port)) continue;
            u32 end = frame.parsed.tcp.seq + frame.parsed.tcp.seq_length();
            if (!have_end || seq_gt(end, old_end)) old_end = end, have_end = true;
        }
        TB_CHECK(!syn || !have_end || seq_gt(syn->parsed.tcp.seq, old_end), "session %d: new ISS %u is not after %u, "
                 "the end of the old connection's sequence space on the line", s, syn ? syn->parsed.tcp.seq : 0, old_end);

        Peer::Connection* venue = bench.peer->current(s);
        bool venue_open = venue && venue->tcp->state == TcpEndpoint::kEstablished;
        TB_CHECK(in_window == 0, "session %d: %u of the %u RSTs after the new SYN answer no venue segment or lie at "
                 "or above the new ISS + 1 (%u)", s, in_window, stale, syn ? syn->parsed.tcp.seq + 1 : 0);
        TB_CHECK(venue_open, "session %d: the venue's side of the new connection is not ESTABLISHED (state %d)", s,
                 venue ? int(venue->tcp->state) : -1);

        if (item.close)
            Report::get().note("session %d: close written at %.3f us, CLOSED %.3f us after the response (cause %d), "
                               "%s, new open ESTABLISHED after %.3f us", s, item.command_ps / 1e6, closed_us,
                               item.closed_cause, fin ? "FIN sent" : "no FIN", opened_us);
        else
            Report::get().note("session %d: abort written at %.3f us%s, %u of its data frames on the line after it, "
                               "CLEARING %.3f us (cause %d) and CLOSED %.3f us (cause %d) after the response, %s, new "
                               "open ESTABLISHED after %.3f us", s, item.command_ps / 1e6,
                               item.in_own_frame && item.placed_ps ? " inside its own data frame" : "", ahead,
                               item.clearing_ps ? (double(item.clearing_ps) - double(item.taken_ps)) / 1e6 : -1.0,
                               item.clearing_cause, closed_us, item.closed_cause, reset ? "RST sent" : "no RST",
                               opened_us);
        if (!item.close) {
            aborts++;
            with_frames += ahead > 0;
            placed += item.in_own_frame && item.placed_ps;
            placed_with_frames += item.in_own_frame && item.placed_ps && ahead > 0;
            if (item.closed_ps > item.taken_ps) worst_abort_ps = std::max(worst_abort_ps, item.closed_ps - item.taken_ps);
        }
        if (item.close) {
            TB_CHECK(fin, "session %d: no FIN after the close", s);
            TB_CHECK(item.closed_ps <= item.taken_ps + close_bound_ps, "session %d: close reached CLOSED %.3f us "
                     "after its write response, bound %.0f us", s, closed_us, close_bound_ps / 1e6);
        } else {
            TB_CHECK(resets == 1 && after_reset == 0, "session %d: %u RSTs after the abort and %u frames of the "
                     "connection after its RST, expected one RST and none", s, resets, after_reset);
            TB_CHECK(item.clearing_ps && item.clearing_ps <= item.closed_ps, "session %d: no CLEARING event ahead of "
                     "CLOSED after the abort", s);
            TB_CHECK(item.closed_cause == 0, "session %d: CLOSED after the abort with cause %d, expected 0 (command)",
                     s, item.closed_cause);
            TB_CHECK(item.closed_ps <= item.taken_ps + abort_bound_ps, "session %d: abort reached CLOSED %.3f us "
                     "after its write response, bound %.0f us", s, closed_us, abort_bound_ps / 1e6);
            TB_CHECK(!reset || reset_end_ps <= item.closed_ps - kCorePeriodPs + rst_after_event_ps,
                     "session %d: the RST ends %.1f ns after the CLOSED event, at most 300 ns allowed", s,
                     (double(reset_end_ps) - double(item.closed_ps)) / 1000.0);
        }
        TB_CHECK(item.established_ps && syn, "session %d: the open written at CLOSED did not reach ESTABLISHED%s", s,
                 syn ? "" : " and sent no SYN");
        TB_CHECK(!item.established_ps || item.established_ps <= item.open_ps + open_bound_ps, "session %d: "
                 "ESTABLISHED %.3f us after the open, bound %.0f us", s, opened_us, open_bound_ps / 1e6);

        // Orders admitted before an abort may be lost with the connection
        if (!item.close)
            for (auto& entry : bench.orders)
                if (entry.session == s && entry.first_ps <= item.closed_ps) entry.lost_allowed = true;
        if (item.phase == 4) bench.unstable[s].push_back({item.command_ps, bench.now_ps + 2000000});
    }

    Report::get().note("%u aborts, %u of them behind data frames of their own session (%u of the %u placed in such a "
                       "frame), worst CLOSED %.3f us after the write response, bound %.0f us", aborts, with_frames,
                       placed_with_frames, placed, worst_abort_ps / 1e6, abort_bound_ps / 1e6);
    TB_CHECK(placed >= 4 && placed_with_frames * 2 >= placed, "only %u of %u aborts placed in a data frame of their "
             "own session met that frame in flight, so the premise was not reached", placed_with_frames, placed);

    // Stop the orders and let every session drain
    Report::get().note("%zu orders offered, settling", bench.orders.size());
    settle(bench, 2000, 10);
    end_test(bench);
}

}  // namespace

const std::vector<TestEntry>& conn_tests() {
    static std::vector<TestEntry> tests = {
        {"cmd-back-to-back", test_cmd_back_to_back},
        {"clear-with-order", test_clear_with_order},
        {"close-meets-ack", test_close_meets_ack},
        {"bad-length-reopen", test_bad_length_reopen},
        {"ack-beyond-gap", test_ack_beyond_gap},
        {"rst-two-held", test_rst_two_held},
        {"syn-ack-at-timeout", test_syn_ack_at_timeout},
        {"mac-reset-after-underrun", test_mac_reset_after_underrun},
        {"abort-under-traffic", test_abort_under_traffic},
    };
    return tests;
}
