// Model self-test without the engine
#include "tb_line.h"
#include "tb_model.h"
#include "tb_packet.h"
#include "tb_peer.h"
#include "tb_score.h"
#include "tb_tcp.h"

#include <cstring>
#include <sys/stat.h>

static unsigned passed_tests = 0, failed_tests = 0;

static void finish(const char* name, unsigned failures_before) {
    bool ok = Report::get().failures == failures_before;
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", name);
    std::fflush(stdout);
    if (ok) passed_tests++;
    else failed_tests++;
}

// Check CRC and checksums against known values
static void test_codes() {
    unsigned before = Report::get().failures;
    const char* text = "123456789";
    TB_CHECK(frame_crc((const u8*)text, 9) == 0xCBF43926u, "crc32 of the check string");
    u8 header[20] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                     0xb8, 0x61, 0xc0, 0xa8, 0x00, 0x01, 0xc0, 0xa8, 0x00, 0xc7};
    TB_CHECK(ones_sum(header, 20) == 0xFFFF, "IPv4 header checksum of a known header");
    TcpSegment segment;
    segment.source_ip = 0x0A000001;
    segment.dest_ip = 0x0A000002;
    segment.source_port = 1234;
    segment.dest_port = 80;
    segment.seq = 0xFFFFFFF0u;
    segment.flags = kTcpAck;
    segment.payload = Bytes(33, 0xA5);
    segment.mss_option = 1460;
    Bytes frame = build_tcp_frame(MacAddress::from(1), MacAddress::from(2), segment);
    ParsedFrame parsed = parse_frame(frame);
    TB_CHECK(parsed.kind == ParsedFrame::kTcp && parsed.tcp.tcp_checksum_ok && parsed.tcp.ip_checksum_ok,
             "built TCP frame parses with good checksums");
    TB_CHECK(parsed.tcp.mss_option == 1460 && parsed.tcp.payload.size() == 33, "options and payload survive");
    Bytes bad = build_tcp_frame(MacAddress::from(1), MacAddress::from(2), segment, true);
    TB_CHECK(!parse_frame(bad).tcp.tcp_checksum_ok, "corrupted checksum is caught");
    finish("codes", before);
}

// Check the bucket arithmetic and the decision-time bounds
static void test_buckets(Random& random) {
    unsigned before = Report::get().failures;
    Bucket bucket;
    bucket.write(1099, 1000, 0);
    bucket.tokens = 0;
    bucket.refill(1000000000000ull);
    TB_CHECK((bucket.tokens >> 40) == 999, "one order per second over 1,000 s gives 999 whole tokens");
    bucket.write(10995116277ull, 65535, 0);
    bucket.tokens = 0;
    bucket.refill(100);
    TB_CHECK((bucket.tokens >> 40) == 0 && bucket.tokens > (kTokenOne - 100), "10^7 per second refills just under one token in 100 ns");
    bucket.refill(u64(1) << 60);
    TB_CHECK(bucket.tokens == (u64(65535) << 40) + 4 * 10995116277ull, "refill caps at the burst plus 4 ns of rate");
    bucket.refill(u64(1) << 59);
    TB_CHECK(bucket.stamp == (u64(1) << 59), "a backward time base moves the stamp back");

    // Random decisions inside their windows stay inside the bounds
    for (int round = 0; round < 200; round++) {
        u64 rate = random.range(1, (u64(1) << 34) - 1) >> random.range(0, 30);
        u32 burst = u32(random.range(1, 64));
        Bucket exact;
        BucketBounds bounds;
        u64 now = random.range(0, 1000000);
        u64 write_time = now + random.range(0, 10);
        exact.write(rate, burst, write_time);
        bounds.write(rate, burst, now, now + 10);
        for (int step = 0; step < 300; step++) {
            now += random.range(0, 400);
            u64 actual = now + random.range(0, 30);
            exact.refill(actual);
            i128 low = bounds.lowest(now), high = bounds.highest(now + 30);
            if (i128(exact.tokens) < low || i128(exact.tokens) > high) {
                Report::get().fail("bucket bounds miss the exact value (rate %llu burst %u step %d)",
                                   (unsigned long long)rate, burst, step);
                round = 1000;
                break;
            }
            bool charge = exact.has_token() && random.chance(0.9);
            if (charge) exact.charge();
            bounds.decided(charge, true, true, now, now + 30);
            now = actual;
        }
    }
    finish("buckets", before);
}

// Loopback a small client against the peer through the 25GMII models
static void test_loopback(Random& random, const std::string& out, bool faults) {
    unsigned before = Report::get().failures;
    PeerConfig config;
    config.venue_ips = {0x0A010101};
    config.engine_ip = 0x0A000001;
    config.tcp.split_segments = 100;
    config.tcp.rto_ps = 60000000;
    config.profile.length[16] = 48;
    config.profile.length[17] = 64;
    config.profile.length[18] = 40;
    config.profile.length[24] = 32;
    config.profile.length[25] = 32;
    config.profile.length[26] = 56;
    config.iss_base = 0xFFFFF000u;
    config.random_iss = false;
    Peer peer(config, &random);
    peer.session_of_port = [](u16 port) { return int(port) - 40000; };

    TcpConfig client_config;
    client_config.mss = 1460;
    client_config.wscale = 2;
    client_config.rto_ps = 30000000;
    client_config.iss = 0xFFFFFF00u;
    TcpEndpoint client(client_config, &random);
    client.local_ip = config.engine_ip;
    client.remote_ip = 0x0A010101;
    client.local_port = 40000;
    client.remote_port = 9000;

    XgmiiEncoder engine_tx, peer_tx;
    XgmiiDecoder line_to_peer, line_to_engine;
    line_to_engine.lane0_only = false;
    FaultInjector to_peer(0, &random), to_engine(1, &random);
    auto session_of = [](const TcpSegment& s) { return int(s.source_port == 9000 ? s.dest_port : s.source_port) - 40000; };
    to_peer.session_of = session_of;
    to_engine.session_of = session_of;
    if (faults) {
        to_peer.plan.enabled = true;
        to_peer.plan.drop = 0.03;
        to_peer.plan.duplicate = 0.02;
        to_peer.plan.reorder = 0.02;
        to_peer.plan.corrupt_checksum = 0.01;
        to_peer.plan.corrupt_fcs = 0.01;
        to_engine.plan = to_peer.plan;
    }

    TransmitMonitor monitor;
    monitor.session_of_port = [](u16 port) { return int(port) - 40000; };
    PcapWriter capture, aborted_capture;
    mkdir(out.c_str(), 0755);
    std::string name = faults ? "selftest_faults" : "selftest_clean";
    capture.open(out + "/" + name + ".pcap");
    aborted_capture.open(out + "/" + name + ".aborted.pcap");

    // Orders from the client
    std::vector<Bytes> sent;
    u64 serial = 1;
    auto make_order = [&]() {
        u16 length = u16(8 * random.range(4, 32));
        Bytes message(length);
        put16le(&message[0], length);
        message[2] = u8(random.range(0, 11));
        message[3] = 0;
        put32le(&message[4], 0);
        put64le(&message[8], (serial++ << 14) | random.range(0, 16383));
        for (size_t i = 16; i < length; i++) message[i] = u8(random.next());
        return message;
    };

    u64 now = 0;
    u64 cycle = 0;
    client.connect(now);
    unsigned orders = 0;
    unsigned aborts_sent = 0;
    const unsigned total_orders = 400;
    for (; cycle < 4000000; cycle++) {
        now += kMacPeriodPs;
        if (client.state == TcpEndpoint::kEstablished && orders < total_orders && random.chance(0.02)) {
            Bytes message = make_order();
            sent.push_back(message);
            client.send(message);
            orders++;
        }
        client.poll(now);

        // Client frames, sometimes preceded by an aborted copy
        while (!client.output.empty()) {
            Bytes frame = build_tcp_frame(config.mac, config.engine_mac, client.output.front());
            bool data = !client.output.front().payload.empty();
            client.output.pop_front();
            if (data && random.chance(0.05)) {
                Bytes poisoned = frame;
                append_fcs(poisoned, true);
                engine_tx.push(poisoned, 0, 12);
                aborts_sent++;
            }
            append_fcs(frame);
            engine_tx.push(frame, 0, 12 + unsigned(random.range(0, 8)));
        }
        u64 data;
        u8 control;
        engine_tx.next(data, control, now);
        line_to_peer.feed(data, control, now, cycle);
        while (!line_to_peer.frames.empty()) {
            LineFrame frame = line_to_peer.frames.front();
            line_to_peer.frames.pop_front();
            Bytes body;
            bool aborted = false;
            bool good = monitor.take(frame, now, body, aborted);
            if (aborted) {
                aborted_capture.write(frame.bytes, frame.start_ps);
                continue;
            }
            if (!good) continue;
            capture.write(frame.bytes, frame.start_ps);
            std::vector<Bytes> delivered;
            to_peer.process(frame.bytes, now, delivered);
            for (auto& item : delivered) {
                if (frame_crc(item.data(), item.size() - 4) != get32le(&item[item.size() - 4])) continue;
                peer.receive(Bytes(item.begin(), item.end() - 4), now);
            }
        }
        std::vector<Bytes> released;
        to_peer.poll(now, released);
        for (auto& item : released) peer.receive(Bytes(item.begin(), item.end() - 4), now);

        // Peer frames
        peer.poll(now);
        while (!peer.frames_out.empty()) {
            Bytes frame = peer.frames_out.front();
            peer.frames_out.pop_front();
            append_fcs(frame);
            capture.write(frame, now);
            std::vector<Bytes> delivered;
            to_engine.process(frame, now, delivered);
            for (auto& item : delivered) peer_tx.push(item, random.chance(0.5) ? 4 : 0, 12 + unsigned(random.range(0, 6)));
        }
        released.clear();
        to_engine.poll(now, released);
        for (auto& item : released) peer_tx.push(item, 0, 12);
        peer_tx.next(data, control, now);
        line_to_engine.feed(data, control, now, cycle);
        while (!line_to_engine.frames.empty()) {
            LineFrame frame = line_to_engine.frames.front();
            line_to_engine.frames.pop_front();
            if (frame_crc(frame.bytes.data(), frame.bytes.size() - 4) != get32le(&frame.bytes[frame.bytes.size() - 4]))
                continue;
            ParsedFrame parsed = parse_frame(Bytes(frame.bytes.begin(), frame.bytes.end() - 4));
            if (parsed.kind == ParsedFrame::kTcp && parsed.tcp.tcp_checksum_ok) client.receive(parsed.tcp, now);
        }

        // Stop once everything is delivered and answered
        Peer::Connection* connection = peer.current(0);
        if (orders == total_orders && connection && connection->host_messages.size() == total_orders &&
            client.in_flight() == 0 && connection->tcp->in_flight() == 0 && engine_tx.idle() && peer_tx.idle())
            break;
    }
    capture.close();
    aborted_capture.close();
    std::printf("  loopback %s: %llu MAC cycles, %u client retransmissions, %u peer retransmissions, %zu faults\n",
                faults ? "with faults" : "clean", (unsigned long long)cycle, client.retransmissions,
                peer.current(0) ? peer.current(0)->tcp->retransmissions : 0,
                to_peer.records.size() + to_engine.records.size());

    // Streams both ways
    Peer::Connection* connection = peer.current(0);
    TB_CHECK(connection != nullptr, "peer accepted the connection");
    if (connection) {
        TB_CHECK(connection->host_messages == sent, "peer received %zu of %zu messages in order",
                 connection->host_messages.size(), sent.size());
        Bytes expected;
        for (auto& message : connection->venue_messages) expected.insert(expected.end(), message.begin(), message.end());
        TB_CHECK(client.stream == expected, "client received the venue stream (%zu of %zu bytes)", client.stream.size(),
                 expected.size());
        TB_CHECK(connection->tcp->mismatched_bytes == 0 && client.mismatched_bytes == 0, "resent bytes equal originals");
    }
    TB_CHECK(line_to_peer.violations == 0, "lane 0 decoding: %s", line_to_peer.last_violation.c_str());
    TB_CHECK(line_to_engine.violations == 0, "lane 0 and 4 decoding: %s", line_to_engine.last_violation.c_str());
    TB_CHECK(monitor.aborted == aborts_sent, "aborted frames counted (%u of %u)", monitor.aborted, aborts_sent);

    // Capture checks
    std::vector<TsharkRow> rows;
    std::string error;
    if (!run_tshark(capture.path, rows, error)) {
        Report::get().fail("tshark: %s", error.c_str());
    } else {
        unsigned bad = 0, fcs_bad = 0;
        for (auto& row : rows) {
            if (row.ip_status == 0 || row.tcp_status == 0) bad++;
            if (row.fcs_status == 0) fcs_bad++;
        }
        TB_CHECK(bad == 0 && fcs_bad == 0, "tshark found %u checksum and %u FCS errors in %zu frames", bad, fcs_bad,
                 rows.size());
        std::vector<FaultRecord> faults_seen = to_peer.records;
        faults_seen.insert(faults_seen.end(), to_engine.records.begin(), to_engine.records.end());
        // Segments the receivers dropped out of order are losses too
        RetransmissionAudit audit = audit_retransmissions(
            rows, config.engine_ip, [](unsigned port) { return int(port) - 40000; }, faults_seen, true);
        std::printf("  tshark: %zu frames, %u retransmissions flagged, %u unexplained, %u of %u losses covered\n",
                    rows.size(), audit.flagged, audit.unexplained, audit.losses_covered, audit.losses);
        if (!faults) TB_CHECK(audit.flagged == 0, "no retransmission without faults");
        TB_CHECK(audit.unexplained == 0, "every retransmission follows a fault");
        TB_CHECK(audit.losses_covered == audit.losses, "every loss is retransmitted");
    }
    std::vector<TsharkRow> aborted_rows;
    if (aborts_sent && run_tshark(aborted_capture.path, aborted_rows, error)) {
        unsigned fcs_bad = 0;
        for (auto& row : aborted_rows) fcs_bad += row.fcs_status == 0;
        TB_CHECK(fcs_bad == aborted_rows.size() && aborted_rows.size() == aborts_sent,
                 "tshark sees %u bad FCS in %zu aborted frames", fcs_bad, aborted_rows.size());
    }
    finish(faults ? "loopback-faults" : "loopback", before);
}

int main(int argc, char** argv) {
    std::string out = ".";
    u64 seed = 1;
    for (int i = 1; i < argc; i++) {
        if (!std::strcmp(argv[i], "--out") && i + 1 < argc) out = argv[++i];
        else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    }
    Random random(seed);
    std::printf("selftest: seed %llu, captures in %s\n", (unsigned long long)seed, out.c_str());
    test_codes();
    test_buckets(random);
    test_loopback(random, out, false);
    test_loopback(random, out, true);
    std::printf("selftest: %u passed, %u failed\n", passed_tests, failed_tests);
    return failed_tests ? 1 : 0;
}
