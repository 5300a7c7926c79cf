// Top-level tests: speculative fast path, early header emission and order latency
#include "tb_tests.h"

#include "Vbk_toe.h"

#include <algorithm>
#include <cmath>

namespace {

constexpr double kCoreNs = 1.7391304;
constexpr double kMacNs = 2.56;
constexpr u32 kCtrlSpeculation = 2;
constexpr int kRejClosed = 10;
constexpr int kSpecAborts = 11;
constexpr u16 kErrTxUnderrun = 0x80 + 4 * 4;
constexpr u16 kQueueLimit0 = 0x1024;

// Convert an interval of the engine's clock to harness time. The engine counts
// 1.7391304 ns a cycle against a harness period of 1,739 ps, 75 ns apart at 1 ms.
u64 engine_ps(u64 ns) { return u64(double(ns) * double(kCorePeriodPs) / kCoreNs); }

// Engine frame as seen on the 25GMII
struct SeenFrame {
    u64 start_ps = 0, end_ps = 0, start_cycle = 0;
    bool aborted = false;
    bool tcp = false;
    int session = -1;
    u32 seq = 0, ack = 0;
    u8 flags = 0;
    size_t payload = 0;
    std::vector<size_t> orders;
};

// Parse leniently, because an aborted frame can end inside its headers
SeenFrame inspect(Bench& bench, const LineFrame& frame) {
    SeenFrame seen;
    seen.start_ps = frame.start_ps;
    seen.end_ps = frame.end_ps;
    seen.start_cycle = frame.start_cycle;
    const Bytes& bytes = frame.bytes;
    if (bytes.size() < 64) return seen;
    size_t length = bytes.size() - 4;
    seen.aborted = get32le(&bytes[length]) == ~frame_crc(bytes.data(), length);
    if (get16be(&bytes[12]) != kEtherTypeIpv4 || bytes[23] != 6) return seen;
    size_t tcp_at = 14 + size_t(bytes[14] & 15) * 4;
    if (tcp_at + 20 > length) return seen;
    size_t ip_end = std::min(length, 14 + size_t(get16be(&bytes[16])));
    seen.tcp = true;
    seen.session = bench.session_of_port(get16be(&bytes[tcp_at]));
    seen.seq = get32be(&bytes[tcp_at + 4]);
    seen.ack = get32be(&bytes[tcp_at + 8]);
    seen.flags = bytes[tcp_at + 13];
    size_t data_at = tcp_at + size_t(bytes[tcp_at + 12] >> 4) * 4;
    if (data_at >= ip_end) return seen;
    seen.payload = ip_end - data_at;

    // Find the orders whose header lies in the payload
    for (size_t i = data_at; i + 16 <= ip_end; i++) {
        auto found = bench.order_of_coid.find(get64le(&bytes[i + 8]));
        if (found == bench.order_of_coid.end()) continue;
        const Bytes& message = bench.orders[found->second].bytes;
        if (message.size() >= 16 && std::equal(message.begin(), message.begin() + 16, bytes.begin() + long(i)))
            seen.orders.push_back(found->second);
    }
    return seen;
}

// Every engine frame of a test, with the first good frame of each order
class FrameLog {
public:
    explicit FrameLog(Bench& bench) : bench_(bench) {
        bench.on_engine_frame = [this](const LineFrame& frame) {
            frames.push_back(inspect(bench_, frame));
            const SeenFrame& seen = frames.back();
            if (seen.aborted) aborted++;
            for (size_t order : seen.orders)
                if (!seen.aborted && !first_sent.count(order)) first_sent[order] = frames.size() - 1;
            if (on_frame) on_frame(seen);
        };
    }
    ~FrameLog() { bench_.on_engine_frame = nullptr; }

    std::vector<SeenFrame> frames;
    std::map<size_t, size_t> first_sent;
    unsigned aborted = 0;
    std::function<void(const SeenFrame&)> on_frame;

    const SeenFrame* sent(size_t order) const {
        auto found = first_sent.find(order);
        return found == first_sent.end() ? nullptr : &frames[found->second];
    }

    // Aborted frames of a session that started inside a window
    std::vector<size_t> aborted_between(int session, u64 from_ps, u64 to_ps) const {
        std::vector<size_t> found;
        for (size_t i = 0; i < frames.size(); i++)
            if (frames[i].aborted && frames[i].start_ps >= from_ps && frames[i].start_ps <= to_ps &&
                (frames[i].session == session || frames[i].session < 0))
                found.push_back(i);
        return found;
    }

    // Next good frame of a session with payload, or -1
    long next_data(int session, u64 after_ps) const {
        for (size_t i = 0; i < frames.size(); i++)
            if (!frames[i].aborted && frames[i].session == session && frames[i].payload && frames[i].start_ps > after_ps)
                return long(i);
        return -1;
    }

private:
    Bench& bench_;
};

// Wait until an order is rejected or leaves in a good frame
bool await_outcome(Bench& bench, FrameLog& log, size_t index, double timeout_us) {
    return bench.run_until([&] { return bench.orders[index].rejects || log.sent(index); }, timeout_us,
                           "the order to be sent or rejected");
}

// Wait for quiet with the session's delayed ACK gone
void quiet(Bench& bench, double quiet_us = 8) { settle(bench, 400, quiet_us); }

SessionSettings fast_settings() {
    SessionSettings settings;
    settings.cutoff = 0;
    settings.ctrl = kCtrlSpeculation;
    settings.delack = 2000;
    return settings;
}

void set_rto(SessionSettings& settings, u32 ns) {
    settings.min_rto = ns;
    settings.max_rto = ns;
}

// Speculative frames of a rejected order: aborted frames of its session from its last beat on
struct RejectCheck {
    const char* what;
    size_t index;
    int reason;
    bool frame_required;
    bool same_connection;
    std::vector<size_t> frames;
};

void check_reject(Bench& bench, FrameLog& log, RejectCheck& item, u32 aborts_before, u32 aborts_after) {
    const OrderRecord& order = bench.orders[item.index];
    TB_CHECK(order.rejects == 1 && order.reject == item.reason, "%s: order %zu gave %s, expected %s", item.what,
             item.index, order.rejects ? reason_name(order.reject) : "no reject", reason_name(item.reason));
    TB_CHECK(!log.sent(item.index), "%s: rejected order %zu left in a good frame", item.what, item.index);
    item.frames = log.aborted_between(order.session, order.last_ps > 20000 ? order.last_ps - 20000 : 0,
                                      order.last_ps + 400000);
    for (size_t frame : item.frames)
        for (size_t other : log.frames[frame].orders)
            TB_CHECK(other == item.index, "%s: aborted frame carries order %zu as well", item.what, other);
    TB_CHECK(!item.frame_required || !item.frames.empty(),
             "%s: no speculative frame with a poisoned FCS for order %zu", item.what, item.index);
    TB_CHECK(aborts_after - aborts_before == item.frames.size(), "%s: SPEC_ABORTS moved by %u, %zu frames aborted",
             item.what, aborts_after - aborts_before, item.frames.size());
    Report::get().note("%s: order %zu rejected for %s, %zu speculative frame(s) aborted", item.what, item.index,
                       reason_name(order.reject), item.frames.size());
}

// An aborted frame leaves its sequence number to the next good data frame
void check_no_sequence_used(FrameLog& log, const RejectCheck& item) {
    if (!item.same_connection) return;
    for (size_t frame : item.frames) {
        const SeenFrame& aborted = log.frames[frame];
        if (!aborted.tcp || aborted.session < 0) continue;
        long next = log.next_data(aborted.session, aborted.start_ps);
        if (next < 0) {
            Report::get().fail("%s: no good data frame after the aborted one", item.what);
            continue;
        }
        TB_CHECK(log.frames[size_t(next)].seq == aborted.seq,
                 "%s: aborted frame had seq %u, the next good data frame starts at %u", item.what, aborted.seq,
                 log.frames[size_t(next)].seq);
    }
}

// Engine payload bytes that tshark counts as first transmissions, per session port
void check_tshark_counts(Bench& bench, FrameLog& log, unsigned retransmissions_allowed) {
    std::vector<TsharkRow> rows, aborted_rows;
    std::string error;
    if (!run_tshark(bench.capture.path, rows, error) || !run_tshark(bench.aborted_capture.path, aborted_rows, error)) {
        Report::get().fail("tshark: %s", error.c_str());
        return;
    }
    std::string engine = ip_text(kEngineIp);
    u64 tshark_bytes = 0;
    unsigned flagged = 0;
    for (auto& row : rows) {
        if (row.source != engine || !row.length) continue;
        if (row.retransmission) flagged++;
        else tshark_bytes += row.length;
    }
    u64 first_bytes = 0;
    std::map<std::pair<int, u32>, bool> seen;
    for (auto& frame : log.frames)
        if (!frame.aborted && frame.payload && !(frame.flags & kTcpSyn) && !seen[{frame.session, frame.seq}]) {
            seen[{frame.session, frame.seq}] = true;
            first_bytes += frame.payload;
        }
    unsigned bad = 0;
    for (auto& row : aborted_rows) bad += row.fcs_status == 0;
    Report::get().note("tshark: %llu engine payload bytes sent once, %u retransmissions; %zu aborted frames, %u with a "
                       "bad FCS",
                       (unsigned long long)tshark_bytes, flagged, aborted_rows.size(), bad);
    TB_CHECK(flagged <= retransmissions_allowed, "tshark flags %u engine retransmissions, %u allowed", flagged,
             retransmissions_allowed);
    TB_CHECK(retransmissions_allowed || tshark_bytes == first_bytes,
             "tshark counts %llu payload bytes, the line carried %llu in good first frames",
             (unsigned long long)tshark_bytes, (unsigned long long)first_bytes);
    TB_CHECK(aborted_rows.size() == log.aborted && bad == log.aborted, "tshark finds %u bad FCS in %zu aborted frames, "
             "%u aborted frames on the line", bad, aborted_rows.size(), log.aborted);
}

// Latency from the last ingress beat to the start character
struct LatencySample {
    size_t order;
    double ns;
    u64 last_cycle, start_cycle;
    int phase;
};

void latency_run(Bench& bench, bool speculation, double target_ns) {
    const char* mode = speculation ? "on" : "off";
    setup_common(bench, 1, 1);
    SessionSettings settings = fast_settings();
    settings.ctrl = speculation ? kCtrlSpeculation : 0;
    if (!bench.open_session(0, settings)) {
        std::printf("measure-latency: speculation %s: not measured, session 0 did not open\n", mode);
        return;
    }
    bench.ingress_gap = 0;
    FrameLog log(bench);
    std::vector<LatencySample> samples;
    unsigned per_phase[2] = {0, 0};
    u32 aborts_before = counter(bench, 0, kSpecAborts);
    for (int attempt = 0; attempt < 80 && (per_phase[0] < 12 || per_phase[1] < 12); attempt++) {
        quiet(bench);

        // Alternate the cycle parity of the last beat against the decision pair
        u64 parity = u64(attempt % 2);
        bench.step();
        while (bench.core_cycle % 2 != parity) bench.step();
        size_t index = bench.push_order(1, 0, 64);
        if (!await_outcome(bench, log, index, 50)) continue;
        const SeenFrame* frame = log.sent(index);
        const OrderRecord& order = bench.orders[index];
        if (!frame) {
            Report::get().fail("order %zu rejected for %s", index, reason_name(order.reject));
            continue;
        }
        LatencySample sample{index, (double(frame->start_ps) - double(order.last_ps)) / 1000.0, order.last_cycle,
                             frame->start_cycle, int(order.last_cycle % 2)};
        per_phase[sample.phase]++;
        samples.push_back(sample);
        std::printf("measure-latency: speculation %s: order %zu, last beat in core cycle %llu (phase %d), start "
                    "character in MAC cycle %llu: %.2f ns, %.1f core cycles\n",
                    mode, index, (unsigned long long)sample.last_cycle, sample.phase,
                    (unsigned long long)sample.start_cycle, sample.ns, sample.ns / kCoreNs);
    }
    u32 aborts = counter(bench, 0, kSpecAborts) - aborts_before;
    quiet(bench);
    bench.final_checks();
    if (samples.size() < 24) {
        Report::get().fail("latency measured on %zu orders, 24 needed", samples.size());
        return;
    }

    // Per phase of the decision pair
    double worst = 0;
    for (int phase = 0; phase < 2; phase++) {
        double phase_worst = 0, sum = 0;
        unsigned count = 0;
        for (auto& sample : samples)
            if (sample.phase == phase) phase_worst = std::max(phase_worst, sample.ns), sum += sample.ns, count++;
        worst = std::max(worst, phase_worst);
        if (count)
            std::printf("measure-latency: speculation %s: phase %d: %u orders, worst %.2f ns (%.1f core cycles), mean "
                        "%.2f ns\n",
                        mode, phase, count, phase_worst, phase_worst / kCoreNs, sum / count);
    }

    // The ports show the last beat and the start character only. The MAC side
    // of about 5 MAC cycles is taken from the microarchitecture, not measured.
    double mac_side = 5 * kMacNs;
    std::printf("measure-latency: speculation %s: worst %.2f ns = %.1f core cycles; less a MAC side of 5 MAC cycles "
                "(%.1f ns), about %.1f core cycles from the last beat to the first beat into the MAC\n",
                mode, worst, worst / kCoreNs, mac_side, (worst - mac_side) / kCoreNs);
    std::printf("measure-latency: speculation %s: worst %.2f ns over %zu orders, target %.0f ns: %s\n", mode, worst,
                samples.size(), target_ns, worst <= target_ns ? "met" : "MISSED");
    TB_CHECK(per_phase[0] >= 8 && per_phase[1] >= 8, "orders in phase 0: %u, phase 1: %u, at least 8 each needed",
             per_phase[0], per_phase[1]);
    TB_CHECK(worst <= target_ns, "order latency %.2f ns over the %.0f ns target", worst, target_ns);
    TB_CHECK(aborts == 0 && log.aborted == 0, "%u speculative aborts and %u aborted frames with every order admitted",
             aborts, log.aborted);
}

void measure_latency_off(Bench& bench) { latency_run(bench, false, 45); }
void measure_latency_on(Bench& bench) { latency_run(bench, true, 32); }

// Speculative admits and rejects of every reason on one session
void test_spec_rejects(Bench& bench) {
    setup_common(bench, 1, 4);
    bench.write_user(9, 0, 0, false);
    bench.write_bucket(9, kRateTenMillion, 65535);
    bench.write_bucket(3, kRatePerSecond, 1);
    SessionSettings settings = fast_settings();
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);
    std::vector<RejectCheck> checks;

    // Admit single orders on the idle session
    Report::get().note("speculative admits of each order type");
    for (size_t i = 0; i < kOrderTypeCount; i++) {
        quiet(bench);
        size_t index = bench.push_order(u16(1 + i % 2), kOrderTypes[i], type_length(kOrderTypes[i]));
        await_outcome(bench, log, index, 50);
        TB_CHECK(log.sent(index), "admitted order %zu of type %u not sent", index, kOrderTypes[i]);
        TB_CHECK(log.aborted == 0, "an admitted order's frame was aborted");
    }

    // Run one reject case on an idle session
    auto reject_case = [&](const char* what, int reason, bool frame_required, const std::function<size_t()>& push) {
        quiet(bench);
        u32 before = counter(bench, 0, kSpecAborts);
        size_t index = push();
        await_outcome(bench, log, index, 50);
        bench.run_ns(500);
        u32 after = counter(bench, 0, kSpecAborts);
        checks.push_back({what, index, reason, frame_required, true, {}});
        check_reject(bench, log, checks.back(), before, after);
    };

    // Reject for user rate, the only token spent first
    Report::get().note("user rate");
    quiet(bench);
    size_t first = bench.push_order(3, 0, 64);
    await_outcome(bench, log, first, 50);
    TB_CHECK(log.sent(first), "user 3's one token did not admit its first order");
    reject_case("user rate", kUserRate, true, [&] { return bench.push_order(3, 0, 64); });

    // Reject for venue rate with one venue token
    Report::get().note("venue rate");
    bench.write_bucket(0x10000, kRatePerSecond, 1);
    quiet(bench);
    first = bench.push_order(1, 0, 64);
    await_outcome(bench, log, first, 50);
    TB_CHECK(log.sent(first), "the venue's one token did not admit the first order");
    reject_case("venue rate", kVenueRate, true, [&] { return bench.push_order(1, 3, 32); });
    bench.write_bucket(0x10000, kRateTenMillion * 3, 65535);

    // Failed ingress checks
    Report::get().note("failed ingress checks");
    reject_case("length against the profile", kMalformed, false, [&] {
        Bytes message = bench.make_message(1, 64, bench.next_coid(2));
        return bench.push_message(Bench::beats_of(message), 0, 0, message, true, true);
    });
    reject_case("user disabled", kUserDisabled, false, [&] { return bench.push_order(9, 0, 64); });

    // Queue full with the peer holding its ACKs
    Report::get().note("queue full");
    bench.write(kQueueLimit0, 256);
    bench.queue_may_fill[0] = true;
    bench.peer->hold_acks(0, true);
    for (int i = 0; i < 4; i++) {
        size_t index = bench.push_order(2, 0, 64);
        await_outcome(bench, log, index, 50);
        bench.run_ns(200);
    }
    reject_case("queue full", kQueueFull, false, [&] { return bench.push_order(2, 0, 64); });
    bench.peer->hold_acks(0, false);
    quiet(bench);
    bench.write(kQueueLimit0, 0);
    bench.queue_may_fill[0] = false;

    // Send one more order so that every aborted frame has data after it
    size_t last = bench.push_order(1, 0, 64);
    await_outcome(bench, log, last, 50);
    TB_CHECK(log.sent(last), "order %zu after the rejects not sent", last);

    // Session closed meanwhile: abort or close at each offset around the verdict
    unsigned closed_hits = 0, closed_frames = 0;
    bench.axil_delay_probability = 0;
    for (u32 command : {3u, 2u}) {
        Report::get().note("session %s while the order is in the throttle or staging buffer",
                           command == 3 ? "aborted" : "closed");
        for (int offset = -6; offset <= 30; offset += command == 3 ? 2 : 4) {
            if (bench.session_state(0) != 3 && !bench.open_session(0, settings)) break;
            quiet(bench);
            u32 before = counter(bench, 0, kSpecAborts);
            u32 closed_before = counter(bench, 0, kRejClosed);
            size_t since = bench.events.size();
            size_t index = 0;
            std::shared_ptr<Bench::AxiWrite> write;
            u64 start = bench.core_cycle;
            if (offset < 0) {
                write = bench.post_write(0x103C, command);
                bench.unstable_since[0] = bench.now_ps;
                while (bench.core_cycle < start + u64(-offset)) bench.step();
                index = bench.push_order(1, 0, 64);
            } else {
                index = bench.push_order(1, 0, 64);
                while (bench.core_cycle < start + u64(offset)) bench.step();
                write = bench.post_write(0x103C, command);
                bench.unstable_since[0] = bench.now_ps;
            }
            bench.run_until([&] { return write->done; }, 20, "the command");
            bench.wait_state(0, 0, 400, since);
            bench.unstable[0].push_back({bench.unstable_since[0], bench.now_ps + 2000000});
            bench.orders[index].lost_allowed = true;
            await_outcome(bench, log, index, 50);
            bench.run_ns(500);
            u32 after = counter(bench, 0, kSpecAborts);
            u32 closed_after = counter(bench, 0, kRejClosed);
            const OrderRecord& order = bench.orders[index];
            Report::get().note("command %+d cycles from the order: %s, last beat %lld cycles from the command's "
                               "acceptance",
                               offset, log.sent(index) ? "sent" : (order.rejects ? reason_name(order.reject) : "lost"),
                               (long long)order.last_cycle - (long long)write->accept_cycle);
            if (order.rejects && order.reject == kSessionClosed) {
                checks.push_back({command == 3 ? "session aborted" : "session closed", index, kSessionClosed, false,
                                  false, {}});
                check_reject(bench, log, checks.back(), before, after);
                TB_CHECK(closed_after - closed_before == 1, "REJ_CLOSED moved by %u", closed_after - closed_before);
                closed_hits++;
                if (!checks.back().frames.empty()) closed_frames++;
            } else if (order.rejects) {
                TB_CHECK(order.reject == kSessionDown, "order %zu during the command gave %s", index,
                         reason_name(order.reject));
                TB_CHECK(!log.sent(index), "order %zu was rejected for %s and also sent", index,
                         reason_name(order.reject));
            }
        }
    }
    bench.axil_delay_probability = 0.3;
    TB_CHECK(closed_hits > 0, "no order was rejected as session closed over the abort offsets");
    TB_CHECK(closed_frames > 0, "no session-closed reject ended a speculative frame");
    if (bench.session_state(0) != 3) bench.open_session(0, settings);
    quiet(bench);
    for (auto& item : checks) check_no_sequence_used(log, item);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// RTO expiry during an unresolved speculative frame, admitted or rejected
void rto_during_speculation(Bench& bench, bool admit) {
    setup_common(bench, 1, 4);
    bench.write_bucket(2, kRatePerSecond, 1);
    SessionSettings settings = fast_settings();
    set_rto(settings, 40000);
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);

    // Spend user 2's only token
    quiet(bench);
    size_t spend = bench.push_order(2, 0, 64);
    await_outcome(bench, log, spend, 50);

    // Calibrate the time from a lost frame's end to its resend
    auto lose_one = [&](size_t& index) -> const SeenFrame* {
        quiet(bench);
        bench.to_peer.drop_next_data(0, 1);
        index = bench.push_order(1, 0, 64);
        await_outcome(bench, log, index, 50);
        return log.sent(index);
    };
    size_t lost = 0;
    const SeenFrame* original = lose_one(lost);
    if (!original) return;
    u64 original_end = original->end_ps;
    u32 lost_seq = original->seq;
    long resend = -1;
    bench.run_until(
        [&] {
            for (size_t i = log.frames.size(); i-- > 0;)
                if (!log.frames[i].aborted && log.frames[i].session == 0 && log.frames[i].seq == lost_seq &&
                    log.frames[i].start_ps > original_end) {
                    resend = long(i);
                    return true;
                }
            return false;
        },
        200, "the calibration resend");
    if (resend < 0) return;
    u64 delay_ps = log.frames[size_t(resend)].start_ps - original_end;
    Report::get().note("calibration: resend starts %.2f ns after the lost frame ended", delay_ps / 1000.0);

    // Put the speculative order's last beat at offsets around the resend
    unsigned overlapped = 0, rounds = 0;
    for (int offset = -60; offset <= 12; offset += 4) {
        const SeenFrame* frame = lose_one(lost);
        if (!frame) break;
        u64 end = frame->end_ps;
        u32 seq = frame->seq;
        u64 target = u64(i64(end + delay_ps) + i64(offset) * 1000 - 30000);
        while (bench.now_ps < target) bench.step();
        u32 before = counter(bench, 0, kSpecAborts);
        size_t index = bench.push_order(admit ? 1 : 2, 0, 64);
        await_outcome(bench, log, index, 100);
        long resent = -1;
        bench.run_until(
            [&] {
                for (size_t i = 0; i < log.frames.size(); i++)
                    if (!log.frames[i].aborted && log.frames[i].session == 0 && log.frames[i].seq == seq &&
                        log.frames[i].start_ps > end) {
                        resent = long(i);
                        return true;
                    }
                return false;
            },
            200, "the resend");
        bench.run_ns(500);
        u32 after = counter(bench, 0, kSpecAborts);
        const OrderRecord& order = bench.orders[index];
        rounds++;
        if (resent < 0) {
            Report::get().fail("round %u: no resend, the sweep stops", rounds);
            break;
        }
        const SeenFrame& retransmission = log.frames[size_t(resent)];
        auto speculative = log.aborted_between(0, order.last_ps, order.last_ps + 400000);
        const SeenFrame* sent = log.sent(index);
        u64 spec_start = !speculative.empty() ? log.frames[speculative[0]].start_ps : (sent ? sent->start_ps : 0);
        bool before_resend = spec_start && spec_start < retransmission.start_ps;
        if (before_resend && retransmission.start_ps < spec_start + 400000) overlapped++;
        Report::get().note("offset %+d ns: order %s, its frame %s %.1f ns before the resend", offset,
                           order.rejects ? reason_name(order.reject) : "admitted",
                           !speculative.empty() ? "aborted" : (sent ? "sent" : "absent"),
                           spec_start ? (double(retransmission.start_ps) - double(spec_start)) / 1000.0 : 0.0);
        if (admit) {
            TB_CHECK(!order.rejects && sent, "round %u: admitted order %zu not sent", rounds, index);
            TB_CHECK(speculative.empty(), "round %u: admitted order's frame aborted", rounds);
        } else {
            TB_CHECK(order.rejects && order.reject == kUserRate && !sent, "round %u: order %zu should be rejected for "
                     "user rate", rounds, index);
            TB_CHECK(after - before == speculative.size(), "round %u: SPEC_ABORTS moved by %u, %zu frames aborted",
                     rounds, after - before, speculative.size());
            for (size_t aborted : speculative)
                TB_CHECK(!log.frames[aborted].tcp || log.frames[aborted].session < 0 ||
                             log.frames[aborted].seq == seq + 64 ||
                             log.frames[aborted].seq == seq,
                         "round %u: aborted frame at seq %u, stream end %u", rounds, log.frames[aborted].seq, seq + 64);
        }
    }
    Report::get().note("%u of %u rounds had the speculative frame on the line just before the resend", overlapped,
                       rounds);
    TB_CHECK(overlapped > 0, "no round put the speculative frame next to the RTO resend");
    quiet(bench, 60);
    bench.final_checks();
    check_tshark_counts(bench, log, 3 * rounds + 4);
}

void test_spec_rto(Bench& bench) { rto_during_speculation(bench, true); }
void test_spec_abort_retx(Bench& bench) { rto_during_speculation(bench, false); }

// A speculative order while another session sends a 9,000-byte segment
void test_spec_jumbo(Bench& bench) {
    setup_common(bench, 2, 4);
    bench.peer->config.tcp.mss = 9000;
    SessionSettings settings = fast_settings();
    SessionSettings jumbo;
    jumbo.mss = 9000;
    jumbo.cutoff = 20000;
    jumbo.partition_base = 16;
    jumbo.partition_size = 32;
    if (!bench.open_session(0, settings) || !bench.open_session(1, jumbo)) return;
    bench.ingress_gap = 0;
    bench.queue_may_fill[1] = true;
    FrameLog log(bench);
    unsigned rounds = 0;
    const double points[] = {0.05, 0.5, 0.95, 0.99};
    for (double point : points) {
        quiet(bench);

        // Fill one batch of session 1 to its MSS
        for (int i = 0; i < 36; i++) bench.push_order(u16(5 + i % 4), 2, 256);
        size_t big = log.frames.size();
        bool started = bench.run_until(
            [&] { return bench.phy_rx.in_frame() && bench.now_ps > bench.phy_rx.last_start_ps + 300000; }, 100,
            "the 9,000-byte frame");
        if (!started) continue;
        u64 big_start = bench.phy_rx.last_start_ps;
        u64 length_ps = u64(9058.0 / 8 * kMacPeriodPs);
        while (bench.now_ps < big_start + u64(point * double(length_ps))) bench.step();

        // Order for session 0, then orders of session 1 to reuse the staging slots
        size_t index = bench.push_order(1, 0, 64);
        for (int i = 0; i < 16; i++) bench.push_order(u16(5 + i % 4), 2, 256);
        bench.push_flush(1);
        await_outcome(bench, log, index, 100);
        const SeenFrame* frame = log.sent(index);
        rounds++;
        if (!frame) {
            Report::get().fail("round %u: order %zu of session 0 not sent, the test stops", rounds, index);
            break;
        }
        const SeenFrame* jumbo_frame = nullptr;
        for (size_t i = big; i < log.frames.size(); i++)
            if (log.frames[i].start_ps == big_start) jumbo_frame = &log.frames[i];
        Report::get().note("round %u: order entered %.0f%% into a %zu-byte segment, left %.1f ns after its last beat",
                           rounds, point * 100, jumbo_frame ? jumbo_frame->payload : 0,
                           (double(frame->start_ps) - double(bench.orders[index].last_ps)) / 1000.0);
        if (jumbo_frame) {
            TB_CHECK(jumbo_frame->payload > 8000, "round %u: the long frame carried only %zu bytes", rounds,
                     jumbo_frame->payload);
            TB_CHECK(frame->start_ps > jumbo_frame->end_ps, "round %u: order frame started inside the long frame",
                     rounds);
        }
        TB_CHECK(frame->orders.size() == 1 && frame->orders[0] == index, "round %u: order's frame carries %zu orders",
                 rounds, frame->orders.size());
    }
    quiet(bench, 30);
    TB_CHECK(log.aborted == 0, "%u frames aborted with every order admitted", log.aborted);
    TB_CHECK(counter(bench, 0, kSpecAborts) == 0, "SPEC_ABORTS reads %u", counter(bench, 0, kSpecAborts));
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// A speculative order just before another session's long segment reads the partition
void test_spec_write_blocked(Bench& bench) {
    const u32 cutoff = 2000;
    setup_common(bench, 2, 4);
    SessionSettings settings = fast_settings();
    SessionSettings batched;
    batched.cutoff = cutoff;
    batched.partition_base = 8;
    batched.partition_size = 16;
    if (!bench.open_session(0, settings) || !bench.open_session(1, batched)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);
    unsigned after_long = 0;
    for (int offset = -40; offset <= 8; offset += 2) {
        quiet(bench);

        // Twenty orders fill session 1's batch, then session 0's order lands near its deadline
        size_t first = bench.push_order(5, 0, 64);
        bench.run_until([&] { return bench.orders[first].accepted; }, 5, "the first order");
        u64 deadline = bench.orders[first].last_ps + engine_ps(cutoff);
        for (int i = 0; i < 19; i++) bench.push_order(u16(5 + i % 4), 0, 64);
        u64 target = u64(i64(deadline) + i64(offset) * i64(kCorePeriodPs));
        while (bench.now_ps < target) bench.step();
        size_t index = bench.push_order(1, 3, 32);
        size_t next = bench.push_order(2, 0, 64);
        await_outcome(bench, log, next, 50);
        await_outcome(bench, log, first, 50);
        const SeenFrame* order_frame = log.sent(index);
        const SeenFrame* batch_frame = log.sent(first);
        if (!order_frame || !batch_frame || !log.sent(next)) {
            Report::get().fail("offset %d: orders not sent, the sweep stops", offset);
            break;
        }
        if (order_frame->start_ps < batch_frame->start_ps) after_long++;
        if (offset % 8 == 0)
            Report::get().note("offset %+d cycles: session 0's order left %.2f ns after its last beat, %s session 1's "
                               "batch of %zu bytes",
                               offset, (double(order_frame->start_ps) - double(bench.orders[index].last_ps)) / 1000.0,
                               order_frame->start_ps < batch_frame->start_ps ? "ahead of" : "behind",
                               batch_frame->payload);
    }
    quiet(bench, 30);
    Report::get().note("%u rounds sent session 0's order ahead of session 1's batch", after_long);
    TB_CHECK(after_long > 0, "session 0's order never went ahead of the long segment");
    TB_CHECK(log.aborted == 0, "%u frames aborted with every order admitted", log.aborted);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// A speculative reject while a delayed ACK is pending
void test_spec_delack(Bench& bench) {
    setup_common(bench, 1, 4);
    SessionSettings settings = fast_settings();
    settings.delack = 50000;
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    bench.response_backpressure = 0;
    FrameLog log(bench);
    for (int round = 0; round < 4; round++) {
        quiet(bench, 60);
        bench.write_bucket(2, kRatePerSecond, 1);

        // The venue's answer to this order leaves an ACK pending
        size_t index = bench.push_order(2, 0, 64);
        await_outcome(bench, log, index, 50);
        size_t responses = bench.responses.size();
        bench.run_until([&] { return bench.responses.size() > responses; }, 50, "the venue's answer");
        Peer::Connection* connection = bench.peer->current(0);
        if (!connection) return;
        u32 peer_end = connection->tcp->snd_nxt;
        u64 answer_ps = bench.now_ps;
        size_t frames_before = log.frames.size();

        // Reject at once, then wait for the ACK
        size_t rejected = bench.push_order(2, 0, 64);
        await_outcome(bench, log, rejected, 50);
        bool acked = bench.run_until([&] { return seq_ge(connection->tcp->snd_una, peer_end); }, 80, "the delayed ACK");
        const SeenFrame* ack = nullptr;
        unsigned aborted = 0;
        for (size_t i = frames_before; i < log.frames.size(); i++) {
            if (log.frames[i].aborted) {
                aborted++;
            } else if (log.frames[i].tcp && seq_ge(log.frames[i].ack, peer_end) && !ack) {
                ack = &log.frames[i];
            }
        }
        const OrderRecord& order = bench.orders[rejected];
        TB_CHECK(order.rejects && order.reject == kUserRate, "round %d: second order of user 2 not rejected for user "
                 "rate", round);
        TB_CHECK(aborted == 1, "round %d: %u aborted frames for one speculative reject", round, aborted);
        TB_CHECK(acked && ack, "round %d: the venue's data was never acknowledged", round);
        if (ack)
            Report::get().note("round %d: %u aborted, ACK for %u started %.2f us after the answer arrived", round,
                               aborted, peer_end, (double(ack->start_ps) - double(answer_ps)) / 1e6);
    }
    quiet(bench, 60);
    unsigned peer_retransmissions = 0;
    for (auto& connection : bench.peer->connections) peer_retransmissions += connection->tcp->retransmissions;
    TB_CHECK(peer_retransmissions == 0, "the peer retransmitted %u segments", peer_retransmissions);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// MSS 88 with 256-byte and 32-byte orders on the fast path
void test_spec_mss88(Bench& bench) {
    setup_common(bench, 1, 4);
    bench.peer->config.tcp.mss = 88;
    SessionSettings settings = fast_settings();
    settings.mss = 88;
    settings.partition_size = 16;
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);
    for (int round = 0; round < 12; round++) {
        quiet(bench);
        u8 type = round % 2 ? 3 : 2;
        size_t index = bench.push_order(u16(1 + round % 4), type, type_length(type));
        await_outcome(bench, log, index, 50);
        const SeenFrame* frame = log.sent(index);
        TB_CHECK(frame, "order %zu of %u bytes not sent", index, type_length(type));
        if (frame)
            Report::get().note("%u-byte order: first segment of %zu bytes %.2f ns after the last beat",
                               type_length(type), frame->payload,
                               (double(frame->start_ps) - double(bench.orders[index].last_ps)) / 1000.0);
    }
    for (auto& frame : log.frames)
        TB_CHECK(frame.payload <= 88, "segment of %zu bytes at MSS 88", frame.payload);
    quiet(bench, 30);
    TB_CHECK(log.aborted == 0, "%u frames aborted with every order admitted", log.aborted);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// Speculative orders on one session during a burst of 32-byte orders on others
void test_spec_burst(Bench& bench) {
    const int sessions = 8;
    setup_common(bench, sessions, 2);
    for (int s = 0; s < sessions; s++) {
        SessionSettings settings = fast_settings();
        settings.partition_base = u32(8 * s);
        settings.partition_size = 8;
        if (s) {
            settings.ctrl = 0;
            settings.cutoff = 1000;
        }
        if (!bench.open_session(s, settings)) return;
        bench.queue_may_fill[s] = s != 0;
    }
    bench.ingress_gap = 0;
    FrameLog log(bench);
    u32 underruns = bench.read(kErrTxUnderrun);
    for (int burst = 0; burst < 6; burst++) {
        quiet(bench);
        Report::get().note("burst %d: 240 orders of 32 bytes on sessions 1 to 7, one order of session 0 every %d",
                           burst, 10 + 4 * burst);
        for (int i = 0; i < 240; i++) {
            if (i % (10 + 4 * burst) == 5) bench.push_order(u16(1 + i % 2), 3, 32);
            int session = 1 + int(bench.random.below(sessions - 1));
            bench.push_order(random_user(bench, session, 2), 3, 32);
        }
        bench.run_until([&] { return bench.ingress_idle(); }, 200, "the burst");
    }
    quiet(bench, 30);
    u32 underruns_after = bench.read(kErrTxUnderrun);
    TB_CHECK(underruns_after == underruns, "MAC_TX_UNDERRUN moved by %u", underruns_after - underruns);
    Report::get().note("%u frames, %u aborted, SPEC_ABORTS of session 0 reads %u", unsigned(log.frames.size()),
                       log.aborted, counter(bench, 0, kSpecAborts));
    TB_CHECK(log.aborted == 0, "%u frames aborted with every order admitted", log.aborted);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// Early header emission on a session whose window closes and opens
void test_early_window(Bench& bench) {
    setup_common(bench, 1, 4);
    bench.peer->receive_buffer_of_session[0] = 3000;
    SessionSettings settings;
    settings.cutoff = 2000;
    if (!bench.open_session(0, settings)) return;
    bench.queue_may_fill[0] = true;
    FrameLog log(bench);
    FaultRecord record;
    record.session = 0;
    record.kind = "zero window";
    for (int round = 0; round < 10; round++) {
        Report::get().note("round %d: peer stops reading with orders arriving", round);
        record.time_ps = bench.now_ps;
        record.direction = 1;
        bench.extra_faults.push_back(record);
        record.direction = 0;
        bench.extra_faults.push_back(record);
        bench.peer->pause(0, true);
        for (int i = 0; i < 40; i++) {
            push_random_orders(bench, 1, 1, 4);
            bench.run_ns(double(bench.random.range(100, 700)));
        }
        bench.peer->pause(0, false);
        for (int i = 0; i < 20; i++) {
            push_random_orders(bench, 1, 1, 4);
            bench.run_ns(double(bench.random.range(100, 1500)));
        }
    }
    settle(bench, 3000);
    Report::get().note("%zu frames, %u aborted", log.frames.size(), log.aborted);
    bench.final_checks();
}

// Orders around a batch's deadline. With the MSS variant the last order fills
// the batch, and it is written about 16 cycles after its last beat.
struct CloseRound {
    int offset;
    size_t first, last;
};

void deadline_sweep(Bench& bench, bool fill_mss) {
    const u32 cutoff = 400;
    setup_common(bench, 1, 4);
    SessionSettings settings;
    settings.cutoff = cutoff;
    settings.mss = fill_mss ? 256 : 1460;
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);
    std::vector<CloseRound> rounds;
    int low = fill_mss ? -44 : -32, high = fill_mss ? 8 : 4;
    for (int offset = low; offset <= high; offset++) {
        quiet(bench);
        CloseRound round{offset, 0, 0};

        // Open the batch with half a row, then place the last order around the deadline
        round.first = bench.push_order(1, 3, 32);
        bench.run_until([&] { return bench.orders[round.first].accepted; }, 5, "the first order");
        u64 deadline = bench.orders[round.first].last_ps + engine_ps(cutoff);
        if (fill_mss) {
            bench.push_order(2, 0, 64);
            bench.push_order(3, 0, 64);
        }
        u64 target = u64(i64(deadline) + i64(offset - 3) * i64(kCorePeriodPs));
        while (bench.now_ps < target) bench.step();
        round.last = fill_mss ? bench.push_order(4, 5, 96) : bench.push_order(4, 3, 32);
        rounds.push_back(round);
        if (!await_outcome(bench, log, round.last, 50)) break;
    }
    quiet(bench, 30);

    // Orders past the deadline go into a later segment, early ones into the first
    unsigned same = 0, next = 0;
    for (auto& round : rounds) {
        const SeenFrame* first = log.sent(round.first);
        const SeenFrame* last = log.sent(round.last);
        if (!first || !last) {
            Report::get().fail("offset %d: orders not sent", round.offset);
            continue;
        }
        u64 deadline = bench.orders[round.first].last_ps + engine_ps(cutoff);
        const OrderRecord& order = bench.orders[round.last];
        double margin_ns = (double(deadline) - double(order.last_ps)) / 1000.0;
        bool together = first == last;
        together ? same++ : next++;
        TB_CHECK(margin_ns >= 0 || !together, "offset %d: order's last beat %.2f ns after the deadline, yet in the batch",
                 round.offset, -margin_ns);
        TB_CHECK(margin_ns < 100 || together, "offset %d: order's last beat %.2f ns before the deadline, yet not in the "
                 "batch", round.offset, margin_ns);
        TB_CHECK(first->start_ps <= deadline + 100000, "offset %d: batch started %.2f ns after its deadline",
                 round.offset, (double(first->start_ps) - double(deadline)) / 1000.0);
        TB_CHECK(first->payload <= settings.mss, "offset %d: segment of %zu bytes at MSS %u", round.offset,
                 first->payload, settings.mss);
        if (bench.options.verbose || round.offset % 4 == 0)
            Report::get().note("offset %d: last beat %.2f ns before the deadline, %s, batch started %.2f ns before it",
                               round.offset, margin_ns, together ? "in the batch" : "in the next segment",
                               (double(deadline) - double(first->start_ps)) / 1000.0);
    }
    Report::get().note("%u rounds closed with the last order inside the batch, %u with it in the next", same, next);
    TB_CHECK(same > 0 && next > 0, "the sweep never put the last order on %s side of the deadline",
             same ? "the late" : "the early");
    TB_CHECK(log.aborted == 0, "%u frames aborted with the window open", log.aborted);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

void test_early_timer_mss(Bench& bench) { deadline_sweep(bench, true); }
void test_early_after_latch(Bench& bench) { deadline_sweep(bench, false); }

// A flush around the early start of a batch
void test_early_flush(Bench& bench) {
    const u32 cutoff = 2000;
    setup_common(bench, 1, 4);
    SessionSettings settings;
    settings.cutoff = cutoff;
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);
    unsigned rounds = 0;
    for (int offset = -16; offset <= 4; offset++) {
        quiet(bench);
        size_t first = bench.push_order(1, 0, 64);
        bench.run_until([&] { return bench.orders[first].accepted; }, 5, "the first order");
        u64 deadline = bench.orders[first].last_ps + engine_ps(cutoff);
        size_t second = bench.push_order(2, 3, 32);
        u64 target = u64(i64(deadline) + i64(offset - 2) * i64(kCorePeriodPs));
        while (bench.now_ps < target) bench.step();
        size_t flush = bench.push_flush(0);
        if (!await_outcome(bench, log, second, 50)) break;
        quiet(bench);
        rounds++;
        const SeenFrame* frame = log.sent(first);
        if (!frame) {
            Report::get().fail("offset %d: first order not sent", offset);
            continue;
        }
        Report::get().note("offset %d: flush accepted %.2f ns before the deadline, batch of %zu orders started "
                           "%.2f ns before it",
                           offset, (double(deadline) - double(bench.orders[flush].last_ps)) / 1000.0,
                           frame->orders.size(), (double(deadline) - double(frame->start_ps)) / 1000.0);
        TB_CHECK(log.sent(second) == frame, "offset %d: second order left in another segment", offset);
    }
    Report::get().note("%u rounds, %zu frames, %u aborted", rounds, log.frames.size(), log.aborted);
    TB_CHECK(log.aborted == 0, "%u frames aborted with the window open", log.aborted);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

// Cutoff at both ends of its range
void test_early_cutoff(Bench& bench, u32 cutoff) {
    setup_common(bench, 1, 4);
    SessionSettings settings;
    settings.cutoff = cutoff;
    if (!bench.open_session(0, settings)) return;
    bench.ingress_gap = 0;
    FrameLog log(bench);
    double cutoff_ns = cutoff;
    const int rounds = cutoff > 1000 ? 1 : 16;
    for (int round = 0; round < rounds; round++) {
        quiet(bench);
        size_t first = bench.push_order(1, 0, 64);
        bench.run_until([&] { return bench.orders[first].accepted; }, 5, "the first order");
        u64 deadline = bench.orders[first].last_ps + engine_ps(cutoff);

        // Orders well inside the cutoff join the batch, one past it does not
        size_t inside = 0, outside = 0;
        if (cutoff > 1000) {
            bench.run_ns(cutoff_ns / 2);
            bench.push_order(2, 3, 32);
            while (bench.now_ps + 200000 < deadline) bench.step();
            inside = bench.push_order(3, 3, 32);
            while (bench.now_ps < deadline + 100000) bench.step();
            outside = bench.push_order(4, 3, 32);
            bench.push_flush(0);
        } else {
            bench.run_ns(double(round) * kCoreNs);
            outside = bench.push_order(2, 3, 32);
        }
        await_outcome(bench, log, outside, cutoff_ns / 1000 + 50);
        await_outcome(bench, log, first, 10);
        const SeenFrame* batch = log.sent(first);
        const SeenFrame* later = log.sent(outside);
        if (!batch || !later) {
            Report::get().fail("round %d: orders not sent", round);
            continue;
        }
        double start_ns = (double(batch->start_ps) - double(bench.orders[first].last_ps)) / 1000.0;
        Report::get().note("round %d: batch of %zu orders started %.2f ns after the first order, cutoff %u ns",
                           round, batch->orders.size(), start_ns, cutoff);
        TB_CHECK(start_ns <= engine_ps(cutoff) / 1000.0 + 100, "round %d: batch started %.2f ns after its first "
                 "order, cutoff %u ns",
                 round, start_ns, cutoff);
        if (inside) TB_CHECK(log.sent(inside) == batch, "round %d: order 200 ns before the deadline missed the batch",
                             round);
        if (bench.orders[outside].last_ps > deadline)
            TB_CHECK(later != batch, "round %d: order after the deadline joined the batch", round);
    }
    quiet(bench, 30);
    TB_CHECK(log.aborted == 0, "%u frames aborted with the window open", log.aborted);
    bench.final_checks();
    check_tshark_counts(bench, log, 0);
}

}  // namespace

const std::vector<TestEntry>& fast_path_tests() {
    static const std::vector<TestEntry> tests = {
        {"measure-latency-off", measure_latency_off},
        {"measure-latency-on", measure_latency_on},
        {"spec-rejects", test_spec_rejects},
        {"spec-rto", test_spec_rto},
        {"spec-abort-retx", test_spec_abort_retx},
        {"spec-jumbo", test_spec_jumbo},
        {"spec-write-blocked", test_spec_write_blocked},
        {"spec-delack", test_spec_delack},
        {"spec-mss88", test_spec_mss88},
        {"spec-burst", test_spec_burst},
        {"early-window", test_early_window},
        {"early-timer-mss", test_early_timer_mss},
        {"early-after-latch", test_early_after_latch},
        {"early-flush", test_early_flush},
        {"early-cutoff-1ns", [](Bench& bench) { test_early_cutoff(bench, 1); }},
        {"early-cutoff-1ms", [](Bench& bench) { test_early_cutoff(bench, 1000000); }},
    };
    return tests;
}
