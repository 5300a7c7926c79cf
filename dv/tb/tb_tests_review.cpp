// Cases of the plan review at the ports
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>
#include <cmath>

namespace {

constexpr u16 kSynRto = 0x0050, kRetries = 0x0054;
constexpr u32 kRetriesDefault = 0x00000835;
constexpr int kStateClosed = 0, kStateEstablished = 3;
constexpr int kTxSegments = 0, kTxBytes = 1, kRtoExpiries = 3, kAdmitted = 6, kRxSegments = 12, kRxDropped = 14, kRxMessages = 15;
constexpr int kRxUnmatched = 7;

u16 session_address(int session, u16 offset) { return u16(0x1000 + 64 * session + offset); }

unsigned events_of(Bench& bench, int session, size_t since) {
    unsigned count = 0;
    for (size_t i = since; i < bench.events.size(); i++) count += bench.events[i].session == session;
    return count;
}

// RSTs of a port from a log position on
unsigned resets_of(const EngineLog& log, size_t from, u16 port) {
    unsigned count = 0;
    for (size_t i = from; i < log.frames.size(); i++)
        if (is_tcp_of(log.frames[i], port) && (log.frames[i].parsed.tcp.flags & kTcpRst)) count++;
    return count;
}

// A venue message on an open session reaches the host, and the engine sends no RST for it
bool venue_message_taken(Bench& bench, const EngineLog& log, int session, const char* label) {
    const u16 port = bench.session_port(session);
    auto peer_open = [&] {
        Peer::Connection* current = bench.peer->current(session);
        return current && current->tcp->state == TcpEndpoint::kEstablished;
    };
    bench.run_until(peer_open, 10, "the peer's side of the connection");
    Peer::Connection* connection = bench.peer->current(session);
    if (!connection || connection->tcp->state != TcpEndpoint::kEstablished) {
        Report::get().fail("%s: the peer's connection of session %d is not established (state %d) 10 us after the "
                           "engine's, engine state %d", label, session, connection ? int(connection->tcp->state) : -1,
                           bench.session_state(session));
        return false;
    }
    u32 messages = counter(bench, session, kRxMessages);
    u32 unmatched = error_counter(bench, kRxUnmatched);
    size_t from = log.frames.size();
    bench.peer->send_unsolicited(session, 26);
    bench.run_until([&] { return counter(bench, session, kRxMessages) != messages; }, 10, "the venue message");
    bench.run_ns(2000);
    u32 delivered = counter(bench, session, kRxMessages) - messages;
    u32 counted = error_counter(bench, kRxUnmatched) - unmatched;
    unsigned resets = resets_of(log, from, port);
    Report::get().note("%s: venue message on session %d, RX_MESSAGES +%u, RX_UNMATCHED +%u, %u RSTs, state %d", label,
                       session, delivered, counted, resets, bench.session_state(session));
    TB_CHECK(delivered == 1 && counted == 0 && resets == 0,
             "%s: a venue message on ESTABLISHED session %d gave RX_MESSAGES +%u, RX_UNMATCHED +%u and %u RSTs, "
             "expected +1, +0 and none (the session's 4-tuple must match while it is open)", label, session,
             delivered, counted, resets);
    return delivered == 1 && counted == 0 && resets == 0;
}

// An open command to an ESTABLISHED session is ignored: no event, the state stays, and the session counters
// keep their values. The counters are cleared only by an open that the session's state allows.
void test_open_ignored_counters(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    SessionSettings settings;
    settings.cutoff = 0;
    if (!bench.open_session(0, settings)) return;
    const int indices[] = {kTxSegments, kTxBytes, kAdmitted, kRxSegments};
    const char* names[] = {"TX_SEGMENTS", "TX_BYTES", "ADMITTED", "RX_SEGMENTS"};
    for (int round = 0; round < 3; round++) {
        for (int i = 0; i < 8; i++) bench.push_order(1, 3, 32);
        settle(bench, 400, 3);
        u32 before[4], after[4];
        for (int k = 0; k < 4; k++) before[k] = counter(bench, 0, indices[k]);
        size_t since = bench.events.size();
        Report::get().note("round %d: CMD open written to ESTABLISHED session 0", round);
        bench.command(0, 1);
        bench.run_ns(3000);
        for (int k = 0; k < 4; k++) after[k] = counter(bench, 0, indices[k]);
        for (int k = 0; k < 4; k++) {
            Report::get().note("round %d: %s %u before the open command, %u after", round, names[k], before[k],
                               after[k]);
            TB_CHECK(before[k] > 0 && after[k] >= before[k],
                     "round %d: %s went from %u to %u at an open command that an ESTABLISHED session ignores", round,
                     names[k], before[k], after[k]);
        }
        unsigned seen = events_of(bench, 0, since);
        int state = bench.session_state(0);
        TB_CHECK(seen == 0 && state == kStateEstablished,
                 "round %d: the ignored open gave %u events and left state %d, expected none and ESTABLISHED", round,
                 seen, state);
    }
    settle(bench, 200, 3);
    end_test(bench);
}

// MIN_RTO is held as a floor in every case, also above MAX_RTO. Software that moves the RTO range up by
// writing MIN_RTO first passes through that setting. Round 0 writes MAX_RTO below MIN_RTO before the loss,
// round 1 while the timer of the lost segment runs. Each connection is fresh, so its RTO has no sample.
void test_rto_floor_above_ceiling(Bench& bench) {
    const u32 floor_ns = 40000, ceiling_ns = 20000, tolerance_ns = 1500;
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.tcp.ack_every_segment = true;
    setup_common(bench, 1, 1);
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    for (int round = 0; round < 2; round++) {
        SessionSettings settings;
        settings.cutoff = 0;
        settings.min_rto = floor_ns;
        settings.max_rto = 10000000;
        if (!bench.open_session(0, settings)) return;
        bench.queue_may_fill[0] = true;
        settle(bench, 200, 3);
        if (round == 0) {
            Report::get().note("round 0: MAX_RTO %u ns written below MIN_RTO %u ns before the loss", ceiling_ns,
                               floor_ns);
            bench.write(session_address(0, 0x30), ceiling_ns);
        }
        size_t from = log.frames.size();
        bench.to_peer.drop_next_data(0, 2);
        record_fault(bench, 0, "data lost at the venue");
        bench.push_order(1, 3, 32);
        bench.run_until([&] { return first_data_frame(log, from, port) != nullptr; }, 20, "the first data segment");
        const EngineFrame* original = first_data_frame(log, from, port);
        if (!original) return;
        u32 seq = original->parsed.tcp.seq;
        if (round == 1) {
            bench.run_ns(3000);
            Report::get().note("round 1: MAX_RTO %u ns written below MIN_RTO %u ns while the timer runs", ceiling_ns,
                               floor_ns);
            bench.write(session_address(0, 0x30), ceiling_ns);
        }
        bench.run_until([&] { return data_copies(log, from, port, seq).size() >= 3; }, 400, "two RTO resends");
        std::vector<const EngineFrame*> copies = data_copies(log, from, port, seq);
        if (copies.size() < 3) {
            Report::get().fail("round %d: the lost segment went %zu times in 400 us, expected 3", round,
                               copies.size());
            return;
        }
        double first = (double(copies[1]->start_ps) - double(copies[0]->start_ps)) / 1000.0;
        double second = (double(copies[2]->start_ps) - double(copies[1]->start_ps)) / 1000.0;
        Report::get().note("round %d: resends %.0f ns and %.0f ns after the previous copy, MIN_RTO %u ns, MAX_RTO %u "
                           "ns", round, first, second, floor_ns, ceiling_ns);
        TB_CHECK(first >= floor_ns - tolerance_ns && first <= floor_ns + tolerance_ns,
                 "round %d: first RTO %.0f ns, expected MIN_RTO %u ns, which holds as the floor above MAX_RTO %u ns",
                 round, first, floor_ns, ceiling_ns);
        TB_CHECK(second >= floor_ns - tolerance_ns && second <= floor_ns + tolerance_ns,
                 "round %d: second RTO %.0f ns, expected MIN_RTO %u ns, which holds as the floor above MAX_RTO %u ns",
                 round, second, floor_ns, ceiling_ns);
        settle(bench, 400, 3);
        size_t since = bench.events.size();
        bench.command(0, 2);
        bool closed = wait_event(bench, 0, kStateClosed, since, 400);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        TB_CHECK(closed, "round %d: the session did not close", round);
        if (!closed) return;
        settle(bench, 200, 3);
    }
    end_test(bench);
}

// A session whose last SYN times out either opens, when the SYN-ACK reached the engine before the timeout, or
// closes with cause 3. An opened session takes the venue's segments like any other, and a closed one opens again
// and does the same. The SYN-ACK is placed across the timeout as in syn-ack-at-timeout, and the last session
// gets no SYN-ACK at all.
void test_syn_timeout_reopen(Bench& bench) {
    const int placements = 30;
    const u32 syn_rto_ns = 3000;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, placements + 1, 1);
    bench.write(kRetries, 0x00000830u);
    bench.write(kSynRto, syn_rto_ns);
    EngineLog log;
    log.attach(bench);
    unsigned opened = 0, closed = 0, taken = 0, reopened = 0;
    std::vector<int> closed_sessions;

    for (int session = 0; session <= placements; session++) {
        bool silent = session == placements;
        double delay_ns = 2800 + 10.0 * session;
        bench.peer->config.syn_ack_delay_ps = silent ? 0 : u64(delay_ns * 1000);
        if (silent)
            bench.to_peer.drop_matching(session, [](const TcpSegment& segment) { return (segment.flags & kTcpSyn) != 0; },
                                        1);
        SessionSettings settings;
        settings.partition_base = u32(session);
        settings.partition_size = 1;
        settings.cutoff = 0;
        bench.write_session(session, settings);
        size_t since = bench.events.size();
        bench.command(session, 1);
        bench.run_until(
            [&] {
                const EventRecord* event = last_event(bench, session, since);
                return event && (event->state == kStateEstablished || event->state == kStateClosed);
            },
            20, "the outcome of the open");
        const EventRecord* event = last_event(bench, session, since);
        bench.run_ns(3000);
        bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps + 2000000});
        char label[80];
        if (!event) {
            Report::get().fail("session %d: no outcome of the open", session);
            continue;
        }
        if (event->state == kStateEstablished) {
            opened++;
            snprintf(label, sizeof label, "session %d, SYN-ACK %.0f ns after the SYN", session, delay_ns);
            taken += venue_message_taken(bench, log, session, label);
            continue;
        }
        closed++;
        Report::get().note("session %d: %s, closed with cause %d", session,
                           silent ? "no SYN-ACK" : "SYN-ACK placed late", event->cause);
        TB_CHECK(event->cause == 3, "session %d closed with cause %d, expected 3", session, event->cause);
        close_venue_side(bench.peer->current(session));
        closed_sessions.push_back(session);
    }
    bench.peer->config.syn_ack_delay_ps = 0;
    bench.to_peer.clear_matches();
    bench.write(kRetries, kRetriesDefault);
    bench.write(kSynRto, 1000000);
    settle(bench, 200, 5);

    // Open each closed session again
    for (int session : closed_sessions) {
        SessionSettings settings;
        settings.partition_base = u32(session);
        settings.partition_size = 1;
        settings.cutoff = 0;
        Report::get().note("session %d: opened again after its SYN timeout", session);
        if (!bench.open_session(session, settings, 50)) continue;
        char label[80];
        snprintf(label, sizeof label, "session %d, opened again", session);
        reopened += venue_message_taken(bench, log, session, label);
    }
    Report::get().note("%d placements and one silent open: %u opened (%u took a venue message), %u closed (%u took "
                       "a venue message once open again)", placements, opened, taken, closed, reopened);
    TB_CHECK(opened > 0 && closed > 0, "the sweep did not cross the SYN timeout: %u opened, %u closed", opened,
             closed);
    settle(bench, 200, 5);
    end_test(bench);
}

// Session commands behind a held response stream. Each kind of command below makes events that cannot leave, and
// after a fixed number of CMD writes the next one is held with every register write behind it. Once the stream
// moves, every write is answered in write order and every command is taken.
enum HeldKind { kHeldRefused, kHeldOpen, kHeldAbort, kHeldClose };

struct HeldRound {
    HeldKind kind;
    double gap_ns;
    unsigned fewest, most;
};

const char* held_name(HeldKind kind) {
    static const char* const names[] = {"open refused", "open", "abort", "close"};
    return names[kind];
}

// Final event of a session since a position in the event list
int final_state(Bench& bench, int session, size_t since, int* cause = nullptr) {
    const EventRecord* event = last_event(bench, session, since);
    if (cause) *cause = event ? event->cause : -1;
    return event ? event->state : -1;
}

SessionSettings held_settings(int session, bool partition) {
    SessionSettings settings;
    settings.partition_base = u32(session);
    settings.partition_size = partition ? 1 : 0;
    settings.cutoff = 0;
    return settings;
}

// Bring every session to CLOSED with the stream moving, aborting those left open
void close_all(Bench& bench, const std::vector<int>& sessions) {
    for (int session : sessions) {
        if (bench.session_state(session) == kStateClosed) continue;
        size_t since = bench.events.size();
        bench.command(session, 3);
        wait_event(bench, session, kStateClosed, since, 100);
        bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps + 2000000});
        close_venue_side(bench.peer->current(session));
    }
    settle(bench, 200, 3);
}

// Write one CMD per session with the stream held, then ARP_TIMEOUT, and check what is answered before and after
// the release
void held_round(Bench& bench, const HeldRound& round, const std::vector<int>& sessions, u32 arp_timeout) {
    const double hold_us = 20;
    const char* name = held_name(round.kind);
    const u32 command = round.kind == kHeldAbort ? 3 : (round.kind == kHeldClose ? 2 : 1);
    const int kStateClearing = 11;

    // Sessions CLOSED for an open, ESTABLISHED for an abort or a close
    for (int session : sessions) {
        if (round.kind == kHeldRefused || round.kind == kHeldOpen)
            bench.write_session(session, held_settings(session, round.kind == kHeldOpen));
        else if (!bench.open_session(session, held_settings(session, true)))
            return;
    }
    settle(bench, 200, 3);

    size_t since = bench.events.size();
    double saved = bench.response_backpressure;
    bench.response_backpressure = 1.0;
    bench.run_ns(500);
    Report::get().note("%s: m_rsp_tready held low, CMD %u written to %zu sessions %.0f ns apart, then ARP_TIMEOUT",
                       name, command, sessions.size(), round.gap_ns);
    std::vector<std::shared_ptr<Bench::AxiWrite>> writes;
    for (int session : sessions) {
        bench.unstable_since[session] = bench.now_ps;
        writes.push_back(bench.post_write(session_address(session, 0x3C), command));
        if (round.gap_ns > 0) bench.run_ns(round.gap_ns);
    }
    auto later = bench.post_write(0x005C, arp_timeout);
    auto answered = [&] {
        unsigned done = 0;
        while (done < writes.size() && writes[done]->done) done++;
        return done;
    };
    auto answered_any = [&] {
        unsigned done = 0;
        for (auto& item : writes) done += item->done;
        return done;
    };
    auto accepted = [&] {
        unsigned count = 0;
        for (auto& item : writes) count += item->accept_cycle != 0;
        return count;
    };

    // Count the writes answered, twice, while the stream is held, and read IP_CONFIG meanwhile
    bench.run_ns(hold_us * 500);
    unsigned first_count = answered();
    auto read = bench.post_read(0x0004);
    bench.run_ns(hold_us * 500);
    TB_CHECK(read->done && read->response == 0, "%s: a read of IP_CONFIG was %s while the CMD write was held", name,
             read->done ? "answered with an error" : "not answered");
    unsigned held = answered(), held_any = answered_any(), taken = accepted();
    Report::get().note("%s: CMD writes answered %u after %.0f us and %u after %.0f us of the held stream (%u in all, "
                       "%u accepted at the port), ARP_TIMEOUT write %s", name, first_count, hold_us / 2, held, hold_us,
                       held_any, taken,
                       later->done ? "answered" : (later->accept_cycle ? "accepted, not answered" : "not accepted"));
    TB_CHECK(held >= round.fewest && held <= round.most && held_any == held && first_count == held,
             "%s: %u CMD writes answered in order (%u in all, %u after %.0f us) with the response stream held, "
             "expected %u to %u", name, held, held_any, first_count, hold_us / 2, round.fewest, round.most);
    TB_CHECK(held < writes.size() && !later->done,
             "%s: the CMD write after the %u answered ones, or the ARP_TIMEOUT write behind it, was answered while the "
             "response stream was held", name, held);
    TB_CHECK(taken == held + 1 && later->accept_cycle == 0,
             "%s: %u CMD writes and %s ARP_TIMEOUT write accepted at the port with %u answered, expected the held one "
             "alone beyond them", name, taken, later->accept_cycle ? "the" : "no", held);

    // Release the stream: every write answered in write order
    bench.response_backpressure = saved;
    bench.run_until([&] { return answered_any() == writes.size() && later->done; }, 200, "every write answered");
    bool ordered = !writes.empty() && later->response_cycle > writes.back()->response_cycle;
    for (size_t i = 1; i < writes.size(); i++) ordered &= writes[i]->response_cycle > writes[i - 1]->response_cycle;
    unsigned errors = later->response != 0;
    for (auto& item : writes) errors += item->response != 0;
    Report::get().note("%s: stream released, %u of %zu CMD writes and the ARP_TIMEOUT write answered, %s, %u with an "
                       "error response", name, answered_any(), writes.size(),
                       ordered ? "in write order" : "out of write order", errors);
    TB_CHECK(answered_any() == writes.size() && later->done && ordered && errors == 0,
             "%s: after the release %u of %zu CMD writes answered, ARP_TIMEOUT %s, %s, %u error responses", name,
             answered_any(), writes.size(), later->done ? "answered" : "not answered",
             ordered ? "in write order" : "out of write order", errors);
    u32 read_back = bench.read(0x005C);
    TB_CHECK(read_back == arp_timeout, "%s: ARP_TIMEOUT reads %u after the held write of %u", name, read_back,
             arp_timeout);

    // Every command taken: each session reaches the outcome of its command
    const int target = round.kind == kHeldOpen ? kStateEstablished : kStateClosed;
    auto outcome = [&](int session) {
        int cause = -1;
        int state = final_state(bench, session, since, &cause);
        if (round.kind == kHeldRefused) return state == kStateClosed && cause == 9 && events_of(bench, session, since) == 1;
        if (round.kind == kHeldAbort) {
            bool clearing = false;
            for (size_t i = since; i < bench.events.size(); i++)
                clearing |= bench.events[i].session == session && bench.events[i].state == kStateClearing;
            return clearing && state == kStateClosed;
        }
        return state == target;
    };
    auto reached = [&] {
        unsigned done = 0;
        for (int session : sessions) done += outcome(session);
        return done;
    };
    bench.run_until([&] { return reached() == sessions.size(); }, 200, "the outcome of every command");
    bench.run_ns(2000);
    std::string missing;
    for (int session : sessions) {
        if (round.kind != kHeldOpen)
            bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps + 2000000});
        else
            bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps});
        if (!outcome(session))
            missing += " " + std::to_string(session) + " (state " + std::to_string(bench.session_state(session)) + ")";
    }
    Report::get().note("%s: %u of %zu sessions reached the outcome of their command%s%s", name, reached(),
                       sessions.size(), missing.empty() ? "" : ", not:", missing.c_str());
    TB_CHECK(reached() == sessions.size(), "%s: %u of %zu commands reached their outcome, not sessions%s", name,
             reached(), sessions.size(), missing.c_str());
    if (round.kind == kHeldAbort)
        for (int session : sessions) {
            close_venue_side(bench.peer->current(session));
        }
    if (round.kind != kHeldOpen) close_all(bench, sessions);
}

void held_rounds(Bench& bench, const std::vector<HeldRound>& rounds) {
    const int first = 8, count = 40;
    const u16 kTimeWait = 0x0058, kArpTimeout = 0x005C;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    bench.write(kTimeWait, 5000);
    settle(bench, 50, 3);
    u32 arp_timeout = bench.read(kArpTimeout);
    std::vector<int> sessions;
    for (int i = 0; i < count; i++) sessions.push_back(first + i);
    for (auto& round : rounds) {
        held_round(bench, round, sessions, ++arp_timeout);
        if (round.kind == kHeldOpen) close_all(bench, sessions);
    }
    end_test(bench);
}

// Refused opens make one event each, and opens and aborts two, the second once the SYN-ACK has been taken or the
// RST has left. Writes 3 us apart let each command make both before the next.
void test_cmd_responses_held(Bench& bench) {
    held_rounds(bench, {{kHeldRefused, 0, 24, 24}, {kHeldOpen, 3000, 14, 14}, {kHeldAbort, 3000, 14, 14}});
}

// A close makes up to five events (DRAINING, FIN_WAIT_1, FIN_WAIT_2, TIME_WAIT, CLOSED), all of them before the
// next write when the writes are 8 us apart with a TIME_WAIT of 5 us
void test_cmd_close_held(Bench& bench) {
    held_rounds(bench, {{kHeldClose, 8000, 8, 8}, {kHeldClose, 0, 8, 24}});
}

// Local rejects behind a held response stream. The interface lets at most eight of them wait, then stops the
// staging buffer, whose 128 rows fill with later messages, so s_ord_tready falls after at most 141 rejects.
void test_rejects_held_count(Bench& bench) {
    const int offered = 200;
    const u16 disabled_user = 500;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    bench.write_user(disabled_user, 0, 0, false);
    settle(bench, 50, 3);
    unsigned before = count_rejects(bench, 2);
    double saved = bench.response_backpressure, gap = bench.ingress_gap;
    bench.response_backpressure = 1.0;
    bench.ingress_gap = 0;
    size_t first = bench.orders.size();
    Report::get().note("m_rsp_tready held low, %d one-beat orders of a disabled user offered back to back", offered);
    for (int i = 0; i < offered; i++) bench.push_order(disabled_user, 3, 32);
    auto accepted = [&] {
        unsigned count = 0;
        for (size_t i = first; i < bench.orders.size(); i++) count += bench.orders[i].accepted;
        return count;
    };
    bench.run_ns(10000);
    unsigned early = accepted();
    bench.run_ns(10000);
    unsigned held = accepted();
    Report::get().note("orders accepted at the port: %u after 10 us, %u after 20 us of the held stream", early, held);
    TB_CHECK(held == early && held < unsigned(offered), "s_ord_tready kept taking orders with the response stream held "
             "(%u after 10 us, %u after 20 us)", early, held);
    TB_CHECK(held <= 141, "%u rejects accepted behind a held response stream, the interface allows at most 141", held);

    // Release the stream and take every reject
    bench.response_backpressure = saved;
    bench.ingress_gap = gap;
    bench.run_until([&] { return count_rejects(bench, 2) - before == unsigned(offered); }, 400, "every reject");
    unsigned rejected = count_rejects(bench, 2) - before;
    Report::get().note("stream released: %u of %d rejects (reason 2) delivered", rejected, offered);
    TB_CHECK(rejected == unsigned(offered), "%u of %d rejects delivered after the stream was released", rejected,
             offered);
    settle(bench, 100, 3);
    end_test(bench);
}

// The count of a session's segments between bk_rxp's queue and the end of the bk_trx pass must come back to zero
// across a connection's end, or a later last-SYN timeout never closes the session. Each round holds the response
// stream behind a venue message and queues the peer's RST with pure ACKs right behind it, so that some of them are
// matched before the session is cleared and end their pass near the clear. The session then opens again with no
// SYN retry while its SYN is lost, and must close with cause 3.
void test_syn_timeout_after_reset(Bench& bench) {
    const u32 syn_rto_ns = 3000;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    const u16 port = bench.session_port(0);
    SessionSettings settings;
    settings.cutoff = 0;
    unsigned behind = 0;
    for (int round = 0; round < 4; round++) {
        unsigned acks = 2 + 3 * unsigned(round);
        u32 unmatched = error_counter(bench, kRxUnmatched);
        if (!bench.open_session(0, settings)) return;
        settle(bench, 200, 3);
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection) return;

        // A venue message that cannot be delivered holds bk_trx, and the RST and pure ACKs queue behind it
        double saved = bench.response_backpressure;
        bench.response_backpressure = 1.0;
        size_t arrived = arrivals.frames.size();
        bench.peer->send_unsolicited(0, 26);
        bench.run_until(
            [&] {
                for (size_t i = arrived; i < arrivals.frames.size(); i++)
                    if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                        arrivals.frames[i].parsed.tcp.dest_port == port && !arrivals.frames[i].parsed.tcp.payload.empty())
                        return true;
                return false;
            },
            10, "the venue message");
        TcpSegment reset = peer_segment(bench, 0, Bytes());
        reset.flags = kTcpRst | kTcpAck;
        inject(bench, tcp_to_engine(reset));
        for (unsigned k = 0; k < acks; k++) {
            TcpSegment ack = peer_segment(bench, 0, Bytes());
            ack.ip_id = u16(0x7000 + k);
            inject(bench, tcp_to_engine(ack));
        }
        connection->tcp->state = TcpEndpoint::kClosed;
        connection->aborted = true;
        record_fault(bench, 0, "peer reset");
        size_t since = bench.events.size();
        bench.unstable_since[0] = bench.now_ps;
        bench.run_ns(1500);
        Report::get().note("round %d: venue message held, the peer's RST and %u pure ACKs queued behind it", round, acks);
        bench.response_backpressure = saved;
        bool closed = wait_event(bench, 0, kStateClosed, since, 50);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        TB_CHECK(closed, "round %d: the peer's RST did not close session 0", round);
        if (!closed) return;
        bench.run_ns(2000);
        // ACKs that matched nothing arrived after the clear, the others were matched before it
        unsigned late = error_counter(bench, kRxUnmatched) - unmatched;
        unsigned matched = acks > late ? acks - late : 0;
        behind += matched;
        Report::get().note("round %d: %u of %u pure ACKs matched the session before its clear, %u matched nothing",
                           round, matched, acks, late);

        // Open again with no SYN retry and the SYN lost
        bench.write(kRetries, 0x00000830u);
        bench.write(kSynRto, syn_rto_ns);
        bench.to_peer.drop_matching(0, [](const TcpSegment& segment) { return (segment.flags & kTcpSyn) != 0; }, 1);
        since = bench.events.size();
        u64 open_ps = bench.now_ps;
        bench.command(0, 1);
        bool gave_up = bench.run_until(
            [&] {
                const EventRecord* event = last_event(bench, 0, since);
                return event && event->state == kStateClosed;
            },
            30, "the SYN timeout");
        const EventRecord* event = last_event(bench, 0, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        Report::get().note("round %d: reopened, %s %.2f us after the open command (cause %d), state %d", round,
                           gave_up ? "closed" : "not closed", (double(bench.now_ps) - double(open_ps)) / 1e6,
                           event ? event->cause : -1, bench.session_state(0));
        TB_CHECK(gave_up && event && event->cause == 3,
                 "round %d: the reopened session did not close with cause 3 within 30 us of its open, with SYN_RTO "
                 "%u ns and no SYN retry (state %d)", round, syn_rto_ns, bench.session_state(0));
        bench.to_peer.clear_matches();
        bench.write(kRetries, kRetriesDefault);
        bench.write(kSynRto, 1000000);
        if (!gave_up) {
            size_t abort_since = bench.events.size();
            bench.command(0, 3);
            wait_event(bench, 0, kStateClosed, abort_since, 50);
            bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        }
        if (Peer::Connection* syn_side = bench.peer->current(0)) {
            if (syn_side->tcp->state != TcpEndpoint::kClosed) {
                syn_side->tcp->state = TcpEndpoint::kClosed;
                syn_side->aborted = true;
            }
        }
        settle(bench, 200, 3);
    }
    TB_CHECK(behind > 0, "no pure ACK behind the RST was matched before the clear, so the case was not reached");
    settle(bench, 200, 5);
    end_test(bench);
}

// A RST for a segment of no session is granted as a frame of session 0, which is only its channel. Session 0 is
// held in CLEARING here: it is aborted while orders of it wait in the staging buffer behind rejects that a held
// response stream keeps in the engine. The RST for a stranger's SYN must still go, because nothing in the
// interface makes it wait for the response stream or for session 0.
void test_stranger_rst_clearing(Bench& bench) {
    const u16 disabled_user = 500;
    const int kStateClearing = 11;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    bench.write_user(disabled_user, 0, 0, false);
    SessionSettings settings;
    settings.cutoff = 0;
    if (!bench.open_session(0, settings)) return;
    settle(bench, 200, 3);
    EngineLog log;
    log.attach(bench);
    double saved = bench.response_backpressure, gap = bench.ingress_gap;
    bench.response_backpressure = 1.0;
    bench.ingress_gap = 0;
    size_t first = bench.orders.size();
    for (int i = 0; i < 12; i++) bench.push_order(disabled_user, 3, 32);
    for (int i = 0; i < 3; i++) bench.push_order(1, 3, 32);
    bench.run_ns(2000);
    size_t since = bench.events.size();
    bench.command(0, 3);
    bench.run_ns(2000);
    int state = bench.session_state(0);
    Report::get().note("response stream held, 12 rejects and 3 orders of session 0 queued, session 0 aborted: state "
                       "%d", state);
    TB_CHECK(state == kStateClearing, "session 0 reads state %d after the abort, expected CLEARING while its orders "
             "wait", state);

    // A SYN of no session on an idle line
    TcpSegment syn = stranger_segment(6400, kTcpSyn, 0x31000000u, 0, 0, bench.random, 0x0A0101C1u);
    size_t from = log.frames.size();
    u32 unmatched = error_counter(bench, kRxUnmatched);
    u64 sent_ps = bench.now_ps;
    inject(bench, tcp_to_engine(syn));
    bench.run_until([&] { return !answers_to(log, from, syn).empty(); }, 5, "the RST for the stranger");
    auto answers = answers_to(log, from, syn);
    u32 counted = error_counter(bench, kRxUnmatched) - unmatched;
    Report::get().note("SYN of no session: %zu answers, the first %.3f us after the SYN was queued, RX_UNMATCHED +%u, "
                       "session 0 state %d", answers.size(),
                       answers.empty() ? -1.0 : (double(answers[0]->start_ps) - double(sent_ps)) / 1e6, counted,
                       bench.session_state(0));
    TB_CHECK(answers.size() == 1 && (answers[0]->parsed.tcp.flags & kTcpRst) && counted == 1,
             "a SYN of no session drew %zu RSTs within 5 us (RX_UNMATCHED +%u) while session 0 was in CLEARING "
             "behind a held response stream", answers.size(), counted);

    // A pure ACK of the venue at rcv_nxt while session 0 is in CLEARING
    const u16 port = bench.session_port(0);
    int before_ack = bench.session_state(0);
    u32 dropped = counter(bench, 0, kRxDropped);
    size_t ack_from = log.frames.size();
    TcpSegment ack = peer_segment(bench, 0, Bytes());
    ack.ip_id = 0x7100;
    inject(bench, tcp_to_engine(ack));
    bench.run_ns(3000);
    int after_ack = bench.session_state(0);
    u32 ack_dropped = counter(bench, 0, kRxDropped) - dropped;
    unsigned replies = 0;
    for (size_t i = ack_from; i < log.frames.size(); i++)
        replies += is_tcp_of(log.frames[i], port) && !(log.frames[i].parsed.tcp.flags & kTcpRst);
    Report::get().note("pure ACK at rcv_nxt in state %d: RX_DROPPED +%u, %u frames of session 0 other than a RST, "
                       "state %d after it", before_ack, ack_dropped, replies, after_ack);
    TB_CHECK(before_ack == kStateClearing && after_ack == kStateClearing,
             "session 0 read state %d before and %d after the pure ACK, expected CLEARING", before_ack, after_ack);
    TB_CHECK(ack_dropped == 1 && replies == 0, "a pure ACK at rcv_nxt in CLEARING gave RX_DROPPED +%u and %u answers, "
             "expected +1 and none", ack_dropped, replies);

    // Release the stream: session 0 closes and every order has its outcome
    bench.response_backpressure = saved;
    bench.ingress_gap = gap;
    bool closed = wait_event(bench, 0, kStateClosed, since, 200);
    bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
    // The abort rejects the orders of session 0 that wait behind the held rejects
    for (size_t i = first; i < bench.orders.size(); i++) bench.orders[i].allowed.insert(7);
    TB_CHECK(closed, "session 0 did not close once the response stream was released");
    bench.run_ns(2000);
    unsigned resets = resets_of(log, 0, port), others = 0;
    for (size_t i = ack_from; i < log.frames.size(); i++)
        others += is_tcp_of(log.frames[i], port) && !(log.frames[i].parsed.tcp.flags & kTcpRst);
    Report::get().note("session 0 closed: %u RSTs since the abort, %u other frames since the pure ACK", resets, others);
    TB_CHECK(resets == 1 && others == 0, "session 0 sent %u RSTs after its abort and %u other frames after the pure "
             "ACK in CLEARING, expected the abort's RST alone", resets, others);
    close_venue_side(bench.peer->current(0));
    settle(bench, 200, 3);
    end_test(bench);
}

// Pause the peer's reading of session 0 and send orders until its window is 0 and the engine's zero-window probe
// of one byte at the peer's RCV.NXT has gone. Sets first to the index of the first order, and fails without a probe.
bool close_window_to_probe(Bench& bench, EngineLog& log, Peer::Connection* connection, size_t& first) {
    first = bench.orders.size();
    const EngineFrame* probe =
        fill_window_to_probe(bench, log, bench.session_port(0), connection, 40, "a zero-window probe");
    if (!probe) return false;

    // Keep the probe's number, because the log may move while the line runs on
    u32 probe_seq = probe->parsed.tcp.seq;
    bench.run_ns(2000);
    Report::get().note("window closed at the peer, probe of one byte at %u sent", probe_seq);
    return true;
}

// Abort session 0 and find its RST, with the venue's RCV.NXT before the abort and whether the RST reset the venue
struct AbortReset {
    bool closed;
    const EngineFrame* rst;
    u32 expected;
    bool peer_reset;
};

AbortReset abort_session(Bench& bench, const EngineLog& log, u16 port, Peer::Connection* connection, size_t first) {
    size_t rst_from = log.frames.size(), since = bench.events.size();
    u32 expected = connection->tcp->rcv_nxt;
    bench.command(0, 3);
    bool closed = wait_event(bench, 0, kStateClosed, since, 100);
    release_orders(bench, 0, first);
    bench.run_ns(2000);
    const EngineFrame* rst = nullptr;
    for (size_t i = rst_from; i < log.frames.size() && !rst; i++)
        if (is_tcp_of(log.frames[i], port) && (log.frames[i].parsed.tcp.flags & kTcpRst)) rst = &log.frames[i];
    bool peer_reset = connection->tcp->state == TcpEndpoint::kClosed;
    Report::get().note("abort: %s, RST seq %u, the peer's RCV.NXT %u, the peer's connection %s", closed ? "CLOSED" :
                       "not closed", rst ? rst->parsed.tcp.seq : 0, expected, peer_reset ? "reset" : "still open");
    return {closed, rst, expected, peer_reset};
}

// Pure ACKs and the abort RST of a session whose peer window is 0 while the engine's zero-window probe byte is
// outstanding. The peer's RCV.NXT is the probe's byte, snd_nxt one beyond it. RFC 9293 section 3.10.7.4 accepts
// a segment of length 0 in a window of 0 only at SEG.SEQ = RCV.NXT, and a RST only there (RFC 5961 section 3),
// so a peer that applies the test drops the ACKs of its own data and ignores the RST.
void test_zero_window_ack_seq(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    const u16 port = bench.session_port(0);
    bench.peer->receive_buffer_of_session[0] = 1024;
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 20000;
    settings.max_rto = 80000;
    if (!bench.open_session(0, settings)) return;
    settle(bench, 200, 3);
    EngineLog log;
    log.attach(bench);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    size_t first = 0;
    if (!close_window_to_probe(bench, log, connection, first)) return;

    // Venue messages while the window stays closed: each is acknowledged by a pure ACK
    unsigned wrong = 0, acks = 0;
    for (int k = 0; k < 3; k++) {
        size_t ack_from = log.frames.size();
        bench.peer->send_unsolicited(0, 26);
        u32 end = connection->tcp->snd_nxt;
        const EngineFrame* ack = nullptr;
        bench.run_until(
            [&] {
                for (size_t i = ack_from; i < log.frames.size() && !ack; i++) {
                    const EngineFrame& frame = log.frames[i];
                    if (is_tcp_of(frame, port) && frame.parsed.tcp.payload.empty() &&
                        seq_ge(frame.parsed.tcp.ack, end) && !(frame.parsed.tcp.flags & (kTcpRst | kTcpFin | kTcpSyn)))
                        ack = &frame;
                }
                return ack != nullptr;
            },
            50, "the ACK of a venue message");
        if (!ack) continue;
        acks++;
        u32 expected = connection->tcp->rcv_nxt;
        wrong += ack->parsed.tcp.seq != expected;
        Report::get().note("venue message %d: pure ACK with seq %u, the peer's RCV.NXT is %u and its window %u", k,
                           ack->parsed.tcp.seq, expected, connection->tcp->advertised_window());
        bench.run_ns(3000);
    }
    TB_CHECK(acks == 3 && wrong == 0, "%u of %u pure ACKs sent to a peer with a window of 0 carried a sequence number "
             "other than its RCV.NXT, which RFC 9293 section 3.10.7.4 does not accept", wrong, acks);

    // Abort: the RST must reset the peer
    auto [closed, rst, expected, peer_reset] = abort_session(bench, log, port, connection, first);
    TB_CHECK(closed && rst && rst->parsed.tcp.seq == expected && peer_reset,
             "the abort RST carried seq %u while the peer's RCV.NXT was %u with a window of 0, and the peer's "
             "connection is %s", rst ? rst->parsed.tcp.seq : 0, expected, peer_reset ? "reset" : "still open");
    close_venue_side(connection);
    bench.peer->pause(0, false);
    settle(bench, 200, 3);
    end_test(bench);
}

// A duplicate ACK and the RST of a venue message of a forbidden length, while the peer's window is 0 and it has
// dropped the engine's zero-window probe byte. Both must carry the peer's RCV.NXT, which RFC 9293 section 3.10.7.4
// accepts in a window of 0, and the RST must reset the peer (RFC 5961 section 3).
void test_zero_window_dupack_rst(Bench& bench) {
    const u16 allowed = 200, sent = 208;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    u16 lengths[32];
    standard_profile(lengths);
    lengths[23] = allowed;
    bench.program_profile(1, lengths);
    const u16 port = bench.session_port(0);
    bench.peer->receive_buffer_of_session[0] = 1024;
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 20000;
    settings.max_rto = 80000;
    settings.receive_profile = 1;
    if (!bench.open_session(0, settings)) return;
    settle(bench, 200, 3);
    EngineLog log;
    log.attach(bench);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    size_t first = 0;
    if (!close_window_to_probe(bench, log, connection, first)) return;

    // Lose the first of four venue messages, each in a segment of its own, so that the other three draw
    // duplicate ACKs
    u32 gap_start = connection->tcp->snd_nxt;
    size_t dup_from = log.frames.size();
    bench.to_engine.drop_next_data(0, 1);
    for (int k = 0; k < 4; k++) {
        bench.peer->send_unsolicited(0, 26);
        bench.run_ns(300);
    }
    unsigned dups = 0, wrong = 0;
    bench.run_until(
        [&] {
            for (size_t i = dup_from; i < log.frames.size(); i++) {
                const EngineFrame& frame = log.frames[i];
                dup_from = i + 1;
                if (!is_tcp_of(frame, port) || !frame.parsed.tcp.payload.empty() ||
                    frame.parsed.tcp.flags != kTcpAck || frame.parsed.tcp.ack != gap_start)
                    continue;
                u32 expected = connection->tcp->rcv_nxt;
                dups++;
                wrong += frame.parsed.tcp.seq != expected;
                Report::get().note("duplicate ACK %u: seq %u, the peer's RCV.NXT is %u and its window %u", dups,
                                   frame.parsed.tcp.seq, expected, connection->tcp->advertised_window());
            }
            return dups >= 3;
        },
        50, "three duplicate ACKs");
    TB_CHECK(dups >= 3 && wrong == 0, "%u of %u duplicate ACKs sent to a peer with a window of 0 carried a sequence "
             "number other than its RCV.NXT", wrong, dups);
    bench.run_until([&] { return connection->tcp->snd_una == connection->tcp->snd_nxt; }, 400,
                    "the lost venue message to be resent and acknowledged");

    // Venue message of a forbidden length: the engine resets the session, and its RST must reset the peer
    Bytes bad(sent, 0);
    put16le(&bad[0], sent);
    bad[2] = 23;
    put64le(&bad[8], bench.random.next());
    for (size_t i = 16; i < bad.size(); i++) bad[i] = u8(bench.random.next());
    size_t rst_from = log.frames.size(), since = bench.events.size();
    bench.unstable_since[0] = bench.now_ps;
    u32 expected = connection->tcp->rcv_nxt;
    connection->tcp->send(bad);
    bool closed = wait_event(bench, 0, kStateClosed, since, 100);
    release_orders(bench, 0, first);
    const EventRecord* event = last_event(bench, 0, since);
    int cause = event ? event->cause : -1;
    bench.run_ns(2000);
    const EngineFrame* rst = nullptr;
    for (size_t i = rst_from; i < log.frames.size() && !rst; i++)
        if (is_tcp_of(log.frames[i], port) && (log.frames[i].parsed.tcp.flags & kTcpRst)) rst = &log.frames[i];
    bool peer_reset = connection->tcp->state == TcpEndpoint::kClosed;
    Report::get().note("bad length: %s with cause %d, RST seq %u, the peer's RCV.NXT %u, the peer's connection %s",
                       closed ? "CLOSED" : "not closed", cause, rst ? rst->parsed.tcp.seq : 0, expected,
                       peer_reset ? "reset" : "still open");
    TB_CHECK(closed && cause == 6 && rst && rst->parsed.tcp.seq == expected && peer_reset,
             "the RST of the bad length (cause %d) carried seq %u while the peer's RCV.NXT was %u with a window of 0, "
             "and the peer's connection is %s", cause, rst ? rst->parsed.tcp.seq : 0, expected,
             peer_reset ? "reset" : "still open");
    close_venue_side(connection);
    bench.peer->pause(0, false);
    settle(bench, 200, 3);
    end_test(bench);
}

// Open session 0 toward a venue with a receive buffer of 1,024 bytes and MIN_RTO 20 us and MAX_RTO 80 us, pause
// the venue's reading and queue 40 orders of 64 bytes, so that the venue's window closes. The orders from first
// on and the engine's frames from from on belong to the closed window.
Peer::Connection* close_venue_window(Bench& bench, EngineLog& log, size_t& first, size_t& from) {
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    bench.peer->receive_buffer_of_session[0] = 1024;
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 20000;
    settings.max_rto = 80000;
    if (!bench.open_session(0, settings)) return nullptr;
    settle(bench, 200, 3);
    log.attach(bench);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return nullptr;

    // Close the window and note it as a fault in both directions
    bench.peer->pause(0, true);
    mark_zero_window(bench);
    first = bench.orders.size();
    from = log.frames.size();
    for (int i = 0; i < 40; i++) bench.push_order(1, 0, 64);
    return connection;
}

// The abort RST of a session whose peer took the zero-window probe byte after a window update that never reached
// the engine. The venue's window closes, and the engine sees the window of 0 with every byte acknowledged. The
// window then opens while every segment of the venue toward the engine is lost, so the engine still sees a window
// of 0 when its probe goes one RTO later. The probe falls into the open window and the venue takes it, so its
// RCV.NXT is una + 1 while the engine sees only the probe byte beyond una. A RST at una then lies below the
// venue's window, and RFC 5961 section 3 has the venue drop it, while the RST at snd_nxt of the interface
// resets it.
void test_zero_window_probe_taken(Bench& bench) {
    const u16 port = bench.session_port(0);
    EngineLog log;
    size_t first = 0, from = 0;
    Peer::Connection* connection = close_venue_window(bench, log, first, from);
    if (!connection) return;

    // Let the engine see the closed window with every byte acknowledged, before any probe
    ArrivalLog arrivals;
    arrivals.attach(bench);
    bool shut = bench.run_until(
        [&] {
            if (connection->tcp->advertised_window() != 0) return false;
            for (const auto& entry : arrivals.frames)
                if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                    entry.parsed.tcp.window == 0 && entry.parsed.tcp.ack == connection->tcp->rcv_nxt)
                    return true;
            return false;
        },
        100, "the closed window at the engine");
    if (!shut) return;
    bench.run_ns(1000);
    u32 una = connection->tcp->rcv_nxt;
    for (size_t i = from; i < log.frames.size(); i++)
        if (is_tcp_of(log.frames[i], port) && log.frames[i].parsed.tcp.payload.size() == 1) {
            Report::get().fail("a probe went before the window update could be lost, so the case was not reached");
            return;
        }

    // Lose every segment of the venue, then open its window
    bench.to_engine.drop_matching(0, [](const TcpSegment&) { return true; }, 100000);
    record_fault(bench, 0, "segments of the venue lost");
    bench.peer->pause(0, false);
    bool taken = bench.run_until([&] { return connection->tcp->rcv_nxt == una + 1; }, 200,
                                 "the venue taking the probe byte");
    Report::get().note("venue window opened with its segments lost at RCV.NXT %u: the venue %s the probe byte, "
                       "RCV.NXT %u, window %u", una, taken ? "took" : "did not take", connection->tcp->rcv_nxt,
                       connection->tcp->advertised_window());
    TB_CHECK(taken, "the venue did not take a probe byte within 200 us of its window opening");
    if (!taken) {
        bench.to_engine.clear_matches();
        return;
    }

    // Abort: the RST must reset the peer
    auto [closed, rst, expected, peer_reset] = abort_session(bench, log, port, connection, first);
    TB_CHECK(closed && rst && rst->parsed.tcp.seq == expected && peer_reset,
             "the abort RST carried seq %u while the peer, which had taken the probe byte, had RCV.NXT %u, and the "
             "peer's connection is %s", rst ? rst->parsed.tcp.seq : 0, expected, peer_reset ? "reset" : "still open");
    bench.to_engine.clear_matches();
    bench.on_engine_receive = nullptr;
    close_venue_side(connection);
    settle(bench, 200, 3);
    end_test(bench);
}

// Open the venue's window of session 0 again and let the stream settle. A session that has left ESTABLISHED
// meanwhile loses its orders from first on, and the venue's side of it is closed as well.
void reopen_window(Bench& bench, Peer::Connection* connection, size_t first, int state) {
    bench.peer->pause(0, false);
    if (state != kStateEstablished) {
        release_orders(bench, 0, first);
        close_venue_side(connection);
    }
    settle(bench, 400, 5);
}

// A venue that keeps its window closed for a long time is probed again and again, and the session stays open
// however long the window stays 0 (RFC 9293 section 3.8.6.1). The window stays closed for 600 us with MIN_RTO
// 20 us and MAX_RTO 80 us, so every interval of 2 x MAX_RTO must hold a probe, and every probe is answered by the
// venue with a window of 0.
void test_zero_window_persist(Bench& bench) {
    const u64 closed_ps = 600000000, interval_ps = 160000000;
    const u16 port = bench.session_port(0);
    EngineLog log;
    size_t first = 0, from = 0;
    Peer::Connection* connection = close_venue_window(bench, log, first, from);
    if (!connection) return;
    size_t since = bench.events.size();

    // Wait for the window to close, then keep it closed
    bool shut = bench.run_until([&] { return connection->tcp->advertised_window() == 0; }, 100, "the closed window");
    if (!shut) return;
    u64 shut_ps = bench.now_ps;
    bench.run_ns(closed_ps / 1000);
    std::vector<u64> probes;
    for (size_t i = from; i < log.frames.size(); i++)
        if (is_tcp_of(log.frames[i], port) && log.frames[i].parsed.tcp.payload.size() == 1 &&
            log.frames[i].start_ps >= shut_ps)
            probes.push_back(log.frames[i].start_ps);
    u64 longest = 0, last = shut_ps;
    for (u64 at : probes) {
        longest = std::max(longest, at - last);
        last = at;
    }
    longest = std::max(longest, bench.now_ps - last);
    const EventRecord* event = last_event(bench, 0, since);
    int state = bench.session_state(0);
    Report::get().note("window closed for %.0f us: %zu probes, longest time without one %.1f us, RTO_EXPIRIES %u, "
                       "session state %d%s", closed_ps / 1e6, probes.size(), longest / 1e6,
                       counter(bench, 0, kRtoExpiries), state, event ? " (an event was reported)" : "");
    TB_CHECK(longest <= interval_ps, "the window stayed closed for %.0f us and the engine went %.1f us without a "
             "zero-window probe (%zu probes), more than 2 x MAX_RTO", closed_ps / 1e6, longest / 1e6, probes.size());
    TB_CHECK(state == kStateEstablished, "the session left ESTABLISHED (state %d) while the venue's window was closed",
             state);

    // Open the window: the stream completes
    reopen_window(bench, connection, first, state);
    end_test(bench);
}

// A due ACK of a session whose data goes next rides on that data. Sixteen sessions take short orders faster
// than the line sends them, and the venue answers every order, so many sessions have an ACK due and data waiting
// at once. A pure ACK that the session's own data frame follows on the line with the same ack field, its start
// less than 200 ns after the pure ACK's start, only takes line time from the orders.
void test_delack_rides_data(Bench& bench) {
    const int sessions = 16;
    const u64 pair_ps = 200000;
    quiet_venue(bench);
    setup_common(bench, sessions, 1);
    for (int s = 0; s < sessions; s++) {
        SessionSettings settings;
        settings.mss = 1460;
        settings.cutoff = 1000;
        settings.delack = 2000;
        settings.partition_base = u32(4 * s);
        settings.partition_size = 4;
        if (!bench.open_session(s, settings)) return;
        bench.queue_may_fill[s] = true;
    }
    settle(bench, 400, 5);
    EngineLog log;
    log.attach(bench);
    bench.ingress_gap = 0;
    u64 end_ps = bench.now_ps + 60000000, next_order_ps = bench.now_ps;
    unsigned pushed = 0;
    while (bench.now_ps < end_ps) {
        if (bench.now_ps >= next_order_ps) {
            int s = int(bench.random.below(sessions));
            bench.push_order(u16(1 + s), 0, 64);
            pushed++;
            next_order_ps = bench.now_ps + 10000 + bench.random.below(20000);
        }
        bench.step();
    }
    settle(bench, 1000, 5);

    // Pair each pure ACK with the next frame of its session
    unsigned pure = 0, data = 0, doubled = 0;
    for (size_t i = 0; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!frame.good || frame.parsed.kind != ParsedFrame::kTcp) continue;
        const auto& tcp = frame.parsed.tcp;
        if (!tcp.payload.empty()) {
            data++;
            continue;
        }
        if (tcp.flags != kTcpAck) continue;
        pure++;
        for (size_t j = i + 1; j < log.frames.size(); j++) {
            const EngineFrame& next = log.frames[j];
            if (!next.good || next.parsed.kind != ParsedFrame::kTcp || next.parsed.tcp.source_port != tcp.source_port)
                continue;
            if (!next.parsed.tcp.payload.empty() && next.parsed.tcp.ack == tcp.ack &&
                next.start_ps - frame.start_ps < pair_ps) {
                if (doubled < 5)
                    Report::get().note("port %u: pure ACK with ack %u at %.3f us, then the session's data with the same "
                                       "ack at %.3f us", tcp.source_port, tcp.ack, frame.start_ps / 1e6,
                                       next.start_ps / 1e6);
                doubled++;
            }
            break;
        }
    }
    Report::get().note("%u orders on %d sessions: %u data frames, %u pure ACKs, %u of them followed by their "
                       "session's data with the same ack within %.0f ns", pushed, sessions, data, pure, doubled,
                       pair_ps / 1000.0);
    TB_CHECK(data > 0 && pure > 0, "the load gave %u data frames and %u pure ACKs, so the case was not reached", data,
             pure);
    TB_CHECK(doubled == 0, "%u pure ACKs were followed within %.0f ns by their session's data frame with the same ack, "
             "which would have carried it", doubled, pair_ps / 1000.0);
    end_test(bench);
}

// A venue whose window stays 0 while it answers every zero-window probe keeps its session (RFC 9293 section
// 3.8.6.1). With MIN_RTO 20 us, MAX_RTO 80 us and the default limit of 8 expiries, the window stays closed for
// 1,500 us, long enough for about 18 expiries of the probe byte's timer.
void zero_window_answered(Bench& bench, unsigned limit) {
    const double closed_us = 1500;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    if (limit != 8) {
        bench.write(kRetries, (kRetriesDefault & ~0xFF00u) | (limit << 8));
        Report::get().note("RETRIES bits 15:8 at %u", limit);
    }
    const u16 port = bench.session_port(0);
    bench.peer->receive_buffer_of_session[0] = 1024;
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 20000;
    settings.max_rto = 80000;
    if (!bench.open_session(0, settings)) return;
    settle(bench, 200, 3);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    size_t first = 0;
    if (!close_window_to_probe(bench, log, connection, first)) return;
    size_t from = log.frames.size(), arrived_from = arrivals.frames.size();
    u32 expiries_before = counter(bench, 0, 3);

    // Keep the window closed and stop early if the session leaves ESTABLISHED
    double waited_us = 0;
    while (waited_us < closed_us && bench.session_state(0) == kStateEstablished) {
        bench.run_ns(10000);
        waited_us += 10;
    }
    unsigned probes = 0, answers = 0;
    for (size_t i = from; i < log.frames.size(); i++)
        probes += is_tcp_of(log.frames[i], port) && log.frames[i].parsed.tcp.payload.size() == 1;
    for (size_t i = arrived_from; i < arrivals.frames.size(); i++) {
        const ArrivalLog::Entry& entry = arrivals.frames[i];
        answers += entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                   entry.parsed.tcp.payload.empty() && entry.parsed.tcp.window == 0 &&
                   !(entry.parsed.tcp.flags & (kTcpRst | kTcpSyn | kTcpFin));
    }
    unsigned resets = resets_of(log, from, port);
    u32 expiries = counter(bench, 0, 3) - expiries_before;
    int state = bench.session_state(0);
    Report::get().note("window closed for %.0f us after the first probe: %u probes sent again, %u zero-window ACKs "
                       "from the venue, %u RTO expiries, %u RSTs, session state %d", waited_us, probes, answers,
                       expiries, resets, state);
    TB_CHECK(state == kStateEstablished && resets == 0,
             "the venue kept its window at 0 and answered with %u zero-window ACKs, and after %.0f us the engine "
             "sent %u RSTs and left ESTABLISHED (state %d) after %u RTO expiries", answers, waited_us, resets, state,
             expiries);
    TB_CHECK(probes > 0 && answers > 0, "the window stayed closed for %.0f us with %u probes sent again and %u "
             "zero-window ACKs, the case was not reached", waited_us, probes, answers);

    // Open the window: the stream completes
    reopen_window(bench, connection, first, state);
    if (limit != 8) bench.write(kRetries, kRetriesDefault);
    end_test(bench);
}

void test_zero_window_answered(Bench& bench) { zero_window_answered(bench, 8); }

// The same at a retry limit of 1. Only unanswered probes count toward the limit, so the expiry after an answered
// probe must not reset the session.
void test_zero_window_answered_limit1(Bench& bench) { zero_window_answered(bench, 1); }

// An end-of-day close of many sessions on a lossy line. Every session has orders in flight when its close is
// written, the closes follow back to back, and data segments are lost both ways, so RTOs rewind sessions around
// their FINs while the venues' FINs and ACKs of our FINs reach the receive path together. Every session must reach
// CLOSED, and no bound checker may fire.
void test_close_all_lossy(Bench& bench) {
    const int count = 32;
    const u16 kTimeWait = 0x0058;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, count, 1);
    bench.write(kTimeWait, 5000);
    std::vector<int> sessions;
    for (int s = 0; s < count; s++) {
        SessionSettings settings;
        settings.mss = 536;
        settings.cutoff = 0;
        settings.min_rto = 10000;
        settings.max_rto = 40000;
        settings.partition_base = u32(s);
        settings.partition_size = 1;
        if (!bench.open_session(s, settings)) return;
        sessions.push_back(s);
    }
    settle(bench, 200, 3);

    // Lose segments both ways, then give every session orders and close it at once
    for (FaultInjector* injector : {&bench.to_peer, &bench.to_engine}) {
        injector->plan.drop = 0.05;
        injector->plan.data_only = true;
        injector->plan.enabled = true;
    }
    size_t since = bench.events.size();
    for (int round = 0; round < 24; round++)
        for (int s = 0; s < count; s++) bench.push_order(u16(1 + s), 3, type_length(3));
    bench.run_ns(3000);
    Report::get().note("orders queued on %d sessions, CMD close written to each back to back, 5%% loss both ways",
                       count);
    for (int s : sessions) {
        bench.unstable_since[s] = bench.now_ps;
        bench.post_write(session_address(s, 0x3C), 2);
    }
    auto closed = [&] {
        unsigned done = 0;
        for (int s : sessions) done += final_state(bench, s, since) == kStateClosed;
        return done;
    };
    bench.run_until([&] { return closed() == sessions.size(); }, 3000, "every session closed");
    for (FaultInjector* injector : {&bench.to_peer, &bench.to_engine}) injector->plan.enabled = false;
    std::string open;
    for (int s : sessions) {
        bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps + 2000000});
        if (final_state(bench, s, since) != kStateClosed)
            open += " " + std::to_string(s) + " (state " + std::to_string(bench.session_state(s)) + ")";
    }
    Report::get().note("%u of %d sessions closed at %.1f us%s%s", closed(), count, bench.now_ps / 1e6,
                       open.empty() ? "" : ", not:", open.c_str());
    TB_CHECK(closed() == sessions.size(), "%u of %d sessions reached CLOSED 3 ms after the closes, not sessions%s",
             closed(), count, open.c_str());
    close_all(bench, sessions);
    end_test(bench);
}

// Sessions of the delayed-ACK order cases. The older ACK has the higher session number, so that the data
// pointer, which moves on from the frames of sessions 4 and 5 behind the jumbo frame, reaches the younger ACK's
// session first.
constexpr int kResender = 0, kJumbo = 1, kYounger = 2, kOlder = 3, kFiller = 4, kBehind = 5;

// One venue message and the first good frame of its session that acknowledges it
struct DueAck {
    int session = -1;
    u32 end = 0;
    u32 delack_ns = 0;
    u64 data_ps = 0, due_ps = 0;
    const EngineFrame* ack = nullptr;
};

// Two sessions with due delayed ACKs behind a jumbo frame of a third, with the logs of the line
struct JumboAcks {
    EngineLog log;
    ArrivalLog arrivals;
    size_t frames_from = 0, arrivals_from = 0;
    u64 jumbo_ps = 0;
    std::vector<u64> starts;

    // Open the six sessions with the younger ACK's DELACK and the older session's cutoff
    bool open(Bench& bench, u32 younger_delack_ns, u32 older_cutoff_ns) {
        bench.peer->config.tcp.mss = 9000;
        quiet_venue(bench);
        std::vector<SessionSettings> sessions(6);
        for (int s = 0; s < 6; s++) {
            sessions[s].cutoff = 0;
            sessions[s].partition_base = u32(4 * s);
            sessions[s].partition_size = 4;
        }
        sessions[kJumbo] = jumbo_session();
        sessions[kJumbo].cutoff = 2000;
        sessions[kJumbo].partition_base = 24;
        sessions[kYounger].delack = younger_delack_ns;
        sessions[kOlder].delack = 1000;
        sessions[kOlder].cutoff = older_cutoff_ns;
        if (!open_quiet(bench, sessions, 1, nullptr, 400, 5)) return false;
        for (int s = 0; s < 6; s++) bench.queue_may_fill[s] = true;
        log.attach(bench);
        arrivals.attach(bench);
        return true;
    }

    // Hold the venue's answers, start 8,960 bytes of the jumbo session on the line and fill the slot behind them
    bool start_jumbo(Bench& bench) {
        frames_from = log.frames.size();
        arrivals_from = arrivals.frames.size();
        for (int s = 1; s < 6; s++) bench.peer->pause(s, true);
        bench.ingress_gap = 0;
        for (int i = 0; i < 35; i++) bench.push_order(u16(1 + kJumbo), 2, 256);
        if (!in_long_frame(bench, jumbo_ps, 100, 50)) return false;
        bench.push_order(u16(1 + kFiller), 0, 64);
        starts.clear();
        bench.phy_rx.on_start = [this](u64 start_ps, u64) { starts.push_back(start_ps); };
        return true;
    }

    // Send a venue message to a session, to be resolved once the round is over
    DueAck message(Bench& bench, int session) {
        DueAck due;
        due.session = session;
        due.delack_ns = bench.settings[session].delack;
        Peer::Connection* connection = bench.peer->current(session);
        if (!connection) return due;
        bench.peer->send_unsolicited(session, 26);
        due.end = connection->tcp->snd_nxt + u32(connection->tcp->unsent());
        return due;
    }

    const EngineFrame* ack_of(const Bench& bench, const DueAck& due) const {
        return acknowledging(log, frames_from, bench.session_port(due.session), due.end);
    }

    // Find the arrival of the message's last byte, its deadline and its ACK
    void resolve(const Bench& bench, DueAck& due) const {
        u16 port = bench.session_port(due.session);
        for (size_t i = arrivals_from; i < arrivals.frames.size(); i++) {
            const auto& entry = arrivals.frames[i];
            if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                !entry.parsed.tcp.payload.empty() && seq_ge(entry.parsed.tcp.seq + u32(entry.parsed.tcp.payload.size()), due.end)) {
                due.data_ps = entry.last_byte_ps;
                break;
            }
        }
        due.due_ps = due.data_ps + u64(due.delack_ns) * 1000;
        due.ack = ack_of(bench, due);
    }

    // The jumbo frame of this round, or nullptr
    const EngineFrame* jumbo(const Bench& bench) const {
        for (size_t i = frames_from; i < log.frames.size(); i++)
            if (log.frames[i].start_ps == jumbo_ps && is_tcp_of(log.frames[i], bench.session_port(kJumbo)) &&
                log.frames[i].parsed.tcp.payload.size() >= 8960)
                return &log.frames[i];
        return nullptr;
    }

    // Release the venue and let the line settle
    void end_round(Bench& bench) {
        bench.phy_rx.on_start = nullptr;
        for (int s = 0; s < 6; s++) bench.peer->pause(s, false);
        bench.ingress_gap = 0.2;
        settle(bench, 400, 5);
    }
};

// Judge the order and the bound of one round's two ACKs, and tell whether both rode on their sessions' data
bool judge_due_acks(const JumboAcks& scene, const char* label, const DueAck& older, const DueAck& younger,
                    bool bound_younger) {
    TB_CHECK(older.ack && younger.ack, "%s: ACK of the older session %s, of the younger %s", label,
             older.ack ? "seen" : "missing", younger.ack ? "seen" : "missing");
    if (!older.ack || !younger.ack || !older.data_ps || !younger.data_ps) return false;
    u64 older_bound_ps = delack_bound_ps(scene.log, scene.frames_from, older.due_ps);
    u64 younger_bound_ps = delack_bound_ps(scene.log, scene.frames_from, younger.due_ps);
    Report::get().note("%s: older ACK due at %.3f us, sent at %.3f us (%+.1f ns from its bound) on %zu data bytes, "
                       "the younger due %.1f ns later, sent at %.3f us (%+.1f ns from its bound) on %zu data bytes",
                       label, older.due_ps / 1e6, older.ack->start_ps / 1e6,
                       (double(older.ack->start_ps) - double(older_bound_ps)) / 1000.0,
                       older.ack->parsed.tcp.payload.size(), (double(younger.due_ps) - double(older.due_ps)) / 1000.0,
                       younger.ack->start_ps / 1e6, (double(younger.ack->start_ps) - double(younger_bound_ps)) / 1000.0,
                       younger.ack->parsed.tcp.payload.size());
    TB_CHECK(older.ack->start_ps < younger.ack->start_ps, "%s: the ACK that fell due %.1f ns later started %.1f ns "
             "before the older one", label, (double(younger.due_ps) - double(older.due_ps)) / 1000.0,
             (double(older.ack->start_ps) - double(younger.ack->start_ps)) / 1000.0);
    TB_CHECK(older.ack->start_ps <= older_bound_ps, "%s: the older ACK started %.1f ns past its bound, %.3f us after "
             "its deadline", label, (double(older.ack->start_ps) - double(older_bound_ps)) / 1000.0,
             (double(older.ack->start_ps) - double(older.due_ps)) / 1e6);
    if (bound_younger)
        TB_CHECK(younger.ack->start_ps <= younger_bound_ps, "%s: the younger ACK started %.1f ns past its bound, "
                 "%.3f us after its deadline", label, (double(younger.ack->start_ps) - double(younger_bound_ps)) / 1000.0,
                 (double(younger.ack->start_ps) - double(younger.due_ps)) / 1e6);
    return !older.ack->parsed.tcp.payload.empty() && !younger.ack->parsed.tcp.payload.empty();
}

// Two sessions whose delayed ACKs fall due 250 to 650 ns apart while a 9,018-byte frame of a third session is on
// the line, each with a short order waiting. The ACKs must leave in the order they fell due, each within the
// delayed-ACK bound. An order by the data pointer alone, as with ages that are missing or tied, sends the younger
// ACK first. In the first four rounds both ACKs are due for over 0.8 us when the slot behind the jumbo frame
// frees, so ages saturated at 7 ticks as before the fix of R-84 tie there too.
void test_delack_jumbo_order(Bench& bench) {
    JumboAcks scene;
    if (!scene.open(bench, 1000, 0)) return;
    struct Placement {
        double older_ns, gap_ns;
    };
    const Placement placements[] = {{0, 250}, {0, 450}, {0, 650}, {400, 250}, {400, 650}, {800, 350}};
    unsigned rounds = 0, reached = 0;
    for (const Placement& placement : placements) {
        char label[80];
        std::snprintf(label, sizeof label, "round %u, ACKs %.0f ns apart", rounds, placement.gap_ns);
        if (!scene.start_jumbo(bench)) break;
        rounds++;

        // Give both sessions a message, then an order each while the slot is full
        bench.run_ns(placement.older_ns);
        DueAck older = scene.message(bench, kOlder);
        bench.run_ns(placement.gap_ns);
        DueAck younger = scene.message(bench, kYounger);
        bench.push_order(u16(1 + kOlder), 0, 64);
        bench.push_order(u16(1 + kYounger), 0, 64);
        bench.run_until([&] { return scene.ack_of(bench, older) && scene.ack_of(bench, younger); }, 20,
                        "both delayed ACKs");
        scene.resolve(bench, older);
        scene.resolve(bench, younger);

        // Check the premise, then the order and the bounds
        const EngineFrame* jumbo = scene.jumbo(bench);
        u64 jumbo_end_ps = jumbo ? frame_end_ps(*jumbo) : 0;
        bool under = jumbo && older.data_ps && younger.data_ps && older.due_ps > jumbo->start_ps &&
                     younger.due_ps + 200000 < jumbo_end_ps && younger.due_ps >= older.due_ps + 200000;
        if (jumbo)
            Report::get().note("%s: jumbo frame from %.3f to %.3f us", label, jumbo->start_ps / 1e6, jumbo_end_ps / 1e6);
        bool on_data = judge_due_acks(scene, label, older, younger, true);
        reached += under && on_data;
        scene.end_round(bench);
    }
    judge_sweep("delack-jumbo-order", rounds, reached, unsigned(sizeof placements / sizeof placements[0]),
                "both ACKs due at least 200 ns apart under the jumbo frame and carried by data");
    end_test(bench);
}

// The older due ACK rides on its session's 1,440-byte frame, which follows the jumbo frame and its filler, and the
// third duplicate ACK of session 0 is sent 250 to 370 ns into that carrier, so the fast retransmit aborts it. The
// younger ACK falls due while the carrier is on the line, at least 120 ns before the abort, with its order
// waiting behind another session's frame. The older ACK must still leave first, within the delayed-ACK bound. An
// abort that sends the ACK to the back of the order, as the age set to 0 at the grant did before the fix of R-85,
// makes the younger ACK older by at least a tick and sends it first.
void test_delack_aborted_carrier(Bench& bench) {
    JumboAcks scene;
    if (!scene.open(bench, 100, 300)) return;
    const u16 resender_port = bench.session_port(kResender);
    PeerAck peer_ack;
    peer_ack.follow(scene.arrivals, resender_port);
    bench.push_order(u16(1 + kResender), 3, 32);
    settle(bench, 400, 5);
    const double offsets_ns[] = {250, 310, 370, 280, 340};
    unsigned rounds = 0, reached = 0;
    for (double offset_ns : offsets_ns) {
        char label[64];
        std::snprintf(label, sizeof label, "round %u, abort %.0f ns into the carrier", rounds, offset_ns);
        u16 id = u16(0xE000 + 3 * rounds);
        DuplicateAcks dup = inject_two_duplicate_acks(bench, peer_ack, id);
        if (!scene.start_jumbo(bench)) break;
        rounds++;

        // Queue the older session's carrier and the frame that takes the slot behind it
        DueAck older = scene.message(bench, kOlder);
        for (int i = 0; i < 5; i++) bench.push_order(u16(1 + kOlder), 2, 256);
        for (int i = 0; i < 4; i++) bench.push_order(u16(1 + kOlder), 4, 40);
        bench.push_order(u16(1 + kBehind), 0, 64);

        // At the carrier's start, send the younger session's message and order, then the third duplicate ACK
        u64 carrier_after_ps = scene.jumbo_ps + line_ps(9018) + 20000;
        bench.run_until([&] { return !scene.starts.empty() && scene.starts.back() > carrier_after_ps; }, 10,
                        "the start of the older session's carrier");
        u64 carrier_ps = scene.starts.empty() ? 0 : scene.starts.back();
        DueAck younger = scene.message(bench, kYounger);
        bench.push_order(u16(1 + kYounger), 0, 64);
        while (bench.now_ps < carrier_ps + u64(offset_ns * 1000)) bench.step();
        inject(bench, dup.frames[2]);

        // Wait for both ACKs and the resend
        bench.run_until([&] { return scene.ack_of(bench, older) && scene.ack_of(bench, younger); }, 30,
                        "both delayed ACKs");
        scene.resolve(bench, older);
        scene.resolve(bench, younger);
        u64 trigger_ps = 0;
        for (size_t i = scene.arrivals_from; i < scene.arrivals.frames.size(); i++)
            if (scene.arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                scene.arrivals.frames[i].parsed.tcp.ip_id == u16(id + 2))
                trigger_ps = scene.arrivals.frames[i].last_byte_ps;
        const EngineFrame* resend = nullptr;
        for (size_t i = scene.frames_from; i < scene.log.frames.size() && !resend; i++)
            if (is_tcp_data(scene.log.frames[i], resender_port, dup.una) && scene.log.frames[i].start_ps > trigger_ps)
                resend = &scene.log.frames[i];
        const EngineFrame* carrier = nullptr;
        for (size_t i = scene.frames_from; i < scene.log.frames.size(); i++)
            if (scene.log.frames[i].start_ps == carrier_ps) carrier = &scene.log.frames[i];
        bench.peer->hold_acks(kResender, false);

        // Check that the resend cut the older ACK's carrier and that the younger ACK fell due a tick before it.
        // A cut frame no longer parses, so its source port is read from the bytes behind a 20-byte IP header.
        bool cut = carrier && carrier->poisoned && carrier->bytes.size() >= 36 &&
                   get16be(&carrier->bytes[34]) == bench.session_port(kOlder);
        bool placed = trigger_ps && younger.data_ps && older.data_ps && younger.due_ps > carrier_ps &&
                      younger.due_ps + 120000 <= trigger_ps && older.due_ps + 200000 <= carrier_ps;
        Report::get().note("%s: carrier at %.3f us %s, third duplicate ACK's last byte %.1f ns into it, resend %.1f "
                           "ns after that, younger ACK due %.1f ns before it", label, carrier_ps / 1e6,
                           !carrier ? "not seen" : cut ? "cut with a poisoned FCS" : "not cut",
                           (double(trigger_ps) - double(carrier_ps)) / 1000.0,
                           resend ? (double(resend->start_ps) - double(trigger_ps)) / 1000.0 : -1.0,
                           (double(trigger_ps) - double(younger.due_ps)) / 1000.0);
        TB_CHECK(resend, "%s: the fast retransmit of session 0 from %u was not seen", label, dup.una);
        bool on_data = judge_due_acks(scene, label, older, younger, false);
        reached += cut && placed && on_data;
        scene.end_round(bench);
    }
    judge_sweep("delack-aborted-carrier", rounds, reached, 3,
                "the older ACK's carrier cut by the resend, the younger ACK due a tick before, both carried by data");
    end_test(bench);
}

// The deadline of one venue message on an idle line, moved by one core cycle per round on average over 16
// rounds. Every round starts at the same phase of both clocks and of the nanosecond clock, so only DELACK moves
// the deadline. The ACK must start after the deadline and within the delayed-ACK bound, never earlier for a later
// deadline, and the 16 delays from the deadline may spread over no more than the 4 to 11 cycles of the fire after
// the cycle that reaches the deadline, one cycle for the deadline's place in that cycle and two MAC cycles for the
// way to the line. A compare that skips a group turn at some phases widens the spread by eight cycles.
void test_delack_deadline_sweep(Bench& bench) {
    const u32 base_ns = 2000;
    const u64 spacing_ps = kCorePeriodPs * 23 * kMacPeriodPs;
    const u64 spread_ps = 8 * kCorePeriodPs + 2 * kMacPeriodPs;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    SessionSettings settings;
    settings.delack = base_ns;
    if (!bench.open_session(0, settings)) return;
    settle(bench, 200, 5);
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    bench.peer->pause(0, true);

    // Start every venue frame in lane 0 and take the responses at once, so that each round repeats the last
    const double lane4 = bench.lane4_probability, backpressure = bench.response_backpressure;
    bench.lane4_probability = 0;
    bench.response_backpressure = 0;

    struct Place {
        u32 delack_ns;
        u64 at_ps, data_ps, due_ps, bound_ps, ack_ps;
        bool on_data;
    };
    std::vector<Place> places;
    u64 first_ps = bench.now_ps + kCorePeriodPs * kMacPeriodPs;
    for (int k = 0; k < 16; k++) {
        Place place{base_ns + u32(std::lround(k * 40.0 / 23.0)), first_ps + u64(k) * spacing_ps, 0, 0, 0, 0, false};
        bench.write(session_address(0, 0x34), place.delack_ns);
        bench.settings[0].delack = place.delack_ns;
        while (bench.now_ps < place.at_ps) bench.step();
        size_t from = log.frames.size(), arrived = arrivals.frames.size();
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection || bench.now_ps != place.at_ps) {
            Report::get().fail("round %d: the round could not start at %.3f us", k, place.at_ps / 1e6);
            break;
        }
        bench.peer->send_unsolicited(0, 26);
        u32 end = connection->tcp->snd_nxt + u32(connection->tcp->unsent());
        bench.run_until([&] { return acknowledging(log, from, port, end) != nullptr; }, 20, "the delayed ACK");
        if (const EngineFrame* ack = acknowledging(log, from, port, end)) {
            place.ack_ps = ack->start_ps;
            place.on_data = !ack->parsed.tcp.payload.empty();
        }
        place.data_ps = venue_data_ps(arrivals, arrived, port);
        place.due_ps = place.data_ps + u64(place.delack_ns) * 1000;
        place.bound_ps = delack_bound_ps(log, from, place.due_ps);
        places.push_back(place);
        Report::get().note("round %d: DELACK %u ns, last byte %.3f ns into the round, ACK %.3f ns after the deadline%s",
                           k, place.delack_ns, (double(place.data_ps) - double(place.at_ps)) / 1000.0,
                           (double(place.ack_ps) - double(place.due_ps)) / 1000.0, place.on_data ? " on data" : "");
    }

    // Judge each round, then the spread
    i64 low = 0, high = 0;
    unsigned aligned = 0;
    for (size_t k = 0; k < places.size(); k++) {
        const Place& place = places[k];
        TB_CHECK(place.ack_ps && place.data_ps, "round %zu: DELACK %u ns, the venue message %s, its ACK %s", k,
                 place.delack_ns, place.data_ps ? "arrived" : "was not seen", place.ack_ps ? "seen" : "missing");
        if (!place.ack_ps || !place.data_ps) continue;
        i64 delay = i64(place.ack_ps) - i64(place.due_ps);
        aligned += place.data_ps - place.at_ps == places[0].data_ps - places[0].at_ps;
        if (k == 0 || delay < low) low = delay;
        if (k == 0 || delay > high) high = delay;
        TB_CHECK(delay > 0, "round %zu: the ACK started %.3f ns before DELACK (%u ns) had run from the venue "
                 "message's last byte", k, -delay / 1000.0, place.delack_ns);
        TB_CHECK(place.ack_ps <= place.bound_ps, "round %zu: the ACK started %.3f ns after its deadline, %.1f ns past "
                 "the bound", k, delay / 1000.0, (double(place.ack_ps) - double(place.bound_ps)) / 1000.0);
        const Place& before = places[k > 0 ? k - 1 : 0];
        if (k > 0 && before.ack_ps)
            TB_CHECK(place.ack_ps - place.at_ps >= before.ack_ps - before.at_ps, "round %zu: DELACK %u ns sent the "
                     "ACK %.3f ns into the round, earlier than %.3f ns at %u ns", k, place.delack_ns,
                     (place.ack_ps - place.at_ps) / 1000.0, (before.ack_ps - before.at_ps) / 1000.0, before.delack_ns);
    }
    Report::get().note("%zu deadlines over %u ns of DELACK: ACK %.3f to %.3f ns after the deadline, spread %.3f ns, "
                       "%.3f ns allowed", places.size(), places.empty() ? 0 : places.back().delack_ns - base_ns,
                       low / 1000.0, high / 1000.0, (high - low) / 1000.0, spread_ps / 1000.0);
    TB_CHECK(u64(high - low) <= spread_ps, "the ACK's delay from its deadline spread over %.3f ns across 16 core "
             "cycles of deadline, %.3f ns allowed", (high - low) / 1000.0, spread_ps / 1000.0);
    judge_sweep("delack-deadline-sweep", unsigned(places.size()), aligned, 16,
                "the venue message's last byte at the same place in its round");
    bench.lane4_probability = lane4;
    bench.response_backpressure = backpressure;
    bench.peer->pause(0, false);
    settle(bench, 200, 5);
    end_test(bench);
}

}  // namespace

const std::vector<TestEntry>& review_tests() {
    static std::vector<TestEntry> tests = {
        {"open-ignored-counters", test_open_ignored_counters},
        {"rto-floor-above-ceiling", test_rto_floor_above_ceiling},
        {"syn-timeout-reopen", test_syn_timeout_reopen},
        {"cmd-responses-held", test_cmd_responses_held},
        {"cmd-close-held", test_cmd_close_held},
        {"rejects-held-count", test_rejects_held_count},
        {"syn-timeout-after-reset", test_syn_timeout_after_reset},
        {"stranger-rst-clearing", test_stranger_rst_clearing},
        {"zero-window-ack-seq", test_zero_window_ack_seq},
        {"zero-window-dupack-rst", test_zero_window_dupack_rst},
        {"zero-window-probe-taken-abort", test_zero_window_probe_taken},
        {"zero-window-persist", test_zero_window_persist},
        {"delack-rides-data", test_delack_rides_data},
        {"zero-window-answered", test_zero_window_answered},
        {"zero-window-answered-limit1", test_zero_window_answered_limit1},
        {"close-all-lossy", test_close_all_lossy},
        {"delack-jumbo-order", test_delack_jumbo_order},
        {"delack-aborted-carrier", test_delack_aborted_carrier},
        {"delack-deadline-sweep", test_delack_deadline_sweep},
    };
    return tests;
}
