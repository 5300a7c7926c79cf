// Session settings written live, left at their defaults, and the delayed ACK behind a long frame
#include "tb_tests.h"

#include <algorithm>

namespace {

// Session register offsets
constexpr u16 kCtrl = 0x00, kCutoff = 0x1C, kOrderLimit = 0x20, kQueueLimit = 0x24, kMinRto = 0x2C,
              kMaxRto = 0x30, kDelack = 0x34, kKeepalive = 0x38;

void write_setting(Bench& bench, int session, u16 offset, u32 value) {
    u8 response = bench.write(u16(0x1000 + 64 * session + offset), value);
    TB_CHECK(response == 0, "write of %u to session %d setting %02x returned %u on an open session", value, session,
             offset, response);
}

// Data frames of a session from a log position on, good ones only
std::vector<const EngineFrame*> data_frames(const EngineLog& log, size_t from, u16 port) {
    std::vector<const EngineFrame*> found;
    for (size_t i = from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port &&
            !frame.parsed.tcp.payload.empty())
            found.push_back(&frame);
    }
    return found;
}

// First good frame of a session without data that acknowledges a sequence number
const EngineFrame* pure_ack(const EngineLog& log, size_t from, u16 port, u32 ack) {
    for (size_t i = from; i < log.frames.size(); i++) {
        const EngineFrame& frame = log.frames[i];
        if (frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port &&
            frame.parsed.tcp.payload.empty() && (frame.parsed.tcp.flags & kTcpAck) && seq_ge(frame.parsed.tcp.ack, ack))
            return &frame;
    }
    return nullptr;
}

// Last venue segment of a session that reached the engine, from a log position on
const ArrivalLog::Entry* venue_segment(const ArrivalLog& arrivals, size_t from, u16 port) {
    const ArrivalLog::Entry* found = nullptr;
    for (size_t i = from; i < arrivals.frames.size(); i++) {
        const auto& entry = arrivals.frames[i];
        if (entry.good && entry.parsed.kind == ParsedFrame::kTcp && entry.parsed.tcp.dest_port == port &&
            !entry.parsed.tcp.payload.empty())
            found = &entry;
    }
    return found;
}

double us_between(u64 from_ps, u64 to_ps) { return (double(to_ps) - double(from_ps)) / 1e6; }

// Push orders of 32 bytes back to back and return the first one's index
size_t push_orders(Bench& bench, unsigned count) {
    size_t first = bench.orders.size();
    for (unsigned i = 0; i < count; i++) bench.push_order(1, 3, 32);
    return first;
}

// Cutoff: push orders, wait for their frames and return the first frame's start from the first order's last beat
struct Batch {
    size_t frames = 0;
    size_t bytes_first = 0;
    double start_us = -1;
};

Batch send_batch(Bench& bench, EngineLog& log, u16 port, unsigned count, double wait_us) {
    size_t from = log.frames.size();
    size_t first = push_orders(bench, count);
    bench.run_until([&] { return bench.ingress_idle(); }, 50, "the orders");
    bench.run_ns(wait_us * 1000);
    Batch batch;
    auto frames = data_frames(log, from, port);
    batch.frames = frames.size();
    if (!frames.empty()) {
        batch.bytes_first = frames[0]->parsed.tcp.payload.size();
        batch.start_us = us_between(bench.orders[first].last_ps, frames[0]->start_ps);
    }
    return batch;
}

// Lose the next segment and return the time from its start to the resend's, in us
double rto_after_loss(Bench& bench, EngineLog& log, u16 port, double timeout_us) {
    Peer::Connection* connection = bench.peer->current(0);
    u32 lost_seq = connection->tcp->rcv_nxt;
    size_t from = log.frames.size();
    bench.to_peer.drop_next_data(0, 1);
    bench.push_order(1, 3, 32);
    std::vector<const EngineFrame*> copies;
    bench.run_until(
        [&] {
            copies.clear();
            for (size_t i = from; i < log.frames.size(); i++)
                if (is_tcp_data(log.frames[i], port, lost_seq)) copies.push_back(&log.frames[i]);
            return copies.size() >= 2;
        },
        timeout_us, "the resend of the lost segment");
    if (copies.size() < 2) return -1;
    return us_between(copies[0]->start_ps, copies[1]->start_ps);
}

// Venue message from the peer, and the time from its last byte to the engine's ACK of it, in us
double delayed_ack(Bench& bench, EngineLog& log, ArrivalLog& arrivals, u16 port, double timeout_us) {
    Peer::Connection* connection = bench.peer->current(0);
    size_t from = log.frames.size(), arrived = arrivals.frames.size();
    bench.peer->send_unsolicited(0, 26);
    u32 end = connection->tcp->snd_nxt;
    bench.run_until([&] { return pure_ack(log, from, port, end) != nullptr; }, timeout_us, "the ACK of the message");
    const EngineFrame* ack = pure_ack(log, from, port, end);
    const ArrivalLog::Entry* message = venue_segment(arrivals, arrived, port);
    if (!ack || !message) return -1;
    return us_between(message->last_byte_ps, ack->start_ps);
}

// Unlocked settings written while the session is ESTABLISHED, each taking effect for the next decision
void test_settings_live(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.tcp.answer_keepalive = true;
    setup_common(bench, 1, 1);
    SessionSettings settings;
    settings.cutoff = 0;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    settle(bench, 200);
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);

    // Cutoff from 0 to 20 us and back
    Report::get().note("CUTOFF 0, then 20 us, then 0 again");
    Batch alone = send_batch(bench, log, port, 1, 5);
    write_setting(bench, 0, kCutoff, 20000);
    Batch held = send_batch(bench, log, port, 3, 25);
    write_setting(bench, 0, kCutoff, 0);
    settle(bench, 200, 5);
    Batch again = send_batch(bench, log, port, 1, 5);
    Report::get().note("cutoff 0: frame %.3f us after the order, cutoff 20 us: %zu frame(s), the first of %zu bytes "
                       "%.3f us after the first order, cutoff 0 again: %.3f us",
                       alone.start_us, held.frames, held.bytes_first, held.start_us, again.start_us);
    TB_CHECK(alone.frames == 1 && alone.start_us >= 0 && alone.start_us < 1, "cutoff 0: order sent %.3f us after it",
             alone.start_us);
    TB_CHECK(held.frames == 1 && held.bytes_first == 96, "cutoff 20 us: three orders in %zu frames, the first of %zu "
             "bytes", held.frames, held.bytes_first);
    TB_CHECK(held.start_us >= 19.98 && held.start_us <= 20.1, "cutoff 20 us written live: batch started %.3f us after "
             "its first order", held.start_us);
    TB_CHECK(again.frames == 1 && again.start_us >= 0 && again.start_us < 1, "cutoff back to 0: order sent %.3f us "
             "after it", again.start_us);
    settle(bench, 200, 5);

    // Order limit 2 under a 20 us cutoff, then no limit
    Report::get().note("ORDER_LIMIT 2, then 0, under a 20 us cutoff");
    write_setting(bench, 0, kCutoff, 20000);
    write_setting(bench, 0, kOrderLimit, 2);
    Batch limited = send_batch(bench, log, port, 2, 25);
    write_setting(bench, 0, kOrderLimit, 0);
    Batch unlimited = send_batch(bench, log, port, 3, 25);
    write_setting(bench, 0, kCutoff, 0);
    Report::get().note("limit 2: %zu frame(s), the first of %zu bytes %.3f us after the first order, no limit: %zu "
                       "frame(s), the first of %zu bytes after %.3f us",
                       limited.frames, limited.bytes_first, limited.start_us, unlimited.frames, unlimited.bytes_first,
                       unlimited.start_us);
    TB_CHECK(limited.frames == 1 && limited.bytes_first == 64 && limited.start_us >= 0 && limited.start_us < 2,
             "order limit 2 written live: %zu frames, the first of %zu bytes %.3f us after the first order",
             limited.frames, limited.bytes_first, limited.start_us);
    TB_CHECK(unlimited.frames == 1 && unlimited.bytes_first == 96 && unlimited.start_us >= 19.98,
             "order limit 0 written live: %zu frames, the first of %zu bytes %.3f us after the first order",
             unlimited.frames, unlimited.bytes_first, unlimited.start_us);
    settle(bench, 200, 5);

    // Queue limit of 128 bytes with the peer's ACKs held, then the partition size
    Report::get().note("QUEUE_LIMIT 128 with the peer's ACKs held, then 0");
    write_setting(bench, 0, kQueueLimit, 128);
    bench.peer->hold_acks(0, true);
    size_t first = push_orders(bench, 6);
    bench.run_until([&] { return bench.ingress_idle(); }, 50, "the orders");
    bench.run_ns(3000);
    unsigned full = 0, admitted = 0;
    for (size_t i = first; i < bench.orders.size(); i++) {
        full += bench.orders[i].rejects && bench.orders[i].reject == kQueueFull;
        admitted += bench.orders[i].accepted && !bench.orders[i].rejects;
    }
    write_setting(bench, 0, kQueueLimit, 0);
    size_t second = push_orders(bench, 6);
    bench.run_until([&] { return bench.ingress_idle(); }, 50, "the orders");
    bench.run_ns(3000);
    unsigned full_after = 0;
    for (size_t i = second; i < bench.orders.size(); i++)
        full_after += bench.orders[i].rejects && bench.orders[i].reject == kQueueFull;
    bench.peer->hold_acks(0, false);
    Report::get().note("queue limit 128: %u of 6 orders rejected for a full queue, then queue limit 0: %u", full,
                       full_after);
    TB_CHECK(full == 2, "queue limit of 128 bytes written live: %u of six 32-byte orders rejected for a full queue, "
             "2 expected", full);
    TB_CHECK(full_after == 0, "queue limit 0 written live: %u orders rejected for a full queue with 192 bytes held",
             full_after);
    settle(bench, 400, 5);

    // RTO range 30 us, then 15 us
    Report::get().note("MIN_RTO and MAX_RTO 30 us, then 15 us");
    for (u32 rto_ns : {30000u, 15000u}) {
        write_setting(bench, 0, kMinRto, rto_ns);
        write_setting(bench, 0, kMaxRto, rto_ns);
        settle(bench, 200, 5);
        double waited = rto_after_loss(bench, log, port, 400);
        Report::get().note("RTO of %u ns written live: resend %.3f us after the original", rto_ns, waited);
        TB_CHECK(waited >= rto_ns / 1000.0 - 0.02 && waited <= rto_ns / 1000.0 + 0.2,
                 "RTO of %u ns written live: resend %.3f us after the original", rto_ns, waited);
        settle(bench, 400, 5);
    }

    // Delayed-ACK timeout 5 us, then 15 us
    Report::get().note("DELACK 5 us, then 15 us");
    for (u32 delack_ns : {5000u, 15000u}) {
        write_setting(bench, 0, kDelack, delack_ns);
        settle(bench, 200, 5);
        double waited = delayed_ack(bench, log, arrivals, port, 3 * delack_ns / 1000.0);
        Report::get().note("DELACK of %u ns written live: ACK %.3f us after the venue message", delack_ns, waited);
        TB_CHECK(waited >= delack_ns / 1000.0 - 0.05 && waited <= delack_ns / 1000.0 + 1,
                 "DELACK of %u ns written live: ACK %.3f us after the venue message", delack_ns, waited);
        settle(bench, 200, 5);
    }

    // Keepalive turned on with an 8 us idle time, then off
    Report::get().note("KEEPALIVE 8 us and CTRL bit 2 set, then cleared");
    write_setting(bench, 0, kKeepalive, 8 | (3u << 28));
    size_t from = log.frames.size(), arrived = arrivals.frames.size();
    write_setting(bench, 0, kCtrl, 4);
    bench.peer->send_unsolicited(0, 26);
    auto probe = [&](size_t since) -> const EngineFrame* {
        for (size_t i = since; i < log.frames.size(); i++) {
            const EngineFrame& frame = log.frames[i];
            if (frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port &&
                frame.parsed.tcp.payload.empty() && frame.parsed.tcp.flags == kTcpAck &&
                frame.parsed.tcp.seq == bench.peer->current(0)->tcp->rcv_nxt - 1)
                return &frame;
        }
        return nullptr;
    };
    bench.run_until([&] { return probe(from) != nullptr; }, 30, "a keepalive probe");
    const EngineFrame* first_probe = probe(from);
    u64 last_peer_ps = 0;
    for (size_t i = 0; i < arrivals.frames.size(); i++)
        if (arrivals.frames[i].parsed.kind == ParsedFrame::kTcp && arrivals.frames[i].parsed.tcp.dest_port == port &&
            (!first_probe || arrivals.frames[i].arrival_ps < first_probe->start_ps))
            last_peer_ps = arrivals.frames[i].arrival_ps;
    double idle = first_probe ? us_between(last_peer_ps, first_probe->start_ps) : -1;
    Report::get().note("keepalive turned on live: first probe %.3f us after the peer's last segment (%zu arrivals "
                       "since)", idle, arrivals.frames.size() - arrived);
    TB_CHECK(first_probe && idle >= 8 && idle <= 8.5, "keepalive of 8 us turned on live: probe %.3f us after the "
             "peer's last segment", idle);
    write_setting(bench, 0, kCtrl, 0);
    bench.run_ns(1000);
    size_t off_from = log.frames.size();
    bench.run_ns(30000);
    TB_CHECK(probe(off_from) == nullptr, "keepalive turned off live, and a probe followed within 30 us");
    TB_CHECK(bench.session_state(0) == 3, "session 0 left ESTABLISHED, state %d", bench.session_state(0));
    settle(bench, 400, 5);
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

// Open after a core reset with every setting but the addresses, partition, MSS cap, receive window and RTO
// ceiling left at its reset value, after a session that had used other values
void test_reset_defaults(Bench& bench) {
    bench.peer->config.unsolicited_probability = 0;
    setup_common(bench, 1, 1);
    SessionSettings stale;
    stale.cutoff = 3000;
    stale.order_limit = 1;
    stale.queue_limit = 64;
    stale.min_rto = 1000000000;
    stale.max_rto = 1000000000;
    stale.delack = 150000;
    if (!bench.open_session(0, stale)) return;
    bench.queue_may_fill[0] = true;
    push_orders(bench, 6);
    settle(bench, 400);

    // Reset the core and program the globals again
    Report::get().note("core reset after a session with other settings");
    bench.core_reset(unsigned(bench.random.range(5, 30)));
    bench.run_until([&] { return !bench.core_in_reset(); }, 5, "core reset release");
    bench.timebase.load(0, bench.core_release_cycle, bench.core_release_cycle + 16);
    bench.run_until([&] { return bench.read(0x0000) == 0x424B0100u; }, 50, "the register port after the reset");
    setup_common(bench, 1, 1);

    // Write the addresses, partition, MSS cap, receive window and RTO ceiling only, then open
    Report::get().note("session 0 opened with the other settings at their reset value");
    SessionSettings defaults;
    defaults.cutoff = 0;
    defaults.order_limit = 0;
    defaults.queue_limit = 0;
    defaults.min_rto = 0;
    defaults.max_rto = 1000000000;
    defaults.delack = 0;
    defaults.keepalive = 0;
    defaults.ctrl = 0;
    u16 base = 0x1000;
    MacAddress gateway = MacAddress::from(kGatewayMac);
    bench.write(base + 0x04, venue_ip(0));
    bench.write(base + 0x08, u32(bench.session_port(0)) | (u32(kRemotePortBase) << 16));
    bench.write(base + 0x0C, get32le(gateway.bytes));
    bench.write(base + 0x10, get16le(gateway.bytes + 4) | 0x10000u);
    bench.write(base + 0x14, (defaults.mss & 0x3FFF) | ((defaults.wscale & 15) << 16));
    bench.write(base + 0x18, defaults.receive_window);
    bench.write(base + 0x28, (defaults.partition_base & 63) | ((defaults.partition_size & 127) << 8));
    bench.write(base + kMaxRto, defaults.max_rto);
    for (u16 offset : {kCtrl, kCutoff, kOrderLimit, kQueueLimit, kMinRto, kDelack, kKeepalive})
        TB_CHECK(bench.read(u16(base + offset)) == 0, "setting %02x reads %08x after the core reset", offset,
                 bench.read(u16(base + offset)));
    bench.settings[0] = defaults;
    bench.monitor.sessions[0].mss_cap = defaults.mss;
    bench.monitor.sessions[0].order_limit = 0;
    size_t since = bench.events.size();
    bench.command(0, 1);
    bool open = bench.wait_state(0, 3, 400, since);
    bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps});
    if (!open) {
        Report::get().fail("session 0 did not reach ESTABLISHED with its settings at their defaults");
        return;
    }
    bench.queue_may_fill[0] = true;
    settle(bench, 200);
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);

    // A cutoff of 0 sends an order at once, where the old 3 us would hold it
    Batch alone = send_batch(bench, log, port, 1, 5);
    Report::get().note("CUTOFF at its default: order sent %.3f us after it", alone.start_us);
    TB_CHECK(alone.frames == 1 && alone.start_us >= 0 && alone.start_us < 1,
             "CUTOFF at its default: order sent %.3f us after it", alone.start_us);
    settle(bench, 200, 5);

    // A queue limit of 0 is the partition size, where the old 64 bytes would reject orders
    bench.peer->hold_acks(0, true);
    size_t first = push_orders(bench, 8);
    bench.run_until([&] { return bench.ingress_idle(); }, 50, "the orders");
    bench.run_ns(3000);
    unsigned full = 0;
    for (size_t i = first; i < bench.orders.size(); i++)
        full += bench.orders[i].rejects && bench.orders[i].reject == kQueueFull;
    bench.peer->hold_acks(0, false);
    Report::get().note("QUEUE_LIMIT at its default: %u of 8 orders rejected for a full queue with the ACKs held", full);
    TB_CHECK(full == 0, "QUEUE_LIMIT at its default: %u of eight 32-byte orders rejected for a full queue", full);
    settle(bench, 400, 5);

    // A delayed-ACK timeout of 0 acknowledges at once, where the old 150 us would wait
    double acked = delayed_ack(bench, log, arrivals, port, 100);
    Report::get().note("DELACK at its default: venue message acknowledged %.3f us after its last byte", acked);
    TB_CHECK(acked >= 0 && acked <= 2, "DELACK at its default: venue message acknowledged %.3f us after its last byte",
             acked);
    settle(bench, 200, 5);

    // The RTO floor at its default leaves the RTO to the samples, where the old floor of 1 s would hold the resend
    for (int i = 0; i < 8; i++) {
        bench.push_order(1, 3, 32);
        settle(bench, 200, 3);
    }
    double waited = rto_after_loss(bench, log, port, 200);
    Report::get().note("MIN_RTO at its default: resend %.3f us after the original", waited);
    TB_CHECK(waited > 0 && waited <= 100, "MIN_RTO at its default: resend %.3f us after the original, 100 us allowed",
             waited);
    settle(bench, 400, 5);

    // An order limit of 0 puts every order under the cutoff into one batch, where the old limit would split them
    write_setting(bench, 0, kCutoff, 3000);
    Batch batch = send_batch(bench, log, port, 4, 8);
    Report::get().note("ORDER_LIMIT at its default under a 3 us cutoff: %zu frame(s), the first of %zu bytes %.3f us "
                       "after the first order",
                       batch.frames, batch.bytes_first, batch.start_us);
    TB_CHECK(batch.frames == 1 && batch.bytes_first == 128 && batch.start_us >= 2.98,
             "ORDER_LIMIT at its default: four orders in %zu frames, the first of %zu bytes after %.3f us",
             batch.frames, batch.bytes_first, batch.start_us);
    settle(bench, 400, 5);
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

// Venue message accepted while a 9,000-byte frame of its session is on the line, then nothing more to send.
// The message is placed at fractions of the frame and close to its end, and its ACK must still leave by the
// delayed-ACK timeout.
void test_delack_long_frame(Bench& bench) {
    const u32 delack_ns = 10000;
    bench.peer->config.unsolicited_probability = 0;
    bench.peer->config.tcp.mss = 9000;
    setup_common(bench, 1, 1);
    SessionSettings settings;
    settings.mss = 9000;
    settings.cutoff = 2000;
    settings.delack = delack_ns;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    settle(bench, 200);
    const u16 port = bench.session_port(0);
    EngineLog log;
    log.attach(bench);
    ArrivalLog arrivals;
    arrivals.attach(bench);
    u64 line_start_ps = 0;
    bench.phy_rx.on_start = [&](u64 start_ps, u64) { line_start_ps = start_ps; };

    // Learn the long frame's length on the line
    double worst_us = 0;
    unsigned rounds = 0, late = 0;
    const double places[] = {0.05, 0.25, 0.5, 0.75, 0.9, 0.95, 0.96, 0.97, 0.98, 0.99};
    double frame_ns = 0;
    unsigned during = 0;
    for (int index = -1; index < int(sizeof places / sizeof places[0]); index++) {
        settle(bench, 400, 5);
        Peer::Connection* connection = bench.peer->current(0);
        bench.peer->pause(0, true);
        size_t from = log.frames.size(), arrived = arrivals.frames.size();
        u64 before_ps = bench.now_ps;
        for (int i = 0; i < 35; i++) bench.push_order(1, 2, 256);
        bench.run_until([&] { return line_start_ps > before_ps && bench.phy_rx.in_frame(); }, 50, "the long frame");
        u64 start_ps = line_start_ps;
        if (index >= 0) {
            u64 at_ps = start_ps + u64(places[index] * frame_ns * 1000);
            bench.run_until([&] { return bench.now_ps >= at_ps; }, 20, "the time of the venue message");
            bench.peer->send_unsolicited(0, 26);
        }
        u32 end = connection->tcp->snd_nxt;
        bench.run_until([&] { return pure_ack(log, from, port, end) != nullptr || index < 0; }, 3 * delack_ns / 1000.0,
                        "the ACK of the venue message");
        bench.run_until([&] { return !data_frames(log, from, port).empty(); }, 20, "the end of the long frame");
        bench.run_ns(2000);
        auto frames = data_frames(log, from, port);
        if (frames.empty()) {
            Report::get().fail("round %d: no long frame seen", index);
            return;
        }
        if (index < 0) {
            frame_ns = double(frames[0]->size + 8) * 0.32;
            Report::get().note("a frame of %zu bytes holds the line %.1f ns", frames[0]->size, frame_ns);
            bench.peer->pause(0, false);
            continue;
        }
        rounds++;
        const EngineFrame* ack = pure_ack(log, from, port, end);
        const ArrivalLog::Entry* message = venue_segment(arrivals, arrived, port);
        double message_ns = message ? (double(message->last_byte_ps) - double(start_ps)) / 1000.0 : -1;
        double waited = ack && message ? us_between(message->last_byte_ps, ack->start_ps) : -1;
        worst_us = std::max(worst_us, waited);
        Report::get().note("round %d: venue message ends %.1f ns into the %.1f ns frame, ACK %.3f us after it", index,
                           message_ns, frame_ns, waited);
        TB_CHECK(message != nullptr, "round %d: the venue message was not seen arriving", index);
        during += message_ns > 0 && message_ns < frame_ns;
        bool in_time = ack && waited >= 0 && waited <= delack_ns / 1000.0 + 1;
        late += !in_time;
        TB_CHECK(in_time, "round %d: venue message taken during the session's long frame acknowledged %.3f us after "
                 "it, the delayed-ACK timeout is %.1f us", index, waited, delack_ns / 1000.0);
        bench.peer->pause(0, false);
    }
    Report::get().note("%u rounds, %u with the message's last byte while the frame was on the line, %u ACKs late, "
                       "worst %.3f us after the venue message", rounds, during, late, worst_us);
    TB_CHECK(during >= 6, "only %u venue messages arrived while the long frame was on the line", during);
    bench.phy_rx.on_start = nullptr;
    settle(bench, 400, 5);
    bench.on_engine_frame = nullptr;
    bench.on_engine_receive = nullptr;
    bench.final_checks();
}

}  // namespace

const std::vector<TestEntry>& settings_tests() {
    static std::vector<TestEntry> tests = {
        {"settings-live", test_settings_live},
        {"reset-defaults", test_reset_defaults},
        {"delack-long-frame", test_delack_long_frame},
    };
    return tests;
}
