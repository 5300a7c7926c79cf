// Top-level tests: Loss recovery and retransmission
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>
#include <cmath>
#include <memory>

namespace {

constexpr u32 kSegment = 1024;                  // MSS cap of these tests, four 256-byte orders
constexpr double kToleranceNs = 500;            // timer check, expiry and resend start included

// One session's frames at the ports: what the engine sent and what reached it
struct Wire {
    struct Sent {
        u64 ps;
        u32 seq, length;
        u8 flags;
        bool resend;
        u64 end_ps;
    };
    struct Arrival {
        u64 ps;
        u32 ack;
        u32 window;
        u8 flags;
        u32 length;
    };
    int session = 0;
    u32 una = 0;
    bool have_end = false;
    u32 end = 0;
    std::vector<Sent> sent;
    std::vector<Arrival> arrivals;
    std::function<void(const Sent&)> on_sent;

    void attach(Bench& bench, int watched) {
        session = watched;
        bench.on_engine_frame = [this, &bench](const LineFrame& frame) {
            if (frame.bytes.size() < 64) return;
            size_t length = frame.bytes.size() - 4;
            if (frame_crc(frame.bytes.data(), length) != get32le(&frame.bytes[length])) return;
            ParsedFrame parsed = parse_frame(Bytes(frame.bytes.begin(), frame.bytes.begin() + long(length)));
            if (parsed.kind != ParsedFrame::kTcp || bench.session_of_port(parsed.tcp.source_port) != session) return;
            const TcpSegment& segment = parsed.tcp;
            if (segment.flags & kTcpSyn) return;
            u32 span = segment.seq_length();
            bool resend = span && have_end && seq_lt(segment.seq, end);
            if (span && (!have_end || seq_gt(segment.seq + span, end))) {
                end = segment.seq + span;
                have_end = true;
            }
            sent.push_back({frame.start_ps, segment.seq, u32(segment.payload.size()), segment.flags, resend, frame.end_ps});
            if (on_sent) on_sent(sent.back());
        };
        bench.on_engine_receive = [this, &bench](const Bytes& frame, u64 arrival_ps) {
            if (frame.size() < 64 || frame_crc(frame.data(), frame.size() - 4) != get32le(&frame[frame.size() - 4]))
                return;
            ParsedFrame parsed = parse_frame(Bytes(frame.begin(), frame.end() - 4));
            if (parsed.kind != ParsedFrame::kTcp || bench.session_of_port(parsed.tcp.dest_port) != session) return;
            const TcpSegment& segment = parsed.tcp;
            if (!(segment.flags & kTcpAck)) return;
            Peer::Connection* connection = bench.peer->current(session);
            u32 shift = connection ? u32(connection->tcp->receive_shift) : 0;
            arrivals.push_back({arrival_ps, segment.ack, u32(segment.window) << shift, segment.flags,
                                u32(segment.payload.size())});
        };
    }

    // Start a new record from the session's current state
    void restart(u32 acknowledged) {
        sent.clear();
        arrivals.clear();
        una = acknowledged;
        end = acknowledged;
        have_end = true;
    }

    // Highest ACK that reached the engine by a time
    u32 una_at(u64 ps) const {
        u32 value = una;
        for (auto& item : arrivals)
            if (item.ps <= ps && seq_gt(item.ack, value)) value = item.ack;
        return value;
    }

    // Highest sequence number on the line by a time
    u32 max_at(u64 ps) const {
        u32 value = una;
        for (auto& item : sent) {
            u32 span = item.length + ((item.flags & kTcpFin) ? 1 : 0);
            if (item.ps <= ps && seq_gt(item.seq + span, value)) value = item.seq + span;
        }
        return value;
    }

    // Round-trip samples of segments sent once, from the start character to the ACK
    std::vector<double> samples_ns() const {
        std::vector<double> result;
        for (size_t i = 0; i < sent.size(); i++) {
            const Sent& item = sent[i];
            if (item.resend || !item.length) continue;
            bool resent = false;
            for (size_t j = i + 1; j < sent.size(); j++)
                if (sent[j].resend && seq_le(sent[j].seq, item.seq) && seq_gt(sent[j].seq + sent[j].length, item.seq))
                    resent = true;
            if (resent) continue;
            for (auto& arrival : arrivals)
                if (arrival.ps > item.ps && seq_ge(arrival.ack, item.seq + item.length)) {
                    result.push_back((arrival.ps - item.ps) / 1000.0);
                    break;
                }
        }
        return result;
    }

    void detach(Bench& bench) {
        bench.on_engine_frame = nullptr;
        bench.on_engine_receive = nullptr;
    }
};

// Largest RTO that RFC 6298 allows from valid samples: SRTT and RTTVAR never exceed the largest
double rto_bound_ns(const Wire& wire, double min_rto_ns) {
    double largest = 0;
    for (double sample : wire.samples_ns()) largest = std::max(largest, sample);
    return std::max(min_rto_ns, 5 * largest);
}

u32 peer_received(Bench& bench, int session) {
    Peer::Connection* connection = bench.peer->current(session);
    return connection ? connection->tcp->rcv_nxt : 0;
}

// Wait until the peer holds every byte sent and the engine has its ACK
bool wait_acknowledged(Bench& bench, Wire& wire, double timeout_us, const char* what) {
    return bench.run_until(
        [&] {
            if (!bench.ingress_idle() || !wire.have_end) return false;
            if (!wire.sent.empty() && bench.now_ps - wire.sent.back().ps < 3000000) return false;
            return peer_received(bench, wire.session) == wire.end && wire.una_at(bench.now_ps) == wire.end;
        },
        timeout_us, what);
}

void push_orders(Bench& bench, int count, u16 user) {
    for (int i = 0; i < count; i++) bench.push_order(user, 2, 256);
}

bool saw_state(Bench& bench, int session, int state, size_t since) {
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == session && bench.events[i].state == state) return true;
    return false;
}

void allow_loss(Bench& bench, int session) {
    for (auto& order : bench.orders)
        if (order.session == session) order.lost_allowed = true;
}

// Sessions with full 1,024-byte segments and a long ACK path
SessionSettings recovery_settings(bool congestion_control) {
    SessionSettings settings;
    settings.ctrl = congestion_control ? 1 : 0;
    settings.mss = kSegment;
    settings.cutoff = 50000;
    settings.partition_size = 16;
    settings.min_rto = 100000;
    settings.max_rto = 800000;
    return settings;
}

// NewReno episodes

struct DropPlan {
    std::set<unsigned> first;        // first transmissions to drop, counted from 1
    std::set<unsigned> resent;       // of those, whose first resend is dropped too
    unsigned index = 0;
    bool have_end = false;
    u32 end = 0;
    std::vector<u32> dropped;
    std::map<u32, unsigned> resend_drops;
};

void arm_drops(Bench& bench, int session, const std::shared_ptr<DropPlan>& plan) {
    bench.to_peer.clear_matches();
    bench.to_peer.drop_matching(
        session,
        [plan](const TcpSegment& segment) {
            if (segment.payload.empty()) return false;
            u32 end = segment.seq + u32(segment.payload.size());
            if (!plan->have_end || seq_gt(end, plan->end)) {
                plan->have_end = true;
                plan->end = end;
                plan->index++;
                if (!plan->first.count(plan->index)) return false;
                plan->dropped.push_back(segment.seq);
                if (plan->resent.count(plan->index)) plan->resend_drops[segment.seq] = 1;
                return true;
            }
            auto it = plan->resend_drops.find(segment.seq);
            if (it == plan->resend_drops.end() || !it->second) return false;
            it->second--;
            return true;
        },
        1000);
}

struct Episode {
    const char* name;
    std::set<unsigned> first;
    std::set<unsigned> resent;
};

void newreno_episode(Bench& bench, Wire& wire, const Episode& episode, bool congestion_control,
                     const SessionSettings& settings) {
    const int session = 0;
    const double rtt_floor_ns = bench.to_engine.latency_ps / 1000.0;
    Report::get().note("%s, congestion control %s", episode.name, congestion_control ? "on" : "off");
    settle(bench, 3000, 20);
    wire.restart(peer_received(bench, session));
    auto plan = std::make_shared<DropPlan>();
    plan->first = episode.first;
    plan->resent = episode.resent;
    plan->have_end = true;
    plan->end = wire.una;
    arm_drops(bench, session, plan);

    // Queue 30 segments, then 30 more once recovery starts so that data waits behind cwnd
    push_orders(bench, 120, 1);
    bench.run_until([&] {
        for (auto& item : wire.sent) if (item.resend) return true;
        return false;
    }, 1500, "the first resend");
    push_orders(bench, 120, 1);
    bool done = wait_acknowledged(bench, wire, 4000, "every byte of the episode acknowledged");
    bench.to_peer.clear_matches();
    if (!done) return;

    // Expected resends: each loss once, twice when its resend was lost too
    std::map<u32, unsigned> expected;
    for (u32 seq : plan->dropped) expected[seq] = 1 + (plan->resend_drops.count(seq) ? 1 : 0);
    std::map<u32, std::vector<const Wire::Sent*>> resends;
    unsigned unexpected = 0;
    for (auto& item : wire.sent) {
        if (!item.resend || !item.length) continue;
        if (!expected.count(item.seq)) {
            if (unexpected++ < 4)
                Report::get().fail("%s: resend of seq %u (%u bytes), where no loss was injected", episode.name,
                                   item.seq, item.length);
            continue;
        }
        resends[item.seq].push_back(&item);
    }
    TB_CHECK(unexpected == 0, "%s: %u resends where no loss was injected", episode.name, unexpected);
    TB_CHECK(plan->dropped.size() == episode.first.size(), "%s: %zu of %zu losses injected", episode.name,
             plan->dropped.size(), episode.first.size());
    for (auto& entry : expected)
        TB_CHECK(resends[entry.first].size() == entry.second, "%s: seq %u resent %zu times, expected %u", episode.name,
                 entry.first, resends[entry.first].size(), entry.second);
    if (plan->dropped.empty() || resends[plan->dropped[0]].empty()) return;

    // Third duplicate ACK of RFC 5681 for the first loss
    u32 first_loss = plan->dropped[0];
    u64 third_ps = 0;
    unsigned duplicates = 0;
    u32 last_window = 0;
    bool window_known = false;
    for (auto& arrival : wire.arrivals) {
        bool same_window = window_known && arrival.window == last_window;
        last_window = arrival.window;
        window_known = true;
        if (arrival.ack != first_loss || arrival.length || (arrival.flags & (kTcpFin | kTcpSyn)) || !same_window)
            continue;
        if (++duplicates == 3) {
            third_ps = arrival.ps;
            break;
        }
    }
    const Wire::Sent* fast = resends[first_loss][0];
    if (!third_ps || fast->ps < third_ps) {
        unsigned before = 0, any_window = 0;
        for (auto& arrival : wire.arrivals)
            if (arrival.ps < fast->ps && arrival.ack == first_loss && !arrival.length) {
                any_window++;
                if (third_ps == 0 || arrival.ps <= third_ps) before++;
            }
        u64 original_ps = 0;
        for (auto& item : wire.sent)
            if (item.seq == first_loss && !item.resend) original_ps = item.ps;
        Report::get().fail("%s: first loss at seq %u resent %.3f us after it was sent, with %u duplicate ACKs by "
                           "RFC 5681 and %u pure ACKs of that seq of any window before it", episode.name, first_loss,
                           (fast->ps - original_ps) / 1e6, std::min(duplicates, before), any_window);
        return;
    }
    TB_CHECK(fast->ps - third_ps < 2000000, "%s: fast retransmit %.3f us after the third duplicate ACK", episode.name,
             (fast->ps - third_ps) / 1e6);
    u32 recover_high = wire.max_at(third_ps + 300000);
    for (u32 seq : plan->dropped)
        TB_CHECK(seq_lt(seq, wire.max_at(third_ps)), "%s: loss at seq %u was sent after the third duplicate ACK, so "
                 "the losses are not in one window", episode.name, seq);

    // Later losses resent on their partial ACK, or on an RTO when that resend was lost
    u64 partial_ps = 0;
    for (size_t k = 0; k < plan->dropped.size(); k++) {
        u32 seq = plan->dropped[k];
        auto& copies = resends[seq];
        if (copies.empty()) continue;
        if (k > 0) {
            for (auto& arrival : wire.arrivals)
                if (arrival.ack == seq) { partial_ps = arrival.ps; break; }
            TB_CHECK(partial_ps && copies[0]->ps >= partial_ps && copies[0]->ps - partial_ps < 2000000,
                     "%s: seq %u not resent at once on its partial ACK", episode.name, seq);
        }
        if (copies.size() < 2) continue;
        u64 advanced_ps = 0;
        for (auto& arrival : wire.arrivals)
            if (arrival.ps < copies[1]->ps && seq_gt(arrival.ack, wire.una_at(arrival.ps - 1))) advanced_ps = arrival.ps;
        double waited = (copies[1]->ps - std::max(advanced_ps, copies[0]->ps)) / 1000.0;
        TB_CHECK(waited >= settings.min_rto - kToleranceNs, "%s: lost resend of seq %u sent again after %.0f ns, "
                 "under the minimum RTO", episode.name, seq, waited);

        // After an RTO the loss window is one segment (RFC 5681)
        u64 next_ack = 0;
        for (auto& arrival : wire.arrivals)
            if (arrival.ps > copies[1]->ps && seq_gt(arrival.ack, seq)) { next_ack = arrival.ps; break; }
        unsigned burst = 0;
        for (auto& item : wire.sent)
            if (item.length && item.ps >= copies[1]->ps && (!next_ack || item.ps < next_ack)) burst++;
        Report::get().note("%s: RTO resend of seq %u, %u data segments before the next ACK", episode.name, seq, burst);
        if (congestion_control)
            TB_CHECK(burst == 1, "%s: %u segments sent after the RTO before an ACK, cwnd allows one", episode.name,
                     burst);
    }

    // Flight after the full ACK against ssthresh = max(FlightSize / 2, 2 SMSS)
    double flight_entry = double(u32(recover_high - first_loss));
    double ssthresh = std::max(flight_entry / 2, 2.0 * kSegment);
    u64 exit_ps = 0;
    for (auto& arrival : wire.arrivals)
        if (arrival.ps > third_ps && seq_ge(arrival.ack, recover_high)) { exit_ps = arrival.ps; break; }
    bool rto_episode = !episode.resent.empty();
    if (!exit_ps || rto_episode) return;
    double worst_excess = -1e18, largest = 0;
    for (auto& item : wire.sent) {
        if (item.ps <= exit_ps || !item.length) continue;
        double flight = double(u32(item.seq + item.length - wire.una_at(item.ps)));
        double rounds = std::floor((item.ps - exit_ps) / 1000.0 / rtt_floor_ns);
        worst_excess = std::max(worst_excess, flight - (ssthresh + kSegment * (1 + rounds)));
        largest = std::max(largest, flight);
    }
    Report::get().note("%s: %.0f bytes in flight at the third duplicate ACK, up to %.0f bytes (%.1f segments) in "
                       "flight after the full ACK, ssthresh at most %.0f", episode.name, flight_entry, largest,
                       largest / kSegment, ssthresh);
    if (congestion_control)
        TB_CHECK(worst_excess <= 0, "%s: flight after recovery exceeds ssthresh plus one segment per round trip by "
                 "%.0f bytes", episode.name, worst_excess);
}

void test_newreno(Bench& bench, bool congestion_control) {
    setup_common(bench, 1, 1);
    bench.peer->config.tcp.reassemble = true;
    bench.queue_may_fill[0] = true;
    SessionSettings settings = recovery_settings(congestion_control);
    if (!bench.open_session(0, settings)) return;
    Wire wire;
    wire.attach(bench, 0);

    // Initial window with the peer's ACKs held: RFC 5681 caps it at 4 SMSS for an SMSS of 1,024
    Report::get().note("12 segments queued while the peer holds its ACKs");
    wire.restart(peer_received(bench, 0));
    bench.peer->hold_acks(0, true);
    push_orders(bench, 48, 1);
    bench.run_until([&] { return bench.ingress_idle(); }, 100, "the probe's orders");
    bench.run_ns(20000);
    u32 flight = u32(wire.end - wire.una);
    Report::get().note("initial flight %u bytes (%.1f segments)", flight, flight / double(kSegment));
    if (congestion_control)
        TB_CHECK(flight <= 4 * kSegment, "initial flight of %u bytes over the initial window of %u bytes", flight,
                 4 * kSegment);
    else
        TB_CHECK(flight == 48 * 256, "initial flight of %u bytes with congestion control off, %u queued", flight,
                 48 * 256);
    bench.peer->hold_acks(0, false);
    settle(bench, 1000, 20);

    // Hold every frame toward the engine 10 us, so that a window holds many segments
    bench.to_engine.latency_ps = 10000000;
    Report::get().note("warming up with 100 orders over a 10 us ACK path");
    push_orders(bench, 100, 1);
    settle(bench, 3000, 20);

    // Losses from the twelfth segment of an episode on, once slow start after the idle time has opened cwnd
    const Episode episodes[] = {
        {"two losses in one window", {12, 16}, {}},
        {"three losses in one window", {12, 16, 20}, {}},
        {"lost retransmission", {12}, {12}},
        {"RTO during recovery", {12, 16}, {16}},
    };
    for (auto& episode : episodes) newreno_episode(bench, wire, episode, congestion_control, settings);
    wire.detach(bench);
    bench.to_engine.latency_ps = 0;
    settle(bench, 3000);
    Report::get().note("engine counters: %u retransmitted segments, %u RTO expiries, %u fast retransmits, %u "
                       "duplicate ACKs", counter(bench, 0, 2), counter(bench, 0, 3), counter(bench, 0, 4),
                       counter(bench, 0, 5));
    bench.final_checks();
}

// RTO

// One order in its own segment, sent on an idle session, and its start time
const Wire::Sent* send_one(Bench& bench, Wire& wire, u32 drops) {
    u32 seq = wire.end;
    if (drops)
        bench.to_peer.drop_matching(wire.session, [seq](const TcpSegment& segment) {
            return segment.seq == seq && !segment.payload.empty();
        }, drops);
    size_t before = wire.sent.size();
    bench.push_order(1, 2, 256);
    if (!bench.run_until([&] {
            for (size_t i = before; i < wire.sent.size(); i++) if (wire.sent[i].seq == seq && wire.sent[i].length) return true;
            return false;
        }, 200, "the segment"))
        return nullptr;
    for (size_t i = before; i < wire.sent.size(); i++)
        if (wire.sent[i].seq == seq && wire.sent[i].length) return &wire.sent[i];
    return nullptr;
}

std::vector<u64> copies_of(const Wire& wire, u32 seq) {
    std::vector<u64> times;
    for (auto& item : wire.sent)
        if (item.seq == seq && item.length) times.push_back(item.ps);
    return times;
}

SessionSettings rto_settings(u32 min_rto, u32 max_rto) {
    SessionSettings settings;
    settings.ctrl = 1;
    settings.mss = kSegment;
    settings.cutoff = 0;
    settings.min_rto = min_rto;
    settings.max_rto = max_rto;
    return settings;
}

bool open_for_rto(Bench& bench, Wire& wire, const SessionSettings& settings) {
    setup_common(bench, 1, 1);
    bench.peer->config.tcp.ack_every_segment = true;
    bench.peer->config.tcp.reassemble = true;
    if (!bench.open_session(0, settings)) return false;
    wire.attach(bench, 0);
    wire.restart(peer_received(bench, 0));

    // Valid samples first, one segment at a time
    for (int i = 0; i < 6; i++) {
        if (!send_one(bench, wire, 0)) return false;
        if (!wait_acknowledged(bench, wire, 200, "a warm-up ACK")) return false;
    }
    return true;
}

void test_rto_karn(Bench& bench) {
    Wire wire;
    SessionSettings settings = rto_settings(10000, 80000);
    if (!open_for_rto(bench, wire, settings)) return;
    double bound = rto_bound_ns(wire, settings.min_rto);

    // Lose the segment once and hold the ACK of its resend 15 us
    Report::get().note("segment lost once, the ACK of its resend held 15 us");
    const Wire::Sent* lost = send_one(bench, wire, 1);
    if (!lost) return;
    u32 seq = lost->seq;
    u64 original_ps = lost->ps;
    wire.on_sent = [&](const Wire::Sent& item) {
        if (item.resend && item.seq == seq) bench.to_engine.latency_ps = 15000000;
    };
    bench.run_until([&] { return copies_of(wire, seq).size() >= 2; }, 200, "the RTO resend");
    wait_acknowledged(bench, wire, 200, "the held ACK");
    wire.on_sent = nullptr;
    bench.to_engine.latency_ps = 0;
    auto copies = copies_of(wire, seq);
    if (copies.size() < 2) return;
    double first_rto = (copies[1] - original_ps) / 1000.0;
    Report::get().note("first RTO %.0f ns, RFC 6298 allows %u to %.0f ns", first_rto, settings.min_rto, bound);
    TB_CHECK(first_rto >= settings.min_rto - kToleranceNs && first_rto <= bound + kToleranceNs,
             "first RTO %.0f ns outside %u to %.0f ns", first_rto, settings.min_rto, bound);
    TB_CHECK(copies.size() == 2, "segment sent %zu times, the held ACK came before a second RTO", copies.size());

    // One valid sample, then the RTO must come from valid samples alone
    Report::get().note("one more sample, then a second loss");
    if (!send_one(bench, wire, 0) || !wait_acknowledged(bench, wire, 200, "the sample's ACK")) return;
    bound = rto_bound_ns(wire, settings.min_rto);
    lost = send_one(bench, wire, 1);
    if (!lost) return;
    seq = lost->seq;
    original_ps = lost->ps;
    wait_acknowledged(bench, wire, 400, "the second loss recovered");
    copies = copies_of(wire, seq);
    if (copies.size() < 2) {
        Report::get().fail("second loss at seq %u not resent", seq);
        return;
    }
    double second_rto = (copies[1] - original_ps) / 1000.0;

    // A sample taken from the resend would be about 15 us and lift the RTO past 15 us
    Report::get().note("RTO after the ambiguous ACK %.0f ns, Karn's rule allows at most %.0f ns", second_rto, bound);
    TB_CHECK(second_rto <= bound + kToleranceNs && second_rto >= settings.min_rto - kToleranceNs,
             "RTO %.0f ns after the resend's ACK, valid samples give at most %.0f ns: a sample was taken from the "
             "resent segment", second_rto, bound);
    wire.detach(bench);
    settle(bench, 400);
    bench.final_checks();
}

void test_rto_backoff(Bench& bench) {
    Wire wire;
    SessionSettings settings = rto_settings(10000, 40000);
    const unsigned limit = 6;
    bench.write(0x0054, 0x35u | (limit << 8));
    u32 retries = bench.read(0x0054);
    TB_CHECK(retries == (0x35u | (limit << 8)), "RETRIES reads %08x after writing %08x", retries, 0x35u | (limit << 8));
    if (!open_for_rto(bench, wire, settings)) return;
    double bound = rto_bound_ns(wire, settings.min_rto);

    // Clear the open's events so that the reset raises the interrupt anew
    bench.write(0x0038, 0xFFFFFFFFu);
    bench.write(0x0030, 0xFFFFFFFFu);
    bench.run_ns(200);
    TB_CHECK(!bench.irq_level && !(bench.read(0x0030) & 1), "irq or SESSION still set after the open's events were "
             "cleared");

    // Lose every copy until the retry limit resets the session, with the event taken as soon as it is valid
    Report::get().note("every copy of one segment lost, RETRIES allows %u RTO expiries", limit);
    bench.response_backpressure = 0;
    size_t since = bench.events.size();
    u64 start_ps = bench.now_ps;
    const Wire::Sent* lost = send_one(bench, wire, 100);
    if (!lost) return;
    u32 seq = lost->seq;
    bool reset = wait_event(bench, 0, 0, since, 400);
    bench.unstable[0].push_back({start_ps, bench.now_ps + 2000000});
    allow_loss(bench, 0);
    TB_CHECK(reset, "session not reset by the data retry limit");

    // The event was valid one cycle before its transfer, and the RST's last byte may follow that by up to 300 ns
    u64 event_ps = bench.now_ps;
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == 0 && bench.events[i].state == 0) event_ps = bench.events[i].time_ps - kCorePeriodPs;
    bench.run_until([&] { return bench.now_ps >= event_ps + 300000 + 2 * kMacPeriodPs; }, 5, "300 ns after the event");
    auto copies = copies_of(wire, seq);
    u64 rst_ps = 0, rst_end_ps = 0;
    for (auto& item : wire.sent)
        if (item.flags & kTcpRst) { rst_ps = item.ps, rst_end_ps = item.end_ps; break; }
    if (rst_ps)
        Report::get().note("RST ends %.1f ns after the CLOSED event", (double(rst_end_ps) - double(event_ps)) / 1000);
    TB_CHECK(!rst_ps || rst_end_ps <= event_ps + 300000, "RST ends %.1f ns after the CLOSED event, at most 300 ns allowed",
             (double(rst_end_ps) - double(event_ps)) / 1000);

    // Intervals double from the first RTO up to MAX_RTO, and the last expiry resets
    TB_CHECK(copies.size() == limit, "%zu transmissions before the reset, expected %u (the original and %u resends)",
             copies.size(), limit, limit - 1);
    TB_CHECK(rst_ps != 0, "no RST sent on the retry limit");
    if (rst_ps) copies.push_back(rst_ps);
    double first = copies.size() > 1 ? (copies[1] - copies[0]) / 1000.0 : 0;
    TB_CHECK(first >= settings.min_rto - kToleranceNs && first <= bound + kToleranceNs,
             "first RTO %.0f ns outside %u to %.0f ns", first, settings.min_rto, bound);
    double expected = first;
    for (size_t k = 1; k < copies.size(); k++) {
        double interval = (copies[k] - copies[k - 1]) / 1000.0;
        if (k > 1) expected = std::min(expected * 2, double(settings.max_rto));
        Report::get().note("expiry %zu: %.0f ns after the previous copy, expected %.0f ns%s", k, interval, expected,
                           k + 1 == copies.size() && rst_ps ? " (RST)" : "");
        TB_CHECK(std::fabs(interval - expected) <= kToleranceNs, "expiry %zu after %.0f ns, expected %.0f ns", k,
                 interval, expected);
    }

    // Cause, event and interrupt
    int cause = -1;
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == 0 && bench.events[i].state == 0) cause = bench.events[i].cause;
    TB_CHECK(cause == 4, "reset event has cause %d, expected 4 (RTO retries)", cause);
    bench.run_ns(200);
    u32 status = bench.read(0x0030), pending = bench.read(0x0038);
    TB_CHECK((status & 1) && (pending & 1) && bench.irq_level, "after the reset IRQ_STATUS %08x, SESSION_EVT_LO %08x, "
             "irq %d", status, pending, bench.irq_level);
    bench.write(0x0038, 0xFFFFFFFFu);
    bench.run_ns(200);
    TB_CHECK(!(bench.read(0x0030) & 1) && !bench.irq_level, "SESSION and irq still set after SESSION_EVT was cleared");
    Peer::Connection* connection = bench.peer->current(0);
    TB_CHECK(connection && connection->tcp->resets_received == 1, "peer received no RST");

    // Close the peer's side by hand when no RST came, so that the final checks do not wait on it
    if (connection && !connection->aborted) bench.peer->reset(0, bench.now_ps);
    Report::get().note("engine counters: %u RTO expiries, %u retransmitted segments, session state %d",
                       counter(bench, 0, 3), counter(bench, 0, 2), bench.session_state(0));
    wire.detach(bench);
    settle(bench, 400);
    bench.final_checks();
}

// Minimum RTO at both ends of its range, timed by the free-running clock
void test_rto_floor(Bench& bench, u32 min_rto, u32 increment_ns) {
    if (increment_ns) {
        // Speed the clock up so that a second of protocol time takes 50,000 cycles
        Report::get().note("clock advanced by %u ns a cycle", increment_ns);
        bench.write(0x0018, increment_ns);
        bench.write(0x0014, 0);
        bench.write(0x0050, 1000000000);
        bench.timebase.increment = u64(increment_ns) << 32;
        bench.load_timebase(0);
        bench.peer->config.tcp.delack_ps = 1000000;
    }
    double ns_per_ps = increment_ns ? increment_ns / double(kCorePeriodPs) : 1 / 1000.0;
    Wire wire;
    u32 max_rto = u32(std::min<u64>(u64(min_rto) * 4, 4000000000ull));
    SessionSettings settings = rto_settings(min_rto, max_rto);
    if (!open_for_rto(bench, wire, settings)) return;
    double largest = 0;
    for (double sample : wire.samples_ns()) largest = std::max(largest, sample * 1000 * ns_per_ps);
    double bound = std::max(double(min_rto), 5 * largest);
    double tolerance = kToleranceNs * 1000 * ns_per_ps;

    // Read the clock around the loss to confirm the increment that converts cycles to protocol time
    auto read_clock = [&bench]() {
        u32 low = bench.read(0x0028);
        return (u64(bench.read(0x002C)) << 32) | low;
    };
    u64 clock_before = read_clock(), cycle_before = bench.core_cycle;

    Report::get().note("one segment lost twice, MIN_RTO %u ns, MAX_RTO %u ns", min_rto, max_rto);
    const Wire::Sent* lost = send_one(bench, wire, 2);
    if (!lost) return;
    u32 seq = lost->seq;
    double timeout_us = 3.0 * max_rto / (ns_per_ps * 1e6) + 200;
    wait_acknowledged(bench, wire, timeout_us, "the loss recovered");
    auto copies = copies_of(wire, seq);
    TB_CHECK(copies.size() == 3, "segment sent %zu times, expected 3", copies.size());
    double clock_rate = double(read_clock() - clock_before) / double(bench.core_cycle - cycle_before);
    double expected_rate = increment_ns ? increment_ns : kCorePeriodPs / 1000.0;
    Report::get().note("clock advanced %.3f ns a cycle, %.3f expected", clock_rate, expected_rate);
    TB_CHECK(std::fabs(clock_rate / expected_rate - 1) < 0.01, "clock advanced %.3f ns a cycle, expected %.3f",
             clock_rate, expected_rate);
    if (copies.size() >= 3) {
        double first = (copies[1] - copies[0]) * ns_per_ps;
        double second = (copies[2] - copies[1]) * ns_per_ps;
        Report::get().note("RTO %.0f ns, then %.0f ns on the clock (%.1f and %.1f us simulated), RFC 6298 allows %u "
                           "to %.0f ns for the first", first, second, (copies[1] - copies[0]) / 1e6,
                           (copies[2] - copies[1]) / 1e6, min_rto, bound);
        TB_CHECK(first >= min_rto - tolerance && first <= bound + tolerance, "RTO %.0f ns outside %u to %.0f ns",
                 first, min_rto, bound);
        double doubled = std::min(2 * first, double(max_rto));
        TB_CHECK(std::fabs(second - doubled) <= tolerance, "second RTO %.0f ns, expected %.0f ns", second, doubled);
    }
    wire.detach(bench);
    settle(bench, 400);
    bench.final_checks();
}

// FIN retransmission

enum class FinCase { kFinWait1, kClosing, kLastAck };

void test_fin(Bench& bench, FinCase which) {
    setup_common(bench, 1, 1);
    bench.peer->config.tcp.ack_every_segment = true;
    bench.peer->config.tcp.reassemble = true;
    bench.peer->config.tcp.time_wait_ps = 1000000000;
    SessionSettings settings = rto_settings(20000, 1000000);
    if (!bench.open_session(0, settings)) return;
    Wire wire;
    wire.attach(bench, 0);
    wire.restart(peer_received(bench, 0));
    for (int i = 0; i < 4; i++) {
        if (!send_one(bench, wire, 0) || !wait_acknowledged(bench, wire, 200, "an ACK")) return;
    }
    double bound = rto_bound_ns(wire, settings.min_rto);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    u32 data_end = wire.end;
    size_t since = bench.events.size();
    u64 close_ps = bench.now_ps;
    auto is_fin = [](const TcpSegment& segment) { return (segment.flags & kTcpFin) != 0; };
    auto acks_fin = [data_end](const TcpSegment& segment) {
        return (segment.flags & kTcpAck) && segment.ack == data_end + 1;
    };
    std::vector<int> states;
    unsigned expected_fins = 0;

    if (which == FinCase::kFinWait1) {
        // Close with the last segment unacknowledged, lose it and two FINs
        Report::get().note("close with data in flight, the data and two FINs lost, in FIN-WAIT-1");
        bench.to_peer.drop_matching(0, is_fin, 2);
        if (!send_one(bench, wire, 1)) return;
        data_end = wire.end;
        bench.command(0, 2);
        states = {4, 5, 7, 0};
        expected_fins = 3;
    } else if (which == FinCase::kClosing) {
        // Our FIN lost, the peer closes at once, then its ACK of our FIN is lost
        Report::get().note("simultaneous close, our FIN and the peer's ACK of it lost, in CLOSING");
        bench.to_peer.drop_matching(0, is_fin, 1);
        bench.to_engine.drop_matching(0, acks_fin, 1);
        bench.command(0, 2);
        wait_event(bench, 0, 4, since, 50);
        bench.run_until([&] { for (auto& item : wire.sent) if (item.flags & kTcpFin) return true; return false; }, 50,
                        "our FIN");
        connection->tcp->close();
        states = {4, 6, 7, 0};
        expected_fins = 3;
    } else {
        // The peer closes first, then two of its ACKs of our FIN are lost
        Report::get().note("peer closes first, two ACKs of our FIN lost, in LAST-ACK");
        connection->tcp->close();
        wait_event(bench, 0, 8, since, 50);
        bench.to_engine.drop_matching(0, acks_fin, 2);
        bench.command(0, 2);
        states = {8, 9, 0};
        expected_fins = 3;
    }
    bench.unstable_since[0] = close_ps;
    bool closed = wait_event(bench, 0, 0, since, 2000);
    bench.unstable[0].push_back({close_ps, bench.now_ps});
    TB_CHECK(closed, "session did not close");
    for (int state : states) TB_CHECK(saw_state(bench, 0, state, since), "no event for state %d", state);

    // Every FIN at the end of the data, resent with backoff
    std::vector<u64> fins;
    for (auto& item : wire.sent) {
        if (!(item.flags & kTcpFin)) continue;
        TB_CHECK(item.seq + item.length == data_end, "FIN at seq %u, the data ends at %u", item.seq + item.length,
                 data_end);
        fins.push_back(item.ps);
    }
    TB_CHECK(fins.size() == expected_fins, "%zu FINs sent, expected %u", fins.size(), expected_fins);
    for (size_t k = 1; k < fins.size(); k++) {
        double interval = (fins[k] - fins[k - 1]) / 1000.0;
        Report::get().note("FIN %zu sent %.0f ns after the one before", k + 1, interval);
        if (which == FinCase::kFinWait1) continue;
        double low = k == 1 ? settings.min_rto : 2 * (fins[1] - fins[0]) / 1000.0;
        double high = k == 1 ? bound : low;
        TB_CHECK(interval >= low - kToleranceNs && interval <= high + kToleranceNs,
                 "FIN %zu after %.0f ns, expected %.0f to %.0f ns", k + 1, interval, low, high);
    }
    if (which == FinCase::kFinWait1 && fins.size() >= 2)
        TB_CHECK(fins[1] - fins[0] >= u64(settings.min_rto - kToleranceNs) * 1000, "FIN resent after %.0f ns, under "
                 "the minimum RTO", (fins[1] - fins[0]) / 1000.0);
    TB_CHECK(connection->tcp->fin_received && connection->tcp->stream.size() == connection->host_messages.size() * 256,
             "peer did not receive the whole stream and the FIN");
    TB_CHECK(bench.monitor.rst_frames == 0, "%u RST frames in an orderly close", bench.monitor.rst_frames);
    wire.detach(bench);
    settle(bench, 400);
    bench.final_checks();
}

// Corner cases

// Where a resend started, for an ACK of the first half of the flight placed near the RTO expiry
enum class Rewind { kNone, kTimerRestarted, kNewUna, kOldUna, kOther };

const char* rewind_text(Rewind result) {
    switch (result) {
    case Rewind::kTimerRestarted: return "new una one RTO after the ACK (timer restarted)";
    case Rewind::kNewUna: return "new una at the expiry (ACK applied in the rewind cycle)";
    case Rewind::kOldUna: return "old una at the expiry (ACK after the rewind)";
    case Rewind::kOther: return "neither una";
    default: return "no resend";
    }
}

void test_ack_at_rewind(Bench& bench, u32 cutoff) {
    setup_common(bench, 1, 1);
    bench.peer->config.tcp.reassemble = true;
    SessionSettings settings = rto_settings(10000, 10000);
    settings.cutoff = cutoff;
    if (!bench.open_session(0, settings)) return;
    Wire wire;
    wire.attach(bench, 0);
    wire.restart(peer_received(bench, 0));
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    u64 calibrated = 0;

    // Two segments' worth unacknowledged, then a hand-made ACK of half of it at a chosen MAC cycle
    auto round = [&](long offset_cycles, bool calibrate) -> Rewind {
        settle(bench, 400, 15);
        u32 una = peer_received(bench, 0);
        wire.restart(una);
        bench.peer->hold_acks(0, true);
        FaultRecord hold;
        hold.direction = 1;
        hold.session = 0;
        hold.time_ps = bench.now_ps;
        hold.kind = "ACKs held";
        bench.extra_faults.push_back(hold);
        push_orders(bench, 8, 1);
        bench.run_until([&] { return wire.end == una + 2 * kSegment; }, 100, "two segments");
        u64 original_ps = 0;
        for (auto& item : wire.sent)
            if (item.seq == una && item.length && !original_ps) original_ps = item.ps;
        u64 ack_ps = 0;
        if (!calibrate) {
            u64 target_ps = original_ps + calibrated + u64(i64(offset_cycles) * i64(kMacPeriodPs));
            bench.run_until([&] { return bench.now_ps >= target_ps - kMacPeriodPs / 2; }, 40, "the ACK time");
            TcpSegment ack;
            ack.source_ip = connection->tcp->local_ip;
            ack.dest_ip = connection->tcp->remote_ip;
            ack.source_port = connection->tcp->local_port;
            ack.dest_port = connection->tcp->remote_port;
            ack.seq = connection->tcp->snd_nxt;
            ack.ack = una + kSegment;
            ack.flags = kTcpAck;
            ack.window = u16(connection->tcp->advertised_window());
            Bytes frame = build_tcp_frame(bench.peer->config.engine_mac, bench.peer->config.mac, ack);
            append_fcs(frame);
            if (bench.options.verbose) bench.trace_frame("inject", frame, bench.now_ps);
            bench.capture.write(frame, bench.now_ps);
            bench.phy_tx.push(frame, 0, 12);
            bench.receive_in_flight.push_back(frame);
            bench.run_until([&] {
                for (auto& arrival : wire.arrivals) if (arrival.ack == una + kSegment) return true;
                return false;
            }, 5, "the ACK at the port");
            for (auto& arrival : wire.arrivals)
                if (arrival.ack == una + kSegment) ack_ps = arrival.ps;
        }
        bench.run_until([&] { for (auto& item : wire.sent) if (item.resend) return true; return false; }, 100,
                        "the RTO resend");
        const Wire::Sent* resend = nullptr;
        for (auto& item : wire.sent)
            if (item.resend && item.length) { resend = &item; break; }
        Rewind result = Rewind::kNone;
        if (resend && resend->ps < original_ps + u64(settings.min_rto - kToleranceNs) * 1000)
            Report::get().fail("ACK at %+ld MAC cycles: seq %u resent %.3f us after it was first sent, under MIN_RTO",
                               offset_cycles, resend->seq, (resend->ps - original_ps) / 1e6);
        if (resend) {
            bool at_expiry = resend->ps < original_ps + calibrated + 2000000;
            if (resend->seq == una) result = at_expiry ? Rewind::kOldUna : Rewind::kOther;
            else if (resend->seq == una + kSegment) result = at_expiry ? Rewind::kNewUna : Rewind::kTimerRestarted;
            else result = Rewind::kOther;
            if (calibrate) calibrated = resend->ps - original_ps;
        }
        if (!calibrate)
            Report::get().note("ACK terminate at %+ld MAC cycles from the expected resend (%+.1f from this resend, "
                               "%+.1f core cycles): resend from %s", offset_cycles,
                               resend && ack_ps ? (double(ack_ps) - double(resend->ps)) / kMacPeriodPs : 0.0,
                               resend && ack_ps ? (double(ack_ps) - double(resend->ps)) / kCorePeriodPs : 0.0,
                               rewind_text(result));
        bench.peer->hold_acks(0, false);
        wait_acknowledged(bench, wire, 200, "the round's data");
        return result;
    };

    // Find the resend time with no ACK
    round(0, true);
    if (!calibrated) return;
    Report::get().note("resend starts %.3f us (%.0f MAC cycles) after the original with no ACK", calibrated / 1e6,
                       double(calibrated) / kMacPeriodPs);

    // Coarse sweep: early ACKs restart the timer (RFC 6298 rule 5.3), late ones come after the rewind
    long transition = 0;
    bool found = false;
    Rewind last = Rewind::kNone;
    std::map<Rewind, unsigned> seen;
    for (long offset = -200; offset <= 0; offset += 20) {
        Rewind result = round(offset, false);
        seen[result]++;
        TB_CHECK(result != Rewind::kNone && result != Rewind::kOther, "ACK at %+ld MAC cycles: resend from %s",
                 offset, rewind_text(result));
        if (offset <= -120)
            TB_CHECK(result == Rewind::kTimerRestarted, "ACK %+ld MAC cycles ahead of the expiry did not restart "
                     "the timer: resend from %s", offset, rewind_text(result));
        if (last == Rewind::kTimerRestarted && result != Rewind::kTimerRestarted && !found) {
            transition = offset;
            found = true;
        }
        last = result;
    }
    TB_CHECK(found, "no ACK time in the sweep reached the expiry");

    // Fine sweep across the meeting point, one MAC cycle a step
    if (found) {
        for (long offset = transition - 16; offset <= transition + 2; offset++) {
            Rewind result = round(offset, false);
            seen[result]++;
            TB_CHECK(result != Rewind::kNone && result != Rewind::kOther, "ACK at %+ld MAC cycles: resend from %s",
                     offset, rewind_text(result));
        }
    }
    Report::get().note("outcomes: %u timer restarts, %u resends from the new una at the expiry, %u from the old una",
                       seen[Rewind::kTimerRestarted], seen[Rewind::kNewUna], seen[Rewind::kOldUna]);
    if (!seen[Rewind::kNewUna])
        Report::get().note("no round placed the ACK in the rewind cycle itself");
    wire.detach(bench);
    settle(bench, 400);
    bench.final_checks();
}

u32 rotl(u32 value, int shift) { return (value << shift) | (value >> (32 - shift)); }

// ISS hash of the specification without k0 and the tick
u32 iss_mix(u32 remote_ip, u32 local_ip, u16 local_port, u16 remote_port, u32 k1, u32 k2, u32 k3) {
    u32 x0 = (remote_ip ^ k1) + (local_ip ^ k2);
    u32 y0 = ((u32(local_port) << 16) | remote_port) ^ k3;
    u32 y1 = y0 + rotl(x0, 13);
    u32 x2 = x0 + rotl(y1 ^ k1, 7);
    u32 y3 = y1 + rotl(x2 ^ k2, 17);
    u32 x4 = x2 + rotl(y3 ^ k3, 9);
    return x4 ^ rotl(y3, 11);
}

void test_retx_seq_wrap(Bench& bench) {
    setup_common(bench, 1, 1);
    bench.peer->config.tcp.ack_every_segment = true;
    bench.peer->config.tcp.reassemble = true;
    const u32 k1 = 0x5A17C3E9u, k2 = 0x0F1E2D3Cu, k3 = 0x89ABCDEFu;
    const u32 target = 0xFFFFFFFFu - 2500;
    u32 mix = iss_mix(venue_ip(0), kEngineIp, bench.session_port(0), u16(kRemotePortBase), k1, k2, k3);

    // Place the ISS 2,500 bytes below the wrap, from the clock's tick
    u32 clock_low = bench.read(0x0028);
    u32 clock_high = bench.read(0x002C);
    u64 clock = (u64(clock_high) << 32) | clock_low;
    u32 tick = u32(clock >> 12);
    u32 k0 = target - mix - tick;
    bench.write(0x0040, k0);
    bench.write(0x0044, k1);
    bench.write(0x0048, k2);
    bench.write(0x004C, k3);
    SessionSettings settings = rto_settings(20000, 80000);
    settings.cutoff = 50000;
    if (!bench.open_session(0, settings)) return;
    u32 iss = bench.monitor.sessions[0].iss;
    Report::get().note("ISS %08x, expected %08x plus ticks since the clock was read", iss, target);
    TB_CHECK(u32(iss - target) < 4, "ISS %08x from the ISS key, expected %08x to %08x", iss, target, target + 3);

    // Lose the segment that holds the wrap twice, for a fast retransmit and then an RTO
    Wire wire;
    wire.attach(bench, 0);
    wire.restart(peer_received(bench, 0));
    u32 seq = 0;
    bool seen = false;
    bench.to_peer.drop_matching(0, [&](const TcpSegment& segment) {
        u32 length = u32(segment.payload.size());
        if (!length || !seq_le(segment.seq, 0) || !seq_gt(segment.seq + length, 0)) return false;
        seq = segment.seq;
        seen = true;
        return true;
    }, 2);
    push_orders(bench, 32, 1);
    wait_acknowledged(bench, wire, 600, "the stream across the wrap");
    bench.to_peer.clear_matches();
    if (!seen) {
        Report::get().fail("no segment held the wrap");
        return;
    }
    auto copies = copies_of(wire, seq);
    Report::get().note("segment at seq %u (%u bytes before the wrap) sent %zu times", seq, u32(0 - seq), copies.size());
    TB_CHECK(seq_lt(seq, 0) && seq_gt(seq + kSegment, 0), "lost segment at seq %u does not hold the wrap", seq);
    TB_CHECK(copies.size() == 3, "segment holding the wrap sent %zu times, expected 3", copies.size());
    wire.detach(bench);
    settle(bench, 400);
    bench.final_checks();
}

// Three sessions with MSS 88 and 9,000 each way, the peer's SYN-ACKs held a swept
// number of core cycles, so that the peer's large and small segments of the
// sessions meet the receive path at shifting times. Each step uses three fresh
// sessions and closes them afterwards.
void test_phase_syn_ack(Bench& bench) {
    constexpr int kSteps = 16;
    constexpr int kOrders = 600;
    setup_common(bench, 3 * kSteps, 2);
    struct Pair { u32 engine, peer; };
    const Pair pairs[] = {{88, 9000}, {9000, 88}, {9000, 9000}};
    bench.ingress_gap = 0;
    u32 ring_full = bench.read(0x00A8);
    for (int step = 0; step < kSteps; step++) {
        bench.peer->config.syn_ack_delay_ps = u64(step) * kCorePeriodPs;
        Report::get().note("SYN-ACKs held %d core cycles, sessions %d to %d", step, 3 * step, 3 * step + 2);
        int first = 3 * step;
        for (int k = 0; k < 3; k++) {
            SessionSettings settings;
            settings.partition_base = u32(16 * k);
            settings.partition_size = 16;
            settings.mss = pairs[k].engine;
            settings.cutoff = 20000;
            bench.peer->config.tcp.mss = u16(pairs[k].peer);
            bench.queue_may_fill[first + k] = true;
            if (!bench.open_session(first + k, settings)) return;
        }
        for (int i = 0; i < kOrders; i++) {
            int session = first + i % 3;
            u8 type = i % 2 ? 2 : kOrderTypes[bench.random.below(kOrderTypeCount)];
            bench.push_order(random_user(bench, session, 2), type, type_length(type));
        }
        bool quiet = settle(bench, 600);
        u32 now_full = bench.read(0x00A8);
        TB_CHECK(now_full == ring_full, "SYN-ACK held %d cycles: %u segments dropped for a full receive ring", step,
                 now_full - ring_full);
        TB_CHECK(quiet, "SYN-ACK held %d cycles: the sessions never went quiet", step);
        if (!quiet || now_full != ring_full) break;

        // Close the three sessions to free their partitions
        size_t since = bench.events.size();
        for (int k = 0; k < 3; k++) {
            bench.unstable_since[first + k] = bench.now_ps;
            bench.command(first + k, 2);
        }
        for (int k = 0; k < 3; k++) {
            bool closed = bench.wait_state(first + k, 0, 800, since);
            bench.unstable[first + k].push_back({bench.unstable_since[first + k], bench.now_ps + 2000000});
            TB_CHECK(closed, "session %d did not close", first + k);
            if (!closed) return;
        }
    }
    bench.peer->config.syn_ack_delay_ps = 0;
    bench.final_checks();
}

// The peer loses one of its own segments while orders flow on the same session. Every later segment of the
// peer is out of order at the engine, which must answer each with a pure ACK at once, whatever data it has
// waiting, so that the peer sees three duplicate ACKs (RFC 5681 section 2) and recovers by fast retransmit
void test_dup_ack_data(Bench& bench) {
    const double answer_ns = 1000;
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.fill_probability = 0.6;
    setup_common(bench, 2, 4);
    // A short delayed ACK leaves no ACK of in-order data owed when a round starts, so that the first ACK after
    // the gap is a duplicate for the peer
    SessionSettings batched;
    batched.cutoff = 1000;
    batched.partition_size = 8;
    batched.delack = 2000;
    SessionSettings staged = batched;
    staged.cutoff = 0;
    staged.ctrl = 2;
    staged.partition_base = 8;
    if (!bench.open_session(0, batched) || !bench.open_session(1, staged)) return;
    bench.queue_may_fill[0] = bench.queue_may_fill[1] = true;
    settle(bench, 400, 10);

    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    unsigned rounds_recovered = 0, total_out_of_order = 0, total_with_data = 0;

    for (int round = 0; round < 8; round++) {
        int session = round % 2;
        Peer::Connection* connection = bench.peer->current(session);
        if (!connection) {
            Report::get().fail("session %d has no peer connection", session);
            break;
        }
        TcpEndpoint& tcp = *connection->tcp;
        settle(bench, 400, 10);
        const u16 port = bench.session_port(session);
        const u32 lost = tcp.snd_nxt;
        const unsigned dup_before = tcp.dup_acks_received, rto_before = tcp.rto_expiries,
                       retx_before = tcp.retransmissions;
        const u32 dropped_before = counter(bench, session, 14);
        size_t sent_from = log.frames.size(), arrived_from = arrivals.frames.size();
        u64 round_ps = bench.now_ps;

        // Drop the peer's next segment and keep orders coming, so that data waits at every duplicate ACK. The
        // peer stops answering after three segments beyond the lost one until it has recovered, because new
        // data that it sent during recovery would be a second loss at an engine that keeps no out-of-order
        // segment.
        bench.to_engine.drop_next_data(session, 1);
        unsigned segments = 0, stop_after = 4;
        u32 highest = lost;
        tcp.on_segment_sent = [&](const TcpSegment& segment) {
            if (segment.payload.empty() || !seq_ge(segment.seq, highest)) return;
            highest = segment.seq + u32(segment.payload.size());
            if (++segments == stop_after) bench.peer->pause(session, true);
        };
        // The batched session gets a random mix, the other one 256-byte orders back to back, so that its own
        // data frames follow each other on the line when the out-of-order segments arrive
        unsigned orders = 24 + unsigned(bench.random.below(24));
        for (unsigned i = 0; i < orders; i++) {
            u8 type = session ? u8(2) : kOrderTypes[bench.random.below(kOrderTypeCount)];
            bench.push_order(u16(1 + 4 * session + int(bench.random.below(4))), type, type_length(type));
            bench.run_ns(session ? 20 + double(bench.random.below(40)) : 60 + double(bench.random.below(200)));
        }
        bench.run_until([&] { return segments >= stop_after && tcp.in_flight() == 0; }, 400, "the peer to recover");
        tcp.on_segment_sent = nullptr;
        bench.peer->pause(session, false);
        bool quiet = settle(bench, 1500, 10);

        // Replay the engine's rcv_nxt over what reached it, which it never reassembles
        struct Expected {
            u64 arrival_ps;
            u32 ack;
        };
        struct Gap {
            unsigned out_of_order = 0;
            u64 first_ps = 0, filled_ps = ~u64(0);
        };
        std::vector<Expected> expected;
        std::map<u32, Gap> gaps;
        unsigned old = 0, ahead = 0;
        u32 rcv_nxt = lost;
        for (size_t i = arrived_from; i < arrivals.frames.size(); i++) {
            const auto& entry = arrivals.frames[i];
            if (!entry.good || entry.parsed.kind != ParsedFrame::kTcp || entry.parsed.tcp.dest_port != port) continue;
            const TcpSegment& segment = entry.parsed.tcp;
            if (segment.flags & (kTcpSyn | kTcpRst)) continue;
            if (segment.payload.empty()) {
                ahead += seq_gt(segment.seq, rcv_nxt);
                continue;
            }
            u32 end = segment.seq + u32(segment.payload.size());
            if (seq_le(segment.seq, rcv_nxt) && seq_gt(end, rcv_nxt)) {
                if (gaps.count(rcv_nxt)) gaps[rcv_nxt].filled_ps = entry.arrival_ps;
                rcv_nxt = end;
            } else if (seq_gt(segment.seq, rcv_nxt)) {
                expected.push_back({entry.arrival_ps, rcv_nxt});
                Gap& gap = gaps[rcv_nxt];
                if (!gap.out_of_order++) gap.first_ps = entry.arrival_ps;
            } else {
                old++;
            }
        }

        // Match each out-of-order segment to its own pure ACK
        std::vector<bool> used(log.frames.size(), false);
        unsigned answered = 0, piggybacked = 0;
        for (const Expected& item : expected) {
            bool found = false;
            for (size_t i = sent_from; i < log.frames.size() && !found; i++) {
                const EngineFrame& frame = log.frames[i];
                if (used[i] || !frame.good || frame.parsed.kind != ParsedFrame::kTcp ||
                    frame.parsed.tcp.source_port != port || frame.start_ps <= item.arrival_ps ||
                    frame.start_ps > item.arrival_ps + u64(answer_ns * 1000))
                    continue;
                const TcpSegment& segment = frame.parsed.tcp;
                if (segment.ack != item.ack) continue;
                if (!segment.payload.empty() || segment.flags != kTcpAck) {
                    used[i] = true;
                    piggybacked++;
                    continue;
                }
                used[i] = true;
                found = true;
            }
            answered += found;
            if (!found)
                Report::get().fail("round %d: out-of-order segment at %.3f us drew no pure ACK of %08x within %.0f ns",
                                   round, item.arrival_ps / 1e6, item.ack, answer_ns);
        }
        // No more pure ACKs at a gap than segments dropped at it, counted until 1 us after the gap fills
        for (auto& item : gaps) {
            unsigned pure = 0;
            u64 until_ps = item.second.filled_ps == ~u64(0) ? ~u64(0) : item.second.filled_ps + u64(answer_ns * 1000);
            for (size_t i = sent_from; i < log.frames.size(); i++) {
                const EngineFrame& frame = log.frames[i];
                if (!frame.good || frame.parsed.kind != ParsedFrame::kTcp || frame.parsed.tcp.source_port != port)
                    continue;
                const TcpSegment& segment = frame.parsed.tcp;
                if (segment.ack == item.first && segment.payload.empty() && segment.flags == kTcpAck &&
                    frame.start_ps > item.second.first_ps && frame.start_ps <= until_ps)
                    pure++;
            }
            TB_CHECK(pure <= item.second.out_of_order, "round %d: %u pure ACKs of %08x for %u out-of-order segments",
                     round, pure, item.first, item.second.out_of_order);
        }
        unsigned dups = tcp.dup_acks_received - dup_before, rtos = tcp.rto_expiries - rto_before,
                 resent = tcp.retransmissions - retx_before;
        u32 dropped = counter(bench, session, 14) - dropped_before;
        total_out_of_order += unsigned(expected.size());
        total_with_data += piggybacked;
        Report::get().note("round %d, session %d: %u orders, %zu out-of-order segments, %u answered by a pure ACK, %u "
                           "frames with data carried the same ack, peer counted %u duplicate ACKs, %u resends, %u "
                           "RTO expiries, RX_DROPPED +%u (from %.1f us)",
                           round, session, orders, expected.size(), answered, piggybacked, dups, resent, rtos, dropped,
                           round_ps / 1e6);
        TB_CHECK(quiet, "round %d: the session did not go quiet", round);
        TB_CHECK(expected.size() >= 3, "round %d: only %zu segments of the peer came after the lost one", round,
                 expected.size());
        TB_CHECK(dropped >= expected.size() + old && dropped <= expected.size() + old + ahead,
                 "round %d: RX_DROPPED moved by %u, %zu data segments were out of order, %u old and %u empty ones "
                 "ahead", round, dropped, expected.size(), old, ahead);
        TB_CHECK(dups >= 3, "round %d: the peer counted %u duplicate ACKs", round, dups);
        TB_CHECK(rtos == 0, "round %d: the peer recovered by %u RTO expiries, fast retransmit expected", round, rtos);
        TB_CHECK(resent >= 1, "round %d: the peer resent nothing", round);
        rounds_recovered += rtos == 0 && resent >= 1;
    }
    Report::get().note("%u of 8 rounds recovered by fast retransmit over %u out-of-order segments, %u data frames "
                       "sent beside their pure ACKs", rounds_recovered, total_out_of_order, total_with_data);
    TB_CHECK(total_with_data > 0, "no data frame left beside a pure ACK, so no duplicate ACK met waiting data");
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

}  // namespace

const std::vector<TestEntry>& recovery_tests() {
    static const std::vector<TestEntry> tests = {
        {"fin-retx-fin-wait-1", [](Bench& bench) { test_fin(bench, FinCase::kFinWait1); }},
        {"fin-retx-closing", [](Bench& bench) { test_fin(bench, FinCase::kClosing); }},
        {"fin-retx-last-ack", [](Bench& bench) { test_fin(bench, FinCase::kLastAck); }},
        {"newreno", [](Bench& bench) { test_newreno(bench, true); }},
        {"newreno-cc-off", [](Bench& bench) { test_newreno(bench, false); }},
        {"rto-karn", test_rto_karn},
        {"rto-backoff-limit", test_rto_backoff},
        {"rto-min-10us", [](Bench& bench) { test_rto_floor(bench, 10000, 0); }},
        {"rto-min-1s", [](Bench& bench) { test_rto_floor(bench, 1000000000, 20000); }},
        {"ack-at-rewind", [](Bench& bench) { test_ack_at_rewind(bench, 0); }},
        {"ack-at-rewind-batched", [](Bench& bench) { test_ack_at_rewind(bench, 200); }},
        {"retx-seq-wrap", test_retx_seq_wrap},
        {"phase-syn-ack", test_phase_syn_ack},
        {"dup-ack-data", test_dup_ack_data},
    };
    return tests;
}
