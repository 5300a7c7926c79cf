// Retransmission preemption of pure ACKs, control and ARP frames
#include "tb_tests.h"

#include <algorithm>

namespace {

constexpr double kPreemptRtoNs = 10000;
constexpr u64 kAskerMac = 0x025500000100ull;
constexpr u32 kAskerIp = 0x0A000080;

enum class Preempted { kAck, kSyn, kFin, kRst, kArpRequest, kArpReply };

const char* preempted_name(Preempted kind) {
    switch (kind) {
    case Preempted::kAck: return "pure ACK";
    case Preempted::kSyn: return "SYN";
    case Preempted::kFin: return "FIN";
    case Preempted::kRst: return "RST";
    case Preempted::kArpRequest: return "ARP request";
    default: return "ARP reply";
    }
}

// How a frame that was not whole before the resend is told
constexpr const char* kHeldBehind = "waited behind the resend";

// Bytes that a poisoned frame kept of a whole frame sent later, or -1 when it is no cut copy of it. The MAC
// pads a cut frame with zeros to 60 bytes, and the IP ID and IP checksum of the copy sent again may differ.
int kept_bytes(const Bytes& cut, const Bytes& whole) {
    if (cut.size() < 64 || whole.size() < 64 || cut.size() > whole.size()) return -1;
    size_t body = cut.size() - 4;
    size_t kept = body;
    while (kept > 0 && cut[kept - 1] == 0) kept--;
    for (size_t i = 0; i < kept; i++)
        if (i != 18 && i != 19 && i != 24 && i != 25 && cut[i] != whole[i]) return -1;
    return int(kept);
}

// One frame of the preempted class, a resend of session 0 placed around it, and what the line showed
struct PreemptRound {
    int index = 0;
    double offset_ns = 0;
    u64 deadline_ps = 0, stimulus_ps = 0;
    size_t from = 0, after_original = 0;
    u32 lost_seq = 0;
    u32 expected_seq = 0, expected_ack = 0;
    u64 asker_mac = 0;
    u32 asker_ip = 0;
};

class PreemptRig {
public:
    PreemptRig(Bench& bench, Preempted kind, const char* name) : bench(bench), kind(kind), name(name) {}
    Bench& bench;
    Preempted kind;
    const char* name;
    EngineLog log;
    u16 port0 = 0, port1 = 0;
    SessionSettings lossy, other;
    u64 lead_ps = 0;
    int rounds = 0;
    unsigned aborted = 0, sent_again = 0, deep_cuts = 0;
    double worst_ns = 0;
    std::vector<int> kept_list;

    bool needs_open_session() const { return kind == Preempted::kAck || kind == Preempted::kFin || kind == Preempted::kRst; }
    bool opens_in_round() const { return kind == Preempted::kSyn || kind == Preempted::kArpRequest; }

    bool open() {
        bench.peer->config.unsolicited_probability = 0;
        bench.axil_delay_probability = 0;
        setup_common(bench, 2, 2);

        // Allow no SYN and no ARP retry, so that an aborted request counted as one closes the session
        bench.write(0x0054, 0x00000800);
        lossy.cutoff = 0;
        lossy.min_rto = u32(kPreemptRtoNs);
        lossy.max_rto = u32(kPreemptRtoNs);
        other.cutoff = 0;
        other.partition_base = 8;
        other.static_next_hop = kind != Preempted::kArpRequest;
        if (!bench.open_session(0, lossy)) return false;
        if (needs_open_session()) {
            if (!bench.open_session(1, other)) return false;
        } else {
            bench.write_session(1, other);
        }
        settle(bench, 200);
        port0 = bench.session_port(0);
        port1 = bench.session_port(1);
        log.attach(bench);
        return true;
    }

    // Put session 1 where the class needs it before each round
    bool prepare() {
        if (needs_open_session() && bench.session_state(1) != 3) {
            size_t since = bench.events.size();
            if (bench.session_state(1) != 0) {
                bench.command(1, 3);
                bench.wait_state(1, 0, 200, since);
                bench.unstable[1].push_back({bench.unstable_since[1], bench.now_ps + 2000000});
            }
            if (!bench.open_session(1, other)) return false;
        }
        if (opens_in_round() && bench.session_state(1) != 0) {
            size_t since = bench.events.size();
            bench.command(1, 3);
            if (!bench.wait_state(1, 0, 200, since)) return false;
            bench.unstable[1].push_back({bench.unstable_since[1], bench.now_ps + 2000000});
        }
        settle(bench, 400, 5);
        return true;
    }

    // Start the class's frame, noting the values it must carry
    void stimulate(PreemptRound& round) {
        round.stimulus_ps = bench.now_ps;
        round.from = log.frames.size();
        Peer::Connection* connection = bench.peer->current(1);
        switch (kind) {
        case Preempted::kAck: {
            round.expected_ack = connection->tcp->snd_nxt;
            round.expected_seq = connection->tcp->rcv_nxt;
            TcpSegment ahead = peer_segment(bench, 1, Bytes(48, u8(0x40 + round.index)));
            ahead.seq += 4000;
            record_fault(bench, 1, "out of order");
            inject(bench, tcp_to_engine(ahead));
            break;
        }
        case Preempted::kSyn:
        case Preempted::kArpRequest:
            bench.command(1, 1);
            break;
        case Preempted::kFin:
            round.expected_seq = connection->tcp->rcv_nxt;
            bench.command(1, 2);
            break;
        case Preempted::kRst:
            round.expected_seq = connection->tcp->rcv_nxt;
            bench.command(1, 3);
            break;
        case Preempted::kArpReply:
            round.asker_mac = kAskerMac + u64(round.index);
            round.asker_ip = kAskerIp + u32(round.index);
            inject(bench, arp_frame(0xFFFFFFFFFFFFull, round.asker_mac, 1, round.asker_mac, round.asker_ip, 0, kEngineIp));
            break;
        }
    }

    // A good frame of the class that answers the round's stimulus
    bool wanted(const EngineFrame& frame, const PreemptRound& round) const {
        if (!frame.good) return false;
        const ParsedFrame& parsed = frame.parsed;
        if (kind == Preempted::kArpRequest || kind == Preempted::kArpReply) {
            if (parsed.kind != ParsedFrame::kArp) return false;
            const ArpPacket& arp = parsed.arp;
            bool from_us = arp.sender_ip == kEngineIp && arp.sender_mac.value() == kEngineMac;
            if (kind == Preempted::kArpRequest) return from_us && arp.operation == 1 && arp.target_ip == venue_ip(1);
            return from_us && arp.operation == 2 && arp.target_ip == round.asker_ip &&
                   arp.target_mac.value() == round.asker_mac && parsed.dest.value() == round.asker_mac;
        }
        if (parsed.kind != ParsedFrame::kTcp || parsed.tcp.source_port != port1) return false;
        const TcpSegment& segment = parsed.tcp;
        switch (kind) {
        case Preempted::kAck:
            return segment.flags == kTcpAck && segment.payload.empty() && segment.ack == round.expected_ack;
        case Preempted::kSyn: return (segment.flags & kTcpSyn) != 0;
        case Preempted::kFin: return (segment.flags & kTcpFin) != 0;
        default: return (segment.flags & kTcpRst) != 0;
        }
    }

    std::vector<const EngineFrame*> wanted_frames(const PreemptRound& round) const {
        std::vector<const EngineFrame*> found;
        for (size_t i = round.from; i < log.frames.size(); i++)
            if (wanted(log.frames[i], round)) found.push_back(&log.frames[i]);
        return found;
    }

    const EngineFrame* resend(const PreemptRound& round) const {
        for (size_t i = round.after_original; i < log.frames.size(); i++)
            if (is_tcp_data(log.frames[i], port0, round.lost_seq)) return &log.frames[i];
        return nullptr;
    }

    // Learn the time from the stimulus to the frame's start on an idle line
    bool calibrate() {
        if (!prepare()) return false;
        PreemptRound round;
        round.index = 999;
        stimulate(round);
        bench.run_until([&] { return !wanted_frames(round).empty(); }, 60, "the frame to time");
        auto found = wanted_frames(round);
        if (found.empty()) {
            Report::get().fail("%s: no %s seen on an idle line", name, preempted_name(kind));
            return false;
        }
        lead_ps = found[0]->start_ps - round.stimulus_ps;
        Report::get().note("%s: the frame starts %.2f ns after its stimulus on an idle line", name,
                           double(lead_ps) / 1000.0);
        finish_round(round);
        return true;
    }

    // Let the session settle after a round, and check what the class promises
    void finish_round(const PreemptRound& round) {
        size_t since = bench.events.size();
        switch (kind) {
        case Preempted::kSyn:
        case Preempted::kArpRequest: {
            bool established = bench.wait_state(1, 3, 400, 0) || bench.session_state(1) == 3;
            bench.unstable[1].push_back({bench.unstable_since[1], bench.now_ps});
            TB_CHECK(established, "%s round %d: session 1 did not reach ESTABLISHED with no retry allowed, state %d",
                     name, round.index, bench.session_state(1));
            (void)since;
            break;
        }
        case Preempted::kRst:
            TB_CHECK(bench.wait_state(1, 0, 50, 0) || bench.session_state(1) == 0,
                     "%s round %d: session 1 did not close after its RST", name, round.index);
            bench.unstable[1].push_back({bench.unstable_since[1], bench.now_ps + 2000000});
            break;
        default:
            break;
        }
    }

    ResendMeeting play(double offset_ns) {
        PreemptRound round;
        round.index = rounds++;
        round.offset_ns = offset_ns;
        if (!prepare()) {
            Report::get().fail("%s round %d: session 1 could not be prepared", name, round.index);
            return ResendMeeting::kUnseen;
        }

        // Lose one segment of session 0 and start the class's frame offset_ns from its RTO deadline
        Peer::Connection* connection = bench.peer->current(0);
        round.lost_seq = connection->tcp->rcv_nxt;
        const EngineFrame* original = lose_next_segment(bench, log, port0, round.lost_seq, name, round.index);
        if (!original) return ResendMeeting::kUnseen;
        round.deadline_ps = original->start_ps + u64(kPreemptRtoNs * 1000);
        round.after_original = size_t(original - log.frames.data()) + 1;
        run_to_stimulus(bench, round.deadline_ps, offset_ns, lead_ps);
        stimulate(round);
        bench.run_until([&] { return resend(round) && !wanted_frames(round).empty(); }, 60, "the resend and the frame");
        bench.run_ns(2000);

        const EngineFrame* resent = resend(round);
        auto good = wanted_frames(round);
        if (!resent || good.empty()) {
            Report::get().fail("%s round %d: resend %s, %s %s", name, round.index, resent ? "seen" : "not seen",
                               preempted_name(kind), good.empty() ? "not seen" : "seen");
            return ResendMeeting::kUnseen;
        }

        // Find the cut copies of the frame sent whole
        const EngineFrame& whole = *good[0];
        std::vector<std::pair<const EngineFrame*, int>> cuts;
        unsigned other_poisoned = 0;
        for (size_t i = round.from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!frame.poisoned) continue;
            int kept = kept_bytes(frame.bytes, whole.bytes);
            int needed = kind == Preempted::kArpRequest || kind == Preempted::kArpReply ? 22 : 34;
            if (kept >= needed) cuts.push_back({&frame, kept});
            else other_poisoned++;
        }
        ResendMeeting meeting = !cuts.empty()                         ? ResendMeeting::kAborted
                                : whole.start_ps < resent->start_ps ? ResendMeeting::kBefore
                                                                    : ResendMeeting::kAfter;
        double latency = (double(resent->start_ps) - double(round.deadline_ps)) / 1000.0;
        worst_ns = std::max(worst_ns, latency);
        std::string cut_text;
        for (auto& [frame, kept] : cuts) {
            char text[80];
            std::snprintf(text, sizeof text, ", cut after %d bytes at %+.1f ns", kept,
                          (double(frame->start_ps) - double(round.deadline_ps)) / 1000.0);
            cut_text += text;
            kept_list.push_back(kept);
            deep_cuts += kept >= 40;
        }
        Report::get().note("%s round %d: %s due %+.1f ns from the RTO deadline %s%s, sent whole at %+.1f ns, resend "
                           "%.2f ns after the deadline%s",
                           name, round.index, preempted_name(kind), offset_ns, meeting_name(meeting, kHeldBehind),
                           cut_text.c_str(),
                           (double(whole.start_ps) - double(round.deadline_ps)) / 1000.0, latency,
                           other_poisoned ? ", with another poisoned frame" : "");

        // Expect one whole copy, after the resend when the frame was aborted, carrying the same values
        TB_CHECK(latency <= 100, "%s round %d: resend %.2f ns after the RTO deadline, 100 ns allowed", name,
                 round.index, latency);
        TB_CHECK(good.size() == 1, "%s round %d: %zu whole copies of the %s", name, round.index, good.size(),
                 preempted_name(kind));
        if (meeting == ResendMeeting::kAborted) {
            aborted++;
            bool again = whole.start_ps > resent->start_ps;
            for (auto& cut : cuts) again &= cut.first->start_ps < resent->start_ps;
            sent_again += again;
            TB_CHECK(again, "%s round %d: the aborted %s was not sent again whole after the resend", name, round.index,
                     preempted_name(kind));
            TB_CHECK(cuts.size() == 1, "%s round %d: the %s was cut %zu times", name, round.index,
                     preempted_name(kind), cuts.size());
        }
        if (kind == Preempted::kFin || kind == Preempted::kRst)
            TB_CHECK(whole.parsed.tcp.seq == round.expected_seq, "%s round %d: the %s carries seq %u, snd_nxt is %u",
                     name, round.index, preempted_name(kind), whole.parsed.tcp.seq, round.expected_seq);
        if (kind == Preempted::kAck)
            TB_CHECK(whole.parsed.tcp.seq == round.expected_seq, "%s round %d: the pure ACK carries seq %u, snd_nxt is %u",
                     name, round.index, whole.parsed.tcp.seq, round.expected_seq);
        finish_round(round);
        return meeting;
    }

    void verdict() {
        std::sort(kept_list.begin(), kept_list.end());
        std::string kept_text;
        for (int kept : kept_list) kept_text += " " + std::to_string(kept);
        Report::get().note("%s: the %s aborted on the line in %u of %d rounds and sent again after the resend in %u, "
                           "cut after bytes:%s, worst resend %.2f ns after the RTO deadline",
                           name, preempted_name(kind), aborted, rounds, sent_again,
                           kept_text.empty() ? " none" : kept_text.c_str(), worst_ns);
        TB_CHECK(aborted >= 1, "%s: no %s was aborted on the line by the resend in %d rounds", name,
                 preempted_name(kind), rounds);
        TB_CHECK(sent_again == aborted, "%s: %u of %u aborted frames were sent again after the resend", name,
                 sent_again, aborted);
    }
};

// Resend of session 0 swept across a frame of the class on its way to the line
void test_preempt(Bench& bench, Preempted kind, const char* name) {
    PreemptRig rig(bench, kind, name);
    if (!rig.open()) return;
    if (!rig.calibrate()) return;
    Report::get().note("%s: RTO deadline of session 0 swept across a %s", name, preempted_name(kind));
    sweep_meetings(name, "frame", kHeldBehind, -150, 130, 8, [&](double offset_ns) { return rig.play(offset_ns); });
    rig.verdict();
    settle(bench, 400, 5);
    bench.axil_delay_probability = 0.3;
    end_test(bench);
}


// Rows of the retransmission cycle table: the frame that meets the resend, and how it is started
enum RetxRow {
    kRowIdle, kRowNewData, kRowEarly, kRowStagingOther, kRowStagingOwn, kRowAck, kRowSyn, kRowFin, kRowRst,
    kRowArpRequest, kRowArpReply, kRowRstNoSession, kRowBehindLong, kRowCount
};
const char* const kRowNames[kRowCount] = {"idle line", "new data", "early frame", "staging of another session",
                                          "staging of the resending session", "pure ACK", "SYN", "FIN",
                                          "RST of a session", "ARP request", "ARP reply", "RST for no session",
                                          "frame queued behind a long one"};

// Sessions: 0 resends, 1 sends long frames, 2 staging frames and pure ACKs, 3 early frames, 4 opens and closes,
// 5 resolves its next hop
constexpr u16 kRowUser0 = 1, kRowUser1 = 3, kRowUser2 = 5, kRowUser3 = 7;

struct RowSample {
    int row;
    bool by_rto;
    double offset_ns, latency_ns;
    bool met, aborted;
    int core_quarter, mac_quarter;
};

class RowRig {
public:
    explicit RowRig(Bench& bench) : bench(bench) {}
    Bench& bench;
    EngineLog log;
    ArrivalLog arrivals;
    PeerAck peer_ack;
    SessionSettings settings[6];
    u16 port[6] = {0};
    double lead_ns[kRowCount] = {0}, length_ns[kRowCount] = {0};
    double arrival_lead_ns = 0;
    unsigned dup_rounds = 0, strangers = 0;
    std::vector<RowSample> samples;

    bool open() {
        bench.peer->config.unsolicited_probability = 0;
        bench.axil_delay_probability = 0;
        setup_common(bench, 6, 2);
        for (int s = 0; s < 6; s++) settings[s].partition_base = u32(8 * s);
        settings[0].cutoff = 0;
        settings[0].min_rto = u32(kPreemptRtoNs);
        settings[0].max_rto = u32(kPreemptRtoNs);
        settings[1].cutoff = 200;
        settings[2].cutoff = 0;
        settings[3].cutoff = 2000;
        settings[4].cutoff = 0;
        settings[5].cutoff = 0;
        settings[5].static_next_hop = false;
        for (int s = 0; s < 4; s++)
            if (!bench.open_session(s, settings[s])) return false;
        bench.write_session(4, settings[4]);
        bench.write_session(5, settings[5]);
        for (int s = 0; s < 4; s++) bench.queue_may_fill[s] = true;
        settle(bench, 400);
        for (int s = 0; s < 6; s++) port[s] = bench.session_port(s);
        log.attach(bench);
        peer_ack.follow(arrivals, port[0]);
        arrivals.attach(bench);
        bench.push_order(kRowUser0, 3, 32);
        settle(bench, 400, 5);
        return true;
    }

    // Close session s when it is not CLOSED, then open it when the row needs it ESTABLISHED
    bool session_state(int s, bool established) {
        int state = bench.session_state(s);
        if (state != 0 && !(established && state == 3)) {
            size_t since = bench.events.size();
            bench.command(s, 3);
            if (!bench.wait_state(s, 0, 200, since)) return false;
            bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps + 2000000});
        }
        if (established && bench.session_state(s) != 3 && !bench.open_session(s, settings[s])) return false;
        return true;
    }

    bool prepare(int row) {
        bool ok = true;
        if (row == kRowFin || row == kRowRst) ok &= session_state(4, true);
        if (row == kRowSyn) ok &= session_state(4, false);
        if (row == kRowArpRequest) ok &= session_state(5, false);
        settle(bench, 400, 5);
        return ok;
    }

    void stimulate(int row) {
        switch (row) {
        case kRowNewData:
        case kRowBehindLong:
            for (int i = 0; i < 5; i++) bench.push_order(kRowUser1, 2, 256);
            break;
        case kRowEarly: bench.push_order(kRowUser3, 2, 256); break;
        case kRowStagingOther: bench.push_order(kRowUser2, 2, 256); break;
        case kRowStagingOwn: bench.push_order(kRowUser0, 2, 256); break;
        case kRowAck: out_of_order(); break;
        case kRowSyn: bench.command(4, 1); break;
        case kRowFin: bench.command(4, 2); break;
        case kRowRst: bench.command(4, 3); break;
        case kRowArpRequest: bench.command(5, 1); break;
        case kRowArpReply: {
            u64 asker = kAskerMac + 0x1000 + strangers;
            inject(bench, arp_frame(0xFFFFFFFFFFFFull, asker, 1, asker, kAskerIp + 0x100 + strangers, 0, kEngineIp));
            strangers++;
            break;
        }
        case kRowRstNoSession: {
            TcpSegment syn;
            syn.source_ip = venue_ip(1);
            syn.dest_ip = kEngineIp;
            syn.source_port = u16(20000 + strangers);
            syn.dest_port = u16(35000 + strangers);
            syn.seq = 0x51000000u + strangers;
            syn.flags = kTcpSyn;
            syn.window = 4096;
            inject(bench, tcp_to_engine(syn));
            strangers++;
            break;
        }
        default: break;
        }
    }

    void out_of_order() {
        TcpSegment ahead = peer_segment(bench, 2, Bytes(48, 0x5A));
        ahead.seq += 4000;
        record_fault(bench, 2, "out of order");
        inject(bench, tcp_to_engine(ahead));
    }

    // Frame of a row, told from its raw header because an aborted frame does not parse
    bool of_row(const EngineFrame& frame, int row, u32 lost_seq) const {
        const Bytes& bytes = frame.bytes;
        if (bytes.size() < 16) return false;
        u16 type = get16be(&bytes[12]);
        if (row == kRowArpRequest || row == kRowArpReply) return type == kEtherTypeArp;
        if (type != kEtherTypeIpv4 || bytes.size() < 36) return false;
        u16 source = get16be(&bytes[34]);
        bool data = get16be(&bytes[16]) > 40;
        switch (row) {
        case kRowNewData: return source == port[1];
        case kRowBehindLong: return source == port[1] || (source == port[2] && !data);
        case kRowEarly: return source == port[3];
        case kRowStagingOther: return source == port[2] && data;
        case kRowStagingOwn:
            return source == port[0] && data && (frame.poisoned || (bytes.size() >= 42 && get32be(&bytes[38]) != lost_seq));
        case kRowAck: return source == port[2] && !data;
        case kRowSyn:
        case kRowFin:
        case kRowRst: return source == port[4];
        case kRowRstNoSession: return source >= 35000 && source < 35000 + strangers;
        default: return false;
        }
    }

    // Time from each stimulus to its frame's start on an idle line, and from an injected frame to its last byte
    void calibrate() {
        for (int row = kRowNewData; row < kRowCount; row++) {
            if (!prepare(row)) {
                Report::get().fail("measure-retx-rows: sessions not ready for the %s", kRowNames[row]);
                continue;
            }
            size_t from = log.frames.size(), arrived = arrivals.frames.size();
            u64 stimulus_ps = bench.now_ps;
            stimulate(row);
            if (row == kRowBehindLong) {
                bench.run_until([&] { return bench.phy_rx.in_frame(); }, 20, "the long frame");
                bench.run_ns(100);
                out_of_order();
            }
            const EngineFrame* found = nullptr;
            bench.run_until(
                [&] {
                    for (size_t i = from; i < log.frames.size() && !found; i++)
                        if (of_row(log.frames[i], row, 0)) found = &log.frames[i];
                    return found != nullptr;
                },
                60, "the frame to time");
            if (!found) {
                Report::get().fail("measure-retx-rows: no frame of the %s seen on an idle line", kRowNames[row]);
                continue;
            }
            lead_ns[row] = double(found->start_ps - stimulus_ps) / 1000.0;
            length_ns[row] = double(found->size + 8) * 0.32;
            if (row == kRowArpReply && arrivals.frames.size() > arrived)
                arrival_lead_ns = double(arrivals.frames[arrived].last_byte_ps - stimulus_ps) / 1000.0;
            Report::get().note("%s starts %.2f ns after its stimulus and lasts %.2f ns", kRowNames[row], lead_ns[row],
                               length_ns[row]);
            finish(row);
        }
        TB_CHECK(arrival_lead_ns > 0, "measure-retx-rows: the ARP request was not seen arriving");
    }

    void finish(int row) {
        if (row == kRowSyn) bench.wait_state(4, 3, 400, 0);
        if (row == kRowArpRequest) bench.wait_state(5, 3, 400, 0);
        if (row == kRowSyn || row == kRowArpRequest) {
            int s = row == kRowSyn ? 4 : 5;
            bench.unstable[s].push_back({bench.unstable_since[s], bench.now_ps});
        }
        if (row == kRowRst) {
            bench.wait_state(4, 0, 50, 0);
            bench.unstable[4].push_back({bench.unstable_since[4], bench.now_ps + 2000000});
        }
        if (row == kRowFin) bench.unstable[4].push_back({bench.unstable_since[4], bench.now_ps + 2000000});
    }

    // One resend by the RTO or by three duplicate ACKs, with the row's frame due offset_ns from the trigger, or
    // for long frames due to end there
    void sample(int row, bool by_rto, double offset_ns) {
        if (!prepare(row)) {
            Report::get().fail("measure-retx-rows: sessions not ready for the %s", kRowNames[row]);
            return;
        }
        bench.run_ns(double(bench.random.below(8)) * 0.65);
        Peer::Connection* connection = bench.peer->current(0);
        size_t first = log.frames.size();
        u32 lost_seq = connection->tcp->rcv_nxt;
        u64 trigger_ps = 0, stimulus_ps = 0;
        double place_ns = offset_ns - lead_ns[row] -
                          (row == kRowNewData || row == kRowBehindLong ? length_ns[row] : 0.0);
        auto wait_for = [&](u64 time_ps) {
            bench.run_until([&] { return bench.now_ps >= time_ps; }, 60, "the time of a stimulus");
        };
        auto start_row = [&] {
            stimulus_ps = bench.now_ps;
            stimulate(row);
        };
        if (by_rto) {
            bench.to_peer.drop_next_data(0, 1);
            bench.push_order(kRowUser0, 3, 32);
            const EngineFrame* original = nullptr;
            bench.run_until(
                [&] {
                    for (size_t i = first; i < log.frames.size() && !original; i++)
                        if (is_tcp_data(log.frames[i], port[0], lost_seq)) original = &log.frames[i];
                    return original != nullptr;
                },
                50, "the segment to lose");
            if (!original) {
                Report::get().fail("measure-retx-rows: RTO sample: the segment to lose was not sent");
                return;
            }
            trigger_ps = original->start_ps + u64(kPreemptRtoNs * 1000);
            first = size_t(original - log.frames.data()) + 1;
            if (row != kRowIdle) {
                wait_for(u64(double(trigger_ps) + place_ns * 1000));
                start_row();
            }
            wait_for(trigger_ps + 1);
        } else {
            lost_seq = peer_ack.ack;
            hold_three_segments(bench);
            u16 id = u16(0xD000 + 3 * dup_rounds++);
            std::vector<Bytes> frames = duplicate_acks(bench, lost_seq, peer_ack.window, id);
            for (const Bytes& frame : frames) {
                Bytes with_fcs = frame;
                append_fcs(with_fcs);
                peer_ack.crafted_frames.insert(with_fcs);
            }
            record_fault(bench, 0, "duplicate ACKs");
            first = log.frames.size();
            inject(bench, frames[0]);
            inject(bench, frames[1]);
            trigger_ps = bench.now_ps + u64(std::max(1500.0, 500 - place_ns) * 1000);
            u64 third_ps = u64(double(trigger_ps) - arrival_lead_ns * 1000);
            u64 at_ps = u64(double(trigger_ps) + place_ns * 1000);
            if (row == kRowIdle) {
                wait_for(third_ps);
                inject(bench, frames[2]);
            } else if (at_ps < third_ps) {
                wait_for(at_ps);
                start_row();
                wait_for(third_ps);
                inject(bench, frames[2]);
            } else {
                wait_for(third_ps);
                inject(bench, frames[2]);
                wait_for(at_ps);
                start_row();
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

        // Queue a pure ACK behind the long frame once it is on the line
        if (row == kRowBehindLong) {
            bench.run_until([&] { return bench.phy_rx.in_frame() || bench.now_ps > stimulus_ps + 1000000; }, 5,
                            "the long frame");
            bench.run_ns(100);
            out_of_order();
        }

        // Find the resend and whether the row's frame held the line between the trigger and its start
        const EngineFrame* resend = nullptr;
        bench.run_until(
            [&] {
                for (size_t i = first; i < log.frames.size() && !resend; i++)
                    if (is_tcp_data(log.frames[i], port[0], lost_seq)) resend = &log.frames[i];
                return resend != nullptr;
            },
            60, "the resend");
        if (!by_rto) bench.peer->hold_acks(0, false);
        bench.run_ns(1500);
        finish(row);
        if (!resend) {
            Report::get().fail("measure-retx-rows: %s sample behind the %s: no resend of seq %u",
                               by_rto ? "RTO" : "duplicate ACK", kRowNames[row], lost_seq);
            return;
        }
        RowSample result{row, by_rto, offset_ns, (double(resend->start_ps) - double(trigger_ps)) / 1000.0, false,
                         false, int((trigger_ps % kCorePeriodPs) * 4 / kCorePeriodPs),
                         int((trigger_ps % kMacPeriodPs) * 4 / kMacPeriodPs)};
        for (size_t i = first; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (&frame == resend || frame.start_ps < stimulus_ps || !of_row(frame, row, lost_seq)) continue;
            u64 end_ps = frame.start_ps + u64(frame.size + 8 + 12) * kMacPeriodPs / 8;
            if (frame.start_ps < resend->start_ps && end_ps > trigger_ps) {
                result.met = true;
                result.aborted |= frame.poisoned;
            }
        }
        samples.push_back(result);
        std::printf("measure-retx-rows: %s, %s due %+.1f ns%s%s, core phase %d/4, MAC phase %d/4: %.2f ns\n",
                    by_rto ? "RTO expiry" : "third duplicate ACK", kRowNames[row], offset_ns,
                    result.met ? ", met" : ", not met", result.aborted ? " and aborted" : "", result.core_quarter,
                    result.mac_quarter, result.latency_ns);
        std::fflush(stdout);
    }
};

// Every row of the retransmission cycle table, placed around the trigger with the phase between the two clocks
// drawn at random, after the third duplicate ACK and after the RTO deadline. Both triggers fall on the MAC
// clock's grid, so the core clock's phase at the trigger is the phase between the clocks.
void measure_retx_rows(Bench& bench) {
    RowRig rig(bench);
    if (!rig.open()) {
        Report::get().fail("measure-retx-rows: the sessions did not open");
        return;
    }
    Report::get().note("timing each kind of frame on an idle line");
    rig.calibrate();
    const double starts[] = {-10, 20, 35, 42, 48, 54, 60, 70};
    const double ends[] = {40, 55, 65, 75, 90, 110};
    for (int by_rto = 1; by_rto >= 0; by_rto--)
        for (int row = 0; row < kRowCount; row++) {
            if (row == kRowIdle) {
                for (int i = 0; i < 2; i++) rig.sample(row, by_rto != 0, 0);
            } else if (row == kRowNewData || row == kRowBehindLong) {
                for (double end : ends) rig.sample(row, by_rto != 0, end + double(bench.random.below(5)) * 0.64);
            } else {
                for (double start : starts)
                    rig.sample(row, by_rto != 0, start + double(bench.random.below(5)) * 0.64);
            }
        }

    // Worst of each row, and the rows and phases each trigger met
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    const RowSample* worst = nullptr;
    for (int by_rto = 0; by_rto < 2; by_rto++) {
        const char* trigger = by_rto ? "RTO expiry" : "third duplicate ACK";
        unsigned core[4] = {0}, mac[4] = {0};
        for (int row = 0; row < kRowCount; row++) {
            const RowSample* row_worst = nullptr;
            unsigned count = 0, met = 0, aborted = 0;
            for (const RowSample& item : rig.samples) {
                if (item.row != row || item.by_rto != (by_rto != 0)) continue;
                count++;
                met += item.met;
                aborted += item.aborted;
                if (!row_worst || item.latency_ns > row_worst->latency_ns) row_worst = &item;
                core[item.core_quarter]++;
                mac[item.mac_quarter]++;
            }
            std::printf("measure-retx-rows: %s, %-33s %2u samples, %2u met, %2u aborted, worst %7.2f ns at %+.1f ns\n",
                        trigger, kRowNames[row], count, met, aborted, row_worst ? row_worst->latency_ns : 0,
                        row_worst ? row_worst->offset_ns : 0);
            TB_CHECK(count > 0, "measure-retx-rows: no sample of the %s after the %s", kRowNames[row], trigger);
            TB_CHECK(row == kRowIdle || met > 0, "measure-retx-rows: the %s never held the line between the %s and "
                     "the resend", kRowNames[row], trigger);
            if (row_worst && (!worst || row_worst->latency_ns > worst->latency_ns)) worst = row_worst;
        }
        std::printf("measure-retx-rows: %s, core phases %u %u %u %u, MAC phases %u %u %u %u\n", trigger, core[0],
                    core[1], core[2], core[3], mac[0], mac[1], mac[2], mac[3]);
        for (int quarter = 0; quarter < 4; quarter++)
            TB_CHECK(core[quarter] > 0, "measure-retx-rows: no %s sample in quarter %d of the core clock", trigger,
                     quarter);
    }
    for (const RowSample& item : rig.samples)
        TB_CHECK(item.latency_ns <= 100, "measure-retx-rows: resend %.2f ns after the %s with the %s due %+.1f ns, "
                 "over the 100 ns target", item.latency_ns, item.by_rto ? "RTO expiry" : "third duplicate ACK",
                 kRowNames[item.row], item.offset_ns);
    std::printf("measure-retx-rows: worst %.2f ns over %zu samples, after the %s with the %s, target 100 ns: %s\n",
                worst ? worst->latency_ns : 0, rig.samples.size(),
                worst && worst->by_rto ? "RTO expiry" : "third duplicate ACK", worst ? kRowNames[worst->row] : "",
                worst && worst->latency_ns <= 100 ? "met" : "MISSED");
    settle(bench, 1000);
    bench.axil_delay_probability = 0.3;
    bench.final_checks();
}

}  // namespace

const std::vector<TestEntry>& preempt_tests() {
    static std::vector<TestEntry> tests = {
        {"preempt-ack", [](Bench& bench) { test_preempt(bench, Preempted::kAck, "preempt-ack"); }},
        {"preempt-syn", [](Bench& bench) { test_preempt(bench, Preempted::kSyn, "preempt-syn"); }},
        {"preempt-fin", [](Bench& bench) { test_preempt(bench, Preempted::kFin, "preempt-fin"); }},
        {"preempt-rst", [](Bench& bench) { test_preempt(bench, Preempted::kRst, "preempt-rst"); }},
        {"preempt-arp-request", [](Bench& bench) { test_preempt(bench, Preempted::kArpRequest, "preempt-arp-request"); }},
        {"preempt-arp-reply", [](Bench& bench) { test_preempt(bench, Preempted::kArpReply, "preempt-arp-reply"); }},
        {"measure-retx-rows", measure_retx_rows},
    };
    return tests;
}
