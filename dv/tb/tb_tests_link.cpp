// Top-level tests: connections, the link, counters and interrupts
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>

namespace {

enum ErrorCounter {
    kMacRxFcs = 0, kMacRxLength = 1, kMacRxChar = 2, kMacRxOverflow = 3, kMacTxUnderrun = 4, kRxIpChecksum = 5,
    kRxTcpChecksum = 6, kRxUnmatched = 7, kRxFragment = 8, kRxMalformed = 9, kRxRingFull = 10, kInMalformed = 11,
    kInUserDisabled = 12, kInSessionDown = 13, kRspBadLength = 14, kRxArp = 15
};
const char* const kErrorNames[16] = {"MAC_RX_FCS", "MAC_RX_LENGTH", "MAC_RX_CHAR", "MAC_RX_OVERFLOW",
                                     "MAC_TX_UNDERRUN", "RX_IP_CHECKSUM", "RX_TCP_CHECKSUM", "RX_UNMATCHED",
                                     "RX_FRAGMENT", "RX_MALFORMED", "RX_RING_FULL", "IN_MALFORMED",
                                     "IN_USER_DISABLED", "IN_SESSION_DOWN", "RSP_BAD_LENGTH", "RX_ARP"};
const char* const kCounterNames[16] = {"TX_SEGMENTS", "TX_BYTES", "RETRANSMITS", "RTO_EXPIRIES", "FAST_RETX",
                                       "DUP_ACKS", "ADMITTED", "REJ_QUEUE", "REJ_USER_RATE", "REJ_VENUE_RATE",
                                       "REJ_CLOSED", "SPEC_ABORTS", "RX_SEGMENTS", "RX_BYTES", "RX_DROPPED",
                                       "RX_MESSAGES"};

constexpr u16 kIrqStatus = 0x0030;
constexpr u16 kIrqEnable = 0x0034;
constexpr u16 kSessionEventLow = 0x0038;
constexpr u16 kSessionEventHigh = 0x003C;
constexpr u32 kSilentIp = 0x0A0101F0;
constexpr u64 kIdleWord = 0x0707070707070707ull;

void read_errors(Bench& bench, u32 values[16]) {
    for (int i = 0; i < 16; i++) values[i] = error_counter(bench, i);
}

void read_counters(Bench& bench, int session, u32 values[16]) {
    for (int i = 0; i < 16; i++) values[i] = counter(bench, session, i);
}

u16 session_address(int session, u16 offset) { return u16(0x1000 + 64 * session + offset); }

bool is_tcp(const EngineFrame& frame) { return frame.good && frame.parsed.kind == ParsedFrame::kTcp; }

void drain_injected(Bench& bench, double extra_ns = 4000) {
    bench.run_until([&] { return bench.phy_tx.idle(); }, 200, "the injected frames to leave the PHY model");
    bench.run_ns(extra_ns);
}

void refresh_ip_checksum(Bytes& frame) {
    u8* ip = &frame[14];
    put16be(ip + 10, 0);
    put16be(ip + 10, u16(~ones_sum(ip, 20)));
}

// Valid venue message for session 0's receive profile
Bytes venue_message(Bench& bench, u8 type) {
    u16 lengths[32];
    standard_profile(lengths);
    Bytes message(lengths[type], 0);
    put16le(&message[0], lengths[type]);
    message[2] = type;
    put64le(&message[8], bench.random.next());
    for (size_t i = 16; i < message.size(); i++) message[i] = u8(bench.random.next());
    return message;
}

bool irq_settled(Bench& bench, bool level) {
    bench.run_ns(60);
    return bool(bench.top->irq) == level;
}

// Drop the line hooks and run the final checks
void finish(Bench& bench) {
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

}  // namespace

namespace {

// Unmatched segments and their expected answers
struct UnmatchedCase {
    const char* name;
    TcpSegment segment;
    u64 source_mac = kGatewayMac;
    bool answered = true;
    bool bad_ip_checksum = false, bad_tcp_checksum = false;
    int counter = kRxUnmatched;
};

Bytes unmatched_frame(const UnmatchedCase& item) {
    Bytes frame = build_tcp_frame(MacAddress::from(kEngineMac), MacAddress::from(item.source_mac), item.segment,
                                  item.bad_tcp_checksum);
    if (item.bad_ip_checksum) frame[14 + 10] ^= 0x01;
    return frame;
}

}  // namespace

// RST for segments that match no open session (RFC 9293 section 3.10.7.1)
static void test_rst_unmatched(Bench& bench) {
    const u8 ttl = 0x3C, tos = 0x28;
    bench.peer->config.tcp.mss = 9000;
    bench.peer->config.expected_ttl = ttl;
    bench.peer->config.expected_tos = tos;
    if (!open_quiet(bench, {jumbo_session()}, 2, [&] { bench.write(0x0004, u32(ttl) | (u32(tos) << 8)); })) return;
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    Random& random = bench.random;

    // Build the single segments, answered and not
    std::vector<UnmatchedCase> cases;
    auto add = [&](const char* name, u8 flags, u32 seq, u32 ack, size_t length) {
        UnmatchedCase item{name, stranger_segment(u16(5000 + cases.size()), flags, seq, ack, length, random)};
        cases.push_back(item);
        return &cases.back();
    };
    add("ACK with data", kTcpAck | kTcpPsh, 0x11111111u, 0x22222222u, 40);
    add("ACK with data from another MAC", kTcpAck | kTcpPsh, 0x12121212u, 0x23232323u, 100)->source_mac =
        0x025500000007ull;
    add("pure ACK", kTcpAck, 0x00001000u, 0x80000000u, 0);
    add("FIN ACK", kTcpFin | kTcpAck, 0x66666666u, 0xFFFFFFF0u, 0);
    add("SYN with MSS", kTcpSyn, 0x33333333u, 0, 0)->segment.mss_option = 1460;
    add("SYN without options", kTcpSyn, 0x34343434u, 0, 0);
    add("SYN-ACK", kTcpSyn | kTcpAck, 0x35353535u, 0x45454545u, 0)->segment.mss_option = 1460;
    add("data without ACK", kTcpPsh, 0x44444444u, 0, 100);
    add("data without ACK with options", kTcpPsh, 0x46464646u, 0, 33)->segment.wscale_option = 3;
    add("FIN without ACK at the wrap", kTcpFin, 0xFFFFFFFFu, 0, 0);
    add("SYN FIN with data across the wrap", kTcpSyn | kTcpFin, 0xFFFFFFF0u, 0, 20);
    UnmatchedCase* other_port = add("ACK to session 0's port from another remote port", kTcpAck, 0x47474747u,
                                    0x57575757u, 0);
    other_port->segment.source_ip = venue_ip(0);
    other_port->segment.dest_port = bench.session_port(0);
    add("RST", kTcpRst, 0x55555555u, 0, 0)->answered = false;
    add("RST ACK", kTcpRst | kTcpAck, 0x77777777u, 0x12345678u, 0)->answered = false;
    UnmatchedCase* other_ip = add("ACK to another IP address", kTcpAck, 0x01010101u, 0x02020202u, 0);
    other_ip->segment.dest_ip = kEngineIp + 1;
    other_ip->answered = false;
    UnmatchedCase* group = add("ACK from a group MAC address", kTcpAck, 0x03030303u, 0x04040404u, 0);
    group->source_mac = 0x01005E000001ull;
    group->answered = false;
    const u32 sources[] = {0x00000000u, 0xFFFFFFFFu, 0xE0000001u};
    const char* source_names[] = {"ACK from 0.0.0.0", "ACK from 255.255.255.255", "ACK from 224.0.0.1"};
    for (int i = 0; i < 3; i++) {
        UnmatchedCase* item = add(source_names[i], kTcpAck, 0x05050505u, 0x06060606u, 0);
        item->segment.source_ip = sources[i];
        item->answered = false;
    }
    UnmatchedCase* bad_tcp = add("SYN with a bad TCP checksum", kTcpSyn, 0x07070707u, 0, 0);
    bad_tcp->bad_tcp_checksum = true;
    bad_tcp->answered = false;
    bad_tcp->counter = kRxTcpChecksum;
    UnmatchedCase* bad_ip = add("SYN with a bad IPv4 checksum", kTcpSyn, 0x08080808u, 0, 0);
    bad_ip->bad_ip_checksum = true;
    bad_ip->answered = false;
    bad_ip->counter = kRxIpChecksum;

    // Send each alone on an idle line
    Report::get().note("single segments for no session on an idle line");
    u32 session_before[16];
    read_counters(bench, 0, session_before);
    for (const UnmatchedCase& item : cases) {
        u32 errors_before[16], errors_after[16];
        read_errors(bench, errors_before);
        size_t first = log.frames.size();
        inject(bench, unmatched_frame(item));
        drain_injected(bench, 5000);
        read_errors(bench, errors_after);
        for (int i = 0; i < 16; i++) {
            u32 moved = errors_after[i] - errors_before[i];
            TB_CHECK(moved == (i == item.counter ? 1u : 0u), "%s: %s moved by %u", item.name, kErrorNames[i], moved);
        }
        auto answers = answers_to(log, first, item.segment);
        if (!item.answered) {
            Report::get().note("%s: %zu answers, %s +%u", item.name, answers.size(), kErrorNames[item.counter],
                               errors_after[item.counter] - errors_before[item.counter]);
            TB_CHECK(answers.empty(), "%s drew %zu segments, expected none", item.name, answers.size());
            continue;
        }
        if (answers.size() != 1) {
            Report::get().fail("%s to no session drew %zu segments, expected one RST", item.name, answers.size());
            continue;
        }
        check_reset(item.name, *answers[0], item.segment, item.source_mac, ttl, tos);
    }
    u32 session_after[16];
    read_counters(bench, 0, session_after);
    for (int i = 0; i < 16; i++)
        TB_CHECK(session_after[i] == session_before[i], "%s of session 0 moved by %u over RSTs for no session",
                 kCounterNames[i], session_after[i] - session_before[i]);

    // Send two back to back on an idle line
    Report::get().note("two SYNs for no session back to back on an idle line");
    TcpSegment pair[2] = {stranger_segment(6000, kTcpSyn, 0x61616161u, 0, 0, random),
                          stranger_segment(6001, kTcpSyn, 0x62626262u, 0, 0, random)};
    size_t first = log.frames.size();
    for (auto& segment : pair) inject(bench, tcp_to_engine(segment));
    drain_injected(bench, 5000);
    for (auto& segment : pair) {
        auto answers = answers_to(log, first, segment);
        TB_CHECK(answers.size() == 1, "back-to-back SYN from port %u drew %zu RSTs, expected one", segment.source_port,
                 answers.size());
        if (answers.size() == 1) check_reset("back-to-back SYN", *answers[0], segment, kGatewayMac, ttl, tos);
    }

    // Send five in a row during a 9,000-byte frame, so that one RST waits and the later ones are only counted
    Report::get().note("five SYNs for no session while session 0 sends 9,000-byte segments");
    bench.queue_may_fill[0] = true;
    for (int i = 0; i < 150; i++) bench.push_order(random_user(bench, 0, 2), 2, 256);
    u64 long_start_ps = 0;
    if (!in_long_frame(bench, long_start_ps)) return;
    std::vector<TcpSegment> burst;
    for (int i = 0; i < 5; i++) burst.push_back(stranger_segment(u16(6100 + i), kTcpSyn, 0x70000000u + u32(i), 0, 0, random));
    u32 unmatched_before = error_counter(bench, kRxUnmatched);
    first = log.frames.size();
    size_t arrivals_first = arrivals.frames.size();
    for (auto& segment : burst) inject(bench, tcp_to_engine(segment));
    drain_injected(bench, 1000);
    settle(bench, 400);
    u32 unmatched_moved = error_counter(bench, kRxUnmatched) - unmatched_before;
    std::vector<u64> arrived(burst.size(), 0);
    for (size_t i = arrivals_first; i < arrivals.frames.size(); i++)
        for (size_t k = 0; k < burst.size(); k++)
            if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                arrivals.frames[i].parsed.tcp.source_port == burst[k].source_port)
                arrived[k] = arrivals.frames[i].arrival_ps;
    const EngineFrame* long_frame = nullptr;
    for (auto& frame : log.frames)
        if (frame.start_ps == long_start_ps) long_frame = &frame;
    u64 long_end_ps = long_frame ? long_start_ps + u64(long_frame->size + 8) * kMacPeriodPs / 8 : 0;
    TB_CHECK(long_frame && arrived.back() && arrived.back() < long_end_ps,
             "the five segments did not all arrive while the long frame (%zu bytes) was on the line",
             long_frame ? long_frame->size : 0);
    std::vector<size_t> unanswered;
    unsigned answered = 0;
    for (size_t k = 0; k < burst.size(); k++) {
        auto answers = answers_to(log, first, burst[k]);
        TB_CHECK(answers.size() <= 1, "SYN %zu of the burst drew %zu RSTs", k, answers.size());
        if (answers.empty()) {
            unanswered.push_back(k);
            continue;
        }
        answered++;
        check_reset("SYN of the burst", *answers[0], burst[k], kGatewayMac, ttl, tos);

        // Allow the frames granted before the SYN's verdict to go first
        unsigned ahead = 0;
        for (size_t i = first; i < log.frames.size(); i++)
            if (&log.frames[i] != answers[0] && log.frames[i].start_ps > arrived[k] &&
                log.frames[i].start_ps < answers[0]->start_ps)
                ahead++;
        Report::get().note("SYN %zu of the burst answered %.3f us after it arrived, %u frames between", k,
                           double(answers[0]->start_ps - arrived[k]) / 1e6, ahead);
        TB_CHECK(ahead <= 2, "RST for SYN %zu of the burst waited behind %u frames that started after the SYN", k,
                 ahead);
    }
    Report::get().note("%u of 5 answered, RX_UNMATCHED +%u", answered, unmatched_moved);
    TB_CHECK(unmatched_moved == 5, "RX_UNMATCHED moved by %u over five segments for no session", unmatched_moved);
    TB_CHECK(answered >= 1 && answered <= 2 && unanswered.size() + answered == 5 &&
                 !answers_to(log, first, burst[0]).empty(),
             "%u of five back-to-back segments answered during a long frame, expected the first and at most one more",
             answered);

    // Send the unanswered ones again on an idle line
    Report::get().note("the %zu unanswered SYNs sent again one at a time", unanswered.size());
    for (size_t k : unanswered) {
        first = log.frames.size();
        inject(bench, tcp_to_engine(burst[k]));
        drain_injected(bench, 3000);
        auto answers = answers_to(log, first, burst[k]);
        TB_CHECK(answers.size() == 1, "SYN %zu sent again drew %zu RSTs, expected one", k, answers.size());
        if (answers.size() == 1) check_reset("SYN sent again", *answers[0], burst[k], kGatewayMac, ttl, tos);
    }

    // Reset the MAC while RSTs wait
    Report::get().note("MAC reset while RSTs for no session wait behind a 9,000-byte frame");
    for (int i = 0; i < 150; i++) bench.push_order(random_user(bench, 0, 2), 2, 256);
    if (!in_long_frame(bench, long_start_ps)) return;
    TcpSegment waiting[2] = {stranger_segment(6200, kTcpSyn, 0x71717171u, 0, 0, random),
                             stranger_segment(6201, kTcpAck, 0x72727272u, 0x73737373u, 0, random)};
    first = log.frames.size();
    size_t arrival_count = arrivals.frames.size();
    for (auto& segment : waiting) inject(bench, tcp_to_engine(segment));
    bench.run_until([&] { return arrivals.frames.size() >= arrival_count + 2 || bench.phy_tx.idle(); }, 20,
                    "the two segments");
    bench.run_ns(200);
    TB_CHECK(bench.phy_rx.in_frame(), "the long frame ended before the MAC reset");
    bench.mac_reset(20);
    bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "the MAC reset release");
    bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
    u64 up_ps = bench.now_ps;
    settle(bench, 400);
    for (auto& segment : waiting) {
        auto good = answers_to(log, first, segment);
        auto cut = answers_to(log, first, segment, true);
        unsigned after_up = 0;
        for (auto* frame : good)
            if (frame->start_ps >= up_ps - 100000) after_up++;
        Report::get().note("segment from port %u: %zu RSTs sent, %u after MAC_UP, %zu ended by the reset",
                           segment.source_port, good.size(), after_up, cut.size());
        TB_CHECK(good.size() + cut.size() == 1,
                 "segment from port %u waiting at a MAC reset: %zu RSTs and %zu cut by the reset, expected one",
                 segment.source_port, good.size(), cut.size());
        for (auto* frame : good) check_reset("RST after a MAC reset", *frame, segment, kGatewayMac, ttl, tos);
    }
    settle(bench, 400);

    // Lose the engine's last ACK to a peer in LAST-ACK
    Report::get().note("closing session 0 and losing the engine's ACK of the peer's FIN");
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) {
        Report::get().fail("session 0 has no peer connection");
        return;
    }
    bool dropping = true;
    unsigned dropped = 0;
    log.also = [&](const EngineFrame& frame) {
        if (!dropping || connection->tcp->state != TcpEndpoint::kLastAck) return;
        bench.to_peer.blackhole = true;
        if (is_tcp(frame)) dropped++;
    };
    Bytes peer_fin_frame;
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && (entry.parsed.tcp.flags & kTcpFin) &&
            entry.parsed.tcp.dest_port == bench.session_port(0) && peer_fin_frame.empty())
            peer_fin_frame.assign(entry.bytes.begin(), entry.bytes.end() - 4);
    };
    size_t since = bench.events.size();
    bench.command(0, 2);
    bool time_wait = bench.wait_state(0, 7, 400, since);

    // Repeat the peer's FIN in TIME-WAIT, where the session answers it itself
    if (time_wait && !peer_fin_frame.empty()) {
        Report::get().note("the peer's FIN again while session 0 is in TIME-WAIT");
        first = log.frames.size();
        inject(bench, peer_fin_frame);
        drain_injected(bench, 2000);
        unsigned acks = 0, resets = 0;
        for (size_t i = first; i < log.frames.size(); i++) {
            if (!is_tcp(log.frames[i]) || log.frames[i].parsed.tcp.source_port != bench.session_port(0)) continue;
            if (log.frames[i].parsed.tcp.flags & kTcpRst) resets++;
            else if (log.frames[i].parsed.tcp.flags & kTcpAck) acks++;
        }
        Report::get().note("TIME-WAIT: %u ACKs and %u RSTs for the repeated FIN", acks, resets);
        TB_CHECK(acks >= 1 && resets == 0, "a FIN repeated in TIME-WAIT drew %u ACKs and %u RSTs, expected an ACK",
                 acks, resets);
    } else {
        Report::get().fail("session 0 reached TIME-WAIT %d, peer FIN seen %d", time_wait, !peer_fin_frame.empty());
    }
    bool closed = bench.wait_state(0, 0, 400, since);
    bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
    dropping = false;
    bench.to_peer.blackhole = false;
    TB_CHECK(time_wait && closed, "session 0 did not pass through TIME-WAIT to CLOSED");
    TB_CHECK(dropped > 0, "no engine segment was dropped while the peer was in LAST-ACK");
    Report::get().note("engine CLOSED after TIME-WAIT, %u segments dropped, peer in %s", dropped,
                       connection->tcp->state_name().c_str());

    // Expect <SEQ=SEG.ACK><CTL=RST> for the peer's FIN once TIME-WAIT has ended
    TcpSegment peer_fin;
    bool fin_again = false;
    first = log.frames.size();
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && (entry.parsed.tcp.flags & kTcpFin) &&
            entry.parsed.tcp.dest_port == bench.session_port(0)) {
            peer_fin = entry.parsed.tcp;
            fin_again = true;
        }
    };
    bench.run_until([&] { return connection->tcp->state == TcpEndpoint::kClosed; }, 2000,
                    "the peer to leave LAST-ACK");
    TB_CHECK(fin_again, "the peer's FIN was not sent again");
    unsigned resets = 0;
    for (size_t i = first; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!is_tcp(frame) || frame.parsed.tcp.source_port != bench.session_port(0)) continue;
        if (!(frame.parsed.tcp.flags & kTcpRst)) continue;
        resets++;
        if (fin_again) check_reset("RST to the repeated FIN", frame, peer_fin, kGatewayMac, ttl, tos);
    }
    TB_CHECK(resets == 1, "%u RSTs answered the repeated FIN of a closed session, expected one", resets);
    TB_CHECK(connection->tcp->state == TcpEndpoint::kClosed && connection->tcp->resets_received > 0,
             "peer still in %s after its FIN was sent again", connection->tcp->state_name().c_str());
    finish(bench);
}

// Next-hop ARP: retries, give-up, updates and answers
static void test_arp(Bench& bench) {
    setup_common(bench, 9, 1);
    const u32 timeout_ns = 20000;
    const u32 retries = 2;
    bench.write(0x005C, timeout_ns);
    bench.write(0x0054, 0x805u | (retries << 4));
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    u32 arp_before = error_counter(bench, kRxArp);
    size_t arrivals_first = arrivals.frames.size();

    auto requests_for = [&](u32 address, size_t from) {
        std::vector<const EngineFrame*> list;
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (frame.good && frame.parsed.kind == ParsedFrame::kArp && frame.parsed.arp.operation == 1 &&
                frame.parsed.arp.target_ip == address)
                list.push_back(&frame);
        }
        return list;
    };

    // Requests for the station's address and for another
    Report::get().note("ARP requests for the station's address and another");
    const u64 asker = 0x025500000001ull;
    size_t first = log.frames.size();
    inject(bench, arp_frame(0xFFFFFFFFFFFFull, asker, 1, asker, 0x0A000063, 0, kEngineIp));
    inject(bench, arp_frame(0xFFFFFFFFFFFFull, asker, 1, asker, 0x0A000063, 0, 0x0A000077));
    drain_injected(bench, 10000);
    unsigned replies = 0;
    for (size_t i = first; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!frame.good || frame.parsed.kind != ParsedFrame::kArp || frame.parsed.arp.operation != 2) continue;
        replies++;
        const ArpPacket& arp = frame.parsed.arp;
        TB_CHECK(frame.parsed.dest.value() == asker && arp.sender_mac.value() == kEngineMac &&
                     arp.sender_ip == kEngineIp && arp.target_mac.value() == asker && arp.target_ip == 0x0A000063,
                 "ARP reply to %012llx: sender %012llx %s, target %012llx %s",
                 (unsigned long long)frame.parsed.dest.value(), (unsigned long long)arp.sender_mac.value(),
                 ip_text(arp.sender_ip).c_str(), (unsigned long long)arp.target_mac.value(),
                 ip_text(arp.target_ip).c_str());
    }
    TB_CHECK(replies == 1, "%u ARP replies to one request for the station's address and one for another", replies);

    // A static session, then two dynamic ones toward the same gateway address
    const u64 bogus = 0x020000000099ull;
    auto open = [&](int session, bool is_static, u32 base) {
        SessionSettings settings;
        settings.static_next_hop = is_static;
        settings.partition_base = base;
        settings.cutoff = 300;
        bench.write_session(session, settings);
        if (!is_static) {
            MacAddress mac = MacAddress::from(bogus);
            bench.write(session_address(session, 0x0C), get32le(mac.bytes));
            bench.write(session_address(session, 0x10), get16le(mac.bytes + 4));
        }
        size_t events_since = bench.events.size();
        size_t frames_since = log.frames.size();
        bench.command(session, 1);
        bool ok = bench.wait_state(session, 3, 400, events_since);
        bench.unstable[session].push_back({bench.unstable_since[session], bench.now_ps});
        size_t asked = requests_for(venue_ip(session), frames_since).size();
        Report::get().note("session %d (%s next hop) opened with %zu ARP requests", session,
                           is_static ? "static" : "dynamic", asked);
        TB_CHECK(ok, "session %d did not reach ESTABLISHED", session);
        TB_CHECK(asked == (is_static ? 0u : 1u), "session %d sent %zu ARP requests at its open", session, asked);
    };
    open(8, true, 16);
    open(0, false, 0);
    open(4, false, 8);
    const int sessions[] = {0, 4, 8};
    auto check_next_hop = [&](u64 dynamic_mac, const char* phase) {
        size_t from = log.frames.size();
        for (int round = 0; round < 12; round++)
            for (int session : sessions) bench.push_order(u16(1 + session), 3, 32);
        settle(bench, 600);
        unsigned checked = 0;
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!is_tcp(frame)) continue;
            int session = bench.session_of_port(frame.parsed.tcp.source_port);
            if (session != 0 && session != 4 && session != 8) continue;
            u64 expected = session == 8 ? kGatewayMac : dynamic_mac;
            checked++;
            if (frame.parsed.dest.value() != expected) {
                Report::get().fail("%s: session %d frame to %012llx, expected %012llx", phase, session,
                                   (unsigned long long)frame.parsed.dest.value(), (unsigned long long)expected);
                break;
            }
        }
        Report::get().note("%s: %u frames of sessions 0, 4 and 8 checked for their next hop", phase, checked);
        TB_CHECK(checked >= 3, "%s: only %u frames checked", phase, checked);
    };
    check_next_hop(kGatewayMac, "after the opens");

    // Reply from the next hop with a new address
    const u64 replied = 0x02AABB0000A1ull;
    bench.peer->config.aliases.push_back(MacAddress::from(replied));
    inject(bench, arp_frame(kEngineMac, replied, 2, replied, venue_ip(0), kEngineMac, kEngineIp));
    drain_injected(bench);
    check_next_hop(replied, "after an ARP reply");

    // Gratuitous ARP from the next hop
    const u64 gratuitous = 0x02AABB0000B2ull;
    bench.peer->config.aliases.push_back(MacAddress::from(gratuitous));
    inject(bench, arp_frame(0xFFFFFFFFFFFFull, gratuitous, 1, gratuitous, venue_ip(0), 0, venue_ip(0)));
    drain_injected(bench);
    check_next_hop(gratuitous, "after a gratuitous ARP");

    // Answer a request for the station's address with sessions open
    Report::get().note("ARP request for the station's address with three sessions open");
    first = log.frames.size();
    inject(bench, arp_frame(0xFFFFFFFFFFFFull, asker, 1, asker, 0x0A000063, 0, kEngineIp));
    drain_injected(bench, 10000);
    replies = 0;
    for (size_t i = first; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!frame.good || frame.parsed.kind != ParsedFrame::kArp || frame.parsed.arp.operation != 2) continue;
        replies++;
        TB_CHECK(frame.parsed.dest.value() == asker && frame.parsed.arp.target_ip == 0x0A000063 &&
                     frame.parsed.arp.sender_mac.value() == kEngineMac && frame.parsed.arp.sender_ip == kEngineIp,
                 "ARP reply with sessions open goes to %012llx for %s", (unsigned long long)frame.parsed.dest.value(),
                 ip_text(frame.parsed.arp.target_ip).c_str());
    }
    TB_CHECK(replies == 1, "%u ARP replies to a request for the station's address with sessions open", replies);

    // Give-up toward an address nobody answers
    Report::get().note("session 1 toward %s, which nobody answers", ip_text(kSilentIp).c_str());
    SessionSettings silent;
    silent.static_next_hop = false;
    silent.partition_base = 24;
    bench.write_session(1, silent);
    bench.write(session_address(1, 0x04), kSilentIp);
    bench.write(kSessionEventLow, 0xFFFFFFFFu);
    bench.write(kSessionEventHigh, 0xFFFFFFFFu);
    size_t since = bench.events.size();
    first = log.frames.size();
    u64 open_ps = bench.now_ps;
    bench.command(1, 1);
    bool closed = bench.wait_state(1, 0, 600, since);
    bench.unstable[1].push_back({bench.unstable_since[1], bench.now_ps});
    TB_CHECK(closed, "session 1 did not close when its next hop never answered");
    int waited = 0, cause = -1;
    u64 closed_ps = 0;
    for (size_t i = since; i < bench.events.size(); i++) {
        if (bench.events[i].session != 1) continue;
        if (bench.events[i].state == 1) waited++;
        if (bench.events[i].state == 0) cause = bench.events[i].cause, closed_ps = bench.events[i].time_ps;
    }
    if (closed_ps) Report::get().note("session 1 closed %.3f us after its open command", double(closed_ps - open_ps) / 1e6);
    TB_CHECK(waited == 1 && cause == 7, "session 1: %d ARP_WAIT events, close cause %d, expected 1 and 7 (ARP retries)",
             waited, cause);
    auto silent_requests = requests_for(kSilentIp, first);
    TB_CHECK(silent_requests.size() == 1 + retries, "%zu ARP requests for %s, expected %u", silent_requests.size(),
             ip_text(kSilentIp).c_str(), 1 + retries);
    for (size_t i = 0; i < silent_requests.size(); i++) {
        const ParsedFrame& parsed = silent_requests[i]->parsed;
        TB_CHECK(parsed.dest.value() == 0xFFFFFFFFFFFFull && parsed.source.value() == kEngineMac &&
                     parsed.arp.sender_mac.value() == kEngineMac && parsed.arp.sender_ip == kEngineIp,
                 "ARP request %zu is not a broadcast from the station's own addresses", i);
        if (i == 0) continue;
        double gap_us = double(silent_requests[i]->start_ps - silent_requests[i - 1]->start_ps) / 1e6;
        Report::get().note("ARP request %zu follows the one before by %.3f us", i, gap_us);
        TB_CHECK(gap_us >= timeout_ns / 1000.0 && gap_us <= timeout_ns / 1000.0 + 2,
                 "ARP retry after %.3f us, ARP_TIMEOUT is %.3f us", gap_us, timeout_ns / 1000.0);
    }
    if (!silent_requests.empty() && closed_ps) {
        double last_us = double(closed_ps - silent_requests.back()->start_ps) / 1e6;
        TB_CHECK(last_us >= timeout_ns / 1000.0, "session closed %.3f us after its last ARP request", last_us);
    }
    u32 status = bench.read(kIrqStatus);
    u32 events_low = bench.read(kSessionEventLow);
    TB_CHECK((status & 1) && (events_low & 2) && bench.top->irq,
             "after the ARP give-up IRQ_STATUS %x, SESSION_EVT_LO %x, irq %d", status, events_low, bench.top->irq);

    // Every well-formed ARP frame received is counted
    unsigned arp_frames = 0;
    for (size_t i = arrivals_first; i < arrivals.frames.size(); i++)
        if (arrivals.frames[i].good && arrivals.frames[i].parsed.kind == ParsedFrame::kArp) arp_frames++;
    u32 counted = error_counter(bench, kRxArp) - arp_before;
    Report::get().note("RX_ARP moved by %u, %u ARP frames reached the engine", counted, arp_frames);
    TB_CHECK(counted == arp_frames, "RX_ARP moved by %u, %u ARP frames reached the engine", counted, arp_frames);
    finish(bench);
}

// Keepalive probes, restarts, preemption and give-up
static void test_keepalive(Bench& bench) {
    bench.peer->config.tcp.answer_keepalive = true;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 2);
    const u32 idle_us = 30;
    const u32 probes = 3;
    SessionSettings settings;
    settings.ctrl = 4;
    settings.keepalive = idle_us | (probes << 28);
    settings.min_rto = 40000;
    settings.max_rto = 40000;
    settings.cutoff = 0;
    EngineLog log;
    ArrivalLog arrivals;
    u32 snd_max = 0;
    bool started = false;
    u64 last_peer_ps = 0;
    struct Probe {
        u64 time_ps, after_peer_ps;
        u32 seq;
        bool plain_ack;
    };
    std::vector<Probe> probe_list;
    std::vector<std::pair<u64, u32>> data_frames;
    const u16 port = bench.session_port(0);
    log.also = [&](const EngineFrame& frame) {
        if (!is_tcp(frame) || frame.parsed.tcp.source_port != port) return;
        const TcpSegment& segment = frame.parsed.tcp;
        u32 end = segment.seq + segment.seq_length();
        bool control = segment.flags & (kTcpSyn | kTcpFin | kTcpRst);
        if (started && !control && segment.payload.size() <= 1 && segment.seq == snd_max - 1) {
            Peer::Connection* connection = bench.peer->current(0);
            bool plain = segment.flags == kTcpAck && segment.payload.empty() && connection &&
                         segment.ack == connection->tcp->snd_nxt;
            probe_list.push_back({frame.start_ps, last_peer_ps, segment.seq, plain});
        }
        else if (!segment.payload.empty())
            data_frames.push_back({frame.start_ps, segment.seq});
        if (!started || seq_gt(end, snd_max)) snd_max = end;
        started = true;
    };
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port)
            last_peer_ps = entry.arrival_ps;
    };
    log.attach(bench);
    arrivals.attach(bench);
    if (!bench.open_session(0, settings)) return;
    const u64 idle_ps = u64(idle_us) * 1000000;

    // Probes answered by the peer keep the session up
    Report::get().note("idle session with the peer answering probes");
    bench.run_ns(130000);
    size_t answered = probe_list.size();
    TB_CHECK(answered >= 3, "%zu keepalive probes in 130 us with an idle time of %u us", answered, idle_us);
    TB_CHECK(bench.session_state(0) == 3, "session left ESTABLISHED with its probes answered");

    // A venue message in the idle time restarts it
    Report::get().note("venue message 15 us into the idle time");
    bench.run_until([&] { return bench.now_ps > last_peer_ps + 15000000; }, 100, "15 us of idle time");
    size_t before_message = probe_list.size();
    bench.peer->send_unsolicited(0, 26);
    u64 sent_ps = bench.now_ps;
    bench.run_until([&] { return last_peer_ps > sent_ps; }, 20, "the venue message");
    u64 message_ps = last_peer_ps;
    bench.run_until([&] { return probe_list.size() > before_message; }, 100, "the probe after the venue message");
    if (probe_list.size() > before_message) {
        double after_us = double(probe_list[before_message].time_ps - message_ps) / 1e6;
        Report::get().note("first probe after the venue message follows it by %.3f us", after_us);
        TB_CHECK(probe_list[before_message].time_ps >= message_ps + idle_ps,
                 "probe %.3f us after a venue message, idle time %u us", after_us, idle_us);
    }

    // A lost segment is resent on its RTO and no probe goes out meanwhile
    Report::get().note("lost segment with the idle time shorter than the RTO");
    bench.run_until([&] { return bench.now_ps > last_peer_ps + 1000000; }, 100, "an answered probe");
    size_t before_loss = probe_list.size();
    size_t data_before = data_frames.size();
    bench.to_peer.drop_next_data(0, 1);
    bench.push_order(1, 3, 32);
    bench.run_until([&] { return data_frames.size() > data_before; }, 50, "the segment to be lost");
    bench.run_until([&] { return data_frames.size() > data_before + 1; }, 120, "its retransmission");
    if (data_frames.size() > data_before + 1) {
        u32 lost = data_frames[data_before].second;
        TB_CHECK(data_frames[data_before + 1].second == lost, "next data after the loss has seq %u, expected %u",
                 data_frames[data_before + 1].second, lost);
        unsigned between = 0;
        for (size_t i = before_loss; i < probe_list.size(); i++)
            if (probe_list[i].time_ps < data_frames[data_before + 1].first) between++;
        Report::get().note("retransmission %.3f us after the lost segment, %u probes between",
                           double(data_frames[data_before + 1].first - data_frames[data_before].first) / 1e6, between);
        TB_CHECK(between == 0, "%u keepalive probes while a segment waited for its retransmission", between);
    }
    settle(bench, 400, 5);

    // Check that every probe waited the whole idle time after the peer's last segment, and at most 0.5 us more
    for (size_t i = 0; i < probe_list.size(); i++) {
        const Probe& probe = probe_list[i];
        u64 ended_ps = probe.after_peer_ps - kMacPeriodPs;
        TB_CHECK(probe.time_ps >= ended_ps + idle_ps && probe.time_ps <= probe.after_peer_ps + idle_ps + 500000,
                 "probe %zu sent %.3f us after the peer's last segment, idle time %u us", i,
                 double(probe.time_ps - probe.after_peer_ps) / 1e6, idle_us);
        TB_CHECK(probe.plain_ack, "probe %zu is not an ACK without data carrying rcv_nxt", i);
    }

    // Unanswered probes end in a reset
    Report::get().note("peer stops answering");
    size_t before_silence = probe_list.size();
    size_t frames_before = log.frames.size();
    u64 silence_ps = bench.now_ps;
    bench.to_engine.blackhole = true;
    bench.response_backpressure = 0;
    size_t since = bench.events.size();
    bench.unstable_since[0] = silence_ps;
    bool closed = bench.wait_state(0, 0, 400, since);
    bench.unstable[0].push_back({silence_ps, bench.now_ps + 2000000});

    // The event was valid one cycle before its transfer, and the RST's last byte may follow that by up to 300 ns
    u64 event_ps = bench.now_ps;
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == 0 && bench.events[i].state == 0) event_ps = bench.events[i].time_ps - kCorePeriodPs;
    bench.run_until([&] { return bench.now_ps >= event_ps + 300000 + 2 * kMacPeriodPs; }, 5, "300 ns after the event");
    bench.to_engine.blackhole = false;
    bench.response_backpressure = 0.3;
    size_t silent_probes = probe_list.size() - before_silence;
    int cause = -1;
    for (size_t i = since; i < bench.events.size(); i++)
        if (bench.events[i].session == 0 && bench.events[i].state == 0) cause = bench.events[i].cause;
    Report::get().note("%zu unanswered probes, session closed with cause %d", silent_probes, cause);
    TB_CHECK(closed && cause == 5, "session did not close with cause 5 (keepalive), cause %d", cause);
    TB_CHECK(silent_probes == probes, "%zu unanswered probes before the reset, KEEPALIVE asks for %u", silent_probes,
             probes);
    for (size_t i = before_silence + 1; i < probe_list.size(); i++)
        TB_CHECK(probe_list[i].time_ps >= probe_list[i - 1].time_ps + idle_ps &&
                     probe_list[i].time_ps <= probe_list[i - 1].time_ps + idle_ps + 500000,
                 "unanswered probe %zu %.3f us after the one before, idle time %u us", i - before_silence,
                 double(probe_list[i].time_ps - probe_list[i - 1].time_ps) / 1e6, idle_us);

    // Expect one RST with snd_nxt, a whole idle time after the last probe, ending by 300 ns after the event
    unsigned resets = 0;
    for (size_t i = frames_before; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (!is_tcp(frame) || frame.parsed.tcp.source_port != port || !(frame.parsed.tcp.flags & kTcpRst)) continue;
        resets++;
        u64 last_probe_ps = probe_list.empty() ? 0 : probe_list.back().time_ps;
        Report::get().note("RST %.3f us after the last probe, its end %.1f ns after the CLOSED event",
                           double(frame.start_ps - last_probe_ps) / 1e6,
                           (double(frame.start_ps) + double(frame.size + 8) * kMacPeriodPs / 8 - double(event_ps)) / 1000);
        TB_CHECK(frame.parsed.tcp.seq == snd_max, "keepalive RST with seq %u, snd_nxt %u", frame.parsed.tcp.seq,
                 snd_max);
        TB_CHECK(frame.start_ps >= last_probe_ps + idle_ps, "keepalive RST only %.3f us after the last probe",
                 double(frame.start_ps - last_probe_ps) / 1e6);
    }
    Report::get().note("%u RSTs after the unanswered probes", resets);
    TB_CHECK(resets == 1, "%u RSTs by 300 ns after the CLOSED event, expected one", resets);
    finish(bench);
}

// Session messages pass the throttles in order with the session's orders
static void test_session_messages(Bench& bench) {
    setup_common(bench, 1, 3);
    bench.write_bucket(1, 0, 0);
    SessionSettings settings;
    settings.cutoff = 500;
    if (!bench.open_session(0, settings)) return;
    u32 before[16];
    read_counters(bench, 0, before);

    // User 1 at rate 0 around session messages and user 2's orders
    Report::get().note("user 1 at rate 0, session messages between its orders");
    std::vector<size_t> messages;
    size_t first = bench.orders.size();
    for (int i = 0; i < 60; i++) {
        bench.push_order(1, 0, 64);
        messages.push_back(bench.push_session_message(0, i % 2 ? 13 : 12, i % 2 ? 40 : 32));
        bench.push_order(2, kOrderTypes[i % kOrderTypeCount], type_length(kOrderTypes[i % kOrderTypeCount]));
    }
    settle(bench, 600);

    // Venue bucket at rate 0 as well, with no ingress gaps
    Report::get().note("venue bucket at rate 0, back-to-back ingress");
    bench.write_bucket(0x10000, 0, 0);
    bench.ingress_gap = 0;
    for (int i = 0; i < 60; i++) {
        bench.push_order(u16(1 + i % 2), 3, 32);
        messages.push_back(bench.push_session_message(0, 12, 32));
    }
    settle(bench, 600);
    bench.ingress_gap = 0.2;
    bench.final_checks();

    unsigned passed = 0, user_rate = 0, venue_rate = 0, admitted = 0;
    for (size_t index : messages)
        if (bench.orders[index].stream_copies == 1 && !bench.orders[index].rejects) passed++;
    for (size_t i = first; i < bench.orders.size(); i++) {
        const OrderRecord& order = bench.orders[i];
        if (order.rejects && order.reject == 5) user_rate++;
        if (order.rejects && order.reject == 6) venue_rate++;
        if (order.stream_copies == 1 && !order.rejects) admitted++;
    }
    TB_CHECK(passed == messages.size(), "%u of %zu session messages reached the peer", passed, messages.size());
    TB_CHECK(user_rate == 90, "%u user-rate rejects, expected 90 from user 1 at rate 0", user_rate);
    TB_CHECK(venue_rate == 30, "%u venue-rate rejects, expected 30 from user 2 at venue rate 0", venue_rate);
    u32 after[16];
    read_counters(bench, 0, after);
    TB_CHECK(after[6] - before[6] == admitted, "ADMITTED moved by %u, %u admitted", after[6] - before[6], admitted);
    TB_CHECK(after[8] - before[8] == user_rate, "REJ_USER_RATE moved by %u, %u rejects", after[8] - before[8],
             user_rate);
    TB_CHECK(after[9] - before[9] == venue_rate, "REJ_VENUE_RATE moved by %u, %u rejects", after[9] - before[9],
             venue_rate);
}

// MAC reset in mid-frame
static void test_mac_reset_frame(Bench& bench) {
    bench.peer->config.tcp.rto_ps = 100000000;
    setup_common(bench, 1, 4);
    SessionSettings settings;
    settings.cutoff = 2000;
    settings.partition_size = 16;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    EngineLog log;
    log.attach(bench);
    for (int i = 0; i < 300; i++) bench.push_order(random_user(bench, 0, 4), 2, 256);

    // Cut a frame 30 MAC cycles after its start
    u64 cut_ps = 0;
    if (!in_long_frame(bench, cut_ps, 30, 400)) return;
    unsigned violations = bench.phy_rx.violations;
    Report::get().note("MAC reset 30 MAC cycles into the frame started at %.3f us", cut_ps / 1e6);
    bench.mac_reset(12);
    unsigned starts = 0;
    while (bench.mac_in_reset()) {
        bench.step();
        u64 data = bench.top->xgmii_txd;
        u8 control = bench.top->xgmii_txc;
        for (int lane = 0; lane < 8; lane++)
            if (((control >> lane) & 1) && u8(data >> (8 * lane)) == kXgStart) starts++;
    }
    TB_CHECK(starts == 0, "%u start characters while mac_rst_n was low", starts);
    bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
    bench.run_ns(2000);
    const EngineFrame* cut = nullptr;
    for (auto& frame : log.frames)
        if (frame.start_ps == cut_ps) cut = &frame;
    TB_CHECK(cut && bench.phy_rx.violations == violations,
             "the cut frame %s, 25GMII violations %u (last: %s)", cut ? "ended with a terminate" : "has no terminate",
             bench.phy_rx.violations - violations, bench.phy_rx.last_violation.c_str());
    if (cut)
        TB_CHECK(cut->poisoned, "the cut frame of %zu bytes ends with %s FCS", cut->size,
                 cut->good ? "a good" : "a wrong, not poisoned");
    settle(bench, 1500);
    TB_CHECK(bench.session_state(0) == 3, "session 0 left ESTABLISHED over a MAC reset");
    bench.on_engine_frame = nullptr;
    bench.final_checks();
}

// Each reset alone, with an access in the first cycle after it
static void test_link_resets(Bench& bench) {
    bench.peer->config.tcp.rto_ps = 100000000;
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 4);
    SessionSettings settings;
    settings.cutoff = 500;
    settings.partition_size = 16;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    EngineLog log;
    log.attach(bench);

    // Reset the MAC and send a frame whose start character is sampled in MAC cycle n after the release
    auto reset_and_send = [&](int n, const char* what, const std::function<void()>& send) {
        const unsigned length = 20;
        bench.write(kIrqStatus, 0xE);
        u64 release = bench.mac_cycle + length + 1;
        u64 send_at = u64(i64(release) + n - 3);
        bench.mac_reset(length);
        bench.run_until([&] { return bench.mac_cycle >= send_at; }, 5, "the cycle to send in");
        send();
        u64 checked = bench.mac_cycle;
        i64 seen = 1000;
        bench.run_until(
            [&] {
                if (bench.mac_cycle == checked) return false;
                checked = bench.mac_cycle;
                for (int lane = 0; lane < 8; lane += 4)
                    if (((bench.top->xgmii_rxc >> lane) & 1) && u8(bench.top->xgmii_rxd >> (8 * lane)) == kXgStart)
                        seen = i64(bench.mac_cycle) - i64(release) + 2;
                return seen != 1000;
            },
            2, "the start character");
        bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "the MAC reset release");
        bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
        Report::get().note("%s: start character in MAC cycle %lld after the release, STATUS.MAC_UP read as 1 %llu MAC "
                           "cycles after it", what, (long long)seen,
                           (unsigned long long)(bench.mac_cycle - bench.mac_release_cycle));
        TB_CHECK(bench.mac_release_cycle == release && seen == n,
                 "%s: start character in MAC cycle %lld of release %llu, meant for MAC cycle %d of release %llu", what,
                 (long long)seen, (unsigned long long)bench.mac_release_cycle, n, (unsigned long long)release);
        bench.run_ns(20000);
    };
    auto errors_moved = [&](const u32 before[16], int expected_index, const char* what) {
        u32 after[16];
        read_errors(bench, after);
        for (int i = 0; i < 16; i++) {
            u32 moved = after[i] - before[i];
            TB_CHECK(moved == (i == expected_index ? 1u : 0u), "%s: %s moved by %u", what, kErrorNames[i], moved);
        }
        u32 status = bench.read(kIrqStatus);
        bool overflow = expected_index == kMacRxOverflow;
        TB_CHECK(bool(status & 2) == overflow, "%s: IRQ_STATUS %x", what, status);
    };
    settle(bench, 400);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) {
        Report::get().fail("session 0 has no peer connection");
        return;
    }
    auto snapshot = [&](u32 errors[16], u32& received, size_t& responses, unsigned& resent) {
        read_errors(bench, errors);
        received = counter(bench, 0, 12);
        responses = bench.responses.size();
        resent = connection->tcp->retransmissions;
    };
    u32 errors[16], received;
    size_t responses;
    unsigned resent;

    // Drop and count a venue segment that starts in MAC cycle 2, then take the peer's resend
    Report::get().note("MAC reset, then a venue message from MAC cycle 2");
    snapshot(errors, received, responses, resent);
    reset_and_send(2, "venue message for MAC cycle 2", [&] { bench.peer->send_unsolicited(0, 26); });
    errors_moved(errors, kMacRxOverflow, "venue message from MAC cycle 2");
    TB_CHECK(counter(bench, 0, 12) == received && bench.responses.size() == responses,
             "venue message from MAC cycle 2: RX_SEGMENTS +%u and %zu responses before the peer's resend",
             counter(bench, 0, 12) - received, bench.responses.size() - responses);
    bench.run_until([&] { return bench.responses.size() > responses; }, 300, "the venue message sent again");
    Report::get().note("venue message from MAC cycle 2 delivered after %u resends by the peer",
                       connection->tcp->retransmissions - resent);
    TB_CHECK(bench.responses.size() == responses + 1 && connection->tcp->retransmissions > resent,
             "venue message dropped at MAC cycle 2: %zu responses after %u resends", bench.responses.size() - responses,
             connection->tcp->retransmissions - resent);
    settle(bench, 400);

    // Take a venue segment that starts in MAC cycle 3
    Report::get().note("MAC reset, then a venue message from MAC cycle 3");
    snapshot(errors, received, responses, resent);
    reset_and_send(3, "venue message for MAC cycle 3", [&] { bench.peer->send_unsolicited(0, 26); });
    errors_moved(errors, -1, "venue message from MAC cycle 3");
    u32 taken = counter(bench, 0, 12) - received;
    size_t delivered = bench.responses.size() - responses;
    unsigned again = connection->tcp->retransmissions - resent;
    Report::get().note("venue message from MAC cycle 3: RX_SEGMENTS +%u, %zu responses, %u resends", taken, delivered,
                       again);
    TB_CHECK(taken == 1 && delivered == 1 && again == 0,
             "a segment from MAC cycle 3 after a MAC reset: RX_SEGMENTS +%u, %zu responses, %u resends", taken,
             delivered, again);
    settle(bench, 400);

    // Drop and count a segment for no session from MAC cycle 1, drop one that ends in the reset silently
    TcpSegment stray = stranger_segment(6400, kTcpSyn, 0x78787878u, 0, 0, bench.random);
    Report::get().note("MAC reset, then a segment for no session from MAC cycle 1");
    snapshot(errors, received, responses, resent);
    reset_and_send(1, "segment for MAC cycle 1", [&] { inject(bench, tcp_to_engine(stray)); });
    errors_moved(errors, kMacRxOverflow, "segment from MAC cycle 1");
    Report::get().note("MAC reset, then a segment for no session that ends before MAC cycle 3");
    snapshot(errors, received, responses, resent);
    reset_and_send(-8, "segment for MAC cycle -8", [&] { inject(bench, tcp_to_engine(stray)); });
    errors_moved(errors, -1, "segment from MAC cycle -8");
    settle(bench, 400);

    // MAC reset alone under traffic
    Report::get().note("MAC reset under traffic");
    for (int i = 0; i < 200; i++) bench.push_order(random_user(bench, 0, 4), 3, 32);
    bench.run_ns(8000);
    size_t events_before = bench.events.size();
    bench.mac_reset(unsigned(bench.random.range(8, 40)));
    bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "the MAC reset release");
    bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
    settle(bench, 1500);
    TB_CHECK(bench.events.size() == events_before && bench.session_state(0) == 3,
             "a MAC reset changed the state of session 0");

    // Core reset with a frame on the line
    Report::get().note("core reset with an engine frame on the line");
    u32 admitted = counter(bench, 0, 6);
    for (int i = 0; i < 300; i++) bench.push_order(random_user(bench, 0, 4), 2, 256);
    bench.run_until([&] { return bench.ingress_idle(); }, 400, "the orders before the core reset");
    u64 cut_ps = 0;
    if (!in_long_frame(bench, cut_ps, 20, 400)) return;
    unsigned violations = bench.phy_rx.violations;
    unsigned rst_before = bench.monitor.rst_frames;
    ArrivalLog arrivals;
    arrivals.attach(bench);
    bench.unstable[0].push_back({bench.now_ps, bench.now_ps + 2000000});
    bench.core_reset(unsigned(bench.random.range(5, 30)));
    bench.axil_delay_probability = 0;
    bench.ingress_gap = 0;
    bench.response_backpressure = 0;
    size_t probe = bench.push_order(1, 3, 32);
    bench.orders[probe].allowed.insert(3);
    auto read_id = bench.post_read(0x0000);
    auto read_admitted = bench.post_read(0x2000 + 4 * 6);
    auto write_enable = bench.post_write(kIrqEnable, 0x5);
    bench.run_until([&] { return !bench.core_in_reset(); }, 5, "the core reset release");
    u64 release_ps = bench.now_ps;
    bench.timebase.load(0, bench.core_release_cycle, bench.core_release_cycle + 16);
    bench.run_until([&] { return read_id->done && read_admitted->done && write_enable->done && bench.orders[probe].rejects; },
                    50, "the first accesses after the core reset");
    Report::get().note("first accesses: ID read after %llu cycles, write answered after %llu cycles, order reject %d",
                       (unsigned long long)(read_id->response_cycle - bench.core_release_cycle),
                       (unsigned long long)(write_enable->response_cycle - bench.core_release_cycle),
                       bench.orders[probe].reject);
    TB_CHECK(read_id->data == 0x424B0100u && read_id->response == 0, "ID read after the core reset: %08x response %u",
             read_id->data, read_id->response);
    TB_CHECK(read_admitted->data == 0 && admitted > 0, "ADMITTED reads %u after the core reset, %u before",
             read_admitted->data, admitted);
    TB_CHECK(write_enable->response == 0 && bench.read(kIrqEnable) == 0x5, "IRQ_ENABLE write after the reset lost");
    const EngineFrame* cut = nullptr;
    for (auto& frame : log.frames)
        if (frame.start_ps == cut_ps) cut = &frame;
    TB_CHECK(cut && cut->poisoned && bench.phy_rx.violations == violations,
             "frame on the line at the core reset: %s, FCS %s", cut ? "terminated" : "not terminated",
             cut ? (cut->poisoned ? "poisoned" : (cut->good ? "good" : "wrong")) : "none");
    bench.axil_delay_probability = 0.3;
    bench.ingress_gap = 0.2;
    bench.response_backpressure = 0.3;
    size_t after_reset = log.frames.size();
    bench.run_ns(20000);

    // Allow RSTs for segments that reached the engine after the release, because those match no session
    unsigned answers = 0, others = 0;
    for (size_t i = after_reset; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        bool answer = false;
        for (auto& entry : arrivals.frames) {
            if (entry.arrival_ps < release_ps || !entry.good || entry.parsed.kind != ParsedFrame::kTcp) continue;
            const TcpSegment& segment = entry.parsed.tcp;
            const TcpSegment& reset = frame.parsed.tcp;
            bool addressed = is_tcp(frame) && (reset.flags & kTcpRst) && reset.dest_port == segment.source_port &&
                             reset.source_port == segment.dest_port && entry.arrival_ps < frame.start_ps;
            u32 expected_seq = (segment.flags & kTcpAck) ? segment.ack : 0;
            if (addressed && reset.seq == expected_seq) answer = true;
        }
        if (answer) answers++;
        else others++;
    }
    Report::get().note("%u RSTs for segments that arrived after the release, %u other frames", answers, others);
    TB_CHECK(bench.monitor.rst_frames == rst_before + answers, "the core reset sent an RST");
    TB_CHECK(others == 0, "%u frames after a core reset with every session closed", others);
    TB_CHECK(bench.session_state(0) == 0, "session 0 reads state %d after the core reset", bench.session_state(0));
    finish(bench);
}

// Back-to-back 9,000-byte segments from the peer
static void test_rx_jumbo(Bench& bench) {
    setup_common(bench, 1, 4);
    bench.peer->config.tcp.mss = 9000;
    bench.peer->config.fill_probability = 0.9;
    bench.response_backpressure = 0;
    if (!bench.open_session(0, jumbo_session())) return;
    u32 ring_full = error_counter(bench, kRxRingFull);
    u32 dropped = counter(bench, 0, 14);
    ArrivalLog arrivals;
    std::vector<std::pair<u64, size_t>> jumbo;
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.payload.size() == 9000)
            jumbo.push_back({entry.arrival_ps, entry.bytes.size()});
    };
    arrivals.attach(bench);

    // Venue answers pile up while the peer reads nothing
    Report::get().note("200 orders while the peer holds its answers");
    bench.queue_may_fill[0] = true;
    bench.peer->pause(0, true);
    for (int i = 0; i < 200; i++) bench.push_order(random_user(bench, 0, 4), 2, 256);
    bench.run_until([&] { return bench.ingress_idle(); }, 1000, "orders");
    bench.run_ns(40000);
    bench.peer->pause(0, false);
    settle(bench, 3000);

    // Count a pair when the second frame follows the first with no more than a gap and a lane shift
    unsigned pairs = 0;
    for (size_t i = 1; i < jumbo.size(); i++) {
        u64 gap = jumbo[i].first - jumbo[i - 1].first;
        if (gap <= u64(jumbo[i].second + 8 + 64) * kMacPeriodPs / 8) pairs++;
        Report::get().note("9,000-byte segment %zu ends %.3f us after the one before", i, gap / 1e6);
    }
    Peer::Connection* connection = bench.peer->current(0);
    u32 ring_moved = error_counter(bench, kRxRingFull) - ring_full;
    u32 dropped_moved = counter(bench, 0, 14) - dropped;
    Report::get().note("%zu segments of 9,000 bytes, %u back to back, RX_RING_FULL +%u, RX_DROPPED +%u, peer "
                       "retransmissions %u",
                       jumbo.size(), pairs, ring_moved, dropped_moved, connection ? connection->tcp->retransmissions : 0);
    TB_CHECK(pairs >= 1, "no two 9,000-byte segments reached the engine back to back");
    TB_CHECK(ring_moved == 0 && dropped_moved == 0, "RX_RING_FULL moved by %u and RX_DROPPED by %u", ring_moved,
             dropped_moved);
    TB_CHECK(connection && connection->tcp->retransmissions == 0 && connection->tcp->rto_expiries == 0,
             "the peer resent %u segments after %u RTO expiries", connection ? connection->tcp->retransmissions : 0,
             connection ? connection->tcp->rto_expiries : 0);
    arrivals.also = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

// Session counters against what the line and the streams show
static void test_counters(Bench& bench) {
    bench.peer->config.tcp.ack_every_segment = true;
    bench.peer->config.unsolicited_probability = 0.05;
    setup_common(bench, 2, 4);
    bench.write_user(9, 0, 0, false);
    bench.write_user(10, 0, 0, true);
    bench.write_bucket(10, kRatePerSecond, 2);
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 60000;
    settings.max_rto = 60000;
    if (!bench.open_session(0, settings)) return;
    settle(bench, 400);

    // Observed counts from the line, by the rules of RFC 5681 for duplicate ACKs
    const u16 port = bench.session_port(0);
    unsigned tx_segments = 0, retransmits = 0, rx_segments = 0, dup_acks = 0;
    u64 tx_bytes = 0, rx_bytes = 0;
    u32 snd_max = 0, una = 0;
    bool snd_known = false, una_known = false, window_known = false;
    u16 last_window = 0;
    std::set<Bytes> crafted;
    EngineLog log;
    log.also = [&](const EngineFrame& frame) {
        if (!is_tcp(frame) || frame.parsed.tcp.source_port != port) return;
        const TcpSegment& segment = frame.parsed.tcp;
        tx_segments++;
        tx_bytes += segment.payload.size();
        u32 end = segment.seq + segment.seq_length();
        if (segment.seq_length() && snd_known && seq_lt(segment.seq, snd_max)) retransmits++;
        if (!snd_known || seq_gt(end, snd_max)) snd_max = end;
        snd_known = true;
    };
    ArrivalLog arrivals;
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (!entry.good || entry.parsed.kind != ParsedFrame::kTcp || entry.parsed.tcp.dest_port != port) return;
        if (crafted.count(entry.bytes)) return;
        const TcpSegment& segment = entry.parsed.tcp;
        rx_segments++;
        rx_bytes += segment.payload.size();
        if (!(segment.flags & kTcpAck)) return;
        bool duplicate = una_known && segment.ack == una && segment.payload.empty() &&
                         !(segment.flags & (kTcpSyn | kTcpFin | kTcpRst)) && window_known &&
                         segment.window == last_window && snd_known && snd_max != una;
        if (duplicate) dup_acks++;
        if (!una_known || seq_gt(segment.ack, una)) una = segment.ack;
        una_known = true;
        last_window = segment.window;
        window_known = true;
    };
    log.attach(bench);
    arrivals.attach(bench);
    settle(bench, 200);
    u32 before[16], errors_before[16];
    read_counters(bench, 0, before);
    read_errors(bench, errors_before);
    tx_segments = retransmits = rx_segments = dup_acks = 0;
    tx_bytes = rx_bytes = 0;
    size_t first_order = bench.orders.size();
    size_t first_response = bench.responses.size();

    // Orders, session messages and each local reject that is certain
    Report::get().note("orders, session messages and local rejects");
    push_random_orders(bench, 120, 1, 4);
    for (int i = 0; i < 5; i++) bench.push_session_message(0, 12, 32);
    for (int i = 0; i < 5; i++) bench.push_order(10, 3, 32);
    bench.push_order(9, 0, 64);
    bench.push_order(9, 3, 32);
    bench.push_session_message(1, 12, 32);
    Bytes message = bench.make_message(0, 64, bench.next_coid(1));
    bench.push_message(Bench::beats_of(message), 3, 0, message, true, true);
    message = bench.make_message(0, 72, bench.next_coid(2));
    bench.push_message(Bench::beats_of(message), 0, 0, message, true, true);
    settle(bench, 800);

    // Queue limit of 256 bytes while the peer holds its ACKs
    Report::get().note("queue limit of 256 bytes while the peer holds its ACKs");
    bench.write(session_address(0, 0x24), 256);
    bench.peer->hold_acks(0, true);
    bench.queue_may_fill[0] = true;
    for (int i = 0; i < 12; i++) bench.push_order(2, 0, 64);
    bench.run_until([&] { return bench.ingress_idle(); }, 100, "orders against the queue limit");
    bench.run_ns(3000);
    bench.peer->hold_acks(0, false);
    settle(bench, 400);
    bench.write(session_address(0, 0x24), 0);
    bench.queue_may_fill[0] = false;

    // One loss recovered by fast retransmit
    Report::get().note("one loss recovered by three duplicate ACKs");
    size_t data_before = bench.monitor.sessions[0].first_segments;
    bench.to_peer.drop_next_data(0, 1);
    bench.push_order(1, 0, 64);
    bench.run_until([&] { return bench.monitor.sessions[0].first_segments > data_before; }, 50, "the lost segment");
    for (int extra = 0; extra < 5; extra++) {
        unsigned before_extra = bench.monitor.sessions[0].first_segments;
        bench.push_order(1, 0, 64);
        bench.run_until([&] { return bench.monitor.sessions[0].first_segments > before_extra; }, 50,
                        "a segment after the lost one");
        bench.run_ns(400);
    }
    settle(bench, 800);

    // One loss recovered by the RTO
    Report::get().note("one loss recovered by the RTO");
    bench.to_peer.drop_next_data(0, 1);
    bench.push_order(2, 3, 32);
    settle(bench, 800);

    // Segments the engine must drop: one beyond rcv_nxt, one wholly old
    Report::get().note("an out-of-order segment and an old one");
    Peer::Connection* connection = bench.peer->current(0);
    if (connection) {
        TcpSegment ahead = peer_segment(bench, 0, venue_message(bench, 24));
        ahead.seq += 1000;
        TcpSegment old = peer_segment(bench, 0, venue_message(bench, 24));
        old.seq -= 5000;
        for (auto* segment : {&ahead, &old}) {
            Bytes frame = tcp_to_engine(*segment);
            Bytes with_fcs = frame;
            append_fcs(with_fcs);
            crafted.insert(with_fcs);
            inject(bench, frame);
        }
        drain_injected(bench);
    }
    settle(bench, 400);

    // Expected values from the observations and the reference model
    u32 after[16], errors_after[16];
    read_counters(bench, 0, after);
    read_errors(bench, errors_after);
    unsigned admitted = 0, user_rate = 0, malformed = 0, disabled = 0, down = 0, messages = 0, queue = 0;
    for (size_t i = first_order; i < bench.orders.size(); i++) {
        const OrderRecord& order = bench.orders[i];
        if (!order.rejects) {
            if (order.session == 0 && order.kind <= 1 && order.accepted && order.readable) admitted++;
            continue;
        }
        if (order.reject == 1) malformed++;
        if (order.reject == 2) disabled++;
        if (order.reject == 3) down++;
        if (order.reject == 5 && order.session == 0) user_rate++;
        if (order.reject == 4 && order.session == 0) queue++;
    }
    for (size_t i = first_response; i < bench.responses.size(); i++) {
        const ResponseRecord& response = bench.responses[i];
        bool local = response.bytes.size() > 2 && response.bytes[2] >= 0x20;
        if (local || response.kind == 1 || response.kind == 3) continue;
        if (response.kind == 2 && response.dest != 0) continue;
        messages++;
    }
    struct Expected {
        int index;
        u64 value;
    };
    const Expected expected[] = {
        {0, tx_segments}, {1, tx_bytes}, {2, retransmits}, {3, 1}, {4, 1}, {5, dup_acks}, {6, admitted}, {7, queue},
        {8, user_rate}, {9, 0}, {10, 0}, {11, 0}, {12, rx_segments}, {13, rx_bytes}, {14, 2}, {15, messages},
    };
    for (const Expected& item : expected) {
        u32 moved = after[item.index] - before[item.index];
        Report::get().note("%-15s moved by %u, expected %llu", kCounterNames[item.index], moved,
                           (unsigned long long)item.value);
        TB_CHECK(moved == u32(item.value), "%s moved by %u, expected %llu", kCounterNames[item.index], moved,
                 (unsigned long long)item.value);
    }
    const Expected global[] = {{kInMalformed, malformed}, {kInUserDisabled, disabled}, {kInSessionDown, down}};
    for (const Expected& item : global) {
        u32 moved = errors_after[item.index] - errors_before[item.index];
        TB_CHECK(moved == u32(item.value), "%s moved by %u, expected %llu", kErrorNames[item.index], moved,
                 (unsigned long long)item.value);
    }
    TB_CHECK(malformed == 2 && disabled == 2 && down == 1 && user_rate == 3 && queue > 0,
             "rejects seen: %u malformed, %u disabled, %u session down, %u user rate, %u queue full", malformed,
             disabled, down, user_rate, queue);

    // A close under a stream of orders
    Report::get().note("abort under a stream of orders");
    size_t streamed = abort_under_stream(bench, 2);
    bench.ingress_gap = 0.2;
    unsigned closed_rejects = 0;
    for (size_t i = streamed; i < bench.orders.size(); i++)
        if (bench.orders[i].rejects && bench.orders[i].reject == 7) closed_rejects++;
    u32 rej_closed = counter(bench, 0, 10) - after[10];
    Report::get().note("REJ_CLOSED moved by %u, %u session-closed rejects", rej_closed, closed_rejects);
    TB_CHECK(closed_rejects > 0 && rej_closed == closed_rejects, "REJ_CLOSED moved by %u, %u rejects with reason 7",
             rej_closed, closed_rejects);

    // Counters clear at the open
    Report::get().note("reopen");
    if (!bench.open_session(0, settings)) return;
    connection = bench.peer->current(0);
    u32 cleared[16];
    read_counters(bench, 0, cleared);
    for (int i = 2; i < 16; i++)
        if (i != 5 && i != 12 && i != 13)
            TB_CHECK(cleared[i] == 0, "%s reads %u right after the open", kCounterNames[i], cleared[i]);
    TB_CHECK(cleared[0] <= 4, "TX_SEGMENTS reads %u right after the open", cleared[0]);
    settle(bench, 200);

    // A forbidden venue message length resets the session
    Report::get().note("venue message with a forbidden length");
    u32 bad_length = error_counter(bench, kRspBadLength);
    size_t since = bench.events.size();
    if (connection && connection->tcp->state == TcpEndpoint::kEstablished) {
        Bytes bad = venue_message(bench, 24);
        bad.resize(48);
        put16le(&bad[0], 48);
        bench.unstable_since[0] = bench.now_ps;
        connection->tcp->send(bad);
        bool closed = bench.wait_state(0, 0, 200, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        int cause = -1;
        for (size_t i = since; i < bench.events.size(); i++)
            if (bench.events[i].session == 0 && bench.events[i].state == 0) cause = bench.events[i].cause;
        TB_CHECK(closed && cause == 6, "session 0 after a forbidden length: closed %d, cause %d", closed, cause);
        TB_CHECK(error_counter(bench, kRspBadLength) - bad_length == 1, "RSP_BAD_LENGTH moved by %u",
                 error_counter(bench, kRspBadLength) - bad_length);
        bench.run_ns(20000);
        TB_CHECK(connection->tcp->state == TcpEndpoint::kClosed && connection->tcp->resets_received == 1,
                 "the peer is in %s after the engine reset the session for a forbidden length",
                 connection->tcp->state_name().c_str());

        // Close the peer's side by hand when no RST reached it, so that the session can open again
        if (connection->tcp->state != TcpEndpoint::kClosed) {
            connection->tcp->state = TcpEndpoint::kClosed;
            connection->aborted = true;
        }
        settle(bench, 400);
        Report::get().note("reopen after the reset");
        bench.open_session(0, settings);
        settle(bench, 200);
    }

    finish(bench);
}

// Interrupt causes, enables and write-one-to-clear
static void test_interrupts(Bench& bench) {
    setup_common(bench, 1, 2);
    bench.write(kIrqEnable, 0);
    bench.write(kSessionEventLow, 0xFFFFFFFFu);
    bench.write(kSessionEventHigh, 0xFFFFFFFFu);
    bench.write(kIrqStatus, 0xF);
    TB_CHECK(bench.read(kIrqStatus) == 0 && irq_settled(bench, false), "IRQ_STATUS %x after clearing everything",
             bench.read(kIrqStatus));

    // Check one cause through its mask and its clear
    auto cause = [&](u32 bit, const char* name, const std::function<void()>& raise, const std::function<void()>& clear) {
        Report::get().note("%s", name);
        raise();
        bench.run_ns(2000);
        u32 status = bench.read(kIrqStatus);
        TB_CHECK(status == bit, "%s: IRQ_STATUS %x, expected %x", name, status, bit);
        TB_CHECK(irq_settled(bench, false), "%s: irq high with IRQ_ENABLE 0", name);
        bench.write(kIrqEnable, 0xF & ~bit);
        TB_CHECK(irq_settled(bench, false), "%s: irq high with its enable clear", name);
        bench.write(kIrqEnable, bit);
        TB_CHECK(irq_settled(bench, true), "%s: irq low with status and enable set", name);
        bench.write(kIrqStatus, 0xF & ~bit);
        TB_CHECK(bench.read(kIrqStatus) == bit && irq_settled(bench, true), "%s: writing zero to its bit cleared it",
                 name);
        clear();
        TB_CHECK(bench.read(kIrqStatus) == 0 && irq_settled(bench, false), "%s: IRQ_STATUS %x and irq %d after the clear",
                 name, bench.read(kIrqStatus), bench.top->irq);
        bench.write(kIrqEnable, 0);
    };
    auto write_one = [&](u32 bit) { return [&bench, bit] { bench.write(kIrqStatus, bit); }; };

    cause(8, "IN_ERROR from a malformed message", [&] {
        Bytes message = bench.make_message(0, 64, bench.next_coid(1));
        bench.push_message(Bench::beats_of(message), 3, 0, message, true, true);
    }, write_one(8));
    cause(2, "RX_ERROR from a bad FCS", [&] {
        TcpSegment segment;
        segment.source_ip = venue_ip(0);
        segment.dest_ip = kEngineIp;
        segment.source_port = 5555;
        segment.dest_port = 20000;
        segment.flags = kTcpAck;
        inject(bench, tcp_to_engine(segment), true);
        drain_injected(bench);
    }, write_one(2));

    // SESSION follows SESSION_EVT and ignores writes to itself
    cause(1, "SESSION from an open of session 0", [&] {
        SessionSettings settings;
        bench.open_session(0, settings);
    }, [&] {
        bench.write(kIrqStatus, 1);
        TB_CHECK(bench.read(kIrqStatus) == 1, "SESSION cleared by a write to IRQ_STATUS");
        u32 low = bench.read(kSessionEventLow);
        TB_CHECK(low == 1, "SESSION_EVT_LO %x after session 0 opened", low);
        bench.write(kSessionEventLow, 0);
        TB_CHECK(bench.read(kSessionEventLow) == 1, "SESSION_EVT_LO cleared by a write of zero");
        bench.write(kSessionEventLow, 1);
    });
    cause(1, "SESSION from a refused open of session 40", [&] {
        SessionSettings refused;
        refused.partition_size = 0;
        size_t since = bench.events.size();
        bench.write_session(40, refused);
        bench.command(40, 1);
        bench.wait_state(40, 0, 100, since);
        int reason = -1;
        for (size_t i = since; i < bench.events.size(); i++)
            if (bench.events[i].session == 40) reason = bench.events[i].cause;
        TB_CHECK(reason == 9, "refused open gave cause %d, expected 9", reason);
    }, [&] {
        u32 high = bench.read(kSessionEventHigh);
        TB_CHECK(high == 0x100, "SESSION_EVT_HI %x after session 40's event", high);
        bench.write(kSessionEventHigh, 0x100);
    });
    TB_CHECK(error_counter(bench, kMacTxUnderrun) == 0, "MAC_TX_UNDERRUN moved without an underrun");
    bench.final_checks();
}

// Frames with errors are counted and never seen downstream
static void test_rx_errors(Bench& bench) {
    if (!open_quiet(bench, {SessionSettings()})) return;
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) return;
    u32 before[16];
    read_errors(bench, before);
    u32 received_before = counter(bench, 0, 12), dropped_before = counter(bench, 0, 14);
    size_t responses_before = bench.responses.size();
    u32 peer_next = connection->tcp->snd_nxt;
    EngineLog log;
    log.attach(bench);

    // Each frame carries a valid venue message at the peer's next sequence number
    auto carrier = [&] { return tcp_to_engine(peer_segment(bench, 0, venue_message(bench, 24))); };
    Report::get().note("bad FCS, checksums, lengths, characters, fragments and other frames");
    for (int i = 0; i < 2; i++) inject(bench, carrier(), true);
    for (int i = 0; i < 2; i++) {
        Bytes frame = carrier();
        frame[14 + 10] ^= 0x01;
        inject(bench, frame);
    }
    for (int i = 0; i < 2; i++)
        inject(bench, build_tcp_frame(MacAddress::from(kEngineMac), MacAddress::from(kGatewayMac),
                                      peer_segment(bench, 0, venue_message(bench, 24)), true));
    TcpSegment unmatched = peer_segment(bench, 0, venue_message(bench, 24));
    unmatched.dest_port = bench.session_port(1);
    inject(bench, tcp_to_engine(unmatched));
    Bytes runt = carrier();
    runt.resize(40);
    inject(bench, runt);
    Bytes giant = carrier();
    giant.resize(9100, 0x5A);
    inject(bench, giant);
    inject(bench, carrier(), false, true);
    Bytes fragment = carrier();
    put16be(&fragment[14 + 6], 0x2000);
    refresh_ip_checksum(fragment);
    inject(bench, fragment);
    Bytes other = carrier();
    put16be(&other[12], 0x88B5);
    inject(bench, other);
    Bytes version = carrier();
    version[14] = 0x65;
    refresh_ip_checksum(version);
    inject(bench, version);
    Bytes long_ip = carrier();
    put16be(&long_ip[14 + 2], 1500);
    refresh_ip_checksum(long_ip);
    inject(bench, long_ip);
    drain_injected(bench, 30000);

    u32 after[16];
    read_errors(bench, after);
    const unsigned expected[16] = {2, 2, 1, 0, 0, 2, 2, 1, 1, 3, 0, 0, 0, 0, 0, 0};
    for (int i = 0; i < 16; i++) {
        u32 moved = after[i] - before[i];
        Report::get().note("%-16s moved by %u, expected %u", kErrorNames[i], moved, expected[i]);
        // The error character also spoils the FCS, which may be counted too
        bool ok = moved == expected[i] || (i == kMacRxFcs && moved == expected[i] + 1);
        TB_CHECK(ok, "%s moved by %u, expected %u", kErrorNames[i], moved, expected[i]);
    }
    TB_CHECK(bench.responses.size() == responses_before, "%zu responses after frames that must be dropped",
             bench.responses.size() - responses_before);
    TB_CHECK(counter(bench, 0, 12) == received_before && counter(bench, 0, 14) == dropped_before,
             "RX_SEGMENTS moved by %u and RX_DROPPED by %u", counter(bench, 0, 12) - received_before,
             counter(bench, 0, 14) - dropped_before);
    unsigned acked = 0, others = 0;
    for (auto& frame : log.frames) {
        if (!is_tcp(frame)) continue;
        if (frame.parsed.tcp.source_port == bench.session_port(0) && seq_gt(frame.parsed.tcp.ack, peer_next)) acked++;
        else if (frame.parsed.tcp.source_port != bench.session_port(1)) others++;
    }
    TB_CHECK(acked == 0, "%u ACKs beyond the peer's own data after dropped frames", acked);
    TB_CHECK(others == 0, "%u segments answered frames that must be dropped", others);

    // The real bytes at that sequence number still go through
    Report::get().note("the peer sends its own message at that sequence number");
    bench.peer->send_unsolicited(0, 26);
    settle(bench, 400);
    TB_CHECK(bench.responses.size() == responses_before + 1, "%zu responses after one venue message",
             bench.responses.size() - responses_before);
    bench.on_engine_frame = nullptr;
    bench.final_checks();
}

// Receive ring full while the response stream is blocked
static void test_ring_full(Bench& bench) {
    if (!open_quiet(bench, {SessionSettings()})) return;
    const u16 port = bench.session_port(0);
    unsigned arrived = 0;
    ArrivalLog arrivals;
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port) arrived++;
    };
    arrivals.attach(bench);
    u32 ring_before = error_counter(bench, kRxRingFull);
    u32 taken_before = counter(bench, 0, 12), dropped_before = counter(bench, 0, 14);
    arrived = 0;

    // Block the response stream and send more than the ring holds
    Report::get().note("response stream blocked, the peer sends 1,200 venue messages");
    record_fault(bench, 0, "ring full");
    bench.response_backpressure = 1.0;
    for (int i = 0; i < 1200; i++) bench.peer->send_unsolicited(0, 26);
    bench.run_ns(200000);
    u32 ring_moved = error_counter(bench, kRxRingFull) - ring_before;
    u32 status = bench.read(kIrqStatus);
    Report::get().note("RX_RING_FULL moved by %u with the response stream blocked, IRQ_STATUS %x", ring_moved, status);
    TB_CHECK(ring_moved > 0, "RX_RING_FULL did not move with the response stream blocked");
    TB_CHECK(ring_moved == 0 || (status & 2), "RX_RING_FULL moved without RX_ERROR in IRQ_STATUS (%x)", status);

    // Every segment is taken, dropped out of order or dropped for want of ring space
    bench.response_backpressure = 0.3;
    settle(bench, 4000);
    u32 taken = counter(bench, 0, 12) - taken_before;
    u32 dropped = counter(bench, 0, 14) - dropped_before;
    u32 ring = error_counter(bench, kRxRingFull) - ring_before;
    Report::get().note("%u segments arrived: RX_SEGMENTS +%u, RX_DROPPED +%u, RX_RING_FULL +%u", arrived, taken, dropped,
                       ring);
    TB_CHECK(taken + dropped + ring == arrived, "RX_SEGMENTS +%u, RX_DROPPED +%u and RX_RING_FULL +%u over %u segments",
             taken, dropped, ring, arrived);
    arrivals.also = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

// Resend after a third duplicate ACK with a RST for a stranger granted just before it
static void test_rst_before_retx(Bench& bench) {
    SessionSettings settings;
    settings.cutoff = 0;
    settings.min_rto = 1000000;
    settings.max_rto = 1000000;
    SessionSettings busy = settings;
    busy.partition_base = 8;
    busy.cutoff = 2000;
    if (!open_quiet(bench, {settings, busy})) return;
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    PeerAck peer_ack;
    peer_ack.follow(arrivals, port);
    arrivals.attach(bench);
    bench.push_order(1, 3, 32);
    settle(bench, 200);

    // Place the SYN for no session 0 to 4 frames for another station before the third duplicate ACK, or leave it
    // out and move the third duplicate ACK by 0 to 6 bytes of gap in lane 0 or 4, so that both phases of the two
    // clocks are met
    const int rounds = 13;
    std::vector<double> samples;
    for (int round = 0; round < rounds; round++) {
        int spacers = round;
        bool with_syn = round < 5;
        unsigned shift = with_syn ? 0 : 2 * unsigned(round - 5);
        if (with_syn)
            Report::get().note("round %d: SYN for no session %d frames before the third duplicate ACK", round, spacers + 1);
        else
            Report::get().note("round %d: no SYN, third duplicate ACK after %u more bytes of gap, in lane %u", round,
                               shift % 8, shift < 8 ? 0 : 4);
        settle(bench, 400);
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection || !peer_ack.seen) {
            Report::get().fail("round %d: session 0 has no peer connection or no ACK seen", round);
            return;
        }

        // Leave three segments of session 0 unacknowledged
        u32 una = peer_ack.ack;
        u16 window = peer_ack.window;
        hold_three_segments(bench);

        // Put one new-data frame of session 1 on the line with nothing queued behind it
        for (int i = 0; i < 5; i++) bench.push_order(3, 2, 256);
        u64 long_start_ps = 0;
        if (!in_long_frame(bench, long_start_ps, 20)) return;

        // Inject the duplicate ACKs, told apart by their IP identification
        std::vector<Bytes> frames = duplicate_acks(bench, una, window, u16(0xF000 + 3 * round));
        for (const Bytes& frame : frames) {
            Bytes with_fcs = frame;
            append_fcs(with_fcs);
            peer_ack.crafted_frames.insert(with_fcs);
        }
        TcpSegment syn = stranger_segment(u16(6300 + round), kTcpSyn, 0x76767676u, 0, 0, bench.random);
        if (with_syn) {
            std::vector<Bytes> middle{tcp_to_engine(syn)};
            for (int k = 0; k < spacers; k++)
                middle.push_back(build_tcp_frame(MacAddress::from(0x027700000001ull), MacAddress::from(kGatewayMac),
                                                 stranger_segment(u16(6400 + k), kTcpAck, 1, 1, 0, bench.random)));
            frames.insert(frames.end() - 1, middle.begin(), middle.end());
        }
        record_fault(bench, 0, "duplicate ACKs");
        size_t first = log.frames.size();
        size_t arrivals_first = arrivals.frames.size();
        for (size_t i = 0; i + 1 < frames.size(); i++) inject(bench, frames[i]);
        Bytes third = frames.back();
        append_fcs(third);
        bench.phy_tx.push(third, shift < 8 ? 0 : 4, 12 + shift % 8);
        bench.receive_in_flight.push_back(third);
        u64 resend_ps = 0;
        bench.run_until(
            [&] {
                for (size_t i = first; i < log.frames.size(); i++) {
                    const EngineFrame& frame = log.frames[i];
                    if (is_tcp(frame) && frame.parsed.tcp.source_port == port && frame.parsed.tcp.seq == una &&
                        !frame.parsed.tcp.payload.empty()) {
                        resend_ps = frame.start_ps;
                        return true;
                    }
                }
                return false;
            },
            20, "the resend after the third duplicate ACK");
        bench.run_ns(3000);
        u64 third_ps = 0;
        for (size_t i = arrivals_first; i < arrivals.frames.size(); i++)
            if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                arrivals.frames[i].parsed.tcp.ip_id == u16(0xF000 + 3 * round + 2))
                third_ps = arrivals.frames[i].last_byte_ps;
        auto answers = answers_to(log, first, syn);
        size_t aborted_resets = answers_to(log, first, syn, true).size();
        bool reset_first = !answers.empty() && answers[0]->start_ps < resend_ps;
        bool preempted = false;
        for (size_t i = first; i < log.frames.size(); i++)
            if (log.frames[i].poisoned && log.frames[i].start_ps == long_start_ps) preempted = true;
        bench.peer->hold_acks(0, false);
        if (!resend_ps || !third_ps) {
            Report::get().fail("round %d: no resend after the third duplicate ACK", round);
            continue;
        }
        double latency = (double(resend_ps) - double(third_ps)) / 1000.0;
        samples.push_back(latency);
        Report::get().note("round %d: resend %.2f ns after the third duplicate ACK, session 1's frame %s, RST for the "
                           "stranger %s, %zu copies of it aborted", round, latency, preempted ? "aborted" : "not aborted",
                           !with_syn ? "not asked for" : reset_first ? "before it" : "after it", aborted_resets);
        TB_CHECK(preempted, "round %d: session 1's frame was not on the line at the resend, so nothing was measured",
                 round);
        TB_CHECK(latency <= 100, "round %d: resend %.2f ns after the third duplicate ACK, 100 ns allowed", round,
                 latency);
        if (with_syn) TB_CHECK(answers.size() == 1, "round %d: the SYN drew %zu RSTs", round, answers.size());
    }
    settle(bench, 400);
    TB_CHECK(samples.size() == rounds, "resend measured in %zu of %d rounds", samples.size(), rounds);
    finish(bench);
}

namespace {

// Where a frame stood when a retransmission met it on the line
enum class Meeting { kBefore, kAborted, kAfter, kUnseen };

const char* meeting_text(Meeting meeting) {
    switch (meeting) {
    case Meeting::kBefore: return "went whole before the resend";
    case Meeting::kAborted: return "was aborted on the line";
    case Meeting::kAfter: return "waited behind the resend";
    default: return "was not seen";
    }
}

// Halve the range between an offset whose frame goes whole before the resend and one whose frame waits
// behind it, then step across the boundary, and count the rounds that abort the frame
unsigned sweep_for_abort(double low_ns, double high_ns, double step_ns, int half_width,
                         const std::function<Meeting(double)>& round) {
    unsigned aborted = 0;
    Meeting low = round(low_ns), high = round(high_ns);
    aborted += unsigned(low == Meeting::kAborted) + unsigned(high == Meeting::kAborted);
    TB_CHECK(low == Meeting::kBefore && high == Meeting::kAfter,
             "the frame at %+.1f ns %s and at %+.1f ns %s, so the sweep range does not hold the abort", low_ns,
             meeting_text(low), high_ns, meeting_text(high));
    double below = low_ns, above = high_ns;
    while (above - below > step_ns) {
        double middle = (below + above) / 2;
        Meeting seen = round(middle);
        if (seen == Meeting::kUnseen) break;
        if (seen == Meeting::kAborted) {
            aborted++;
            below = above = middle;
        } else if (seen == Meeting::kBefore) {
            below = middle;
        } else {
            above = middle;
        }
    }
    double boundary = (below + above) / 2;
    Report::get().note("stepping across the boundary near %+.1f ns in steps of %.1f ns", boundary, step_ns);
    for (int k = -half_width; k <= half_width; k++)
        aborted += unsigned(round(boundary + k * step_ns) == Meeting::kAborted);
    return aborted;
}

// First good data frame of a session at a sequence number, from a log position on
const EngineFrame* data_frame(const EngineLog& log, size_t from, u16 port, u32 seq) {
    for (size_t i = from; i < log.frames.size(); i++)
        if (is_tcp_data(log.frames[i], port, seq)) return &log.frames[i];
    return nullptr;
}

}  // namespace

namespace {

// New-data frame of five 256-byte orders (about 430 ns on the line) that a session sends on demand
struct LongFrame {
    int session;
    u16 user;
    u16 port;
    u64 lead_ps = 245000;
    u64 pushed_ps = 0;
    bool learned = false;

    // Push the orders so that the frame starts near the given time
    void place(Bench& bench, u64 start_ps) {
        bench.run_until([&] { return bench.now_ps + lead_ps >= start_ps; }, 50, "the time to start the long frame");
        pushed_ps = bench.now_ps;
        for (int i = 0; i < 5; i++) bench.push_order(user, 2, 256);
    }

    // Find the frame, and learn the time from the orders to its start once
    const EngineFrame* find(const EngineLog& log, size_t from) {
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (frame.parsed.kind != ParsedFrame::kTcp || frame.parsed.tcp.source_port != port ||
                frame.parsed.tcp.payload.empty() || frame.start_ps < pushed_ps)
                continue;
            if (!learned) lead_ps = frame.start_ps - pushed_ps;
            learned = true;
            return &frame;
        }
        return nullptr;
    }
};

// Session settings of the resending session and of the session with the long frames
void abort_rig(double rto_ns, SessionSettings& lossy, SessionSettings& long_frames, u32 lossy_base, u32 long_base) {
    lossy.cutoff = 0;
    lossy.min_rto = u32(rto_ns);
    lossy.max_rto = u32(rto_ns);
    lossy.partition_base = lossy_base;
    long_frames.cutoff = 200;
    long_frames.partition_base = long_base;
}

}  // namespace

// RST for a segment of no session aborted on the line by an RTO resend. The RST waits behind a long frame of
// another session, and the end of that frame is swept across the RTO deadline, so that the RST is in turn
// sent whole before the resend, cut while its beats go out, or held back with the long frame's abort.
static void test_rst_retx_abort(Bench& bench) {
    const double rto_ns = 10000;
    SessionSettings lossy, long_frames;
    abort_rig(rto_ns, lossy, long_frames, 0, 8);
    if (!open_quiet(bench, {lossy, long_frames})) return;
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) {
        Report::get().fail("session 0 has no peer connection");
        return;
    }
    bench.queue_may_fill[1] = true;
    const u16 port = bench.session_port(0);
    LongFrame blocker{1, 3, bench.session_port(1)};
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    u32 unmatched_before = error_counter(bench, kRxUnmatched);
    u64 syn_lead_ps = 30000;
    unsigned syns = 0, resent_after_abort = 0, blocker_aborts = 0;
    double worst_ns = 0;
    int number = 0;

    // Lose one segment of session 0, start the long frame at an offset from its RTO deadline, and send a SYN
    // for no session 80 ns into the long frame
    auto round = [&](double offset_ns) {
        int index = number++;
        settle(bench, 400, 5);
        u32 lost_seq = connection->tcp->rcv_nxt;
        size_t first = log.frames.size();
        bench.to_peer.drop_next_data(0, 1);
        bench.push_order(1, 3, 32);
        bench.run_until([&] { return data_frame(log, first, port, lost_seq) != nullptr; }, 50, "the segment to lose");
        const EngineFrame* original = data_frame(log, first, port, lost_seq);
        if (!original) {
            Report::get().fail("round %d: the segment to lose was not sent", index);
            return Meeting::kUnseen;
        }
        u64 deadline_ps = original->start_ps + u64(rto_ns * 1000);
        size_t after_original = size_t(original - log.frames.data()) + 1;
        u64 start_ps = u64(i64(deadline_ps) + i64(offset_ns * 1000));
        blocker.place(bench, start_ps);
        TcpSegment syn = stranger_segment(u16(6500 + index), kTcpSyn, 0x79000000u + u32(index), 0, 0, bench.random);
        bench.run_until([&] { return bench.now_ps + syn_lead_ps >= start_ps + 80000; }, 50, "the time to send the SYN");
        u64 pushed_ps = bench.now_ps;
        inject(bench, tcp_to_engine(syn));
        syns++;
        bench.run_until(
            [&] {
                return data_frame(log, after_original, port, lost_seq) && !answers_to(log, after_original, syn).empty();
            },
            60, "the resend and the RST");
        bench.run_ns(1000);
        for (auto& entry : arrivals.frames)
            if (entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.source_port == syn.source_port &&
                entry.arrival_ps > pushed_ps && index == 0)
                syn_lead_ps = entry.arrival_ps - pushed_ps;
        const EngineFrame* resend = data_frame(log, after_original, port, lost_seq);
        const EngineFrame* long_frame = blocker.find(log, after_original);
        auto good = answers_to(log, after_original, syn);
        auto cut = answers_to(log, after_original, syn, true);
        if (!resend || good.empty() || !long_frame) {
            Report::get().fail("round %d: resend %s, long frame %s, %zu whole RSTs", index, resend ? "seen" : "not seen",
                               long_frame ? "seen" : "not seen", good.size());
            return Meeting::kUnseen;
        }

        // Expect one whole RST, and after an abort only once the resend has started
        Meeting meeting = !cut.empty() ? Meeting::kAborted
                          : good[0]->start_ps < resend->start_ps ? Meeting::kBefore : Meeting::kAfter;
        double latency = (double(resend->start_ps) - double(deadline_ps)) / 1000.0;
        worst_ns = std::max(worst_ns, latency);
        blocker_aborts += long_frame->poisoned;
        Report::get().note("round %d: long frame of %zu bytes from %+.1f to %+.1f ns around the RTO deadline (asked to "
                           "start at %+.1f)%s, its RST %s, resend %.2f ns after the deadline",
                           index, long_frame->size, (double(long_frame->start_ps) - double(deadline_ps)) / 1000.0,
                           (double(long_frame->start_ps) + double(long_frame->size + 8) * kMacPeriodPs / 8 -
                            double(deadline_ps)) / 1000.0,
                           offset_ns, long_frame->poisoned ? " and aborted" : "", meeting_text(meeting), latency);
        TB_CHECK(good.size() == 1, "round %d: the SYN drew %zu whole RSTs", index, good.size());
        check_reset("RST in the sweep", *good[0], syn, kGatewayMac, 64, 0);
        if (meeting == Meeting::kAborted) {
            bool again = good[0]->start_ps > resend->start_ps;
            for (auto* frame : cut) again &= frame->start_ps < resend->start_ps;
            resent_after_abort += again;
            TB_CHECK(again, "round %d: the aborted RST was not sent again whole after the resend", index);
        }
        TB_CHECK(latency <= 100, "round %d: resend %.2f ns after the RTO deadline, 100 ns allowed", index, latency);
        return meeting;
    };
    Report::get().note("RSTs for no session behind a long frame whose end meets the RTO deadline of session 0");
    unsigned aborted = sweep_for_abort(-700, -100, 1.0, 12, round);
    settle(bench, 400, 5);
    u32 unmatched = error_counter(bench, kRxUnmatched) - unmatched_before;
    Report::get().note("%u of %d RSTs aborted on the line and sent again, %u long frames aborted, RX_UNMATCHED +%u over "
                       "%u SYNs, worst resend %.2f ns after the deadline",
                       aborted, number, blocker_aborts, unmatched, syns, worst_ns);
    TB_CHECK(unmatched == syns, "RX_UNMATCHED moved by %u over %u segments for no session", unmatched, syns);
    TB_CHECK(aborted >= 1, "no RST for a segment of no session was aborted on the line in %d rounds", number);
    TB_CHECK(resent_after_abort == aborted, "%u of %u aborted RSTs were sent again whole", resent_after_abort, aborted);
    finish(bench);
}

namespace {

// Bytes of a cut probe that bk_tx handed over before its poisoned beat, or -1 when the poisoned frame is no
// cut copy of the whole probe. The cut frame is padded with zeros to 60 bytes, and its IP ID and IP checksum
// may differ from those of the probe sent again.
int cut_length(const Bytes& cut, const Bytes& whole) {
    if (cut.size() != 64 || whole.size() < 54) return -1;
    int kept = 56;
    while (kept > 0 && std::all_of(cut.begin() + (kept - 8), cut.begin() + 60, [](u8 byte) { return byte == 0; }))
        kept -= 8;
    if (kept > 48) return -1;
    for (int i = 0; i < kept; i++)
        if (i != 18 && i != 19 && i != 24 && i != 25 && cut[size_t(i)] != whole[size_t(i)]) return -1;
    return kept;
}

// Unanswered keepalive probes of session 0 and an RTO resend of session 1 placed at an offset from the next
// probe. Every short poisoned frame is kept as a possible cut probe, because a probe cut before its TCP header
// cannot be parsed.
struct ProbeRig {
    struct Probe {
        u64 start_ps;
        u32 seq;
        bool good, error_character;
        Bytes bytes;
    };
    static constexpr u32 kIdleUs = 12;
    static constexpr u32 kProbes = 15;
    static constexpr double kRtoNs = 10000;

    Bench& bench;
    EngineLog log;
    SessionSettings watched, lossy, unused;
    u16 port, lossy_port;
    Peer::Connection* connection = nullptr;
    std::vector<Probe> probes;
    u32 snd_max = 0;
    bool started = false;
    unsigned resets = 0, unanswered = 0;
    u64 period_ps = 0, reference_ps = 0, lead_ps = 45000;
    bool lead_known = false, fresh = true;

    // One placement and what the line showed
    struct Round {
        int index = 0;
        u64 probe_ps = 0, deadline_ps = 0;
        u32 lost_seq = 0;
        size_t after_original = 0, probes_before = 0;
        const EngineFrame* resend = nullptr;
    };

    explicit ProbeRig(Bench& bench_in)
        : bench(bench_in), port(bench_in.session_port(0)), lossy_port(bench_in.session_port(1)) {
        watched.keepalive = kIdleUs | (kProbes << 28);
        watched.cutoff = 0;
        abort_rig(kRtoNs, lossy, unused, 8, 16);
        log.also = [this](const EngineFrame& frame) { take(frame); };
    }

    void take(const EngineFrame& frame) {
        if (frame.poisoned && frame.size <= 64) {
            probes.push_back({frame.start_ps, 0, false, frame.error_character, frame.bytes});
            return;
        }
        if (!frame.good || frame.parsed.kind != ParsedFrame::kTcp || frame.parsed.tcp.source_port != port) return;
        const TcpSegment& segment = frame.parsed.tcp;
        if (segment.flags & kTcpRst) resets++;
        bool control = segment.flags & (kTcpSyn | kTcpFin | kTcpRst);
        if (started && !control && segment.payload.empty() && segment.seq == snd_max - 1)
            probes.push_back({frame.start_ps, segment.seq, true, frame.error_character, frame.bytes});
        u32 end = segment.seq + segment.seq_length();
        if (!started || seq_gt(end, snd_max)) snd_max = end;
        started = true;
    }

    size_t next_good(size_t from, double timeout_us) {
        auto find = [&] {
            for (size_t i = from; i < probes.size(); i++)
                if (probes[i].good) return i;
            return probes.size();
        };
        if (timeout_us > 0) bench.run_until([&] { return find() < probes.size(); }, timeout_us, "a keepalive probe");
        return find();
    }

    // Open the sessions, turn keepalive on and learn the period of unanswered probes from the line
    bool open() {
        log.attach(bench);
        if (!open_quiet(bench, {watched, lossy})) return false;
        connection = bench.peer->current(1);
        if (!connection) {
            Report::get().fail("session 1 has no peer connection");
            return false;
        }

        // Turn keepalive on only now, because the settling before needs a quiet line
        bench.write(session_address(0, 0x00), 4);
        Report::get().note("probes of session 0 every %u us, left unanswered", kIdleUs);
        size_t first = next_good(probes.size(), 3 * kIdleUs);
        size_t second = next_good(first + 1, 3 * kIdleUs);
        if (second >= probes.size()) {
            Report::get().fail("fewer than two keepalive probes seen");
            return false;
        }
        period_ps = probes[second].start_ps - probes[first].start_ps;
        reference_ps = probes[second].start_ps;
        unanswered = 2;
        fresh = false;
        Report::get().note("unanswered probes follow each other by %.3f us", period_ps / 1e6);
        return true;
    }

    // Take a probe that left on time as the reference, answering the probes before their count runs out
    bool take_reference() {
        if (unanswered + 2 >= kProbes) {
            bench.peer->send_unsolicited(0, 26);
            unanswered = 0;
            fresh = true;
        }
        if (!fresh) return true;
        size_t next = next_good(probes.size(), 3 * kIdleUs);
        if (next >= probes.size()) return false;
        reference_ps = probes[next].start_ps;
        unanswered++;
        fresh = false;
        return true;
    }

    // Lose a segment of session 1 so that its RTO deadline falls offset_ns before the next probe's start
    bool lose_segment(Round& round, double offset_ns) {
        if (!take_reference()) {
            Report::get().fail("round %d: no probe to take as the reference", round.index);
            return false;
        }
        round.probe_ps = reference_ps + period_ps;
        u64 push_ps = u64(i64(round.probe_ps) - i64(offset_ns * 1000)) - u64(kRtoNs * 1000) - lead_ps;
        if (push_ps <= bench.now_ps) {
            Report::get().fail("round %d: the probe comes too soon to place the lost segment", round.index);
            return false;
        }
        bench.run_until([&] { return bench.now_ps >= push_ps; }, 3 * kIdleUs, "the time to send the lost segment");
        round.lost_seq = connection->tcp->rcv_nxt;
        size_t from = log.frames.size();
        bench.to_peer.drop_next_data(1, 1);
        u64 pushed_ps = bench.now_ps;
        bench.push_order(3, 3, 32);
        bench.run_until([&] { return data_frame(log, from, lossy_port, round.lost_seq) != nullptr; }, 50,
                        "the segment to lose");
        const EngineFrame* original = data_frame(log, from, lossy_port, round.lost_seq);
        if (!original) {
            Report::get().fail("round %d: the segment to lose was not sent", round.index);
            return false;
        }
        if (!lead_known) lead_ps = original->start_ps - pushed_ps;
        lead_known = true;
        round.deadline_ps = original->start_ps + u64(kRtoNs * 1000);
        round.after_original = size_t(original - log.frames.data()) + 1;
        round.probes_before = probes.size();
        return true;
    }

    const EngineFrame* resend_of(const Round& round) {
        return data_frame(log, round.after_original, lossy_port, round.lost_seq);
    }

    // Keep the round's first probe as the next reference when it left when predicted, else wait for a new one.
    // The next probe follows a cut probe by one period, not the copy sent again, so the cut frame counts here.
    void next_reference(const Round& round) {
        unanswered++;
        if (round.probes_before >= probes.size()) {
            fresh = true;
            return;
        }
        u64 start_ps = probes[round.probes_before].start_ps;
        u64 error_ps = start_ps > round.probe_ps ? start_ps - round.probe_ps : round.probe_ps - start_ps;
        fresh = error_ps > 2 * kMacPeriodPs;
        if (!fresh) reference_ps = start_ps;
    }

    double from_deadline(const Round& round, u64 time_ps) const {
        return (double(time_ps) - double(round.deadline_ps)) / 1000.0;
    }
};

}  // namespace

// Keepalive probe of session 0 aborted on the line by an RTO resend of session 1. The RTO deadline is swept
// across the start of the next unanswered probe, predicted from their period, first by halving the range
// between a probe sent whole before the resend and one held behind it, then in steps of one core cycle, so
// that the rewind comes while bk_tx holds the started probe's later beats.
static void test_keepalive_retx_abort(Bench& bench) {
    ProbeRig rig(bench);
    if (!rig.open()) return;
    size_t events_since = bench.events.size();
    double worst_ns = 0;
    unsigned aborted_sent_again = 0, started_cuts = 0;
    int number = 0;
    std::vector<int> cut_bytes;

    // Place the RTO deadline offset_ns before the probe's predicted start
    auto round = [&](double offset_ns) {
        ProbeRig::Round placed;
        placed.index = number++;
        if (!rig.lose_segment(placed, offset_ns)) return Meeting::kUnseen;
        bench.run_until(
            [&] { return rig.resend_of(placed) && rig.next_good(placed.probes_before, 0) < rig.probes.size(); },
            3 * ProbeRig::kIdleUs, "the resend and the probe");
        bench.run_ns(1000);
        const EngineFrame* resend = rig.resend_of(placed);
        size_t good = rig.next_good(placed.probes_before, 0);
        if (!resend || good >= rig.probes.size()) {
            Report::get().fail("round %d: resend %s, probe %s", placed.index, resend ? "seen" : "not seen",
                               good < rig.probes.size() ? "seen" : "not seen");
            return Meeting::kUnseen;
        }
        const ProbeRig::Probe& whole = rig.probes[good];
        bool cut = good > placed.probes_before;
        Meeting meeting = cut ? Meeting::kAborted : whole.start_ps < resend->start_ps ? Meeting::kBefore : Meeting::kAfter;
        double latency = rig.from_deadline(placed, resend->start_ps);
        worst_ns = std::max(worst_ns, latency);

        // Check every cut frame against the probe sent again
        std::string cuts;
        bool again = cut && whole.start_ps > resend->start_ps;
        for (size_t i = placed.probes_before; i < good; i++) {
            const ProbeRig::Probe& probe = rig.probes[i];
            int kept = cut_length(probe.bytes, whole.bytes);
            char text[64];
            std::snprintf(text, sizeof text, ", cut after %d bytes at %+.1f ns", kept, rig.from_deadline(placed, probe.start_ps));
            cuts += text;
            TB_CHECK(kept >= 0, "round %d: a poisoned frame of %zu bytes at %+.1f ns from the deadline is no cut copy "
                     "of the probe sent again", placed.index, probe.bytes.size(), rig.from_deadline(placed, probe.start_ps));
            TB_CHECK(!probe.error_character, "round %d: the cut probe carries an error character instead of ending "
                     "with its FCS and terminate", placed.index);
            again &= probe.start_ps < resend->start_ps;
            if (kept >= 8) started_cuts++;
            cut_bytes.push_back(kept);
        }
        Report::get().note("round %d: probe due %+.1f ns from the RTO deadline (asked %+.1f) %s%s, sent whole at "
                           "%+.1f ns, resend %.2f ns after the deadline",
                           placed.index, rig.from_deadline(placed, placed.probe_ps), offset_ns, meeting_text(meeting),
                           cuts.c_str(), rig.from_deadline(placed, whole.start_ps), latency);
        TB_CHECK(good <= placed.probes_before + 1, "round %d: the probe was cut %zu times", placed.index,
                 good - placed.probes_before);
        if (cut) {
            aborted_sent_again += again;
            TB_CHECK(again, "round %d: the aborted probe was not sent again after the resend", placed.index);
        }
        TB_CHECK(latency <= 100, "round %d: resend %.2f ns after the RTO deadline, 100 ns allowed", placed.index,
                 latency);
        rig.next_reference(placed);
        return meeting;
    };
    Report::get().note("RTO deadline of session 1 placed before the next probe of session 0");
    unsigned aborted = sweep_for_abort(-100, 200, kCorePeriodPs / 1000.0, 16, round);
    settle(bench, 400, 5);
    unsigned changes = 0;
    for (size_t i = events_since; i < bench.events.size(); i++) changes += bench.events[i].session == 0;
    std::sort(cut_bytes.begin(), cut_bytes.end());
    std::string kept_text;
    for (int kept : cut_bytes) kept_text += " " + std::to_string(kept);
    Report::get().note("%u of %d probes aborted on the line and sent again, %u of them after their first beat, cut "
                       "after bytes:%s, worst resend %.2f ns after the deadline",
                       aborted, number, started_cuts, kept_text.empty() ? " none" : kept_text.c_str(), worst_ns);
    TB_CHECK(started_cuts >= 1, "no keepalive probe was aborted on the line after its first beat in %d rounds", number);
    TB_CHECK(aborted_sent_again == aborted, "%u of %u aborted probes were sent again", aborted_sent_again, aborted);
    TB_CHECK(rig.resets == 0 && changes == 0 && bench.session_state(0) == 3,
             "session 0 sent %u RSTs and changed state %u times, state %d", rig.resets, changes,
             bench.session_state(0));

    // Expect the next data of session 0 right after the probes' sequence number
    u32 next_seq = rig.snd_max;
    size_t from = rig.log.frames.size();
    bench.push_order(1, 3, 32);
    bench.run_until([&] { return data_frame(rig.log, from, rig.port, next_seq) != nullptr; }, 50,
                    "session 0's next data");
    TB_CHECK(data_frame(rig.log, from, rig.port, next_seq) != nullptr,
             "session 0's next data does not start at %u, one byte past the probes", next_seq);
    settle(bench, 400, 5);
    rig.log.also = nullptr;
    finish(bench);
}

// RST for a segment of no session caught by a MAC reset with a resend of session 0 due. The SYN is placed so
// that the RST would start from 20 ns before to 30 ns after mac_rst_n falls, and session 0's RTO deadline
// 8 ns before, 2 ns before or 4 ns after the fall, so that the resend request comes while bk_tx still holds
// the RST's later beats behind the MAC's reset. Each SYN draws at most one whole RST, and a RST that was due
// to start 7.5 to 13 ns after the fall, with its first beat at the MAC, is sent whole once the MAC is up.
static void test_rst_mac_reset_retx(Bench& bench) {
    const double rto_ns = 10000;
    SessionSettings lossy, unused;
    abort_rig(rto_ns, lossy, unused, 0, 8);
    if (!open_quiet(bench, {lossy})) return;
    const u16 port = bench.session_port(0);
    Peer::Connection* connection = bench.peer->current(0);
    if (!connection) {
        Report::get().fail("session 0 has no peer connection");
        return;
    }
    EngineLog log;
    log.attach(bench);
    u32 unmatched_before = error_counter(bench, kRxUnmatched);
    unsigned syns = 0;

    // Time a RST on an idle line
    settle(bench, 400, 5);
    TcpSegment first = stranger_segment(7000, kTcpSyn, 0x7A000000u, 0, 0, bench.random);
    size_t from = log.frames.size();
    u64 pushed_ps = bench.now_ps;
    inject(bench, tcp_to_engine(first));
    syns++;
    bench.run_until([&] { return !answers_to(log, from, first).empty(); }, 20, "the RST of the calibration");
    auto calibration = answers_to(log, from, first);
    if (calibration.empty()) return;
    const u64 lead_ps = calibration[0]->start_ps - pushed_ps;
    Report::get().note("calibration: a RST starts %.2f ns after its SYN is queued", lead_ps / 1000.0);

    unsigned rounds = 0, window_rounds = 0, window_sent = 0, cut_seen = 0;
    for (double deadline_ns : {-8.0, -2.0, 4.0}) {
        for (double offset = -20; offset <= 30; offset += 2.5) {
            int index = int(rounds++);
            settle(bench, 400, 5);
            u32 lost_seq = connection->tcp->rcv_nxt;
            size_t before = log.frames.size();
            bench.to_peer.drop_next_data(0, 1);
            bench.push_order(1, 3, 32);
            bench.run_until([&] { return data_frame(log, before, port, lost_seq) != nullptr; }, 50,
                            "the segment to lose");
            const EngineFrame* original = data_frame(log, before, port, lost_seq);
            if (!original) {
                Report::get().fail("round %d: the segment to lose was not sent", index);
                return;
            }
            u64 deadline_ps = original->start_ps + u64(rto_ns * 1000);
            size_t after_original = size_t(original - log.frames.data()) + 1;
            u64 fall_ps = u64(i64(deadline_ps) - i64(deadline_ns * 1000));
            u64 syn_ps = u64(i64(fall_ps) + i64(offset * 1000) - i64(lead_ps));
            TcpSegment syn = stranger_segment(u16(7100 + index), kTcpSyn, 0x7B000000u + u32(index), 0, 0, bench.random);
            bench.run_until([&] { return bench.now_ps >= syn_ps; }, 50, "the time to send the SYN");
            inject(bench, tcp_to_engine(syn));
            syns++;
            bench.run_until([&] { return bench.now_ps >= fall_ps; }, 50, "the time of the MAC reset");
            bench.mac_reset(40);
            bench.run_until([&] { return !bench.mac_in_reset(); }, 5, "the end of the MAC reset");
            bench.run_until([&] { return (bench.read(0x0060) & 1) != 0; }, 50, "STATUS.MAC_UP");
            u64 up_ps = bench.now_ps;
            bench.run_until([&] { return data_frame(log, after_original, port, lost_seq) != nullptr; }, 60,
                            "the resend");
            bench.run_ns(3000);
            auto good = answers_to(log, before, syn);
            auto cut = answers_to(log, before, syn, true);
            bool resent = data_frame(log, after_original, port, lost_seq) != nullptr;
            bool in_window = offset >= 7.5 && offset <= 13;
            cut_seen += !cut.empty();
            Report::get().note("round %d: RST due %+.1f ns from the MAC reset, RTO deadline %+.1f ns from it: %zu whole "
                               "RST(s)%s, %zu cut, resend %s",
                               index, offset, deadline_ns, good.size(),
                               !good.empty() ? (good[0]->start_ps > up_ps ? " after the MAC came up" : " before the reset")
                                             : "",
                               cut.size(), resent ? "seen" : "not seen");
            TB_CHECK(resent, "round %d: session 0 never resent seq %u", index, lost_seq);
            TB_CHECK(good.size() <= 1, "round %d: the SYN drew %zu whole RSTs", index, good.size());
            if (!good.empty()) check_reset("RST around a MAC reset", *good[0], syn, kGatewayMac, 64, 0);
            if (in_window) {
                window_rounds++;
                bool sent = good.size() == 1 && good[0]->start_ps > up_ps;
                window_sent += sent;
                TB_CHECK(sent, "round %d: the RST due %.1f ns after mac_rst_n fell, with a resend due, was not sent "
                         "whole once the MAC was up", index, offset);
            }
        }
    }
    settle(bench, 400, 5);
    u32 unmatched = error_counter(bench, kRxUnmatched) - unmatched_before;
    Report::get().note("%u rounds, %u with the RST due 7.5 to 13 ns after the fall, %u of them sent once the MAC was "
                       "up, %u RSTs cut on the line, RX_UNMATCHED +%u over %u SYNs",
                       rounds, window_rounds, window_sent, cut_seen, unmatched, syns);
    TB_CHECK(unmatched == syns, "RX_UNMATCHED moved by %u over %u segments for no session", unmatched, syns);
    finish(bench);
}

// Keepalive probe aborted by a resend, then the peer resets its session. The sweep of keepalive-retx-abort
// finds the offsets of the RTO deadline from the probe at which session 1's resend aborts session 0's
// started probe, and at those offsets the peer resets session 0 from 300 ns before to 90 ns after the RTO
// deadline. A probe must not start more than 150 ns after the peer's RST reached the engine, which leaves room
// for the RST's receive path, the grant and one short frame ahead, nor before the reopened session's idle
// time has run.
static void test_keepalive_retx_reset(Bench& bench) {
    ProbeRig rig(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    if (!rig.open()) return;
    int number = 0;

    // Place the RTO deadline as in keepalive-retx-abort, and reset session 0 from the peer at reset_ns from the
    // deadline when asked
    auto round = [&](double offset_ns, bool reset, double reset_ns, u64& rst_arrival_ps) {
        ProbeRig::Round placed;
        placed.index = number++;
        if (!rig.lose_segment(placed, offset_ns)) return Meeting::kUnseen;
        size_t arrived = arrivals.frames.size();
        size_t since = bench.events.size();
        if (reset) {
            bench.run_until([&] { return bench.now_ps + 60000 >= u64(i64(placed.deadline_ps) + i64(reset_ns * 1000)); },
                            50, "the time of the peer's reset");
            bench.unstable_since[0] = bench.now_ps;
            bench.peer->reset(0, bench.now_ps);
            bench.wait_state(0, 0, 50, since);
            bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        }
        bench.run_until([&] { return rig.resend_of(placed) != nullptr; }, 60, "the resend");
        bench.run_ns(1000);
        const EngineFrame* resend = rig.resend_of(placed);
        if (reset) {
            rst_arrival_ps = 0;
            for (size_t i = arrived; i < arrivals.frames.size() && !rst_arrival_ps; i++)
                if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp &&
                    arrivals.frames[i].parsed.tcp.dest_port == rig.port && (arrivals.frames[i].parsed.tcp.flags & kTcpRst))
                    rst_arrival_ps = arrivals.frames[i].arrival_ps;
            unsigned aborted = 0;
            for (size_t i = placed.probes_before; i < rig.probes.size(); i++) aborted += !rig.probes[i].good;
            Report::get().note("round %d: probe due %+.1f ns from the RTO deadline, peer RST at the engine %+.1f ns "
                               "from it, resend %s, %u probe(s) aborted",
                               placed.index, rig.from_deadline(placed, placed.probe_ps),
                               rig.from_deadline(placed, rst_arrival_ps), resend ? "seen" : "not seen", aborted);
            TB_CHECK(resend, "round %d: session 1 never resent seq %u", placed.index, placed.lost_seq);
            return aborted ? Meeting::kAborted : Meeting::kBefore;
        }
        bench.run_until([&] { return rig.next_good(placed.probes_before, 0) < rig.probes.size(); },
                        3 * ProbeRig::kIdleUs, "the probe");
        size_t good = rig.next_good(placed.probes_before, 0);
        if (!resend || good >= rig.probes.size()) return Meeting::kUnseen;
        const ProbeRig::Probe& whole = rig.probes[good];
        bool started_cut = false;
        for (size_t i = placed.probes_before; i < good; i++)
            started_cut |= cut_length(rig.probes[i].bytes, whole.bytes) >= 8;
        Meeting meeting = good > placed.probes_before ? Meeting::kAborted
                          : whole.start_ps < resend->start_ps ? Meeting::kBefore : Meeting::kAfter;
        Report::get().note("round %d: probe due %+.1f ns from the RTO deadline (asked %+.1f) %s%s", placed.index,
                           rig.from_deadline(placed, placed.probe_ps), offset_ns, meeting_text(meeting),
                           meeting == Meeting::kAborted && !started_cut ? " before its first beat" : "");
        rig.next_reference(placed);
        return meeting == Meeting::kAborted && !started_cut ? Meeting::kAfter : meeting;
    };

    // Find the offsets that abort the started probe
    std::vector<double> aborting;
    u64 unused_ps = 0;
    sweep_for_abort(-100, 200, kCorePeriodPs / 1000.0, 16, [&](double offset) {
        Meeting seen = round(offset, false, 0, unused_ps);
        if (seen == Meeting::kAborted) aborting.push_back(offset);
        return seen;
    });
    TB_CHECK(!aborting.empty(), "no keepalive probe was aborted by the resend, so the reset cannot follow one");
    if (aborting.empty()) {
        rig.log.also = nullptr;
        finish(bench);
        return;
    }
    Report::get().note("%zu offsets abort the started probe, the first at %+.1f ns", aborting.size(), aborting[0]);

    // Reset session 0 from the peer around the resend, then open it again
    unsigned rounds = 0, after_abort = 0;
    for (double reset_ns : {-300.0, -150.0, -60.0, -20.0, 0.0, 10.0, 20.0, 30.0, 45.0, 60.0, 90.0}) {
        double offset = aborting[size_t(rounds) % aborting.size()];
        u64 rst_arrival_ps = 0;
        size_t probes_before = rig.probes.size();
        Meeting seen = round(offset, true, reset_ns, rst_arrival_ps);
        rounds++;
        after_abort += seen == Meeting::kAborted;
        settle(bench, 400, 5);
        rig.started = false;
        if (!bench.open_session(0, rig.watched)) {
            Report::get().fail("session 0 did not open again");
            break;
        }
        bench.write(session_address(0, 0x00), 4);
        u64 open_ps = bench.now_ps;
        size_t reference = rig.next_good(rig.probes.size(), 3 * ProbeRig::kIdleUs);
        if (reference >= rig.probes.size()) break;
        rig.reference_ps = rig.probes[reference].start_ps;
        rig.unanswered = 1;
        rig.fresh = false;
        for (size_t i = probes_before; i < reference; i++) {
            const ProbeRig::Probe& probe = rig.probes[i];
            if (!probe.good || !rst_arrival_ps) continue;
            TB_CHECK(probe.start_ps <= rst_arrival_ps + 150000,
                     "reset %+.0f ns: a probe started %.1f ns after the peer's RST reached the engine", reset_ns,
                     (double(probe.start_ps) - double(rst_arrival_ps)) / 1000.0);
        }
        TB_CHECK(rig.probes[reference].start_ps >= open_ps + u64(ProbeRig::kIdleUs - 1) * 1000000,
                 "reset %+.0f ns: the reopened session probed %.3f us after its open", reset_ns,
                 (double(rig.probes[reference].start_ps) - double(open_ps)) / 1e6);
    }
    Report::get().note("%u resets, %u of them with a probe aborted in the same round", rounds, after_abort);
    rig.log.also = nullptr;
    finish(bench);
}

// A pure ACK queued behind a long new-data frame when a third duplicate ACK arrives. Session 1 sends a frame
// of five 256-byte orders, an out-of-order segment for session 2 draws a pure ACK while that frame's payload
// goes out, and the third duplicate ACK of session 0 is swept from 150 to 400 ns into the long frame. The
// long frame is aborted, the pure ACK is not, and the resend must still start within 100 ns of the third
// duplicate ACK's last byte.
static void test_retx_behind_ack(Bench& bench) {
    SessionSettings lossy, long_frames, acking;
    abort_rig(20000, lossy, long_frames, 0, 8);
    acking.cutoff = 0;
    acking.partition_base = 16;
    if (!open_quiet(bench, {lossy, long_frames, acking})) return;
    bench.queue_may_fill[1] = true;
    const u16 port = bench.session_port(0), acking_port = bench.session_port(2);
    LongFrame blocker{1, 3, bench.session_port(1)};
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    PeerAck peer_ack;
    peer_ack.follow(arrivals, port);
    arrivals.attach(bench);
    bench.push_order(1, 3, 32);
    settle(bench, 400, 5);

    unsigned rounds = 0, behind = 0;
    u64 third_lead_ps = 30000, gap_lead_ps = 30000;
    double worst_ns = 0;
    for (double into = 150; into <= 400; into += 10) {
        settle(bench, 400, 5);
        u16 id = u16(0xC000 + 3 * rounds);
        DuplicateAcks dup = inject_two_duplicate_acks(bench, peer_ack, id);
        u32 una = dup.una;
        const std::vector<Bytes>& frames = dup.frames;

        // Start the long frame, put the out-of-order segment 120 ns into it and the third duplicate ACK later,
        // both timed from the long frame's start character
        size_t first = log.frames.size();
        u64 start_ps = 0;
        bench.phy_rx.on_start = [&](u64 time_ps, u64) {
            if (!start_ps) start_ps = time_ps;
        };
        blocker.place(bench, bench.now_ps + 600000);
        bench.run_until([&] { return start_ps != 0; }, 50, "the long frame to start");
        bench.phy_rx.on_start = nullptr;
        TcpSegment ahead = peer_segment(bench, 2, Bytes(48, 0x5A));
        ahead.seq += 4000;
        ahead.ip_id = u16(0xB000 + rounds);
        peer_ack.crafted_ids.insert(ahead.ip_id);
        u64 gap_ps = start_ps + 120000 - gap_lead_ps;
        u64 third_ps = start_ps + u64(into * 1000) - third_lead_ps;
        bench.run_until([&] { return bench.now_ps >= gap_ps; }, 50, "the time of the out-of-order segment");
        u64 gap_pushed_ps = bench.now_ps;
        record_fault(bench, 2, "out of order");
        inject(bench, tcp_to_engine(ahead));
        bench.run_until([&] { return bench.now_ps >= third_ps; }, 50, "the time of the third duplicate ACK");
        u64 third_pushed_ps = bench.now_ps;
        inject(bench, frames[2]);
        u64 trigger_ps = 0, gap_arrival_ps = 0;
        const EngineFrame* resend = nullptr;
        bench.run_until(
            [&] {
                for (auto& entry : arrivals.frames) {
                    if (entry.parsed.kind != ParsedFrame::kTcp) continue;
                    if (entry.parsed.tcp.ip_id == u16(id + 2) && entry.arrival_ps > third_pushed_ps)
                        trigger_ps = entry.arrival_ps;
                    if (entry.parsed.tcp.ip_id == ahead.ip_id && entry.arrival_ps > gap_pushed_ps)
                        gap_arrival_ps = entry.arrival_ps;
                }
                if (trigger_ps) resend = data_frame(log, first, port, una);
                return trigger_ps && resend;
            },
            60, "the third duplicate ACK and the resend");
        bench.peer->hold_acks(0, false);
        bench.run_ns(1000);
        rounds++;
        resend = data_frame(log, first, port, una);

        // The long frame's first copy, aborted or not, read from its raw header
        const EngineFrame* long_frame = nullptr;
        for (size_t i = first; i < log.frames.size() && !long_frame; i++) {
            const Bytes& bytes = log.frames[i].bytes;
            if (bytes.size() >= 64 && get16be(&bytes[34]) == blocker.port && get16be(&bytes[16]) > 40 &&
                log.frames[i].start_ps >= blocker.pushed_ps)
                long_frame = &log.frames[i];
        }
        if (!trigger_ps || !resend || !long_frame) {
            Report::get().fail("round %u: duplicate ACK %s, resend %s, long frame %s", rounds, trigger_ps ? "seen" : "not seen",
                               resend ? "seen" : "not seen", long_frame ? "seen" : "not seen");
            break;
        }
        third_lead_ps = trigger_ps - third_pushed_ps;
        if (gap_arrival_ps) gap_lead_ps = gap_arrival_ps - gap_pushed_ps;

        // The pure ACK of session 2 that started between the long frame and the resend, if any
        const EngineFrame* pure = nullptr;
        for (size_t i = first; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == acking_port &&
                frame.parsed.tcp.payload.empty() && frame.start_ps > long_frame->start_ps &&
                frame.start_ps < resend->start_ps)
                pure = &frame;
        }
        u64 last_byte_ps = trigger_ps - kMacPeriodPs;
        double latency = (double(resend->start_ps) - double(last_byte_ps)) / 1000.0;
        worst_ns = std::max(worst_ns, latency);
        behind += pure != nullptr;
        Report::get().note("round %u: third duplicate ACK %.1f ns into the long frame of %zu bytes%s, %s, resend %.2f ns "
                           "after its last byte",
                           rounds, (double(trigger_ps) - double(long_frame->start_ps)) / 1000.0, long_frame->size,
                           long_frame->poisoned ? " (aborted)" : "",
                           pure ? "the pure ACK went between them" : "no pure ACK between them", latency);
        TB_CHECK(latency <= 100, "round %u: resend %.2f ns after the third duplicate ACK%s, 100 ns allowed", rounds,
                 latency, pure ? " behind a pure ACK" : "");
    }
    Report::get().note("%u rounds, %u with session 2's pure ACK between the long frame and the resend, worst %.2f ns",
                       rounds, behind, worst_ns);
    TB_CHECK(behind > 0, "no round put the pure ACK between the long frame and the resend");
    arrivals.also = nullptr;
    finish(bench);
}

// Bursts of ARP requests for the station's address from several hosts, on an idle line and while a
// 9,000-byte frame holds the line so that the queues of replies fill
static void test_arp_burst(Bench& bench) {
    const u16 arp_drops = 0x0064;
    bench.peer->config.tcp.mss = 9000;
    if (!open_quiet(bench, {jumbo_session()})) return;
    bench.queue_may_fill[0] = true;
    EngineLog log;
    log.attach(bench);
    u32 arp_before = error_counter(bench, kRxArp);
    u8 response = 0;
    u32 drops_before = bench.read(arp_drops, &response);
    TB_CHECK(response == 0, "ARP_DROPS read answered %u", response);
    unsigned arp_frames = 0;

    // Requester i asks from IP 10.0.0.(100 + i) with a MAC that a repeat can change
    auto requester_ip = [](int i) { return u32(0x0A000064 + i); };
    auto requester_mac = [](int i, int version) { return 0x025600000000ull | (u64(version) << 16) | u64(i); };
    struct Request {
        int requester;
        int version;
    };
    auto send_burst = [&](const std::vector<Request>& burst, bool with_others) {
        for (const Request& request : burst) {
            u64 mac = requester_mac(request.requester, request.version);
            inject(bench, arp_frame(0xFFFFFFFFFFFFull, mac, 1, mac, requester_ip(request.requester), 0, kEngineIp));
            arp_frames++;
        }
        if (!with_others) return;

        // Another address and a reply take no entry and are never counted as drops
        inject(bench, arp_frame(0xFFFFFFFFFFFFull, requester_mac(40, 0), 1, requester_mac(40, 0), requester_ip(40), 0,
                                0x0A000077));
        inject(bench, arp_frame(kEngineMac, requester_mac(41, 0), 2, requester_mac(41, 0), requester_ip(41), kEngineMac,
                                kEngineIp));
        arp_frames += 2;
    };

    // Replies from a log position on, in the order they left, each checked against its requester
    struct Reply {
        int requester;
        u64 mac;
    };
    auto replies_from = [&](size_t from) {
        std::vector<Reply> list;
        for (size_t i = from; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (!frame.good || frame.parsed.kind != ParsedFrame::kArp || frame.parsed.arp.operation != 2) continue;
            const ArpPacket& arp = frame.parsed.arp;
            int requester = int(arp.target_ip - requester_ip(0));
            TB_CHECK(frame.parsed.dest == arp.target_mac && arp.sender_mac.value() == kEngineMac &&
                         arp.sender_ip == kEngineIp && frame.parsed.source.value() == kEngineMac,
                     "ARP reply to %012llx for %s is not from the station to its target",
                     (unsigned long long)frame.parsed.dest.value(), ip_text(arp.target_ip).c_str());
            list.push_back({requester, arp.target_mac.value()});
        }
        return list;
    };
    auto drops = [&] { return bench.read(arp_drops) - drops_before; };

    // Ask from four hosts on an idle line, two of them twice with a new MAC
    Report::get().note("six requests from four hosts on an idle line, one for another address and a reply");
    size_t first = log.frames.size();
    send_burst({{0, 0}, {1, 0}, {0, 1}, {2, 0}, {3, 0}, {2, 1}}, true);
    drain_injected(bench, 5000);
    std::vector<Reply> replies = replies_from(first);
    std::vector<int> order;
    for (const Reply& reply : replies) {
        Report::get().note("reply to host %d at %012llx", reply.requester, (unsigned long long)reply.mac);
        TB_CHECK(reply.requester >= 0 && reply.requester < 4, "reply to host %d, which asked nothing", reply.requester);
        if (std::find(order.begin(), order.end(), reply.requester) == order.end()) order.push_back(reply.requester);
    }
    TB_CHECK(order == std::vector<int>({0, 1, 2, 3}), "hosts first answered in an order other than their requests");
    for (int host = 0; host < 4; host++) {
        std::vector<u64> macs;
        for (const Reply& reply : replies)
            if (reply.requester == host) macs.push_back(reply.mac);
        bool asked_twice = host == 0 || host == 2;
        TB_CHECK(!macs.empty() && macs.size() <= (asked_twice ? 2u : 1u), "host %d got %zu replies", host, macs.size());
        if (!macs.empty())
            TB_CHECK(macs.back() == requester_mac(host, asked_twice ? 1 : 0),
                     "host %d's last reply went to %012llx, not to the MAC of its latest request", host,
                     (unsigned long long)macs.back());
    }
    TB_CHECK(drops() == 0, "ARP_DROPS moved by %u with four requesters", drops());

    // Ask from fourteen hosts while a 9,000-byte frame holds the line, host 11 again with a new MAC after host 12
    Report::get().note("fourteen requesters during a 9,000-byte frame, host 11 twice");
    for (int i = 0; i < 150; i++) bench.push_order(random_user(bench, 0, 2), 2, 256);
    u64 long_start_ps = 0;
    if (!in_long_frame(bench, long_start_ps)) return;
    first = log.frames.size();
    u64 last_arrival_ps = 0;
    ArrivalLog arrivals;
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (entry.parsed.kind == ParsedFrame::kArp) last_arrival_ps = entry.arrival_ps;
    };
    arrivals.attach(bench);
    std::vector<Request> burst;
    for (int host = 4; host < 18; host++) {
        burst.push_back({host, 0});
        if (host == 12) burst.push_back({11, 1});
    }
    send_burst(burst, true);
    drain_injected(bench, 2000);
    settle(bench, 400, 5);
    const EngineFrame* long_frame = nullptr;
    for (auto& frame : log.frames)
        if (frame.start_ps == long_start_ps) long_frame = &frame;
    u64 long_end_ps = long_frame ? long_start_ps + u64(long_frame->size + 8) * kMacPeriodPs / 8 : 0;
    TB_CHECK(long_frame && last_arrival_ps < long_end_ps,
             "the burst did not arrive while the long frame (%zu bytes) was on the line", long_frame ? long_frame->size : 0);
    replies = replies_from(first);
    order.clear();
    for (const Reply& reply : replies) order.push_back(reply.requester);
    std::string seen;
    for (int host : order) seen += " " + std::to_string(host);
    unsigned dropped = drops();
    Report::get().note("replies in order to hosts%s, ARP_DROPS +%u", seen.c_str(), dropped);
    arrivals.also = nullptr;
    bench.on_engine_receive = nullptr;

    // Expect the first k requesters answered once each in request order, host 11 at its new MAC, and the rest
    // dropped and counted, with at least the four queue entries and four control slots taken
    size_t answered = order.size();
    bool prefix = answered <= 14;
    for (size_t i = 0; i < answered && prefix; i++) prefix = order[i] == int(4 + i);
    TB_CHECK(prefix, "replies to hosts%s, expected hosts 4 onward once each in request order", seen.c_str());
    TB_CHECK(answered >= 8, "%zu requesters answered during the long frame, the reply queue and the control queue "
             "hold eight", answered);
    TB_CHECK(dropped >= 1 && dropped + answered == 14, "ARP_DROPS moved by %u with %zu of 14 requesters answered",
             dropped, answered);
    for (const Reply& reply : replies)
        if (reply.requester == 11)
            TB_CHECK(reply.mac == requester_mac(11, 1), "host 11's reply went to %012llx, not to its repeated request's "
                     "MAC", (unsigned long long)reply.mac);

    // Let the dropped requesters ask again on an idle line
    std::vector<Request> again;
    for (int host = 4 + int(answered); host < 18; host++) again.push_back({host, 0});
    Report::get().note("the %zu dropped requesters ask again on an idle line", again.size());
    u32 dropped_before_again = drops();
    for (const Request& request : again) {
        first = log.frames.size();
        send_burst({request}, false);
        drain_injected(bench, 2000);
        auto answers = replies_from(first);
        TB_CHECK(answers.size() == 1 && answers[0].requester == request.requester,
                 "host %d asking again drew %zu replies", request.requester, answers.size());
    }
    TB_CHECK(drops() == dropped_before_again, "ARP_DROPS moved by %u on an idle line", drops() - dropped_before_again);
    u32 counted = error_counter(bench, kRxArp) - arp_before;
    Report::get().note("RX_ARP moved by %u over %u ARP frames", counted, arp_frames);
    TB_CHECK(counted == arp_frames, "RX_ARP moved by %u, %u ARP frames sent", counted, arp_frames);
    finish(bench);
}

// Line-rate traffic both ways, which at the specified clocks neither overflows nor underruns a FIFO
static void test_mac_overflow_underrun(Bench& bench) {
    bench.peer->config.tcp.mss = 9000;
    SessionSettings staged;
    staged.cutoff = 0;
    staged.partition_size = 16;
    SessionSettings jumbo = jumbo_session();
    jumbo.partition_base = 16;
    if (!open_quiet(bench, {staged, jumbo})) return;
    EngineLog log;
    log.attach(bench);
    bench.write(kIrqStatus, 0xE);
    u32 before[16];
    read_errors(bench, before);

    // Send 8 frames of 9,058 bytes and 64 of 64 bytes back to back, starting in lane 0 or 4
    Report::get().note("72 frames for no session back to back from the line");
    for (int i = 0; i < 72; i++) {
        TcpSegment segment = stranger_segment(u16(7000 + i), kTcpAck, 0x01000000u + u32(i), 0x02000000u, i < 8 ? 9000 : 0,
                                              bench.random);
        Bytes frame = tcp_to_engine(segment);
        append_fcs(frame);
        bench.phy_tx.push(frame, i % 2 ? 4 : 0, 12);
        bench.receive_in_flight.push_back(frame);
    }
    drain_injected(bench, 20000);
    u32 middle[16];
    read_errors(bench, middle);
    Report::get().note("RX_UNMATCHED +%u, MAC_RX_OVERFLOW +%u", middle[kRxUnmatched] - before[kRxUnmatched],
                       middle[kMacRxOverflow] - before[kMacRxOverflow]);
    for (int i = 0; i < 16; i++)
        TB_CHECK(middle[i] - before[i] == (i == kRxUnmatched ? 72u : 0u), "%s moved by %u over 72 frames at line rate",
                 kErrorNames[i], middle[i] - before[i]);
    bench.write(kIrqStatus, 0xE);

    // Keep every transmit route busy at once: staging frames, 9,000-byte segments and a resend
    Report::get().note("staging frames on session 0, 9,000-byte segments and one loss on session 1");
    bench.queue_may_fill[0] = bench.queue_may_fill[1] = true;
    bench.ingress_gap = 0;
    bench.to_peer.drop_next_data(1, 1);
    for (int i = 0; i < 200; i++) {
        bench.push_order(u16(1 + i % 2), 3, 32);
        bench.push_order(u16(3 + i % 2), 2, 256);
    }
    settle(bench, 1500);
    bench.ingress_gap = 0.2;
    u32 after[16];
    read_errors(bench, after);
    u32 status = bench.read(kIrqStatus);
    unsigned jumbo_frames = 0, frames = 0;
    for (auto& frame : log.frames) {
        if (!is_tcp(frame)) continue;
        frames++;
        if (frame.parsed.tcp.payload.size() == 9000) jumbo_frames++;
    }
    Report::get().note("%u engine frames, %u of 9,000 bytes, MAC_TX_UNDERRUN +%u, IRQ_STATUS %x", frames, jumbo_frames,
                       after[kMacTxUnderrun] - middle[kMacTxUnderrun], status);
    Report::get().note("MAC_TX_UNDERRUN cannot move at the specified clocks (Interface specification, Registers)");
    TB_CHECK(jumbo_frames >= 2, "only %u segments of 9,000 bytes, the line was not kept busy", jumbo_frames);
    for (int i = 0; i < 16; i++)
        TB_CHECK(after[i] == middle[i], "%s moved by %u under line-rate transmit traffic", kErrorNames[i],
                 after[i] - middle[i]);
    TB_CHECK(!(status & 6), "IRQ_STATUS %x after traffic that neither overflows nor underruns", status);
    bench.on_engine_frame = nullptr;
    bench.final_checks();
}

// A clear that the connection unit drops at its write-back. Session 0 is aborted while a long frame of its own
// is on the line, so it waits in CLEARING, and an order of session 0 is pushed at every core cycle of a window
// that ends at the session's CLOSED event, so that one of them enters the ingress check in the clear's
// write-back cycle. After every round session 0 is opened again and its retransmission, keepalive and
// TIME-WAIT timers must each fire on time, and session 1's keepalive probes must keep their idle time
// throughout.
static void test_clear_cancel_timers(Bench& bench) {
    const u32 rto_ns = 4000, idle_us = 6, time_wait_ns = 5000;
    const u64 idle_ps = u64(idle_us) * 1000000;
    bench.peer->config.tcp.answer_keepalive = true;
    bench.peer->config.unsolicited_probability = 0;
    bench.axil_delay_probability = 0;
    bench.response_backpressure = 0;
    bench.ingress_gap = 0;
    setup_common(bench, 2, 2);
    bench.write(0x0058, time_wait_ns);
    SessionSettings settings;
    settings.cutoff = 0;
    settings.ctrl = 4;
    settings.keepalive = idle_us | (3u << 28);
    settings.min_rto = rto_ns;
    settings.max_rto = rto_ns;
    SessionSettings bystander = settings;
    bystander.partition_base = 8;
    const u16 port = bench.session_port(0), bystander_port = bench.session_port(1);

    // Log session 0's data frames and probes, and session 1's frames with the peer segment before each
    struct Probe {
        u64 time_ps, after_peer_ps;
    };
    std::vector<Probe> probes, bystander_frames;
    std::vector<std::pair<u64, u32>> data_frames;
    u64 last_peer_ps[2] = {0, 0};
    u32 snd_max = 0;
    bool started = false;
    EngineLog log;
    ArrivalLog arrivals;
    log.also = [&](const EngineFrame& frame) {
        if (!is_tcp(frame)) return;
        const TcpSegment& segment = frame.parsed.tcp;
        if (segment.source_port == bystander_port) {
            bystander_frames.push_back({frame.start_ps, last_peer_ps[1]});
            return;
        }
        if (segment.source_port != port) return;
        u32 end = segment.seq + segment.seq_length();
        bool control = segment.flags & (kTcpSyn | kTcpFin | kTcpRst);
        if (started && !control && segment.payload.size() <= 1 && segment.seq == snd_max - 1)
            probes.push_back({frame.start_ps, last_peer_ps[0]});
        else if (!segment.payload.empty())
            data_frames.push_back({frame.start_ps, segment.seq});

        // Start again at each SYN, because the new ISS can lie below the old connection's sequence numbers
        if (!started || seq_gt(end, snd_max) || (segment.flags & kTcpSyn)) snd_max = end;
        started = true;
    };
    arrivals.also = [&](const ArrivalLog::Entry& entry) {
        if (!entry.good || entry.parsed.kind != ParsedFrame::kTcp) return;
        if (entry.parsed.tcp.dest_port == port) last_peer_ps[0] = entry.arrival_ps;
        if (entry.parsed.tcp.dest_port == bystander_port) last_peer_ps[1] = entry.arrival_ps;
    };
    log.attach(bench);
    arrivals.attach(bench);
    if (!bench.open_session(1, bystander)) return;

    // Abort session 0 during its own long frame, with an order pushed some cycles after the abort's acceptance,
    // and return the CLOSED event's distance from the acceptance in core cycles
    auto abort_round = [&](long offset, long& closed_cycles) -> bool {
        started = false;
        if (!bench.open_session(0, settings)) return false;
        bench.run_ns(1000);
        size_t first_order = bench.orders.size();
        bool on_line = false;
        bench.phy_rx.on_start = [&](u64, u64) { on_line = true; };
        bench.push_order(1, 2, 256);
        bool sent = bench.run_until([&] { return on_line; }, 20, "session 0's frame");
        bench.phy_rx.on_start = nullptr;
        if (!sent) return false;
        size_t since = bench.events.size();
        bench.unstable_since[0] = bench.now_ps;
        auto write = bench.post_write(session_address(0, 0x3C), 3);
        bench.run_until([&] { return write->accept_cycle != 0; }, 5, "the abort command");
        u64 accept_cycle = write->accept_cycle, accept_ps = bench.now_ps - (bench.core_cycle - accept_cycle) * kCorePeriodPs;
        size_t order = 0;
        bool with_order = offset >= 0;
        if (with_order) {
            while (bench.core_cycle < accept_cycle + u64(offset)) bench.step();
            order = bench.push_order(1, 3, 32);
        }
        bool closed = bench.wait_state(0, 0, 100, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        for (size_t i = first_order; i < bench.orders.size(); i++) bench.orders[i].lost_allowed = true;
        if (!closed) {
            Report::get().fail("offset %ld: session 0 did not reach CLOSED after its abort", offset);
            return false;
        }
        int clearing = 0, cause = -1;
        closed_cycles = -1;
        for (size_t i = since; i < bench.events.size(); i++) {
            const EventRecord& event = bench.events[i];
            if (event.session != 0) continue;
            if (event.state == 11) clearing++;
            if (event.state == 0) {
                cause = event.cause;
                closed_cycles = long((i64(event.time_ps) - i64(accept_ps)) / i64(kCorePeriodPs));
            }
        }
        TB_CHECK(clearing == 1 && cause == 0, "offset %ld: %d CLEARING events and CLOSED cause %d after the abort, "
                 "expected 1 and 0 (command)", offset, clearing, cause);
        if (with_order) {
            bench.run_until([&] { return bench.orders[order].rejects != 0; }, 20, "the reject of the late order");
            const OrderRecord& record = bench.orders[order];
            TB_CHECK(record.rejects == 1 && (record.reject == kSessionClosed || record.reject == kSessionDown),
                     "offset %ld: the order after the abort gave %s", offset,
                     record.rejects ? reason_name(record.reject) : "no reject");
        }
        return true;
    };

    // Open session 0 again and let each of its timers fire, ending with TIME-WAIT, which closes it
    auto check_timers = [&](long offset) -> bool {
        started = false;
        size_t opened = log.frames.size();
        if (!bench.open_session(0, settings)) return false;
        bench.run_ns(1000);
        size_t data_before = data_frames.size();
        bench.to_peer.drop_next_data(0, 1);
        bench.push_order(1, 3, 32);
        bench.run_until([&] { return data_frames.size() > data_before + 1; }, 40, "the resend after the RTO");
        if (data_frames.size() <= data_before + 1) {
            Report::get().fail("offset %ld: session 0's lost segment was never sent again", offset);
            return false;
        }
        const auto& lost = data_frames[data_before];
        const auto& resend = data_frames[data_before + 1];
        double resend_ns = double(resend.first - lost.first) / 1000.0;
        TB_CHECK(resend.second == lost.second && resend_ns >= rto_ns && resend_ns <= rto_ns + 1000,
                 "offset %ld: next data after the loss at seq %u, %.1f ns after the lost one at seq %u, RTO %u ns",
                 offset, resend.second, resend_ns, lost.second, rto_ns);

        // Allow for the peer's delayed ACK of the resend ahead of the idle time
        size_t probes_before = probes.size();
        bench.run_until([&] { return probes.size() > probes_before; }, 40, "a keepalive probe of session 0");
        if (probes.size() <= probes_before) {
            for (size_t i = opened; i < log.frames.size(); i++)
                if (is_tcp(log.frames[i]) && log.frames[i].parsed.tcp.source_port == port)
                    Report::get().note("offset %ld: session 0 frame at %.3f us, seq %u, flags %02x, %zu bytes, snd_max %u",
                                       offset, log.frames[i].start_ps / 1e6, log.frames[i].parsed.tcp.seq,
                                       log.frames[i].parsed.tcp.flags, log.frames[i].parsed.tcp.payload.size(), snd_max);
            Report::get().note("offset %ld: peer's last segment to session 0 at %.3f us, state %d", offset,
                               last_peer_ps[0] / 1e6, bench.session_state(0));
            return false;
        }
        const Probe& probe = probes[probes_before];
        double probe_us = (double(probe.time_ps) - double(probe.after_peer_ps)) / 1e6;
        TB_CHECK(probe.time_ps + kMacPeriodPs >= probe.after_peer_ps + idle_ps &&
                     probe.time_ps <= probe.after_peer_ps + idle_ps + 500000,
                 "offset %ld: session 0's probe %.3f us after the peer's last segment, idle time %u us", offset,
                 probe_us, idle_us);

        size_t since = bench.events.size();
        bench.command(0, 2);
        bool closed = bench.wait_state(0, 0, 60, since);
        bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
        u64 time_wait_ps = 0, closed_ps = 0;
        for (size_t i = since; i < bench.events.size(); i++) {
            if (bench.events[i].session != 0) continue;
            if (bench.events[i].state == 7) time_wait_ps = bench.events[i].time_ps;
            if (bench.events[i].state == 0) closed_ps = bench.events[i].time_ps;
        }
        if (!closed || !time_wait_ps) {
            Report::get().fail("offset %ld: session 0 did not pass through TIME-WAIT to CLOSED", offset);
            return false;
        }
        double held_ns = double(closed_ps - time_wait_ps) / 1000.0;
        TB_CHECK(held_ns >= time_wait_ns - 200 && held_ns <= time_wait_ns + 1000,
                 "offset %ld: TIME-WAIT held %.1f ns, TIME_WAIT is %u ns", offset, held_ns, time_wait_ns);
        TB_CHECK(!bystander_frames.empty() && bench.now_ps <= bystander_frames.back().time_ps + idle_ps + 2000000,
                 "offset %ld: session 1 has sent nothing for %.3f us", offset,
                 bystander_frames.empty() ? 0.0 : double(bench.now_ps - bystander_frames.back().time_ps) / 1e6);
        Report::get().note("offset %ld: resend %.1f ns after the lost segment, probe %.3f us after the peer, TIME-WAIT "
                           "%.1f ns", offset, resend_ns, probe_us, held_ns);
        return true;
    };

    // Let the timers fire once on a session that was never aborted, and find the CLOSED event of an abort
    // with no order behind it
    Report::get().note("timers of session 0 before any abort");
    if (!check_timers(-2)) return;
    long closed_cycles = -1;
    Report::get().note("calibration: abort with no order behind it");
    if (!abort_round(-1, closed_cycles) || !check_timers(-1)) return;
    Report::get().note("calibration: CLOSED event %ld core cycles after the abort was accepted", closed_cycles);
    TB_CHECK(closed_cycles > 0, "no CLOSED event time for the calibration abort");

    // An order that enters the check before the clear's write-back holds the clear back, and a later one does
    // not. Push it at every cycle up to the CLOSED event, so that the sweep crosses the write-back.
    unsigned rounds = 0, held = 0, passed = 0;
    for (long offset = std::max(0L, closed_cycles - 40); offset <= closed_cycles + 2; offset++) {
        long seen = -1;
        if (!abort_round(offset, seen) || !check_timers(offset)) break;
        rounds++;
        if (seen > closed_cycles + 8) held++;
        else passed++;
        Report::get().note("offset %ld: order pushed %ld cycles after the abort, CLOSED %ld cycles after it", offset,
                           offset, seen);
    }
    Report::get().note("%u abort rounds, %u with the CLOSED event held back by the order, %u without", rounds, held,
                       passed);
    TB_CHECK(rounds == unsigned(closed_cycles + 2 - std::max(0L, closed_cycles - 40) + 1),
             "the sweep stopped after %u rounds", rounds);
    TB_CHECK(held > 0 && passed > 0, "the sweep did not cross the clear's write-back");

    // Check every probe of session 1 against the peer segment before it, then close session 1. A probe may
    // wait up to 0.5 us behind session 0's long frame, so it is given 1 us past the idle time.
    unsigned late = 0;
    for (const Probe& frame : bystander_frames)
        if (frame.after_peer_ps && frame.time_ps > frame.after_peer_ps + idle_ps + 1000000) late++;
    Report::get().note("session 1 sent %zu frames during the sweep, %u later than its idle time allows",
                       bystander_frames.size(), late);
    TB_CHECK(late == 0, "%u frames of session 1 came later than its idle time after the peer's last segment", late);
    size_t since = bench.events.size();
    bench.command(1, 2);
    bool closed = bench.wait_state(1, 0, 100, since);
    bench.unstable[1].push_back({bench.unstable_since[1], bench.now_ps + 2000000});
    TB_CHECK(closed, "session 1 did not close at the end");
    settle(bench, 400);
    finish(bench);
}

const std::vector<TestEntry>& link_tests() {
    static const std::vector<TestEntry> tests = {
        {"rst-unmatched", test_rst_unmatched},
        {"arp-next-hop", test_arp},
        {"keepalive", test_keepalive},
        {"session-messages", test_session_messages},
        {"mac-reset-frame", test_mac_reset_frame},
        {"link-resets", test_link_resets},
        {"rx-jumbo", test_rx_jumbo},
        {"counters", test_counters},
        {"interrupts", test_interrupts},
        {"rx-errors", test_rx_errors},
        {"ring-full", test_ring_full},
        {"mac-overflow-underrun", test_mac_overflow_underrun},
        {"rst-before-retx", test_rst_before_retx},
        {"rst-retx-abort", test_rst_retx_abort},
        {"keepalive-retx-abort", test_keepalive_retx_abort},
        {"keepalive-retx-reset", test_keepalive_retx_reset},
        {"rst-mac-reset-retx", test_rst_mac_reset_retx},
        {"retx-behind-ack", test_retx_behind_ack},
        {"arp-burst", test_arp_burst},
        {"clear-cancel-timers", test_clear_cancel_timers},
    };
    return tests;
}
