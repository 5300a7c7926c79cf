// Review rows covered at the top level
#include "tb_tests.h"

#include <algorithm>
#include <cmath>

namespace {

constexpr u16 kRetries = 0x0054;
constexpr u32 kRetriesDefault = 0x00000835;
constexpr int kStateClosed = 0, kStateEstablished = 3, kStateFinWait1 = 4, kStateTimeWait = 7,
              kStateClearing = 11;
constexpr int kCauseRto = 4;
constexpr int kRetransmits = 2, kRtoExpiries = 3;

// Bytes of a poisoned frame before the zeros that pad a cut copy to 60 bytes
size_t kept_length(const Bytes& cut) {
    size_t kept = cut.size() >= 4 ? cut.size() - 4 : 0;
    while (kept > 0 && cut[kept - 1] == 0) kept--;
    return kept;
}

// Source port and sequence number of a TCP frame read from its raw header, which a cut frame still carries
bool raw_tcp(const Bytes& bytes, u16& port, u32& seq, u16& ip_length) {
    if (bytes.size() < 46 || get16be(&bytes[12]) != kEtherTypeIpv4 || bytes[23] != 6) return false;
    ip_length = get16be(&bytes[16]);
    port = get16be(&bytes[34]);
    seq = get32be(&bytes[38]);
    return true;
}

// Pure ACK of session 0 against session 0's own resend

constexpr double kOwnRtoNs = 10000;
constexpr u32 kOwnDelackNs = 1500;

enum class OwnAck { kDelayed, kDuplicate };

// How a frame that was not whole before the resend is told
constexpr const char* kNotWhole = "had not gone whole when the resend started";

struct OwnRound {
    int index = 0;
    double offset_ns = 0;
    u64 deadline_ps = 0, stimulus_ps = 0, due_ps = 0;
    size_t from = 0, arrived = 0, after_original = 0;
    u32 lost_seq = 0, expected_seq = 0, expected_ack = 0;
};

class OwnAckRig {
public:
    OwnAckRig(Bench& bench, OwnAck kind, const char* name) : bench(bench), kind(kind), name(name) {}
    Bench& bench;
    OwnAck kind;
    const char* name;
    EngineLog log;
    ArrivalLog arrivals;
    u16 port = 0;
    u64 lead_ps = 0;
    int rounds = 0;
    unsigned aborted = 0, paid_off = 0, sent_after = 0, behind = 0;
    double worst_resend_ns = 0, worst_ack_ns = -1e9;

    const char* ack_name() const { return kind == OwnAck::kDelayed ? "delayed ACK" : "duplicate ACK"; }

    bool open() {
        quiet_venue(bench);
        bench.axil_delay_probability = 0;
        setup_common(bench, 1, 2);
        SessionSettings settings;
        settings.cutoff = 0;
        settings.min_rto = u32(kOwnRtoNs);
        settings.max_rto = u32(kOwnRtoNs);
        settings.delack = kOwnDelackNs;
        if (!bench.open_session(0, settings)) return false;
        settle(bench, 200);
        port = bench.session_port(0);
        log.attach(bench);
        arrivals.attach(bench);
        return true;
    }

    // Send the venue's segment that makes the pure ACK due, noting the values the ACK must carry
    void stimulate(OwnRound& round) {
        Peer::Connection* connection = bench.peer->current(0);
        round.stimulus_ps = bench.now_ps;
        round.from = log.frames.size();
        round.arrived = arrivals.frames.size();
        if (kind == OwnAck::kDelayed) {
            bench.peer->send_unsolicited(0, 26);
            round.expected_ack = connection->tcp->snd_nxt + u32(connection->tcp->unsent());
        } else {
            round.expected_ack = connection->tcp->snd_nxt;
            TcpSegment ahead = peer_segment(bench, 0, Bytes(48, u8(0x40 + (round.index & 0x3F))));
            ahead.seq += 4000;
            record_fault(bench, 0, "out of order");
            inject(bench, tcp_to_engine(ahead));
        }
    }

    bool is_pure_ack(const EngineFrame& frame, const OwnRound& round) const {
        return is_tcp_of(frame, port) && frame.parsed.tcp.flags == kTcpAck && frame.parsed.tcp.payload.empty() &&
               frame.parsed.tcp.ack == round.expected_ack;
    }

    std::vector<const EngineFrame*> pure_acks(const OwnRound& round) const {
        std::vector<const EngineFrame*> found;
        for (size_t i = round.from; i < log.frames.size(); i++)
            if (is_pure_ack(log.frames[i], round)) found.push_back(&log.frames[i]);
        return found;
    }

    std::vector<const EngineFrame*> cuts(const OwnRound& round) const {
        std::vector<const EngineFrame*> found;
        for (size_t i = round.from; i < log.frames.size(); i++)
            if (log.frames[i].poisoned) found.push_back(&log.frames[i]);
        return found;
    }

    const EngineFrame* resend(const OwnRound& round) const {
        for (size_t i = round.after_original; i < log.frames.size(); i++)
            if (is_tcp_data(log.frames[i], port, round.lost_seq)) return &log.frames[i];
        return nullptr;
    }

    // First good frame of the session that acknowledges the venue's bytes
    const EngineFrame* acknowledgement(const OwnRound& round) const {
        for (size_t i = round.from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (is_tcp_of(frame, port) && (frame.parsed.tcp.flags & kTcpAck) &&
                seq_ge(frame.parsed.tcp.ack, round.expected_ack))
                return &frame;
        }
        return nullptr;
    }

    // Last byte of the venue's segment at the engine, from which the delayed ACK is due
    u64 venue_arrival(const OwnRound& round) const {
        for (size_t i = round.arrived; i < arrivals.frames.size(); i++) {
            const ArrivalLog::Entry& entry = arrivals.frames[i];
            if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                !entry.parsed.tcp.payload.empty())
                return entry.last_byte_ps;
        }
        return 0;
    }

    // Time the pure ACK takes from its stimulus to the line with no resend pending
    bool calibrate() {
        settle(bench, 400, 5);
        OwnRound round;
        round.index = 63;
        Peer::Connection* connection = bench.peer->current(0);
        round.expected_seq = connection->tcp->rcv_nxt;
        stimulate(round);
        bench.run_until([&] { return !pure_acks(round).empty(); }, 60, "the pure ACK to time");
        auto found = pure_acks(round);
        if (found.empty()) {
            Report::get().fail("%s: no %s seen on an idle line", name, ack_name());
            return false;
        }
        lead_ps = found[0]->start_ps - round.stimulus_ps;
        Report::get().note("%s: the %s starts %.2f ns after its stimulus on an idle line, seq %u, ack %u", name,
                           ack_name(), double(lead_ps) / 1000.0, found[0]->parsed.tcp.seq, found[0]->parsed.tcp.ack);
        TB_CHECK(found[0]->parsed.tcp.seq == round.expected_seq, "%s: the %s on an idle line carries seq %u, snd_nxt "
                 "is %u", name, ack_name(), found[0]->parsed.tcp.seq, round.expected_seq);
        return true;
    }

    ResendMeeting play(double offset_ns) {
        OwnRound round;
        round.index = rounds++;
        round.offset_ns = offset_ns;
        settle(bench, 400, 5);

        // Lose one segment of session 0 and start the pure ACK offset_ns from its RTO deadline
        Peer::Connection* connection = bench.peer->current(0);
        round.lost_seq = connection->tcp->rcv_nxt;
        const EngineFrame* original = lose_next_segment(bench, log, port, round.lost_seq, name, round.index);
        if (!original) return ResendMeeting::kUnseen;
        round.expected_seq = original->parsed.tcp.seq + u32(original->parsed.tcp.payload.size());
        round.deadline_ps = original->start_ps + u64(kOwnRtoNs * 1000);
        round.after_original = size_t(original - log.frames.data()) + 1;
        run_to_stimulus(bench, round.deadline_ps, offset_ns, lead_ps);
        stimulate(round);
        bench.run_until([&] { return resend(round) && acknowledgement(round); }, 60, "the resend and the ACK");
        bench.run_ns(3000);

        const EngineFrame* resent = resend(round);
        const EngineFrame* acked = acknowledgement(round);
        if (!resent || !acked) {
            Report::get().fail("%s round %d: resend %s, acknowledgement of %u %s", name, round.index,
                               resent ? "seen" : "not seen", round.expected_ack, acked ? "seen" : "not seen");
            return ResendMeeting::kUnseen;
        }
        auto whole = pure_acks(round);
        auto cut = cuts(round);
        const EngineFrame* first_whole = whole.empty() ? nullptr : whole[0];
        ResendMeeting meeting = !cut.empty() ? ResendMeeting::kAborted
                                : first_whole && first_whole->start_ps < resent->start_ps ? ResendMeeting::kBefore
                                                                                           : ResendMeeting::kAfter;
        double latency = (double(resent->start_ps) - double(round.deadline_ps)) / 1000.0;
        worst_resend_ns = std::max(worst_resend_ns, latency);
        auto from_deadline = [&](u64 time_ps) { return (double(time_ps) - double(round.deadline_ps)) / 1000.0; };
        std::string cut_text, whole_text;
        for (const EngineFrame* frame : cut) {
            char text[80];
            std::snprintf(text, sizeof text, ", cut after %zu bytes at %+.1f ns", kept_length(frame->bytes),
                          from_deadline(frame->start_ps));
            cut_text += text;
        }
        for (const EngineFrame* frame : whole) {
            char text[48];
            std::snprintf(text, sizeof text, " %+.1f", from_deadline(frame->start_ps));
            whole_text += text;
        }
        bool resend_carries = resent->parsed.tcp.ack == round.expected_ack;
        Report::get().note("%s round %d: %s due %+.1f ns from the RTO deadline %s%s, whole at ns:%s, resend %.2f ns "
                           "after the deadline with ack %u (%s)", name, round.index, ack_name(), offset_ns,
                           meeting_name(meeting, kNotWhole), cut_text.c_str(),
                           whole_text.empty() ? " none" : whole_text.c_str(),
                           latency, resent->parsed.tcp.ack, resend_carries ? "the same ack" : "an older ack");

        // Check the resend and the copies of the pure ACK
        TB_CHECK(latency <= 100, "%s round %d: resend %.2f ns after the RTO deadline, 100 ns allowed", name,
                 round.index, latency);
        TB_CHECK(cut.size() <= 1, "%s round %d: the %s was cut %zu times", name, round.index, ack_name(), cut.size());
        for (const EngineFrame* frame : whole)
            TB_CHECK(frame->parsed.tcp.seq == round.expected_seq, "%s round %d: the %s carries seq %u, snd_nxt is %u",
                     name, round.index, ack_name(), frame->parsed.tcp.seq, round.expected_seq);
        if (meeting == ResendMeeting::kAborted) aborted++;
        if (meeting == ResendMeeting::kAfter) behind++;
        const EngineFrame* cut_copy = cut.empty() ? nullptr : cut[0];
        unsigned whole_after_cut = 0;
        for (const EngineFrame* frame : whole) whole_after_cut += cut_copy && frame->start_ps > cut_copy->start_ps;

        if (kind == OwnAck::kDelayed) {
            round.due_ps = venue_arrival(round) + u64(kOwnDelackNs) * 1000;
            u64 bound_ps = delack_bound_ps(log, round.from, round.due_ps);
            double margin = (double(acked->start_ps) - double(bound_ps)) / 1000.0;
            worst_ack_ns = std::max(worst_ack_ns, margin);
            Report::get().note("%s round %d: venue bytes up to %u acknowledged by the %s at %+.1f ns, %.1f ns %s the "
                               "delayed-ACK bound", name, round.index, round.expected_ack,
                               acked->parsed.tcp.payload.empty() ? "pure ACK" : "resend",
                               from_deadline(acked->start_ps), std::fabs(margin), margin <= 0 ? "inside" : "beyond");
            TB_CHECK(venue_arrival(round) != 0, "%s round %d: the venue's segment was not seen at the engine", name,
                     round.index);
            TB_CHECK(acked->start_ps <= bound_ps, "%s round %d: the venue's bytes up to %u were acknowledged %.1f ns "
                     "after the delayed-ACK bound", name, round.index, round.expected_ack, margin);
            TB_CHECK(whole.size() <= 1, "%s round %d: %zu whole pure ACKs with ack %u", name, round.index,
                     whole.size(), round.expected_ack);
            if (cut_copy) {
                bool paid = resend_carries && resent->start_ps > cut_copy->start_ps &&
                            (!first_whole || first_whole->start_ps > resent->start_ps);
                paid_off += paid;
                sent_after += !paid && whole_after_cut == 1;
                if (paid)
                    TB_CHECK(whole_after_cut == 0, "%s round %d: the resend carried ack %u after the cut ACK, and a "
                             "pure ACK with that ack still followed", name, round.index, round.expected_ack);
                else
                    TB_CHECK(whole_after_cut == 1, "%s round %d: the aborted ACK was sent again %u times with no "
                             "later segment carrying ack %u", name, round.index, whole_after_cut,
                             round.expected_ack);
            }
        } else {
            TB_CHECK(whole.size() == 1, "%s round %d: %zu whole duplicate ACKs with ack %u, expected one", name,
                     round.index, whole.size(), round.expected_ack);
            if (meeting != ResendMeeting::kBefore && first_whole) {
                sent_after++;
                TB_CHECK(first_whole->start_ps > resent->start_ps, "%s round %d: the duplicate ACK went whole at "
                         "%+.1f ns, before the resend at %+.1f ns", name, round.index,
                         from_deadline(first_whole->start_ps), latency);
            }
            if (cut_copy)
                TB_CHECK(whole_after_cut == 1, "%s round %d: the aborted duplicate ACK was sent again %u times",
                         name, round.index, whole_after_cut);
        }
        return meeting;
    }

    void verdict() {
        Report::get().note("%s: %d rounds, the %s aborted in %u, paid off by the resend in %u, sent whole after the "
                           "resend in %u, not whole before the resend in %u, worst resend %.2f ns after the RTO "
                           "deadline", name, rounds, ack_name(), aborted, paid_off, sent_after, behind + aborted,
                           worst_resend_ns);
        if (kind == OwnAck::kDelayed)
            Report::get().note("%s: the latest acknowledgement came %.1f ns %s the delayed-ACK bound", name,
                               std::fabs(worst_ack_ns), worst_ack_ns <= 0 ? "inside" : "beyond");
        judge_sweep(name, unsigned(rounds), aborted, 1, "the pure ACK aborted on the line by its own session's resend");
    }

    void finish() {
        settle(bench, 400, 5);
        bench.axil_delay_probability = 0.3;
        end_test(bench);
    }
};

// The session's own delayed ACK swept across its own resend. The venue's bytes must be acknowledged within the
// delayed-ACK bound, by the resend's ack field or by a pure ACK, and an aborted ACK must go again once, unless the
// resend carried the same ack after the cut.
void test_preempt_ack_own_delack(Bench& bench) {
    OwnAckRig rig(bench, OwnAck::kDelayed, "preempt-ack-own-delack");
    if (!rig.open() || !rig.calibrate()) return;
    Report::get().note("preempt-ack-own-delack: RTO deadline of session 0 swept across its own delayed ACK");
    sweep_meetings(rig.name, rig.ack_name(), kNotWhole, -150, 130, 8,
                   [&](double offset_ns) { return rig.play(offset_ns); });
    rig.verdict();
    rig.finish();
}

// A duplicate ACK owed for an out-of-order venue segment swept across the same session's resend. The resend
// carries the same ack but also data, so it pays nothing off, and the duplicate ACK must reach the line whole
// exactly once, after the resend when it was aborted or held behind it.
void test_preempt_ack_dup_owed(Bench& bench) {
    OwnAckRig rig(bench, OwnAck::kDuplicate, "preempt-ack-dup-owed");
    if (!rig.open() || !rig.calibrate()) return;
    Report::get().note("preempt-ack-dup-owed: RTO deadline of session 0 swept across its own owed duplicate ACK");
    sweep_meetings(rig.name, rig.ack_name(), kNotWhole, -150, 130, 8,
                   [&](double offset_ns) { return rig.play(offset_ns); });
    rig.verdict();
    rig.finish();
}


// Window update against the answered probe's deadline

constexpr u32 kProbeRtoNs = 10000;
constexpr u32 kVenueBuffer = 1024;
constexpr int kOrdersPerRound = 40;

class UpdateRig {
public:
    explicit UpdateRig(Bench& bench) : bench(bench) {}
    Bench& bench;
    EngineLog log;
    ArrivalLog arrivals;
    u16 port = 0;
    u64 interval_ps = 0, lead_ps = 0;
    size_t since = 0;
    unsigned rounds = 0, before_deadline = 0, counted_after_update = 0, held_back = 0;

    bool open() {
        quiet_venue(bench);
        bench.peer->receive_buffer_of_session[0] = kVenueBuffer;

        // Acknowledge every segment at once, because a delayed ACK of the venue would let an RTO expire at RETRIES 1
        bench.peer->config.tcp.ack_every_segment = true;
        bench.axil_delay_probability = 0;
        setup_common(bench, 1, 1);
        bench.write(kRetries, (kRetriesDefault & ~0xFF00u) | (1u << 8));
        Report::get().note("RETRIES bits 15:8 at 1, MIN_RTO and MAX_RTO %u ns", kProbeRtoNs);
        SessionSettings settings;
        settings.cutoff = 0;
        settings.min_rto = kProbeRtoNs;
        settings.max_rto = kProbeRtoNs;
        settings.delack = 2000;
        if (!bench.open_session(0, settings)) return false;
        settle(bench, 200, 3);
        port = bench.session_port(0);
        log.attach(bench);
        arrivals.attach(bench);
        since = bench.events.size();
        return true;
    }

    // Zero-window ACK from the venue, taken at the engine, that answers a probe at seq
    const ArrivalLog::Entry* answer(size_t from, u32 seq) const {
        for (size_t i = from; i < arrivals.frames.size(); i++) {
            const ArrivalLog::Entry& entry = arrivals.frames[i];
            if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                entry.parsed.tcp.window == 0 && entry.parsed.tcp.ack == seq && entry.parsed.tcp.payload.empty())
                return &entry;
        }
        return nullptr;
    }

    // First ACK from the venue with a window above 0
    const ArrivalLog::Entry* update(size_t from) const {
        for (size_t i = from; i < arrivals.frames.size(); i++) {
            const ArrivalLog::Entry& entry = arrivals.frames[i];
            if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
                (entry.parsed.tcp.flags & kTcpAck) && !(entry.parsed.tcp.flags & kTcpRst) && entry.parsed.tcp.window)
                return &entry;
        }
        return nullptr;
    }

    const EngineFrame* probe_copy(size_t from, u32 seq) const {
        for (size_t i = from; i < log.frames.size(); i++)
            if (is_tcp_data(log.frames[i], port, seq) && log.frames[i].parsed.tcp.payload.size() == 1)
                return &log.frames[i];
        return nullptr;
    }

    unsigned resets(size_t from) const {
        unsigned count = 0;
        for (size_t i = from; i < log.frames.size(); i++)
            count += is_tcp_of(log.frames[i], port) && (log.frames[i].parsed.tcp.flags & kTcpRst);
        return count;
    }

    // Fill the paused venue's buffer and wait for the first probe and its answer
    const EngineFrame* close_window(Peer::Connection* connection, size_t& answered_from) {
        const EngineFrame* probe =
            fill_window_to_probe(bench, log, port, connection, kOrdersPerRound, "the first zero-window probe");
        if (!probe) return nullptr;
        answered_from = arrivals.frames.size();
        u32 seq = probe->parsed.tcp.seq;
        size_t index = size_t(probe - log.frames.data());
        bench.run_until([&] { return answer(answered_from, seq) != nullptr; }, 20, "the venue's answer to the probe");
        return &log.frames[index];
    }

    // Let the venue read again, then check that the session kept its state and that the held orders went
    void reopen_and_judge(const char* label, Peer::Connection* connection, size_t round_from, size_t round_events,
                          size_t messages_before, u64 opened_at_ps) {
        size_t expected = messages_before + kOrdersPerRound;
        bench.run_until(
            [&] { return connection->host_messages.size() >= expected || bench.session_state(0) != kStateEstablished; },
            400, "the held orders at the venue");
        int state = bench.session_state(0);
        const EventRecord* event = last_event(bench, 0, round_events);
        unsigned rst = resets(round_from);
        size_t delivered = connection->host_messages.size() - messages_before;
        double waited_us = (double(bench.now_ps) - double(opened_at_ps)) / 1e6;
        Report::get().note("%s: %zu of %d held orders at the venue %.1f us after the venue read again, state %d, %u "
                           "RSTs", label, delivered, kOrdersPerRound, waited_us, state, rst);
        TB_CHECK(state == kStateEstablished && !event && rst == 0, "%s: the venue answered every probe and the "
                 "session left ESTABLISHED (state %d, %s, %u RSTs)", label, state,
                 event ? "an event was reported" : "no event", rst);
        TB_CHECK(delivered == size_t(kOrdersPerRound), "%s: %zu of the %d held orders reached the venue after the "
                 "window opened", label, delivered, kOrdersPerRound);
    }

    // The probe's resend on a closed window gives the time from an answered probe to the next expiry's frame,
    // and the venue's first read gives the time from the read to its window update at the engine
    bool calibrate() {
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection) return false;
        size_t round_from = log.frames.size(), round_events = bench.events.size();
        size_t messages = connection->host_messages.size();
        size_t answered_from = 0;
        const EngineFrame* probe = close_window(connection, answered_from);
        if (!probe) return false;
        u32 seq = probe->parsed.tcp.seq;
        u64 probe_ps = probe->start_ps;
        size_t after = size_t(probe - log.frames.data()) + 1;
        bench.run_until([&] { return probe_copy(after, seq) != nullptr; }, 2 * kProbeRtoNs / 1000.0,
                        "the probe's resend");
        const EngineFrame* copy = probe_copy(after, seq);
        if (!copy) return false;
        interval_ps = copy->start_ps - probe_ps;
        size_t copy_from = arrivals.frames.size();
        bench.run_until([&] { return answer(copy_from, seq) != nullptr; }, 20, "the venue's answer to the resend");
        size_t update_from = arrivals.frames.size();
        u64 read_ps = bench.now_ps;
        bench.peer->pause(0, false);
        bench.run_until([&] { return update(update_from) != nullptr; }, 20, "the window update");
        const ArrivalLog::Entry* opened = update(update_from);
        if (!opened) return false;
        lead_ps = opened->last_byte_ps - read_ps;
        Report::get().note("calibration: the probe at %u went again %.3f us after it, the window update reached the "
                           "engine %.1f ns after the venue read again", seq, double(interval_ps) / 1e6,
                           double(lead_ps) / 1000.0);
        reopen_and_judge("calibration", connection, round_from, round_events, messages, read_ps);
        settle(bench, 400, 3);
        return true;
    }

    // One closed window, its first probe answered, and the window update offset_ns from that probe's next expiry
    void play(double offset_ns) {
        char label[64];
        std::snprintf(label, sizeof label, "round %u, update at %+.0f ns", rounds, offset_ns);
        rounds++;
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection) return;
        size_t round_from = log.frames.size(), round_events = bench.events.size();
        size_t messages = connection->host_messages.size();
        u32 expiries_before = counter(bench, 0, kRtoExpiries);
        size_t answered_from = 0;
        const EngineFrame* probe = close_window(connection, answered_from);
        if (!probe) {
            Report::get().fail("%s: no zero-window probe", label);
            return;
        }
        u32 seq = probe->parsed.tcp.seq;
        size_t after = size_t(probe - log.frames.data()) + 1;
        u64 deadline_ps = probe->start_ps + interval_ps;
        u64 read_ps = u64(i64(deadline_ps) + i64(offset_ns * 1000) - i64(lead_ps));
        if (bench.now_ps > read_ps) {
            Report::get().fail("%s: the probe's answer came after the time to read again", label);
            return;
        }
        size_t update_from = arrivals.frames.size();
        bench.run_until([&] { return bench.now_ps >= read_ps; }, 2 * kProbeRtoNs / 1000.0, "the time to read again");
        bench.peer->pause(0, false);
        bench.run_until([&] { return update(update_from) != nullptr; }, 20, "the window update");
        const ArrivalLog::Entry* opened = update(update_from);
        if (!opened) return;
        double at_ns = (double(opened->last_byte_ps) - double(deadline_ps)) / 1000.0;
        u64 update_ps = opened->last_byte_ps;
        u32 update_ack = opened->parsed.tcp.ack;
        reopen_and_judge(label, connection, round_from, round_events, messages, read_ps);

        // Report what the expiry did with the window open
        const EngineFrame* copy = probe_copy(after, seq);
        const EngineFrame* first_data = nullptr;
        for (size_t i = after; i < log.frames.size() && !first_data; i++)
            if (is_tcp_of(log.frames[i], port) && !log.frames[i].parsed.tcp.payload.empty() &&
                log.frames[i].start_ps > update_ps)
                first_data = &log.frames[i];
        u32 expiries = counter(bench, 0, kRtoExpiries) - expiries_before;
        bool early = update_ps < deadline_ps && !(copy && copy->start_ps < update_ps);
        before_deadline += early;
        counted_after_update += early && expiries > 0;
        held_back += early && expiries > 0 && first_data && first_data->start_ps + 200000 > deadline_ps;
        Report::get().note("%s: window update with ACK %u at %+.1f ns from the expected resend, %s, first data "
                           "after it at %+.1f ns from seq %u (probe byte%+d), RTO_EXPIRIES +%u", label, update_ack,
                           at_ns, copy && copy->start_ps < update_ps ? "after the probe's resend" : "before any resend",
                           first_data ? (double(first_data->start_ps) - double(deadline_ps)) / 1000.0 : 0.0,
                           first_data ? first_data->parsed.tcp.seq : 0,
                           first_data ? int(first_data->parsed.tcp.seq - seq) : 0, expiries);
        TB_CHECK(first_data && first_data->parsed.tcp.seq == seq, "%s: the first data after the window update starts "
                 "at %u, expected snd_una %u", label, first_data ? first_data->parsed.tcp.seq : 0, seq);
        settle(bench, 400, 3);
    }

    void verdict() {
        int state = bench.session_state(0);
        const EventRecord* closed = find_event(bench, 0, kStateClosed, since);
        const EventRecord* clearing = find_event(bench, 0, kStateClearing, since);
        unsigned rst = resets(0);
        Report::get().note("zero-window-update-sweep: %u rounds, %u updates before the answered probe's expiry, %u "
                           "of them with the expiry counted after the update, %u of those with the first data less "
                           "than 200 ns ahead of the expected resend, %u RSTs, state %d", rounds, before_deadline,
                           counted_after_update, held_back, rst, state);
        TB_CHECK(state == kStateEstablished && !closed && !clearing && rst == 0, "zero-window-update-sweep: the "
                 "session was reset (state %d, CLOSED event %s, CLEARING event %s, %u RSTs)", state,
                 closed ? "seen" : "not seen", clearing ? "seen" : "not seen", rst);
        if (closed)
            Report::get().note("zero-window-update-sweep: CLOSED with cause %d (%s)", closed->cause,
                               closed->cause == kCauseRto ? "RTO retries" : "other");
        judge_sweep("zero-window-update-sweep", rounds, counted_after_update, 2,
                    "an RTO expiry of the answered probe after the window update reached the engine");
    }
};

// The venue keeps its window closed and answers every probe, and its window update falls from 2 us before to
// 2 us after the answered probe's next expiry, in finer steps where the expiry can come before the first segment
// in the opened window. At RETRIES 1 the session must never be reset and its held orders must go once the window
// opens (RFC 9293 section 3.8.6.1).
void test_zero_window_update_sweep(Bench& bench) {
    UpdateRig rig(bench);
    if (!rig.open()) return;
    if (!rig.calibrate()) return;
    std::vector<double> offsets = {-2000, -1500, -1000, 500, 1000, 1500, 2000};
    for (double offset = -700; offset <= 100; offset += 80) offsets.push_back(offset);
    std::sort(offsets.begin(), offsets.end());
    for (double offset : offsets) rig.play(offset + double(bench.random.below(8)) * 1.7);
    rig.verdict();
    bench.write(kRetries, kRetriesDefault);
    settle(bench, 400, 3);
    bench.axil_delay_probability = 0.3;
    end_test(bench);
}


// Close of one session with its FIN lost once while another streams

constexpr int kCloser = 0, kStreamer = 1;
constexpr u32 kCloserMinRtoNs = 20000, kCloserMaxRtoNs = 40000;
constexpr int kFinRounds = 6;

// Orders for one session at random gaps while the bench runs
class OrderStream {
public:
    OrderStream(Bench& bench, u16 first_user, int users) : bench(bench), first_user(first_user), users(users) {}
    Bench& bench;
    u16 first_user;
    int users;
    bool on = true;
    unsigned pushed = 0;
    u64 next_ps = 0;

    void step() {
        if (on && bench.now_ps >= next_ps) {
            u8 type = kOrderTypes[bench.random.below(kOrderTypeCount)];
            bench.push_order(u16(first_user + bench.random.below(u64(users))), type, type_length(type));
            pushed++;
            next_ps = bench.now_ps + 30000 + bench.random.below(40000);
        }
        bench.step();
    }

    bool run_until(const std::function<bool()>& done, double timeout_us, const char* what) {
        u64 limit = bench.now_ps + u64(timeout_us * 1e6);
        while (!done()) {
            if (bench.now_ps > limit) {
                Report::get().fail("timeout after %.1f us waiting for %s", timeout_us, what);
                return false;
            }
            step();
        }
        return true;
    }

    void run_ns(double ns) {
        u64 limit = bench.now_ps + u64(ns * 1000);
        while (bench.now_ps < limit) step();
    }
};

bool saw_event(Bench& bench, int session, int state, size_t since) {
    return find_event(bench, session, state, since) != nullptr;
}

// Session 0 closes while session 1 streams orders, and the venue drops session 0's FIN once. The FIN must go again
// after one RTO and the session close in order, and session 1's orders must all reach the venue once and in
// order, with every frame of session 1 that a retransmission aborted sent again whole.
void test_fin_retx_streaming(Bench& bench) {
    const u64 tolerance_ps = 1000000;
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.tcp.ack_every_segment = true;
    setup_common(bench, 2, 4);
    SessionSettings closer;
    closer.cutoff = 0;
    closer.min_rto = kCloserMinRtoNs;
    closer.max_rto = kCloserMaxRtoNs;
    closer.delack = 2000;
    closer.partition_base = 0;
    closer.partition_size = 4;
    SessionSettings streamer;
    streamer.cutoff = 300;
    streamer.delack = 2000;
    streamer.partition_base = 8;
    streamer.partition_size = 16;
    if (!bench.open_session(kCloser, closer) || !bench.open_session(kStreamer, streamer)) return;
    settle(bench, 200, 5);
    const u16 closer_port = bench.session_port(kCloser), streamer_port = bench.session_port(kStreamer);
    EngineLog log;
    log.attach(bench);
    OrderStream stream(bench, 5, 4);
    Report::get().note("session 1 streams an order every 30 to 70 ns from here on");
    stream.run_ns(5000);

    auto is_fin = [](const TcpSegment& segment) { return (segment.flags & kTcpFin) != 0; };
    unsigned good_rounds = 0;
    for (int round = 0; round < kFinRounds; round++) {
        size_t since = bench.events.size(), from = log.frames.size();

        // Open session 0 again after its last close
        if (round > 0) {
            bench.write_session(kCloser, closer);
            bench.command(kCloser, 1);
            bool open = stream.run_until([&] { return saw_event(bench, kCloser, kStateEstablished, since); }, 400,
                                         "session 0 to open again");
            bench.unstable[kCloser].push_back({bench.unstable_since[kCloser], bench.now_ps});
            if (!open) break;
            since = bench.events.size();
        }
        Peer::Connection* connection = bench.peer->current(kCloser);
        if (!connection) break;

        // Send a few orders on session 0 and let the venue acknowledge them
        for (int i = 0; i < 6; i++) bench.push_order(1, 3, 32);
        stream.run_ns(8000);

        // Close with the FIN dropped once, and send venue messages while the FIN waits for its RTO
        bench.to_peer.drop_matching(kCloser, is_fin, 1);
        u64 close_ps = bench.now_ps;
        bench.unstable_since[kCloser] = close_ps;
        bench.command(kCloser, 2);
        bool first_fin = stream.run_until(
            [&] {
                for (size_t i = from; i < log.frames.size(); i++)
                    if (is_tcp_of(log.frames[i], closer_port) && (log.frames[i].parsed.tcp.flags & kTcpFin))
                        return true;
                return false;
            },
            50, "the first FIN of session 0");
        if (first_fin) {
            stream.run_ns(3000);
            bench.peer->send_unsolicited(kCloser, 26);
            stream.run_ns(3000);
            bench.peer->send_unsolicited(kCloser, 26);
        }
        bool closed = stream.run_until([&] { return saw_event(bench, kCloser, kStateClosed, since); }, 400,
                                       "session 0 to close");
        bench.unstable[kCloser].push_back({close_ps, bench.now_ps});
        bench.to_peer.clear_matches();

        // Check the FINs and the close
        std::vector<const EngineFrame*> fins;
        unsigned resets = 0;
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp_of(frame, closer_port)) continue;
            if (frame.parsed.tcp.flags & kTcpFin) fins.push_back(&frame);
            resets += (frame.parsed.tcp.flags & kTcpRst) != 0;
        }
        const EventRecord* closed_event = find_event(bench, kCloser, kStateClosed, since);
        int cause = closed_event ? closed_event->cause : -1;
        double interval_us = fins.size() >= 2 ? (double(fins[1]->start_ps) - double(fins[0]->start_ps)) / 1e6 : 0;
        bool fin_wait = saw_event(bench, kCloser, kStateFinWait1, since);
        bool time_wait = saw_event(bench, kCloser, kStateTimeWait, since);
        Report::get().note("round %d: session 0 %s with cause %d, %zu FINs, the second %.3f us after the first, %u "
                           "RSTs, FIN_WAIT_1 %s, TIME_WAIT %s", round, closed ? "CLOSED" : "not closed", cause,
                           fins.size(), interval_us, resets, fin_wait ? "seen" : "not seen",
                           time_wait ? "seen" : "not seen");
        TB_CHECK(closed && cause != kCauseRto && resets == 0, "round %d: session 0 %s with cause %d and %u RSTs, "
                 "expected an orderly close", round, closed ? "CLOSED" : "not closed", cause, resets);
        TB_CHECK(fin_wait && time_wait, "round %d: session 0 closed without passing FIN_WAIT_1 and TIME_WAIT", round);
        TB_CHECK(fins.size() == 2, "round %d: %zu FINs of session 0, expected the lost one and one resend", round,
                 fins.size());
        if (fins.size() >= 2) {
            u64 gap_ps = fins[1]->start_ps - fins[0]->start_ps;
            TB_CHECK(gap_ps + tolerance_ps >= u64(kCloserMinRtoNs) * 1000 &&
                         gap_ps <= u64(kCloserMaxRtoNs) * 1000 + tolerance_ps,
                     "round %d: the FIN went again %.3f us after the lost one, expected one RTO of %u to %u ns", round,
                     double(gap_ps) / 1e6, kCloserMinRtoNs, kCloserMaxRtoNs);
            TB_CHECK(fins[1]->parsed.tcp.seq == fins[0]->parsed.tcp.seq, "round %d: the FIN went again at seq %u, "
                     "the lost one at %u", round, fins[1]->parsed.tcp.seq, fins[0]->parsed.tcp.seq);
        }
        unsigned streamer_frames = 0;
        for (size_t i = from; i < log.frames.size(); i++) streamer_frames += is_tcp_of(log.frames[i], streamer_port);
        Report::get().note("round %d: %u good frames of session 1 on the line meanwhile, %u orders pushed so far",
                           round, streamer_frames, stream.pushed);
        good_rounds += closed && fins.size() == 2;
        stream.run_ns(3000);
    }

    // Stop the stream and let every order reach the venue
    stream.on = false;
    settle(bench, 600, 10);

    // Check each cut frame of session 1 whose header survived
    unsigned cut = 0, readable = 0, resent = 0, unreadable = 0, resend_behind = 0;
    for (size_t i = 0; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!frame.poisoned) continue;
        cut++;
        u16 port = 0, ip_length = 0;
        u32 seq = 0;
        if (kept_length(frame.bytes) < 42 || !raw_tcp(frame.bytes, port, seq, ip_length)) {
            unreadable++;
            Report::get().note("frame cut after %zu bytes at %.3f us, too short to tell its session",
                               kept_length(frame.bytes), frame.start_ps / 1e6);
            continue;
        }
        if (port != streamer_port || ip_length <= 40) continue;
        readable++;
        const EngineFrame* again = nullptr;
        for (size_t j = i + 1; j < log.frames.size() && !again; j++) {
            const EngineFrame& later = log.frames[j];
            if (!is_tcp_of(later, streamer_port) || later.parsed.tcp.payload.empty()) continue;
            u32 start = later.parsed.tcp.seq, end = start + u32(later.parsed.tcp.payload.size());
            if (seq_le(start, seq) && seq_lt(seq, end)) again = &later;
        }
        resent += again != nullptr;
        const EngineFrame* next_closer = nullptr;
        for (size_t j = i + 1; j < log.frames.size() && !next_closer; j++)
            if (is_tcp_of(log.frames[j], closer_port)) next_closer = &log.frames[j];
        bool fin_again = false;
        if (next_closer && (next_closer->parsed.tcp.flags & kTcpFin))
            for (size_t j = 0; j < i; j++)
                fin_again |= is_tcp_of(log.frames[j], closer_port) && (log.frames[j].parsed.tcp.flags & kTcpFin) &&
                             log.frames[j].parsed.tcp.seq == next_closer->parsed.tcp.seq;
        bool behind = fin_again && next_closer->start_ps <= frame.start_ps + 1000000;
        resend_behind += behind;
        std::string closer_text = "no frame of session 0 after it";
        if (next_closer) {
            char text[96];
            const TcpSegment& tcp = next_closer->parsed.tcp;
            std::snprintf(text, sizeof text, "session 0's next frame (%s) %.1f ns after its start",
                          (tcp.flags & kTcpFin) ? "FIN" : tcp.payload.empty() ? "ACK" : "data",
                          (double(next_closer->start_ps) - double(frame.start_ps)) / 1000.0);
            closer_text = text;
        }
        Report::get().note("data frame of session 1 at seq %u cut after %zu bytes at %.3f us, %s, %s", seq,
                           kept_length(frame.bytes), frame.start_ps / 1e6,
                           again ? "its bytes sent again whole" : "its bytes never sent again", closer_text.c_str());
        TB_CHECK(again, "the data frame of session 1 at seq %u cut at %.3f us was never sent again whole", seq,
                 frame.start_ps / 1e6);
        TB_CHECK(behind, "the data frame of session 1 at seq %u cut at %.3f us had no resend of session 0's FIN "
                 "within 1 us behind it", seq, frame.start_ps / 1e6);
    }

    // Count session 1's admitted orders at the venue
    size_t admitted = 0;
    for (const OrderRecord& order : bench.orders) admitted += order.session == kStreamer && order.accepted;
    Peer::Connection* venue = bench.peer->current(kStreamer);
    size_t delivered = venue ? venue->host_messages.size() : 0;
    unsigned duplicates = venue ? venue->tcp->duplicates : 0, mismatched = venue ? venue->tcp->mismatched_bytes : 0;
    Report::get().note("session 1: %u orders pushed, %zu admitted, %zu at the venue, %u duplicate segments and %u "
                       "mismatched bytes at the venue, RETRANSMITS %u; %u frames cut on the line, %u of session 1 "
                       "with data, %u of them sent again and %u with session 0's FIN resend behind them, %u too "
                       "short to tell", stream.pushed, admitted, delivered, duplicates, mismatched,
                       counter(bench, kStreamer, kRetransmits), cut, readable, resent, resend_behind, unreadable);
    TB_CHECK(admitted > 0 && delivered == admitted, "session 1: %zu orders admitted and %zu reached the venue",
             admitted, delivered);
    TB_CHECK(duplicates == 0 && mismatched == 0, "session 1: the venue saw %u duplicate segments and %u mismatched "
             "bytes with no loss on the line", duplicates, mismatched);
    judge_sweep("fin-retx-streaming", kFinRounds, good_rounds, kFinRounds,
                "session 0 closed with its FIN sent twice while session 1 streamed");
    end_test(bench);
}

// Early frame cut at its latch against another session's fast retransmit

constexpr int kLossy = 0, kBatched = 1;
constexpr u32 kLatchCutoffNs = 401;
constexpr u32 kSmallBuffer = 128;
constexpr double kEngineCoreNs = 1.7391304;
constexpr size_t kBeatBytes = 32, kLineWordBytes = 8;

// Convert an interval of the engine's clock to harness time
u64 engine_interval_ps(u64 ns) { return u64(double(ns) * double(kCorePeriodPs) / kEngineCoreNs); }

enum class LatchKind { kHeld, kWordCut, kBeatCut, kLaterCut, kWhole, kUnseen };

// Take only a frame cut to its first line word as cut at its latch. A resend also aborts a whole early frame
// after beat 0 when its window is open, so a frame that keeps its first beat can be either.
bool latch_cut(LatchKind kind) { return kind == LatchKind::kWordCut; }

const char* latch_kind_name(LatchKind kind) {
    switch (kind) {
    case LatchKind::kHeld: return "held by the window";
    case LatchKind::kWordCut: return "cut to its first line word";
    case LatchKind::kBeatCut: return "cut after beat 0";
    case LatchKind::kLaterCut: return "cut after a later beat";
    case LatchKind::kWhole: return "sent whole";
    default: return "not seen";
    }
}

struct LatchRound {
    int index = 0, shrink_offset = 0;
    LatchKind kind = LatchKind::kUnseen;
    double window_ns = 0, third_ns = 0, resend_ns = 0;
    bool placed = false;
};

class LatchRig {
public:
    explicit LatchRig(Bench& bench) : bench(bench) {}
    Bench& bench;
    EngineLog log;
    ArrivalLog arrivals;
    PeerAck peer_ack;
    u16 lossy_port = 0, batched_port = 0;
    u64 third_lead_ps = 30000;
    std::vector<LatchRound> results;
    double worst_resend_ns[5] = {0, 0, 0, 0, 0};

    bool open() {
        quiet_venue(bench);
        setup_common(bench, 2, 4);
        bench.peer->config.tcp.delack_ps = 2000000;
        SessionSettings lossy;
        lossy.cutoff = 0;
        lossy.delack = 2000;
        lossy.partition_base = 0;
        SessionSettings batched;
        batched.cutoff = kLatchCutoffNs;
        batched.delack = 2000;
        batched.partition_base = 8;

        // Shorten the RTO because a batch sent whole into the small window is trimmed by the venue
        batched.min_rto = 10000;
        batched.max_rto = 10000;
        if (!bench.open_session(kLossy, lossy) || !bench.open_session(kBatched, batched)) return false;
        bench.ingress_gap = 0;
        settle(bench, 200, 5);
        lossy_port = bench.session_port(kLossy);
        batched_port = bench.session_port(kBatched);
        bool seen = learn_venue_ack(bench, log, arrivals, peer_ack, lossy_port, 200, 4);
        TB_CHECK(seen, "no ACK of the venue on session 0 after its first order");
        return seen;
    }

    // Arrival of the crafted third duplicate ACK after a time
    const ArrivalLog::Entry* third_arrival(u16 id, u64 after_ps) const {
        for (const ArrivalLog::Entry& entry : arrivals.frames)
            if (entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.ip_id == id && entry.arrival_ps > after_ps)
                return &entry;
        return nullptr;
    }

    // First segment of the venue to the batched session from an arrival position on
    const ArrivalLog::Entry* window_arrival(size_t from) const {
        for (size_t i = from; i < arrivals.frames.size(); i++) {
            const ArrivalLog::Entry& entry = arrivals.frames[i];
            if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == batched_port)
                return &entry;
        }
        return nullptr;
    }

    const EngineFrame* resend_of(u32 una, u64 after_ps) const {
        for (const EngineFrame& frame : log.frames)
            if (frame.start_ps > after_ps && is_tcp_data(frame, lossy_port, una)) return &frame;
        return nullptr;
    }

    // Venue copies of an order on the batched session
    unsigned copies_at_venue(u64 coid) const {
        Peer::Connection* venue = bench.peer->current(kBatched);
        if (!venue) return 0;
        unsigned copies = 0;
        for (const Bytes& message : venue->host_messages) copies += message.size() >= 16 && get64le(&message[8]) == coid;
        return copies;
    }

    bool in_venue_order(const std::vector<size_t>& orders) const {
        Peer::Connection* venue = bench.peer->current(kBatched);
        if (!venue) return false;
        size_t position = 0;
        for (const Bytes& message : venue->host_messages) {
            if (message.size() < 16) continue;
            u64 coid = get64le(&message[8]);
            if (position < orders.size() && coid == bench.orders[orders[position]].coid) position++;
        }
        return position == orders.size();
    }

    // Fast retransmit of the lossy session on an idle line, which times the third duplicate ACK's way in
    bool calibrate() {
        settle(bench, 400, 4);
        u16 id = 0xB000;
        DuplicateAcks dup = inject_two_duplicate_acks(bench, peer_ack, id);
        u64 injected_ps = bench.now_ps;
        inject(bench, dup.frames[2]);
        const ArrivalLog::Entry* third = nullptr;
        const EngineFrame* resend = nullptr;
        bench.run_until(
            [&] {
                third = third_arrival(u16(id + 2), injected_ps);
                resend = third ? resend_of(dup.una, third->last_byte_ps) : nullptr;
                return resend != nullptr;
            },
            40, "the calibration resend");
        bench.peer->hold_acks(kLossy, false);
        bench.run_ns(1000);
        if (!third || !resend) {
            Report::get().fail("early-latch-retx-sweep: no resend of seq %u on an idle line", dup.una);
            return false;
        }
        third_lead_ps = third->last_byte_ps - injected_ps;
        double latency = (double(resend->start_ps) - double(third->last_byte_ps)) / 1000.0;
        Report::get().note("calibration: the third duplicate ACK's last byte reaches the engine %.2f ns after it is "
                           "queued, and the resend starts %.2f ns after that byte on an idle line",
                           double(third_lead_ps) / 1000.0, latency);
        TB_CHECK(latency <= 100, "calibration: resend %.2f ns after the third duplicate ACK on an idle line", latency);
        return true;
    }

    LatchRound play(int index, double target_ns, int shrink_offset) {
        LatchRound round;
        round.index = index;
        round.shrink_offset = shrink_offset;
        settle(bench, 400, 4);

        // Hold three segments of the lossy session and send two duplicate ACKs
        u16 id = u16(0xB003 + 3 * index);
        DuplicateAcks dup = inject_two_duplicate_acks(bench, peer_ack, id);
        Peer::Connection* venue = bench.peer->current(kBatched);
        if (!venue) return round;
        u32 stream_end = venue->tcp->rcv_nxt;

        // Open a batch of 192 bytes on the batched session
        size_t from = log.frames.size(), arrived = arrivals.frames.size();
        std::vector<size_t> orders;
        for (u16 user = 5; user <= 7; user++) orders.push_back(bench.push_order(user, 0, 64));
        bench.run_until([&] { return bench.orders[orders[0]].accepted; }, 5, "the first order of the batch");
        const OrderRecord& first = bench.orders[orders[0]];
        u64 deadline_ps = first.last_ps + engine_interval_ps(kLatchCutoffNs);
        double deadline_cycle = double(first.last_cycle) + double(kLatchCutoffNs) / kEngineCoreNs;

        // Shrink the batched session's window near its latch
        while (double(bench.core_cycle) < deadline_cycle + shrink_offset) bench.step();
        record_fault(bench, kBatched, "window shrink");
        u64 shrink_ps = bench.now_ps;
        bench.peer->set_receive_buffer(kBatched, kSmallBuffer);

        // Queue the third duplicate ACK for its last byte at the target, or right behind the window update
        u64 target_ps = u64(i64(deadline_ps) + i64(target_ns * 1000));
        u64 queue_ps = target_ps > third_lead_ps ? target_ps - third_lead_ps : 0;
        while (bench.now_ps < queue_ps) bench.step();
        u64 injected_ps = bench.now_ps;
        inject(bench, dup.frames[2]);

        // Open the window again and wait for the resend and the batch at the venue
        while (bench.now_ps < shrink_ps + 1500000) bench.step();
        u64 restore_ps = bench.now_ps;
        bench.peer->set_receive_buffer(kBatched, 1u << 20);
        const ArrivalLog::Entry* third = nullptr;
        const EngineFrame* resend = nullptr;
        bench.run_until(
            [&] {
                third = third_arrival(u16(id + 2), injected_ps);
                resend = third ? resend_of(dup.una, third->last_byte_ps) : nullptr;
                bool delivered = true;
                for (size_t order : orders) delivered &= copies_at_venue(bench.orders[order].coid) > 0;
                return resend && delivered;
            },
            40, "the resend and the batch at the venue");
        bench.peer->hold_acks(kLossy, false);
        bench.run_ns(1000);
        third = third_arrival(u16(id + 2), injected_ps);
        resend = third ? resend_of(dup.una, third->last_byte_ps) : nullptr;
        const ArrivalLog::Entry* window = window_arrival(arrived);
        if (!third || !resend || !window) {
            Report::get().fail("round %d: third duplicate ACK %s, resend %s, window update %s", index,
                               third ? "seen" : "not seen", resend ? "seen" : "not seen", window ? "seen" : "not seen");
            return round;
        }
        auto from_deadline = [&](u64 time_ps) { return (double(time_ps) - double(deadline_ps)) / 1000.0; };
        round.window_ns = from_deadline(window->last_byte_ps);
        round.third_ns = from_deadline(third->last_byte_ps);
        round.resend_ns = (double(resend->start_ps) - double(third->last_byte_ps)) / 1000.0;
        round.placed = third->last_byte_ps <= target_ps + kMacPeriodPs * 2;

        // Classify the batch by its poisoned frame or its first good data frame before the window opens
        const EngineFrame* cut = nullptr;
        const EngineFrame* early_good = nullptr;
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (frame.poisoned && !cut) cut = &frame;
            if (is_tcp_of(frame, batched_port) && !frame.parsed.tcp.payload.empty() && frame.start_ps < restore_ps &&
                !early_good)
                early_good = &frame;
        }
        if (cut && kept_length(cut->bytes) <= kLineWordBytes)
            round.kind = LatchKind::kWordCut;
        else if (cut)
            round.kind = kept_length(cut->bytes) <= kBeatBytes ? LatchKind::kBeatCut : LatchKind::kLaterCut;
        else if (early_good && early_good->parsed.tcp.payload.size() > kSmallBuffer)
            round.kind = LatchKind::kWhole;
        else
            round.kind = LatchKind::kHeld;
        worst_resend_ns[int(round.kind)] = std::max(worst_resend_ns[int(round.kind)], round.resend_ns);
        std::string cut_text = "no poisoned frame";
        if (cut) {
            char text[96];
            std::snprintf(text, sizeof text, "poisoned frame of %zu bytes (%zu kept) at %+.2f ns", cut->size,
                          kept_length(cut->bytes), from_deadline(cut->start_ps));
            cut_text = text;
        }
        Report::get().note("round %d: window shrink %+d cycles, its update's last byte at %+.2f ns, third duplicate "
                           "ACK's last byte at %+.2f ns (%+.1f cycles, %.2f ns behind the update%s): batch %s, %s, "
                           "resend %.2f ns after the third duplicate ACK", index, shrink_offset, round.window_ns,
                           round.third_ns, round.third_ns / kEngineCoreNs, round.third_ns - round.window_ns,
                           round.placed ? "" : ", queued behind it", latch_kind_name(round.kind), cut_text.c_str(),
                           round.resend_ns);

        // Check the resend, the cut frame and the batch's way to the venue
        TB_CHECK(round.resend_ns <= 100, "round %d: resend %.2f ns after the third duplicate ACK's last byte, 100 ns "
                 "allowed", index, round.resend_ns);
        if (cut) {
            TB_CHECK(cut->size >= 64, "round %d: poisoned frame of %zu bytes", index, cut->size);
            u16 port = 0, ip_length = 0;
            u32 seq = 0;
            if (kept_length(cut->bytes) >= 36 && raw_tcp(cut->bytes, port, seq, ip_length))
                TB_CHECK(port == batched_port, "round %d: poisoned frame of port %u", index, port);
        }
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (is_tcp_of(frame, batched_port) && !frame.parsed.tcp.payload.empty() && frame.start_ps < restore_ps &&
                round.kind != LatchKind::kWhole)
                TB_CHECK(frame.parsed.tcp.payload.size() <= kSmallBuffer, "round %d: %zu bytes sent into a window of "
                         "%u", index, frame.parsed.tcp.payload.size(), kSmallBuffer);
        }
        const EngineFrame* first_data = first_data_frame(log, from, batched_port);
        TB_CHECK(first_data && first_data->parsed.tcp.seq == stream_end, "round %d: first good data frame of the "
                 "batch at seq %u, the stream ended at %u", index, first_data ? first_data->parsed.tcp.seq : 0,
                 stream_end);
        for (size_t order : orders)
            TB_CHECK(copies_at_venue(bench.orders[order].coid) == 1, "round %d: order %zu reached the venue %u times",
                     index, order, copies_at_venue(bench.orders[order].coid));
        TB_CHECK(in_venue_order(orders), "round %d: the batch's orders reached the venue out of order", index);
        return round;
    }
};

// Session 1 opens a batch of three orders with a 401 ns cutoff, and the venue shrinks its window to 128 bytes
// near the batch's close so that its early frame no longer fits at the latch. Session 0 holds three segments
// and gets two duplicate ACKs, and its third is placed in 1 ns steps from 32 ns before to 16 ns after the
// batch's deadline. Session 0's resend must start within 100 ns of the third duplicate ACK's last byte, the
// batch's early frame must be poisoned or absent, and the batch must reach the venue once and in order. The
// window shrink is first found with the third duplicate ACK 40 ns after the deadline, and then moved by a cycle
// after each round to stay at the latch.
void test_early_latch_retx_sweep(Bench& bench) {
    LatchRig rig(bench);
    if (!rig.open()) return;
    if (!rig.calibrate()) return;
    int shrink_offset = -60, step = 4, index = 0;
    auto adapt = [&](LatchKind kind) {
        if (kind == LatchKind::kHeld) shrink_offset += step;
        if (kind == LatchKind::kWhole || kind == LatchKind::kBeatCut || kind == LatchKind::kLaterCut) {
            step = 1;
            shrink_offset -= 1;
        }
    };

    // Find the window shrink that cuts the batch at its latch
    bool found = false;
    for (int search = 0; search < 12 && !found; search++) {
        LatchRound round = rig.play(index++, 40 + double(bench.random.below(4)) * 0.6, shrink_offset);
        if (round.kind == LatchKind::kUnseen) return;
        rig.results.push_back(round);
        found = latch_cut(round.kind);
        adapt(round.kind);
    }
    Report::get().note("early-latch-retx-sweep: %s at a window shrink of %+d cycles from the deadline",
                       found ? "batch cut at its latch" : "no batch cut at its latch yet", shrink_offset);
    step = 1;

    // Sweep the third duplicate ACK across the latch
    for (double target = -32; target <= 16; target += 1) {
        LatchRound round = rig.play(index++, target + double(bench.random.below(4)) * 0.6, shrink_offset);
        if (round.kind == LatchKind::kUnseen) break;
        rig.results.push_back(round);
        adapt(round.kind);
    }
    settle(bench, 400, 10);

    // Tally the placements, and hold a whole batch against every earlier window update that cut one
    unsigned counts[5] = {0, 0, 0, 0, 0}, near = 0, placed = 0;
    double worst_ns = 0;
    double latest_cut_ns = -1e9, closest_ns = 1e9;
    for (const LatchRound& round : rig.results) {
        counts[int(round.kind)]++;
        placed += round.placed;
        worst_ns = std::max(worst_ns, round.resend_ns);
        if (latch_cut(round.kind)) {
            latest_cut_ns = std::max(latest_cut_ns, round.window_ns);
            closest_ns = std::min(closest_ns, std::fabs(round.third_ns));
            near += std::fabs(round.third_ns) <= 4 * kEngineCoreNs;
        }
    }

    // Allow a cycle of each clock, because the window update crosses from the MAC clock to the core clock
    const double crossing_ns = double(kMacPeriodPs + kCorePeriodPs) / 1000.0;
    for (const LatchRound& round : rig.results)
        if (round.kind == LatchKind::kWhole || round.kind == LatchKind::kLaterCut)
            TB_CHECK(round.window_ns > latest_cut_ns - crossing_ns, "round %d: the batch went "
                     "whole with its window update's last byte at %+.2f ns, while one at %+.2f ns cut it at the "
                     "latch", round.index, round.window_ns, latest_cut_ns);
    Report::get().note("early-latch-retx-sweep: %zu rounds, third duplicate ACK placed at its target in %u, worst "
                       "resend %.2f ns after its last byte, closest third duplicate ACK to a cut batch's deadline "
                       "%.2f ns", rig.results.size(), placed, worst_ns, closest_ns);
    for (int kind = 0; kind < 5; kind++)
        Report::get().note("early-latch-retx-sweep: batch %s in %u rounds, worst resend %.2f ns",
                           latch_kind_name(LatchKind(kind)), counts[kind], rig.worst_resend_ns[kind]);
    judge_sweep("early-latch-retx-sweep", unsigned(rig.results.size()), near, 2,
                "batch cut at its latch with the third duplicate ACK's last byte within 4 cycles of its deadline");
    end_test(bench);
}

}  // namespace

const std::vector<TestEntry>& cover_tests() {
    static std::vector<TestEntry> tests = {
        {"preempt-ack-own-delack", test_preempt_ack_own_delack},
        {"preempt-ack-dup-owed", test_preempt_ack_dup_owed},
        {"zero-window-update-sweep", test_zero_window_update_sweep},
        {"fin-retx-streaming", test_fin_retx_streaming},
        {"early-latch-retx-sweep", test_early_latch_retx_sweep},
    };
    return tests;
}
