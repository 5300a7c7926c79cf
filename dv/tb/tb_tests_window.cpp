// Segments without data while the venue's window is closed
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>

namespace {

constexpr u32 kCtrlKeepalive = 4;
constexpr u16 kRetries = 0x0054;
constexpr u32 kRetriesDefault = 0x00000835;
constexpr int kStateClosed = 0;
constexpr int kCauseRto = 4, kCauseBadLength = 6;
constexpr int kRetransmits = 2, kRtoExpiries = 3, kRxDropped = 14;
constexpr int kRspBadLength = 14;
constexpr u32 kPeerBuffer = 1024;
constexpr u16 kUnknownWindow = 0xFFFF;

// A segment may carry the state of any moment this long before its start: the receive path, the scheduler and
// the MAC lie between a change at the port and the header of the next segment
constexpr u64 kLagPs = 1000000;

// Sequence number of every engine segment without data, against the state seen at the ports. snd_nxt is the
// end of the highest byte sent, una the highest ACK and the window the last one that reached the engine. The
// expected number is snd_nxt, or una while the window is 0 and only the probe byte lies beyond una.
struct SeqRule {
    struct Sent {
        u64 time_ps;
        u32 snd_nxt;
    };
    struct Taken {
        u64 time_ps;
        u32 una;
        u16 window;
    };
    struct State {
        u32 una, snd_nxt;
        u16 window;
    };
    struct Checked {
        u64 start_ps;
        u32 seq, ack;
        u8 flags;
        bool matched, probing, keepalive, unsure;
        State state;
    };
    u16 port = 0;
    bool keepalive = false;
    std::vector<Sent> sent;
    std::vector<Taken> taken;
    std::vector<Checked> checks;
    unsigned wrong = 0, at_una = 0, keepalives = 0, unsure = 0;

    static bool probing(const State& state) { return state.window == 0 && state.snd_nxt - state.una == 1; }
    static u32 expected(const State& state) { return probing(state) ? state.una : state.snd_nxt; }

    // State in force at a time, from the last send and the last arrival at or before it
    State at(u64 time_ps) const {
        State state{0, 0, kUnknownWindow};
        for (const Sent& item : sent)
            if (item.time_ps <= time_ps) state.snd_nxt = item.snd_nxt;
        state.una = sent.empty() ? 0 : sent.front().snd_nxt - 1;
        for (const Taken& item : taken)
            if (item.time_ps <= time_ps) state.una = item.una, state.window = item.window;
        return state;
    }
    State now() const { return at(~0ull); }
    bool probing_now() const { return !sent.empty() && probing(now()); }

    void engine_frame(const EngineFrame& frame) {
        if (!is_tcp_of(frame, port)) return;
        const TcpSegment& tcp = frame.parsed.tcp;
        if (tcp.flags & kTcpSyn) {
            sent.clear();
            taken.clear();
            sent.push_back({frame.start_ps, tcp.seq + 1});
            return;
        }
        if (sent.empty()) return;
        u32 length = u32(tcp.payload.size()) + ((tcp.flags & kTcpFin) ? 1 : 0);
        if (length) {
            u32 end = tcp.seq + length;
            if (seq_gt(end, sent.back().snd_nxt)) sent.push_back({frame.start_ps, end});
            return;
        }
        check(frame);
    }

    void venue_frame(const ArrivalLog::Entry& entry) {
        if (!entry.good || entry.parsed.kind != ParsedFrame::kTcp || entry.parsed.tcp.dest_port != port) return;
        const TcpSegment& tcp = entry.parsed.tcp;
        if (sent.empty() || (tcp.flags & kTcpRst) || !(tcp.flags & kTcpAck)) return;
        State state = now();
        u32 una = state.una;
        if (seq_gt(tcp.ack, una) && seq_le(tcp.ack, state.snd_nxt)) una = tcp.ack;
        taken.push_back({entry.last_byte_ps, una, tcp.window});
    }

    void check(const EngineFrame& frame) {
        const TcpSegment& tcp = frame.parsed.tcp;
        u64 from_ps = std::max(frame.start_ps > kLagPs ? frame.start_ps - kLagPs : 0, sent.front().time_ps);

        // Collect the states in force from the lag on
        std::vector<State> states{at(from_ps)};
        for (const Sent& item : sent)
            if (item.time_ps > from_ps && item.time_ps <= frame.start_ps) states.push_back(at(item.time_ps));
        for (const Taken& item : taken)
            if (item.time_ps > from_ps && item.time_ps <= frame.start_ps) states.push_back(at(item.time_ps));
        std::set<u32> values;
        Checked entry{frame.start_ps, tcp.seq, tcp.ack, tcp.flags, false, false, false, false, at(frame.start_ps)};
        bool idle_probe = false;
        for (const State& state : states) {
            values.insert(expected(state));
            if (tcp.seq == expected(state)) {
                entry.matched = true;
                entry.probing |= probing(state);
            }
            bool idle = state.una == state.snd_nxt && !(tcp.flags & kTcpRst);
            idle_probe |= keepalive && idle && tcp.seq == state.snd_nxt - 1;
        }
        entry.keepalive = !entry.matched && idle_probe;
        entry.unsure = values.size() > 1;
        unsure += entry.unsure;
        checks.push_back(entry);
        if (entry.keepalive) {
            keepalives++;
            return;
        }
        at_una += entry.matched && entry.probing;
        if (entry.matched) return;
        wrong++;
        const State& state = entry.state;
        Report::get().fail("%.3f us: %s without data with seq %u (una%+d), expected %u: una %u, snd_nxt %u (una%+d), "
                           "window %u at the port", frame.start_ps / 1e6, (tcp.flags & kTcpRst) ? "RST" : "ACK",
                           tcp.seq, int(tcp.seq - state.una), expected(state), state.una, state.snd_nxt,
                           int(state.snd_nxt - state.una), state.window);
    }

    // Segments checked from a position on that match a condition
    unsigned count(size_t from, const std::function<bool(const Checked&)>& match) const {
        unsigned found = 0;
        for (size_t i = from; i < checks.size(); i++) found += match(checks[i]);
        return found;
    }
};

// Both logs of session 0 with the rule fed from them, attached before the open
struct Watch {
    Bench& bench;
    u16 port;
    EngineLog log;
    ArrivalLog arrivals;
    SeqRule rule;
    explicit Watch(Bench& bench, bool keepalive = false) : bench(bench), port(bench.session_port(0)) {
        rule.port = port;
        rule.keepalive = keepalive;
        log.also = [this](const EngineFrame& frame) { rule.engine_frame(frame); };
        arrivals.also = [this](const ArrivalLog::Entry& entry) { rule.venue_frame(entry); };
        log.attach(bench);
        arrivals.attach(bench);
    }

    // The hooks point at this watch, so it is never copied
    Watch(const Watch&) = delete;
    Watch& operator=(const Watch&) = delete;

    // Report the rule's counts, drop the hooks and run the final checks
    void finish(const char* name) {
        Report::get().note("%s: %zu segments without data checked, %u at una while probing, %u keepalive probes, %u "
                           "with two possible numbers, %u wrong", name, rule.checks.size(), rule.at_una,
                           rule.keepalives, rule.unsure, rule.wrong);
        end_test(bench);
    }
};

// Peer without venue traffic of its own, a 1,024-byte buffer for session 0, and the scoreboard told of the window
void quiet_peer(Bench& bench) {
    quiet_venue(bench);
    bench.peer->receive_buffer_of_session[0] = kPeerBuffer;
}

SessionSettings probing_settings() {
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 20000;
    settings.max_rto = 80000;
    settings.delack = 2000;
    return settings;
}

// Quiet peer, one session of one user and the retry limit when one is given, then the watch, attached after them
Watch quiet_watch(Bench& bench, unsigned retry_limit = 0, bool keepalive = false) {
    quiet_peer(bench);
    setup_common(bench, 1, 1);
    if (retry_limit) bench.write(kRetries, (kRetriesDefault & ~0xFF00u) | (retry_limit << 8));
    return Watch(bench, keepalive);
}

// Open session 0 with the probing settings and let the line settle
bool open_probing(Bench& bench) {
    if (!bench.open_session(0, probing_settings())) return false;
    settle(bench, 200, 3);
    return true;
}

// The venue stops reading, forty 64-byte orders fill its buffer, and the engine's first probe is dropped at the
// closed window and answered with ACK una, window 0. Returns the probe's sequence number, the venue's RCV.NXT.
bool start_probing(Bench& bench, Watch& watch, u32& probe_seq, size_t& first_order) {
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return false;
    first_order = bench.orders.size();
    Report::get().note("venue reading paused, 40 orders of 64 bytes");
    const EngineFrame* probe =
        fill_window_to_probe(bench, watch.log, watch.port, connection, 40, "a zero-window probe");
    if (!probe) return false;
    probe_seq = probe->parsed.tcp.seq;
    u64 probe_ps = probe->start_ps;
    bench.run_until([&] { return watch.rule.probing_now(); }, 20, "the venue's answer to the probe");
    bench.run_ns(2000);
    Report::get().note("probe of one byte at %u sent at %.3f us, the venue's RCV.NXT %u, window %u, probing at the "
                       "port: %s", probe_seq, probe_ps / 1e6, connection->tcp->rcv_nxt,
                       connection->tcp->advertised_window(), watch.rule.probing_now() ? "yes" : "no");
    TB_CHECK(watch.rule.probing_now(), "the venue's answer to the probe at %u did not reach the engine", probe_seq);
    return watch.rule.probing_now();
}

// A venue message and the engine's ACK of it, which must go without data
bool acknowledge_message(Bench& bench, Watch& watch, const char* label, SeqRule::Checked& found) {
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return false;
    size_t from = watch.rule.checks.size();
    bench.peer->send_unsolicited(0, 26);
    u32 end = connection->tcp->snd_nxt + u32(connection->tcp->unsent());
    const SeqRule::Checked* ack = nullptr;
    bench.run_until(
        [&] {
            for (size_t i = from; i < watch.rule.checks.size() && !ack; i++) {
                const SeqRule::Checked& item = watch.rule.checks[i];
                if (!(item.flags & (kTcpRst | kTcpFin | kTcpSyn)) && seq_ge(item.ack, end)) ack = &item;
            }
            return ack != nullptr;
        },
        50, "the ACK of a venue message");
    if (!ack) {
        Report::get().fail("%s: no ACK without data for the venue message ending at %u within 50 us", label, end);
        return false;
    }
    Report::get().note("%s: ACK of the venue message with seq %u (una%+d), una %u, snd_nxt %u, window %u", label,
                       ack->seq, int(ack->seq - ack->state.una), ack->state.una, ack->state.snd_nxt,
                       ack->state.window);
    found = *ack;
    return true;
}

// Data frames of the port that start after a time: the first one's start, and frames that start beyond or below
// the bytes sent before them
struct DataAfter {
    bool any = false;
    u32 first_seq = 0;
    unsigned frames = 0, skips = 0, repeats = 0;
};

DataAfter data_after(const EngineLog& log, u16 port, u64 after_ps, u32 high) {
    DataAfter result;
    for (const EngineFrame& frame : log.frames) {
        if (!is_tcp_of(frame, port) || frame.parsed.tcp.payload.empty() || frame.start_ps <= after_ps) continue;
        const TcpSegment& tcp = frame.parsed.tcp;
        if (!result.any) result.first_seq = tcp.seq;
        result.any = true;
        result.frames++;
        if (seq_gt(tcp.seq, high)) result.skips++;
        if (seq_lt(tcp.seq, high)) result.repeats++;
        u32 end = tcp.seq + u32(tcp.payload.size());
        if (seq_gt(end, high)) high = end;
    }
    return result;
}

// Let the venue read again and wait up to limit_us for the first ACK it takes with a window above 0
bool await_window_update(Bench& bench, Watch& watch, double limit_us, SeqRule::Taken& update) {
    size_t taken_from = watch.rule.taken.size();
    bench.peer->pause(0, false);
    bool opened = bench.run_until(
        [&] {
            for (size_t i = taken_from; i < watch.rule.taken.size(); i++)
                if (watch.rule.taken[i].window != 0) return true;
            return false;
        },
        limit_us, "the window update");
    update = SeqRule::Taken{0, 0, 0};
    for (size_t i = taken_from; i < watch.rule.taken.size() && !update.time_ps; i++)
        if (watch.rule.taken[i].window != 0) update = watch.rule.taken[i];
    return opened;
}

// The venue reads again and sends a window update with ACK una, the probe byte not taken. The data must go from
// una, and no byte twice but the probe byte.
bool reopen(Bench& bench, Watch& watch, u32 probe_seq) {
    Report::get().note("venue reads again");
    SeqRule::Taken update{0, 0, 0};
    bool opened = await_window_update(bench, watch, 50, update);
    TB_CHECK(opened, "the venue's window update did not reach the engine");
    if (!opened) return false;
    Report::get().note("window update to %u with ACK %u (probe byte%+d) at %.3f us", update.window, update.una,
                       int(update.una - probe_seq), update.time_ps / 1e6);
    TB_CHECK(update.una == probe_seq, "the window update acknowledged %u, expected the probe byte %u", update.una,
             probe_seq);
    settle(bench, 400, 3);
    DataAfter after = data_after(watch.log, watch.port, update.time_ps, probe_seq + 1);
    Report::get().note("after the update: %u data frames, the first at %u (probe byte%+d), %u beyond the bytes sent, "
                       "%u repeating bytes", after.frames, after.first_seq, int(after.first_seq - probe_seq),
                       after.skips, after.repeats);
    TB_CHECK(after.any && after.first_seq == probe_seq, "the first data frame after the window update starts at %u "
             "(%s), expected una %u, the venue's RCV.NXT", after.first_seq, after.any ? "seen" : "none in 400 us",
             probe_seq);
    TB_CHECK(after.skips == 0 && after.repeats <= 1, "after the window update %u data frames skip bytes and %u send "
             "bytes again, only the one from una may", after.skips, after.repeats);
    return after.any;
}

// A venue message whose ACK goes while new data is in flight: the engine's data is held on the way to the venue,
// so the venue's message acknowledges less than snd_nxt
void ack_with_data_in_flight(Bench& bench, Watch& watch, const char* label) {
    u64 saved = bench.to_peer.latency_ps;
    bench.to_peer.latency_ps = 10000000;
    for (int i = 0; i < 4; i++) bench.push_order(1, 0, 64);
    bench.run_until([&] { return bench.ingress_idle(); }, 5, "four orders");
    bench.run_ns(500);
    SeqRule::Checked ack;
    if (acknowledge_message(bench, watch, label, ack)) {
        Report::get().note("%s: %u bytes in flight at the ACK", label, ack.state.snd_nxt - ack.state.una);
        TB_CHECK(ack.state.snd_nxt != ack.state.una, "%s: no data in flight when the ACK went, the case was not "
                 "reached", label);
        TB_CHECK(ack.matched && ack.seq == ack.state.snd_nxt, "%s: ACK with seq %u, expected snd_nxt %u", label,
                 ack.seq, ack.state.snd_nxt);
    }
    bench.to_peer.latency_ps = saved;
}

// The engine's RST of a session while probing: cause, sequence number and the venue's side
void judge_reset(Bench& bench, Watch& watch, size_t since, size_t checks_from, size_t first_order, int cause,
                 const char* name) {
    Peer::Connection* connection = bench.peer->current(0);
    bool closed = wait_event(bench, 0, kStateClosed, since, 600);
    release_orders(bench, 0, first_order);
    bench.run_ns(2000);
    int seen = event_cause(bench, 0, kStateClosed, since);
    const SeqRule::Checked* rst = nullptr;
    for (size_t i = checks_from; i < watch.rule.checks.size() && !rst; i++)
        if (watch.rule.checks[i].flags & kTcpRst) rst = &watch.rule.checks[i];
    bool venue_reset = connection && connection->tcp->state == TcpEndpoint::kClosed;
    Report::get().note("%s: %s with cause %d, RST seq %u (una%+d), una %u, snd_nxt %u, window %u, the venue's "
                       "connection %s", name, closed ? "CLOSED" : "not closed", seen, rst ? rst->seq : 0,
                       rst ? int(rst->seq - rst->state.una) : 0, rst ? rst->state.una : 0,
                       rst ? rst->state.snd_nxt : 0, rst ? rst->state.window : 0, venue_reset ? "reset" : "open");
    TB_CHECK(closed && seen == cause, "%s: session 0 %s with cause %d, expected CLOSED with cause %d", name,
             closed ? "CLOSED" : "not closed", seen, cause);
    TB_CHECK(rst && rst->probing, "%s: %s", name,
             rst ? "the RST was not sent while the probe byte was outstanding in a window of 0" : "no RST seen");
    TB_CHECK(rst && rst->matched, "%s: the RST carried seq %u, not the venue's RCV.NXT %u", name, rst ? rst->seq : 0,
             rst ? rst->state.una : 0);
    TB_CHECK(venue_reset, "%s: the venue's connection is still open after the RST (RFC 5961 section 3 resets only "
             "at RCV.NXT)", name);
    close_venue_side(connection);
}

// Out-of-order venue segments while probing: the first of four venue messages is lost, each of the other three
// draws one duplicate ACK at una, and the venue's fast retransmit fills the gap
void test_zero_window_dup_ack(Bench& bench) {
    Watch watch = quiet_watch(bench);
    if (!open_probing(bench)) return;
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;

    // Four messages in segments of their own, 2 us apart
    u32 gap = connection->tcp->snd_nxt;
    u32 dropped = counter(bench, 0, kRxDropped);
    size_t from = watch.rule.checks.size();
    bench.to_engine.drop_next_data(0, 1);
    for (int k = 0; k < 4; k++) {
        bench.peer->send_unsolicited(0, 26);
        bench.run_ns(2000);
    }
    bool filled = bench.run_until([&] { return connection->tcp->in_flight() == 0; }, 100,
                                  "the venue's messages to be acknowledged");
    TB_CHECK(filled, "the venue's four messages were not all acknowledged within 100 us");
    unsigned duplicates = watch.rule.count(from, [&](const SeqRule::Checked& item) {
        return item.flags == kTcpAck && item.ack == gap;
    });
    unsigned at_una = watch.rule.count(from, [&](const SeqRule::Checked& item) {
        return item.flags == kTcpAck && item.ack == gap && item.matched && item.probing;
    });
    unsigned later = watch.rule.count(from, [&](const SeqRule::Checked& item) {
        return !(item.flags & kTcpRst) && seq_gt(item.ack, gap);
    });
    unsigned later_at_una = watch.rule.count(from, [&](const SeqRule::Checked& item) {
        return !(item.flags & kTcpRst) && seq_gt(item.ack, gap) && item.matched && item.probing;
    });
    u32 counted = counter(bench, 0, kRxDropped) - dropped;
    Report::get().note("first of four messages lost: %u duplicate ACKs, %u of them at una %u, RX_DROPPED +%u, %u "
                       "ACKs after the gap, %u of them at una", duplicates, at_una, watch.rule.now().una, counted,
                       later, later_at_una);
    TB_CHECK(duplicates == 3 && counted == 3, "three out-of-order segments drew %u duplicate ACKs and RX_DROPPED +%u, "
             "expected 3 and 3", duplicates, counted);
    TB_CHECK(at_una == duplicates, "%u of %u duplicate ACKs carried the venue's RCV.NXT %u", at_una, duplicates,
             probe_seq);
    TB_CHECK(later > 0 && later_at_una == later, "%u of %u ACKs after the gap was filled carried the venue's RCV.NXT",
             later_at_una, later);

    reopen(bench, watch, probe_seq);
    settle(bench, 400, 3);
    watch.finish("zero-window-dup-ack");
}

// The RTO retry limit reached by probes that the closed window drops and whose answers are lost, so the venue is
// silent to the engine after its first answer and one message
void test_zero_window_rto_limit(Bench& bench) {
    Watch watch = quiet_watch(bench, 3);
    if (!open_probing(bench)) return;
    size_t since = bench.events.size(), checks_from = watch.rule.checks.size();
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    bench.to_engine.drop_matching(
        0, [](const TcpSegment& segment) { return segment.payload.empty() && !(segment.flags & (kTcpSyn | kTcpRst)); },
        100000);
    record_fault(bench, 0, "venue's ACKs lost");
    Report::get().note("the venue's segments without data are lost from here on");
    SeqRule::Checked ack;
    acknowledge_message(bench, watch, "venue message before the limit", ack);
    judge_reset(bench, watch, since, checks_from, first_order, kCauseRto, "RTO retry limit 3");
    bench.to_engine.clear_matches();
    unsigned copies = unsigned(data_copies(watch.log, 0, watch.port, probe_seq).size());
    Report::get().note("%u copies of the probe byte before the RST", copies);
    TB_CHECK(copies == 4, "%u copies of the probe byte before the RST at RETRIES bits 15:8 = 3, expected the "
             "answered probe and three unanswered resends", copies);
    bench.write(kRetries, kRetriesDefault);
    settle(bench, 200, 3);
    watch.finish("zero-window-rto-limit");
}

// The keepalive limit while the probe byte is outstanding. One keepalive probe has gone unanswered before the
// zero-window probe, and the idle time runs out again while the probe byte is unacknowledged, so the session must
// wait and the RTO retry limit resets it instead.
void test_zero_window_keepalive(Bench& bench) {
    const u32 idle_us = 40, rto_ns = 10000;
    bench.peer->config.tcp.wscale = 0;
    bench.peer->config.tcp.ack_every_segment = true;
    bench.peer->config.tcp.answer_keepalive = false;
    Watch watch = quiet_watch(bench, 6, true);
    SessionSettings settings = probing_settings();
    settings.ctrl = kCtrlKeepalive;
    settings.keepalive = idle_us | (1u << 28);
    settings.min_rto = rto_ns;
    settings.max_rto = rto_ns;
    if (!bench.open_session(0, settings)) return;
    size_t since = bench.events.size(), checks_from = watch.rule.checks.size();
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;

    // Fill the venue's buffer exactly, with nothing left to send
    bench.peer->pause(0, true);
    mark_zero_window(bench);
    size_t first_order = bench.orders.size();
    for (int i = 0; i < 16; i++) bench.push_order(1, 0, 64);
    bool full = bench.run_until(
        [&] {
            SeqRule::State state = watch.rule.now();
            return connection->tcp->inbox.size() == kPeerBuffer && state.window == 0 && state.una == state.snd_nxt;
        },
        100, "the venue's buffer to fill");
    TB_CHECK(full, "the venue's buffer did not fill with every byte acknowledged");
    if (!full) return;
    u64 closed_ps = watch.rule.taken.back().time_ps;
    Report::get().note("window 0 at %.3f us with every byte acknowledged", closed_ps / 1e6);

    // One keepalive probe goes unanswered, then data waits and the venue's answers stop reaching the engine
    size_t keepalive_from = watch.rule.checks.size();
    bool probed = bench.run_until(
        [&] { return watch.rule.count(keepalive_from, [](const SeqRule::Checked& item) { return item.keepalive; }); },
        idle_us + 20, "a keepalive probe");
    TB_CHECK(probed, "no keepalive probe %u us after the window closed", idle_us);
    if (!probed) return;
    Report::get().note("keepalive probe at %.3f us, %.3f us after the venue's last segment",
                       watch.rule.checks.back().start_ps / 1e6,
                       (double(watch.rule.checks.back().start_ps) - double(closed_ps)) / 1e6);
    bench.to_engine.drop_matching(
        0, [](const TcpSegment& segment) { return segment.payload.empty() && !(segment.flags & (kTcpSyn | kTcpRst)); },
        100000);
    record_fault(bench, 0, "venue's ACKs lost");
    size_t from = watch.log.frames.size();
    for (int i = 0; i < 4; i++) bench.push_order(1, 0, 64);
    const EngineFrame* probe = nullptr;
    bench.run_until([&] { return (probe = first_data_frame(watch.log, from, watch.port)) != nullptr; }, 40,
                    "the zero-window probe");
    if (!probe) {
        Report::get().fail("no zero-window probe within 40 us of the orders");
        return;
    }
    u64 probe_ps = probe->start_ps;
    size_t probe_length = probe->parsed.tcp.payload.size();
    u64 second_idle_ps = closed_ps + 2ull * idle_us * 1000000;
    Report::get().note("zero-window probe of %zu bytes at %.3f us, the idle time runs out again at %.3f us",
                       probe_length, probe_ps / 1e6, second_idle_ps / 1e6);
    judge_reset(bench, watch, since, checks_from, first_order, kCauseRto, "keepalive limit while probing");
    const SeqRule::Checked* rst = nullptr;
    for (size_t i = checks_from; i < watch.rule.checks.size() && !rst; i++)
        if (watch.rule.checks[i].flags & kTcpRst) rst = &watch.rule.checks[i];
    bool premise = probe_length == 1 && probe_ps < second_idle_ps && rst &&
                   rst->start_ps > second_idle_ps;
    Report::get().note("premise: probe before the second idle end and RST after it: %s", premise ? "reached" : "missed");
    TB_CHECK(premise, "the idle time did not run out a second time while the probe byte was outstanding (probe at "
             "%.3f us, second idle end at %.3f us, RST at %.3f us)", probe_ps / 1e6, second_idle_ps / 1e6,
             rst ? rst->start_ps / 1e6 : 0.0);
    bench.to_engine.clear_matches();
    bench.write(kRetries, kRetriesDefault);
    settle(bench, 200, 3);
    watch.finish("zero-window-keepalive");
}

// A venue message of a length the profile forbids while probing
void test_zero_window_bad_length(Bench& bench) {
    Watch watch = quiet_watch(bench);
    if (!open_probing(bench)) return;
    size_t since = bench.events.size(), checks_from = watch.rule.checks.size();
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    u32 bad = error_counter(bench, kRspBadLength);

    // Type 26 is 56 bytes long in the profile
    TcpSegment segment = peer_segment(bench, 0, venue_message(bench, 26, 64));
    segment.ip_id = 0xD200;
    record_fault(bench, 0, "forbidden venue length");
    inject(bench, tcp_to_engine(segment));
    judge_reset(bench, watch, since, checks_from, first_order, kCauseBadLength, "forbidden venue length");
    u32 counted = error_counter(bench, kRspBadLength) - bad;
    TB_CHECK(counted == 1, "RSP_BAD_LENGTH +%u, expected +1", counted);
    settle(bench, 200, 3);
    watch.finish("zero-window-bad-length");
}

// The venue takes a resent probe byte and opens its window: the data goes on from snd_nxt, once
void test_zero_window_probe_taken(Bench& bench) {
    bench.peer->config.tcp.ack_every_segment = true;
    Watch watch = quiet_watch(bench);
    if (!open_probing(bench)) return;
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    SeqRule::Checked ack;
    bool acked = acknowledge_message(bench, watch, "venue message while probing", ack);
    TB_CHECK(acked && ack.probing && ack.matched, "the ACK while probing was not at una");

    // Grow the venue's buffer without a window update, so that it takes the next copy of the probe byte
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    connection->tcp->config().receive_buffer = 1u << 20;
    bool taken = bench.run_until([&] { return watch.rule.now().una == probe_seq + 1; }, 200,
                                 "the ACK of the probe byte");
    TB_CHECK(taken, "the venue's ACK of the probe byte did not reach the engine");
    if (!taken) return;
    u64 taken_ps = watch.rule.taken.back().time_ps;
    Report::get().note("probe byte acknowledged at %.3f us with window %u", taken_ps / 1e6, watch.rule.now().window);
    bench.run_ns(20000);
    DataAfter after = data_after(watch.log, watch.port, taken_ps, probe_seq + 1);
    Report::get().note("after the ACK: %u data frames, the first at %u (probe byte + %d), %u beyond the bytes sent, "
                       "%u repeating bytes", after.frames, after.first_seq, int(after.first_seq - probe_seq),
                       after.skips, after.repeats);
    TB_CHECK(after.any && after.first_seq == probe_seq + 1, "the first data frame after the probe byte's ACK starts "
             "at %u, expected snd_nxt %u", after.first_seq, probe_seq + 1);
    TB_CHECK(after.skips == 0 && after.repeats == 0, "after the probe byte's ACK %u data frames skip bytes and %u "
             "send bytes again", after.skips, after.repeats);

    Report::get().note("venue reads again");
    bench.peer->pause(0, false);
    settle(bench, 400, 3);
    ack_with_data_in_flight(bench, watch, "venue message with data in flight");
    settle(bench, 400, 3);
    after = data_after(watch.log, watch.port, taken_ps, probe_seq + 1);
    TB_CHECK(after.skips == 0 && after.repeats == 0, "to the end %u data frames skip bytes and %u send bytes again",
             after.skips, after.repeats);
    watch.finish("zero-window-probe-taken");
}

// The venue opens its window without taking the probe byte: the data goes from una
void test_zero_window_open_una(Bench& bench) {
    Watch watch = quiet_watch(bench);
    if (!open_probing(bench)) return;
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    SeqRule::Checked ack;
    bool acked = acknowledge_message(bench, watch, "venue message while probing", ack);
    TB_CHECK(acked && ack.probing && ack.matched, "the ACK while probing was not at una");

    if (!reopen(bench, watch, probe_seq)) return;
    ack_with_data_in_flight(bench, watch, "venue message with data in flight");
    settle(bench, 400, 3);
    watch.finish("zero-window-open-una");
}

// Two probes dropped at the closed window, a venue message after each
void test_zero_window_probe_resent(Bench& bench) {
    Watch watch = quiet_watch(bench);
    if (!open_probing(bench)) return;
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    u32 retransmits = counter(bench, 0, kRetransmits), expiries = counter(bench, 0, kRtoExpiries);
    SeqRule::Checked first, second;
    bool acked = acknowledge_message(bench, watch, "venue message after the first probe", first);
    TB_CHECK(acked && first.probing && first.matched, "the ACK after the first probe was not at una");

    // The resend of the probe byte, dropped and answered like the first
    bool resent = bench.run_until([&] { return data_copies(watch.log, 0, watch.port, probe_seq).size() >= 2; }, 200,
                                  "the probe's resend");
    TB_CHECK(resent, "the probe byte was not sent again within 200 us");
    if (!resent) return;
    bench.run_until([&] { return watch.rule.probing_now(); }, 20, "the venue's answer to the resend");
    bench.run_ns(2000);
    acked = acknowledge_message(bench, watch, "venue message after the resent probe", second);
    TB_CHECK(acked && second.probing && second.matched, "the ACK after the resent probe was not at una");
    std::vector<const EngineFrame*> copies = data_copies(watch.log, 0, watch.port, probe_seq);
    unsigned long_copies = 0;
    for (const EngineFrame* copy : copies) long_copies += copy->parsed.tcp.payload.size() != 1;
    u32 retransmitted = counter(bench, 0, kRetransmits) - retransmits;
    u32 expired = counter(bench, 0, kRtoExpiries) - expiries;
    Report::get().note("%zu copies of the probe byte, %u longer than one byte, RETRANSMITS +%u, RTO_EXPIRIES +%u",
                       copies.size(), long_copies, retransmitted, expired);
    TB_CHECK(long_copies == 0, "%u copies of the probe carried more than one byte into a window of 0", long_copies);
    TB_CHECK(retransmitted == copies.size() - 1 && expired == copies.size() - 1, "RETRANSMITS +%u and RTO_EXPIRIES "
             "+%u for %zu resends of the probe", retransmitted, expired, copies.size() - 1);

    reopen(bench, watch, probe_seq);
    settle(bench, 400, 3);
    watch.finish("zero-window-probe-resent");
}

// The venue answers the first zero-window probe with a window of 0 and reads again at once, so its window update
// reaches the engine before the next expiry and acknowledges snd_una, the probe byte not taken. Every data
// segment of the session is then lost on the way to the venue, which therefore sends nothing more. The retry
// count restarted at the answer and no later segment answers a probe or moves snd_una, so the session must be
// reset at the RETRIES bits 15:8-th expiry after the update, and RTO_EXPIRIES counts exactly that many.
void test_zero_window_answer_reopen(Bench& bench) {
    const unsigned limit = 3;
    Watch watch = quiet_watch(bench, limit);
    if (!open_probing(bench)) return;
    size_t since = bench.events.size();
    u32 probe_seq = 0;
    size_t first_order = 0;
    if (!start_probing(bench, watch, probe_seq, first_order)) return;
    u32 expiries_before = counter(bench, 0, kRtoExpiries);

    // Lose the session's data toward the venue, then let the venue read again
    bench.to_peer.drop_matching(0, [](const TcpSegment& segment) { return !segment.payload.empty(); }, 100000);
    size_t log_from = watch.log.frames.size();
    Report::get().note("data toward the venue lost from here on, venue reads again");
    SeqRule::Taken update{0, 0, 0};
    bool opened = await_window_update(bench, watch, 20, update);
    u32 expiries_at_update = counter(bench, 0, kRtoExpiries);
    Report::get().note("window update to %u with ACK %u (probe byte%+d) at %.3f us, RTO_EXPIRIES %u before the "
                       "update and %u at it", update.window, update.una, int(update.una - probe_seq),
                       update.time_ps / 1e6, expiries_before, expiries_at_update);
    TB_CHECK(opened && update.una == probe_seq && expiries_at_update == expiries_before,
             "the premise was not reached: a window update acknowledging the probe byte %u before the next expiry "
             "(update %s, ACK %u, %u expiries in between)", probe_seq, opened ? "seen" : "not seen", update.una,
             expiries_at_update - expiries_before);

    // Run to the retry limit and count the expiries and the copies at snd_una
    bool closed = wait_event(bench, 0, kStateClosed, since, 1000);
    release_orders(bench, 0, first_order);
    bench.run_ns(2000);
    bench.to_peer.clear_matches();
    int cause = event_cause(bench, 0, kStateClosed, since);
    u32 expiries = counter(bench, 0, kRtoExpiries) - expiries_at_update;
    unsigned copies = 0, resets = 0;
    std::string times;
    for (size_t i = log_from; i < watch.log.frames.size(); i++) {
        const EngineFrame& frame = watch.log.frames[i];
        if (!is_tcp_of(frame, watch.port)) continue;
        bool copy = frame.parsed.tcp.seq == probe_seq && !frame.parsed.tcp.payload.empty();
        bool reset = (frame.parsed.tcp.flags & kTcpRst) != 0;
        copies += copy;
        resets += reset;
        if (copy || reset) {
            char text[64];
            std::snprintf(text, sizeof text, " %s %.1f", reset ? "RST" : "data", (double(frame.start_ps) -
                          double(update.time_ps)) / 1e6);
            times += text;
        }
    }
    Report::get().note("frames at snd_una and RSTs, us after the window update:%s", times.c_str());
    Report::get().note("%s with cause %d: %u RTO expiries after the window update, %u data frames at snd_una, %u "
                       "RSTs, RETRIES bits 15:8 at %u", closed ? "CLOSED" : "not closed", cause, expiries, copies,
                       resets, limit);
    TB_CHECK(closed && cause == kCauseRto, "session 0 %s with cause %d, expected CLOSED with cause %d",
             closed ? "CLOSED" : "not closed", cause, kCauseRto);
    TB_CHECK(resets == 1, "%u RSTs at the retry limit, expected one", resets);
    TB_CHECK(expiries == limit, "%u RTO expiries after the window update before the reset, expected exactly %u "
             "(RETRIES bits 15:8)", expiries, limit);

    close_venue_side(bench.peer->current(0));
    bench.write(kRetries, kRetriesDefault);
    settle(bench, 200, 3);
    watch.finish("zero-window-answer-reopen");
}

}  // namespace

const std::vector<TestEntry>& window_tests() {
    static std::vector<TestEntry> tests = {
        {"zero-window-dup-ack", test_zero_window_dup_ack},
        {"zero-window-rto-limit", test_zero_window_rto_limit},
        {"zero-window-keepalive", test_zero_window_keepalive},
        {"zero-window-bad-length", test_zero_window_bad_length},
        {"zero-window-probe-taken", test_zero_window_probe_taken},
        {"zero-window-open-una", test_zero_window_open_una},
        {"zero-window-probe-resent", test_zero_window_probe_resent},
        {"zero-window-answer-reopen", test_zero_window_answer_reopen},
    };
    return tests;
}
