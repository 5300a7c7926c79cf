// Top-level bench around bk_toe
#include "tb_bench.h"

#include "Vbk_toe.h"
#include "verilated.h"

#include <sys/stat.h>

struct Stall {
    std::string what;
};

Bench::Bench(const Options& bench_options) : options(bench_options), random(bench_options.seed) {
    context = std::make_unique<VerilatedContext>();
    context->randReset(2);
    context->randSeed(int(options.seed & 0x7FFFFFFF));
    context->fatalOnError(false);
    context->errorLimit(1000000);
    top = std::make_unique<Vbk_toe>(context.get(), "bk_toe");

    // Peer and line
    PeerConfig config;
    config.mac = MacAddress::from(kGatewayMac);
    config.engine_mac = MacAddress::from(kEngineMac);
    config.engine_ip = kEngineIp;
    for (int i = 0; i < 4; i++) config.venue_ips.push_back(venue_ip(i));
    config.tcp.mss = 1460;
    config.tcp.wscale = 7;
    config.tcp.rto_ps = 300000000;
    config.tcp.delack_ps = 10000000;
    config.tcp.split_segments = 0;
    config.profile.length[16] = 48;
    config.profile.length[17] = 64;
    config.profile.length[18] = 40;
    config.profile.length[24] = 32;
    config.profile.length[25] = 32;
    config.profile.length[26] = 56;
    peer = std::make_unique<Peer>(config, &random);
    peer->session_of_port = [this](u16 port) { return session_of_port(port); };
    auto session_of = [this](const TcpSegment& segment) {
        return session_of_port(segment.source_ip == kEngineIp ? segment.source_port : segment.dest_port);
    };
    to_peer.session_of = session_of;
    to_engine.session_of = session_of;
    monitor.session_of_port = [this](u16 port) { return session_of_port(port); };
    phy_rx.lane0_only = true;
    // Sample the last byte with the terminate, or one beat earlier for a terminate in lane 0
    phy_tx.on_terminate = [this](u64 time_ps, int lane) {
        if (receive_in_flight.empty()) return;
        Bytes frame = receive_in_flight.front();
        receive_in_flight.pop_front();
        receive_last_byte_ps = lane == 0 ? time_ps : time_ps + kMacPeriodPs;
        if (on_engine_receive) on_engine_receive(frame, time_ps + kMacPeriodPs);
    };

    // Captures of both directions
    mkdir(options.out.c_str(), 0755);
    capture.open(options.out + "/" + options.test + ".pcap");
    aborted_capture.open(options.out + "/" + options.test + ".aborted.pcap");

    // Inputs idle
    top->clk = 0;
    top->mac_clk = 0;
    top->rst_n = 1;
    top->mac_rst_n = 1;
    top->s_ord_tvalid = 0;
    top->m_rsp_tready = 0;
    top->s_axil_awvalid = 0;
    top->s_axil_wvalid = 0;
    top->s_axil_bready = 0;
    top->s_axil_arvalid = 0;
    top->s_axil_rready = 0;
    top->xgmii_rxd = 0x0707070707070707ull;
    top->xgmii_rxc = 0xFF;
    top->eval();
    next_core_ps_ = 870;
    next_mac_ps_ = 1280;
}

Bench::~Bench() {
    capture.close();
    aborted_capture.close();
    if (top) top->final();
}

void Bench::step() {
    if (!core_high_ && next_core_ps_ < core_hold_until_ps) next_core_ps_ = core_hold_until_ps;
    bool core_next = next_core_ps_ <= next_mac_ps_;
    now_ps = core_next ? next_core_ps_ : next_mac_ps_;
    context->time(now_ps);
    if (core_next) {
        if (!core_high_) {
            core_rise();
            core_high_ = true;
            next_core_ps_ += 870;
        } else {
            top->clk = 0;
            top->eval();
            core_high_ = false;
            next_core_ps_ += 869;
            // Release reset away from the rising edge
            if (core_reset_left_ == 1) {
                core_reset_left_ = 0;
                top->rst_n = 1;
                top->eval();
                core_release_cycle = core_cycle + 1;
                if (on_core_release) on_core_release();
            }
        }
    } else {
        if (!mac_high_) {
            mac_rise();
            mac_high_ = true;
        } else {
            top->mac_clk = 0;
            top->eval();
            mac_high_ = false;
            if (mac_reset_left_ == 1) {
                mac_reset_left_ = 0;
                top->mac_rst_n = 1;
                top->eval();
                mac_release_cycle = mac_cycle + 1;
                mac_release_ps = now_ps;
                if (on_mac_release) on_mac_release();
            }
        }
        next_mac_ps_ += 1280;
    }
    if (unsigned(context->errorCount()) != sva_errors) {
        sva_errors = unsigned(context->errorCount());
        Report::get().fail("assertion or $error in the design at %llu ps", (unsigned long long)now_ps);
        if (sva_errors >= options.assertion_limit) throw Stall{std::to_string(sva_errors) + " assertion failures"};
    }
    if (context->gotFinish()) throw Stall{"design called $finish or $fatal"};
    if (core_cycle > watchdog_cycles) throw Stall{"watchdog: cycle limit reached"};
}

bool Bench::run_until(const std::function<bool()>& done, double timeout_us, const char* what) {
    u64 limit = now_ps + u64(timeout_us * 1e6);
    while (!done()) {
        if (now_ps > limit) {
            Report::get().fail("timeout after %.1f us waiting for %s", timeout_us, what);
            return false;
        }
        step();
    }
    return true;
}

void Bench::run_ns(double ns) {
    u64 limit = now_ps + u64(ns * 1000);
    while (now_ps < limit) step();
}

void Bench::core_reset(unsigned cycles) {
    core_reset_start_ = core_cycle;
    top->rst_n = 0;
    top->eval();
    core_reset_left_ = cycles + 1;

    // Drop what the reset takes away
    if (ingress_active_) {
        orders[ingress_.front()].lost_allowed = true;
        ingress_.pop_front();
        ingress_active_ = false;
    }
    ingress_valid_ = false;
    for (auto& order : orders)
        if (order.accepted && order.reject < 0 && !order.stream_copies) order.lost_allowed = true;
    for (auto& item : writes_) item->lost = true, item->done = true;
    for (auto& item : writes_waiting_) item->lost = true, item->done = true;
    for (auto& item : reads_) item->lost = true, item->done = true;
    for (auto& item : reads_waiting_) item->lost = true, item->done = true;
    writes_.clear();
    writes_waiting_.clear();
    reads_.clear();
    reads_waiting_.clear();
    response_buffer_.clear();
    response_kind_ = -1;
    for (auto& connection : peer->connections) {
        connection->aborted = true;
        connection->tcp->state = TcpEndpoint::kClosed;
    }
    FaultRecord record;
    record.direction = 1;
    record.session = -1;
    record.time_ps = now_ps;
    record.kind = "core reset";
    extra_faults.push_back(record);
    record.direction = 0;
    extra_faults.push_back(record);
    for (int s = 0; s < 64; s++) settings[s] = SessionSettings();
    for (auto& user : users) user = UserEntry();
    profiles = ProfileModel();
    bucket_writes.push_back({0xFFFFFFFFu, 0, 0, 0, 0, orders.size(), backward_loads});
    for (u32 session = 0; session < 64; session++)
        bucket_writes.push_back({0x10000u | session, 0, 0, 0, 0, orders.size(), backward_loads});
    epoch++;
}

void Bench::mac_reset(unsigned cycles) {
    // The reset flushes frames waiting between the domains, so any stream may show a hole until the resend
    phy_rx.cut_allowed = true;
    for (auto& entry : monitor.sessions) entry.second.hole_allowed = true;
    top->mac_rst_n = 0;
    top->eval();
    mac_reset_left_ = cycles + 1;
    FaultRecord record;
    record.session = -1;
    record.time_ps = now_ps;
    record.kind = "mac reset";
    record.direction = 0;
    extra_faults.push_back(record);
    record.direction = 1;
    extra_faults.push_back(record);
}

bool Bench::startup() {
    // Clock the design a few times out of reset first, unobserved and with the
    // checkers off, so that the reset below falls on every reset net. From a
    // random start a reset net can already sit at 0, and then no falling edge
    // reaches its flops before the first clock edge, although in silicon they
    // are held at once.
    Verilated::assertOn(false);
    for (int edge = 0; edge < 4; edge++) {
        top->clk = 1;
        top->mac_clk = 1;
        top->eval();
        top->clk = 0;
        top->mac_clk = 0;
        top->eval();
    }
    core_reset_start_ = core_cycle;
    top->rst_n = 0;
    top->mac_rst_n = 0;
    top->eval();
    Verilated::assertOn(true);
    core_reset_left_ = 20;
    mac_reset_left_ = 20;
    bool ok = run_until([this] { return core_reset_left_ == 0 && mac_reset_left_ == 0; }, 5, "reset release");
    timebase.load(0, core_release_cycle, core_release_cycle + 16);
    run_ns(100);
    u8 response = 0;
    u32 id = read(0x0000, &response);
    if (id != 0x424B0100u || response != 0) {
        Report::get().fail("ID reads %08x with response %u after reset", id, response);
        return false;
    }
    started = true;
    return ok;
}

std::vector<Beat> Bench::beats_of(const Bytes& bytes) {
    std::vector<Beat> beats;
    for (size_t offset = 0; offset < bytes.size() || beats.empty(); offset += 32) {
        Beat beat;
        size_t count = std::min<size_t>(32, bytes.size() - offset);
        for (size_t i = 0; i < count; i++) beat.data[i] = bytes[offset + i];
        beat.keep = count == 32 ? 0xFFFFFFFFu : ((1u << count) - 1);
        beat.last = offset + 32 >= bytes.size();
        beats.push_back(beat);
    }
    return beats;
}

Bytes Bench::make_message(u8 type, u16 length, u64 coid) {
    Bytes message(length < 16 ? 16 : length);
    put16le(&message[0], length);
    message[2] = type;
    message[3] = u8(random.next());
    put32le(&message[4], u32(random.next()));
    put64le(&message[8], coid);
    for (size_t i = 16; i < message.size(); i++) message[i] = u8(random.next());
    return message;
}

size_t Bench::push_message(const std::vector<Beat>& beats, int kind, int dest, const Bytes& bytes, bool malformed,
                           bool readable) {
    OrderRecord record;
    record.index = orders.size();
    record.kind = kind;
    record.dest = dest;
    record.bytes = bytes;
    record.malformed = malformed;
    record.readable = readable;
    if (bytes.size() >= 16 && readable) {
        record.coid = get64le(&bytes[8]);
        record.user = u16(record.coid & 0x3FFF);
        record.type = bytes[2];
    }
    record.session = kind == 0 ? users[record.user].session : dest;
    record.user_entry = users[record.user];
    int profile = kind == 0 ? users[record.user].profile : int(settings[dest & 63].receive_profile);
    record.profile_length = profiles.length(profile, record.type & 31);
    if (queue_may_fill[record.session & 63]) record.allowed.insert(4);
    record.backward = backward_loads;
    record.offer_cycle = core_cycle;
    orders.push_back(record);
    beats_[record.index] = beats;
    ingress_.push_back(record.index);
    if (readable && record.coid) order_of_coid[record.coid] = record.index;
    return record.index;
}

size_t Bench::push_order(u16 user, u8 type, u16 length, u64* coid_out) {
    u64 coid = next_coid(user);
    if (coid_out) *coid_out = coid;
    Bytes message = make_message(type, length, coid);
    return push_message(beats_of(message), 0, 0, message, false, true);
}

size_t Bench::push_session_message(int session, u8 type, u16 length) {
    Bytes message = make_message(type, length, next_coid(0));
    return push_message(beats_of(message), 1, session, message, false, true);
}

size_t Bench::push_flush(int session) {
    std::vector<Beat> beats(1);
    beats[0].keep = 0xFFFFFFFFu;
    beats[0].last = true;
    return push_message(beats, 2, session, Bytes(), false, false);
}

void Bench::drive_core() {
    // Order ingress, tvalid held until the transfer
    if (!ingress_active_ && !ingress_.empty() && !core_in_reset()) {
        ingress_active_ = true;
        ingress_beat_ = 0;
        ingress_valid_ = false;
    }
    if (ingress_active_ && !ingress_valid_ && !core_in_reset()) ingress_valid_ = !random.chance(ingress_gap);
    top->s_ord_tvalid = ingress_valid_;
    if (ingress_active_) {
        const Beat& beat = beats_[ingress_.front()][ingress_beat_];
        for (int word = 0; word < 8; word++) top->s_ord_tdata[word] = get32le(beat.data + 4 * word);
        top->s_ord_tkeep = beat.keep;
        top->s_ord_tlast = beat.last;
        top->s_ord_tuser = u8(orders[ingress_.front()].kind & 3);
        top->s_ord_tdest = u8(orders[ingress_.front()].dest & 63);
    }

    // Response backpressure
    rsp_ready_ = !random.chance(response_backpressure);
    top->m_rsp_tready = rsp_ready_;

    // Write address and data channels run apart
    top->s_axil_awvalid = 0;
    for (auto& item : writes_) {
        if (item->address_done) continue;
        if (item->address_delay > 0 && !top->s_axil_awvalid) {
            item->address_delay--;
        } else {
            top->s_axil_awvalid = 1;
            top->s_axil_awaddr = item->address;
        }
        break;
    }
    top->s_axil_wvalid = 0;
    for (auto& item : writes_) {
        if (item->data_done) continue;
        if (item->data_delay > 0) {
            item->data_delay--;
        } else {
            top->s_axil_wvalid = 1;
            top->s_axil_wdata = item->data;
            top->s_axil_wstrb = item->strobe;
        }
        break;
    }
    bready_ = !random.chance(axil_delay_probability);
    top->s_axil_bready = bready_;
    top->s_axil_arvalid = 0;
    for (auto& item : reads_) {
        if (item->address_done) continue;
        if (item->delay > 0) {
            item->delay--;
        } else {
            top->s_axil_arvalid = 1;
            top->s_axil_araddr = item->address;
        }
        break;
    }
    rready_ = !random.chance(axil_delay_probability);
    top->s_axil_rready = rready_;
}

void Bench::core_rise() {
    // Sample the handshakes before the edge
    bool in_reset = top->rst_n == 0;
    if (in_reset && (top->s_ord_tready || top->s_axil_awready || top->s_axil_wready || top->s_axil_arready ||
                     top->m_rsp_tvalid)) {
        static unsigned reported = 0;
        if (reported++ < 3)
            Report::get().fail("rst_n low at core cycle %llu (%llu cycles into the reset): tready %d awready %d "
                               "wready %d arready %d rsp tvalid %d",
                               (unsigned long long)core_cycle, (unsigned long long)(core_cycle - core_reset_start_),
                               top->s_ord_tready, top->s_axil_awready, top->s_axil_wready, top->s_axil_arready,
                               top->m_rsp_tvalid);
    }
    bool ingress_transfer = top->s_ord_tvalid && top->s_ord_tready && !in_reset;
    bool response_transfer = top->m_rsp_tvalid && top->m_rsp_tready && !in_reset;
    bool aw_transfer = top->s_axil_awvalid && top->s_axil_awready && !in_reset;
    bool w_transfer = top->s_axil_wvalid && top->s_axil_wready && !in_reset;
    bool b_transfer = top->s_axil_bvalid && top->s_axil_bready && !in_reset;
    bool ar_transfer = top->s_axil_arvalid && top->s_axil_arready && !in_reset;
    bool r_transfer = top->s_axil_rvalid && top->s_axil_rready && !in_reset;
    Beat response_beat;
    int response_kind = top->m_rsp_tuser, response_dest = top->m_rsp_tdest;
    if (response_transfer) {
        for (int word = 0; word < 8; word++) put32le(response_beat.data + 4 * word, top->m_rsp_tdata[word]);
        response_beat.keep = top->m_rsp_tkeep;
        response_beat.last = top->m_rsp_tlast;
    }
    u8 bresp = top->s_axil_bresp;
    u8 rresp = top->s_axil_rresp;
    u32 rdata = top->s_axil_rdata;
    if (top->irq != irq_level) {
        irq_level = top->irq;
        irq_changes++;
    }

    top->clk = 1;
    top->eval();
    core_cycle++;
    if (core_reset_left_ > 1) core_reset_left_--;

    // Ingress beat accepted
    if (ingress_transfer && ingress_active_) {
        OrderRecord& record = orders[ingress_.front()];
        if (ingress_beat_ == 0) {
            record.first_cycle = core_cycle;
            record.first_ps = now_ps;
        }
        bool last = beats_[record.index][ingress_beat_].last;
        ingress_valid_ = false;
        ingress_beat_++;
        if (last) {
            record.last_cycle = core_cycle;
            record.last_ps = now_ps;
            record.accepted = true;
            beats_.erase(record.index);
            ingress_.pop_front();
            ingress_active_ = false;
            if (on_order_accepted) on_order_accepted(record.index);
        }
    }

    // Response beat
    if (response_transfer) {
        if (response_kind_ >= 0 && (response_kind != response_kind_ || response_dest != response_dest_))
            Report::get().fail("response tuser or tdest changed inside a message");
        response_kind_ = response_kind;
        response_dest_ = response_dest;
        u32 keep = response_beat.keep;
        bool contiguous = (keep & (keep + 1)) == 0 && keep != 0;
        if (!contiguous || (!response_beat.last && keep != 0xFFFFFFFFu))
            Report::get().fail("response tkeep %08x is not a run from byte 0", keep);
        for (int i = 0; i < 32; i++)
            if ((keep >> i) & 1) response_buffer_.push_back(response_beat.data[i]);
        if (response_beat.last) {
            ResponseRecord record{response_kind_, response_dest_, response_buffer_, now_ps};
            response_buffer_.clear();
            response_kind_ = -1;
            responses.push_back(record);
            handle_response(record);
            if (on_response) on_response(record);
        }
    }

    // Register channels
    if (aw_transfer) {
        for (auto& item : writes_)
            if (!item->address_done) { item->address_done = true; break; }
    }
    if (w_transfer) {
        for (auto& item : writes_)
            if (!item->data_done) { item->data_done = true; break; }
    }
    while (!writes_.empty() && writes_.front()->address_done && writes_.front()->data_done) {
        writes_.front()->accept_cycle = core_cycle;
        writes_waiting_.push_back(writes_.front());
        last_write_accept_cycle = writes_.front()->accept_cycle;
        writes_.pop_front();
    }
    if (b_transfer) {
        if (writes_waiting_.empty()) {
            Report::get().fail("write response with no write outstanding");
        } else {
            auto item = writes_waiting_.front();
            writes_waiting_.pop_front();
            item->response = bresp;
            item->response_cycle = core_cycle;
            item->done = true;
            last_write_response_cycle = core_cycle;
        }
    }
    if (ar_transfer) {
        for (auto& item : reads_)
            if (!item->address_done) { item->address_done = true; break; }
        while (!reads_.empty() && reads_.front()->address_done) {
            reads_waiting_.push_back(reads_.front());
            reads_.pop_front();
        }
    }
    if (r_transfer) {
        if (reads_waiting_.empty()) {
            Report::get().fail("read response with no read outstanding");
        } else {
            auto item = reads_waiting_.front();
            reads_waiting_.pop_front();
            item->data = rdata;
            item->response = rresp;
            item->response_cycle = core_cycle;
            item->done = true;
        }
    }

    drive_core();
    top->eval();
}

void Bench::mac_rise() {
    // Sample what the engine launched on the previous edge
    u64 data = top->xgmii_txd;
    u8 control = top->xgmii_txc;
    top->mac_clk = 1;
    top->eval();
    mac_cycle++;
    if (mac_reset_left_ > 1) mac_reset_left_--;
    u64 launch_ps = now_ps - kMacPeriodPs;
    if (options.verbose && trace_line_ > 0 && !mac_in_reset()) {
        trace_line_--;
        std::printf("  mac %llu txd %016llx txc %02x\n", (unsigned long long)mac_cycle, (unsigned long long)data, control);
    }
    phy_rx.feed(data, control, launch_ps, mac_cycle);
    if (!mac_in_reset() && mac_cycle > mac_release_cycle + 2) phy_rx.cut_allowed = false;
    while (!phy_rx.cut.empty()) {
        monitor.take_cut(phy_rx.cut.front());
        phy_rx.cut.pop_front();
    }

    // Engine frames to the peer
    while (!phy_rx.frames.empty()) {
        LineFrame frame = phy_rx.frames.front();
        phy_rx.frames.pop_front();
        if (on_engine_frame) on_engine_frame(frame);
        if (options.verbose) trace_frame("engine", frame.bytes, frame.start_ps);
        Bytes body;
        bool aborted = false;
        bool good = monitor.take(frame, now_ps, body, aborted);
        if (aborted) aborted_capture.write(frame.bytes, frame.start_ps);
        if (!good) continue;
        capture.write(frame.bytes, frame.start_ps);
        ParsedFrame parsed = parse_frame(body);
        if (parsed.kind == ParsedFrame::kTcp && (parsed.tcp.flags & kTcpSyn)) {
            int session = session_of_port(parsed.tcp.source_port);
            if (session >= 0) {
                monitor.peer_mss[session] = peer->config.tcp.mss;
                int shift = int(settings[session].wscale);
                TB_CHECK(parsed.tcp.wscale_option == shift || (shift == 0 && parsed.tcp.wscale_option < 0),
                         "session %d SYN offers window scale %d, TCP setting %d", session, parsed.tcp.wscale_option,
                         shift);
                TB_CHECK(parsed.tcp.mss_option > 0, "session %d SYN has no MSS option", session);
            }
        }
        std::vector<Bytes> delivered;
        to_peer.process(frame.bytes, now_ps, delivered);
        for (auto& item : delivered)
            if (frame_crc(item.data(), item.size() - 4) == get32le(&item[item.size() - 4]))
                peer->receive(Bytes(item.begin(), item.end() - 4), now_ps);
    }
    std::vector<Bytes> released;
    to_peer.poll(now_ps, released);
    for (auto& item : released) peer->receive(Bytes(item.begin(), item.end() - 4), now_ps);

    // Peer frames to the engine
    peer->poll(now_ps);
    while (!peer->frames_out.empty()) {
        Bytes frame = peer->frames_out.front();
        peer->frames_out.pop_front();
        append_fcs(frame);
        if (options.verbose) trace_frame("peer  ", frame, now_ps);
        capture.write(frame, now_ps);
        std::vector<Bytes> delivered;
        to_engine.process(frame, now_ps, delivered);
        for (auto& item : delivered) {
            phy_tx.push(item, random.chance(lane4_probability) ? 4 : 0, 12 + unsigned(random.range(0, 4)));
            receive_in_flight.push_back(item);
        }
    }
    released.clear();
    to_engine.poll(now_ps, released);
    for (auto& item : released) {
        phy_tx.push(item, 0, 12);
        receive_in_flight.push_back(item);
    }
    u64 rx_data;
    u8 rx_control;
    phy_tx.next(rx_data, rx_control, now_ps);
    top->xgmii_rxd = rx_data;
    top->xgmii_rxc = rx_control;
    top->eval();
}

void Bench::trace_frame(const char* side, const Bytes& frame, u64 time_ps) {
    if (frame.size() < 18) return;
    u32 crc = frame_crc(frame.data(), frame.size() - 4);
    u32 fcs = get32le(&frame[frame.size() - 4]);
    ParsedFrame parsed = parse_frame(Bytes(frame.begin(), frame.end() - 4));
    const char* status = fcs == crc ? "" : (fcs == ~crc ? " ABORTED" : " BAD-FCS");
    if (parsed.kind == ParsedFrame::kTcp) {
        const TcpSegment& t = parsed.tcp;
        std::printf("  %10.3f us %s %s:%u > %s:%u flags %02x seq %u ack %u win %u len %zu%s%s\n", time_ps / 1e6, side,
                    ip_text(t.source_ip).c_str(), t.source_port, ip_text(t.dest_ip).c_str(), t.dest_port, t.flags, t.seq,
                    t.ack, t.window, t.payload.size(), t.tcp_checksum_ok ? "" : " BAD-CHECKSUM", status);
    } else if (parsed.kind == ParsedFrame::kArp) {
        std::printf("  %10.3f us %s ARP op %u %s asks %s%s\n", time_ps / 1e6, side, parsed.arp.operation,
                    ip_text(parsed.arp.sender_ip).c_str(), ip_text(parsed.arp.target_ip).c_str(), status);
    } else {
        std::printf("  %10.3f us %s frame of %zu bytes, EtherType %04x %s%s\n", time_ps / 1e6, side, frame.size(),
                    parsed.ether_type, parsed.problem.c_str(), status);
    }
}

std::shared_ptr<Bench::AxiWrite> Bench::post_write(u16 address, u32 data, u8 strobe) {
    auto item = std::make_shared<AxiWrite>();
    item->address = address;
    item->data = data;
    item->strobe = strobe;
    item->address_delay = random.chance(axil_delay_probability) ? int(random.range(1, 3)) : 0;
    item->data_delay = random.chance(axil_delay_probability) ? int(random.range(1, 3)) : 0;
    item->issue_cycle = core_cycle;
    writes_.push_back(item);
    return item;
}

std::shared_ptr<Bench::AxiRead> Bench::post_read(u16 address) {
    auto item = std::make_shared<AxiRead>();
    item->address = address;
    item->delay = random.chance(axil_delay_probability) ? int(random.range(1, 3)) : 0;
    item->issue_cycle = core_cycle;
    reads_.push_back(item);
    return item;
}

u8 Bench::write(u16 address, u32 data, u8 strobe) {
    auto item = post_write(address, data, strobe);
    if (!run_until([&] { return item->done; }, 50, "a register write response")) throw Stall{"register write hung"};
    return item->lost ? 0xFF : item->response;
}

u32 Bench::read(u16 address, u8* response) {
    auto item = post_read(address);
    if (!run_until([&] { return item->done; }, 50, "a register read response")) throw Stall{"register read hung"};
    if (response) *response = item->lost ? 0xFF : item->response;
    return item->data;
}

void Bench::program_globals() {
    MacAddress mac = MacAddress::from(kEngineMac);
    write(0x0008, get32le(mac.bytes));
    write(0x000C, get16le(mac.bytes + 4));
    write(0x0010, kEngineIp);
    write(0x0004, 0x00000040);
    write(0x0034, 0xF);

    // Keep TIME-WAIT short so that a closed session is reusable within a test
    write(0x0058, 20000);
}

void Bench::program_profile(int profile, const u16 lengths[32]) {
    for (int type = 0; type < 32; type++) profiles.units[profile][type] = u8(lengths[type] / 8);
    for (int group = 0; group < 8; group++)
        write(u16(0x0200 + 32 * profile + 4 * group), profiles.register_word(profile, group));
}

bool Bench::write_user(u16 user, int session, int profile, bool enable) {
    write(0x0100, user);
    write(0x0104, u32(session & 63) | (u32(profile & 15) << 8) | (enable ? 0x10000u : 0));
    write(0x0108, 2);
    bool ok = run_until([&] { return !(read(0x0108) & 0x80000000u); }, 20, "the user table write");
    users[user] = UserEntry{session, profile, enable, true};
    return ok;
}

bool Bench::write_bucket(u32 index, u64 rate, u32 burst) {
    write(0x0110, index);
    write(0x0114, u32(rate));
    write(0x0118, u32(rate >> 32) & 3);
    write(0x011C, burst & 0xFFFF);
    auto item = post_write(0x0124, 2);
    run_until([&] { return item->done; }, 50, "the bucket command write");
    u64 early = item->accept_cycle ? item->accept_cycle : item->issue_cycle;
    bucket_writes.push_back({index, rate, burst, timebase.earliest(early), timebase.latest(item->response_cycle + 24),
                             orders.size(), backward_loads});
    return table_done(0x0124, item->accept_cycle);
}

// A table access takes its slot within 2 cycles and completes 10 cycles later
bool Bench::table_done(u16 command_address, u64 accept_cycle) {
    while (core_cycle < accept_cycle + 14) step();
    u32 value = read(command_address);
    TB_CHECK(!(value & 0x80000000u), "table command at %04x still busy 14 cycles after it was accepted",
             command_address);
    return run_until([&] { return !(read(command_address) & 0x80000000u); }, 20, "a table command");
}

bool Bench::read_bucket(u32 index, u32& tokens) {
    write(0x0110, index);
    auto item = post_write(0x0124, 1);
    run_until([&] { return item->done; }, 50, "the bucket command write");
    bool ok = table_done(0x0124, item->accept_cycle);
    tokens = read(0x0120) & 0xFFFF;
    return ok;
}

void Bench::write_session(int session, const SessionSettings& value) {
    u16 base = u16(0x1000 + 64 * session);
    MacAddress gateway = MacAddress::from(kGatewayMac);
    write(base + 0x04, venue_ip(session));
    write(base + 0x08, u32(session_port(session)) | (u32(kRemotePortBase + session) << 16));
    write(base + 0x0C, get32le(gateway.bytes));
    write(base + 0x10, get16le(gateway.bytes + 4) | (value.static_next_hop ? 0x10000u : 0));
    write(base + 0x14, (value.mss & 0x3FFF) | ((value.wscale & 15) << 16) | ((value.receive_profile & 15) << 24));
    write(base + 0x18, value.receive_window);
    write(base + 0x1C, value.cutoff);
    write(base + 0x20, value.order_limit);
    write(base + 0x24, value.queue_limit);
    write(base + 0x28, (value.partition_base & 63) | ((value.partition_size & 127) << 8));
    write(base + 0x2C, value.min_rto);
    write(base + 0x30, value.max_rto);
    write(base + 0x34, value.delack);
    write(base + 0x38, value.keepalive);
    write(base + 0x00, value.ctrl);
    settings[session] = value;
    monitor.sessions[session].mss_cap = value.mss;
    monitor.sessions[session].order_limit = value.order_limit;
}

void Bench::command(int session, u32 value) {
    unstable_since[session] = now_ps;
    write(u16(0x1000 + 64 * session + 0x3C), value);
}

int Bench::session_state(int session) { return int(read(u16(0x3000 + 4 * session)) & 15); }

bool Bench::wait_state(int session, int state, double timeout_us, size_t since) {
    return run_until(
        [&] {
            for (size_t i = events.size(); i > since; i--)
                if (events[i - 1].session == session) return events[i - 1].state == state;
            return false;
        },
        timeout_us, "a session state");
}

bool Bench::open_session(int session, const SessionSettings& value, double timeout_us) {
    write_session(session, value);
    size_t since = events.size();
    command(session, 1);
    bool ok = wait_state(session, 3, timeout_us, since);
    unstable[session].push_back({unstable_since[session], now_ps});
    if (!ok) Report::get().fail("session %d did not reach ESTABLISHED", session);
    return ok;
}

void Bench::load_timebase(u64 value) {
    if (value < timebase.latest(core_cycle + 64)) backward_loads++;
    write(0x0020, u32(value));
    auto item = post_write(0x0024, u32(value >> 32));
    run_until([&] { return item->done; }, 50, "the time base load");
    timebase.load(value, item->accept_cycle ? item->accept_cycle : item->issue_cycle, item->response_cycle + 4);
}

void Bench::handle_response(const ResponseRecord& response) {
    const Bytes& bytes = response.bytes;
    if (bytes.size() < 32 || bytes.size() > 256 || bytes.size() % 8 || get16le(&bytes[0]) != bytes.size()) {
        Report::get().fail("response of %zu bytes with length field %u", bytes.size(),
                           bytes.size() >= 2 ? get16le(&bytes[0]) : 0);
        return;
    }
    u8 type = bytes[2];
    u64 coid = get64le(&bytes[8]);

    // Session events
    if (response.kind == 3) {
        bool format = type == 0x21 && bytes[4] == bytes[17] && bytes[16] == response.dest && bytes.size() == 32;
        for (int i = 5; i < 16; i++) format &= bytes[i] == 0 || i == 3;
        for (int i = 19; i < 32; i++) format &= bytes[i] == 0;
        TB_CHECK(format, "session event for session %d is malformed", response.dest);
        events.push_back({response.dest, bytes[17], bytes[18], response.time_ps});
        if (options.verbose)
            Report::get().note("event: session %d state %u cause %u", response.dest, bytes[17], bytes[18]);
        return;
    }

    // Local rejects; a session message's or a flush's reject takes the session's route
    bool session_reject = response.kind == 2 && type == 0x20;
    if (response.kind == 1 || session_reject) {
        int reason = bytes[4];
        bool format = bytes.size() == 32 && type == 0x20 && bytes[3] == 0 && !bytes[5] && !bytes[6] && !bytes[7];
        for (int i = 18; i < 32; i++) format &= bytes[i] == 0;
        TB_CHECK(format, "local reject (reason %d) is malformed", reason);
        size_t index = size_t(-1);
        if (coid && order_of_coid.count(coid)) {
            index = order_of_coid[coid];
        } else {
            // Unreadable messages are matched in ingress order
            for (auto& order : orders)
                if (!order.readable && order.accepted && order.rejects == 0 && order.kind != 2) { index = order.index; break; }
        }
        if (index == size_t(-1)) {
            Report::get().fail("local reject for unknown client order ID %016llx", (unsigned long long)coid);
            return;
        }
        OrderRecord& order = orders[index];
        order.rejects++;
        order.reject = reason;
        TB_CHECK(order.rejects == 1, "order %zu rejected %u times", index, order.rejects);
        bool session_route = order.kind == 1 || order.kind == 2;
        TB_CHECK(session_reject == session_route, "reject of order %zu of kind %d arrives on route %d", index,
                 order.kind, response.kind);
        int expected_dest = session_route ? order.dest : order.user;
        if (order.readable) {
            TB_CHECK(response.dest == expected_dest || (order.kind == 3 && response.dest == order.dest), "reject of order %zu goes to %d, expected %d", index, response.dest,
                     expected_dest);
            TB_CHECK(bytes[17] == order.type, "reject of order %zu carries type %u, expected %u", index, bytes[17],
                     order.type);
            int session = order.kind == 0 ? order.user_entry.session : order.dest;
            bool session_ok = bytes[16] == session || (bytes[16] == 0 && (reason == 1 || reason == 2));
            TB_CHECK(session_ok, "reject of order %zu names session %u, expected %d", index, bytes[16], session);
        }
        return;
    }

    // Venue messages in stream order of their session
    int session = -1;
    if (response.kind == 2) {
        session = response.dest;
        TB_CHECK(type >= 24 && type <= 31, "session-level response of type %u", type);
    } else if (response.kind == 0) {
        TB_CHECK(type >= 16 && type <= 23, "user response of type %u", type);
        TB_CHECK(response.dest == int(coid & 0x3FFF), "response routed to user %d, its tag is %llu", response.dest,
                 (unsigned long long)(coid & 0x3FFF));
        if (order_of_coid.count(coid)) session = orders[order_of_coid[coid]].session;
    }
    if (session < 0) {
        Report::get().fail("venue response for unknown client order ID %016llx", (unsigned long long)coid);
        return;
    }
    auto& cursor = venue_cursor_[session];
    std::vector<Peer::Connection*> list;
    for (auto& connection : peer->connections)
        if (connection->session == session) list.push_back(connection.get());
    while (cursor.first < list.size()) {
        Peer::Connection* connection = list[cursor.first];
        if (cursor.second < connection->venue_messages.size()) {
            if (connection->venue_messages[cursor.second] == bytes) {
                cursor.second++;
                return;
            }
            // Look further for a message lost or reordered
            for (size_t i = cursor.second + 1; i < connection->venue_messages.size(); i++)
                if (connection->venue_messages[i] == bytes) {
                    if (!connection->aborted)
                        Report::get().fail("session %d: %zu venue messages missing before a response", session,
                                           i - cursor.second);
                    cursor.second = i + 1;
                    return;
                }
            if (!connection->aborted && cursor.first + 1 >= list.size()) break;
        }
        cursor.first++;
        cursor.second = 0;
    }
    Report::get().fail("session %d: response of type %u matches no venue message in order", session, type);
}

void Bench::check_outcomes() {
    // Replay admissions against the bucket bounds in ingress order
    unsigned admitted = 0, rejected = 0, ambiguous = 0;
    std::map<int, unsigned> reasons;
    std::map<u32, BucketBounds> buckets;
    size_t next_write = 0;
    for (auto& order : orders) {
        // Bucket writes in force when the order entered, a core reset clears them all
        for (; next_write < bucket_writes.size() && bucket_writes[next_write].before_order <= order.index; next_write++) {
            const BucketWrite& item = bucket_writes[next_write];
            if (item.index == 0xFFFFFFFFu) buckets.clear();
            else {
                buckets[item.index].write(item.rate, item.burst, item.early, item.late);
                buckets[item.index].backward = item.backward;
            }
        }
        if (order.kind == 2 || !order.accepted) continue;
        bool in_stream = order.stream_copies > 0;
        if (order.stream_copies > 1) Report::get().fail("order %zu reached the peer %u times", order.index, order.stream_copies);
        if (in_stream && order.rejects) Report::get().fail("order %zu was rejected and also sent", order.index);
        if (!in_stream && !order.rejects && !order.lost_allowed)
            Report::get().fail("order %zu (coid %016llx, session %d) was neither sent nor rejected", order.index,
                               (unsigned long long)order.coid, order.session);
        int outcome = in_stream ? 0 : (order.rejects ? order.reject : -1);
        if (outcome < 0) {
            // Lower the floor of both buckets, which the lost order may have charged
            if (order.kind == 0 && order.user_entry.enabled) {
                u64 late = timebase.latest(order.last_cycle + 128);
                if (buckets[order.user].written) buckets[order.user].maybe_charged(late);
                BucketBounds& venue = buckets[0x10000u | u32(order.session & 63)];
                if (venue.written) venue.maybe_charged(late);
            }
            continue;
        }
        if (outcome == 0) admitted++;
        else rejected++, reasons[outcome]++;

        // Static checks of the specification, in their order
        std::set<int> allowed = order.allowed;
        int fixed = -1;
        u16 length = order.bytes.size() >= 2 ? get16le(&order.bytes[0]) : 0;
        int session = order.session;

        // Session state from its events, unsure near a change
        bool unsure = false;
        for (auto& window : unstable[session])
            if (order.last_ps + 400000 >= window.first && order.first_ps <= window.second + 400000) unsure = true;
        int state = 0;
        for (auto& event : events) {
            if (event.session != session) continue;
            if (event.time_ps <= order.first_ps) state = event.state;
            else if (event.time_ps <= order.last_ps + 2000000) unsure = true;
        }
        if (unsure) allowed.insert({0, 3, 4, 5, 6, 7});
        if (queue_may_fill[session]) allowed.insert(4);

        if (order.kind == 3 || order.malformed || !order.readable) fixed = 1;
        else if ((order.type & 31) != order.type || length == 0 || order.profile_length != length ||
                 order.bytes.size() != length)
            fixed = 1;
        else if (order.kind == 0 && !order.user_entry.enabled) fixed = 2;
        else if (state != 3 && !unsure) fixed = 3;
        if (fixed > 0) {
            TB_CHECK(outcome == fixed || allowed.count(outcome), "order %zu: %s, expected %s", order.index,
                     reason_name(outcome), reason_name(fixed));
            continue;
        }

        // Buckets of orders only
        if (order.kind != 0) {
            TB_CHECK(outcome == 0 || allowed.count(outcome), "session message %zu: %s", order.index, reason_name(outcome));
            continue;
        }
        u64 early = timebase.earliest(order.first_cycle > 4 ? order.first_cycle - 4 : 0);
        u64 late = timebase.latest(order.last_cycle + 128);
        BucketBounds& user = buckets[order.user];
        BucketBounds& venue = buckets[0x10000u | u32(session)];

        // A backward load of the time base leaves a bucket outside the model until it is written again
        if (user.backward != order.backward) user.written = false;
        if (venue.backward != order.backward) venue.written = false;
        bool user_may = user.written && user.highest(late) >= i128(kTokenOne);
        bool user_must = user.written && user.lowest(early) >= i128(kTokenOne);
        bool venue_may = venue.written && venue.highest(late) >= i128(kTokenOne);
        bool venue_must = venue.written && venue.lowest(early) >= i128(kTokenOne);
        if (user_may != user_must || venue_may != venue_must) ambiguous++;
        if (outcome == 0) {
            TB_CHECK(user_may || !user.written, "order %zu of user %u admitted beyond its bucket bound", order.index,
                     order.user);
            TB_CHECK(venue_may || !venue.written, "order %zu admitted beyond session %d's venue bucket", order.index,
                     session);
        } else if (outcome == 5) {
            TB_CHECK(!user_must || allowed.count(5), "order %zu rejected for user rate with a token certain", order.index);
        } else if (outcome == 6) {
            TB_CHECK((user_may || !user.written) && (!venue_must || allowed.count(6)),
                     "order %zu rejected for venue rate wrongly", order.index);
        } else {
            TB_CHECK(allowed.count(outcome), "order %zu of user %u: %s not expected", order.index, order.user,
                     reason_name(outcome));
        }
        // Every decision refills both buckets, whichever of them rejects the order
        if (user.written) user.decided(outcome == 0, outcome == 0, true, early, late);
        if (venue.written) venue.decided(outcome == 0, outcome == 0, true, early, late);
    }
    std::string text;
    for (auto& entry : reasons) text += " " + std::string(reason_name(entry.first)) + " " + std::to_string(entry.second);
    Report::get().note("orders: %u sent, %u rejected (%s ), %u near a bucket boundary", admitted, rejected,
                       text.empty() ? " none" : text.c_str(), ambiguous);
}

void Bench::check_streams() {
    // Each session's messages reach the peer once and in ingress order
    std::map<int, std::vector<size_t>> by_session;
    for (auto& order : orders)
        if (order.accepted && order.kind <= 1 && order.readable) by_session[order.session].push_back(order.index);
    for (auto& connection : peer->connections) {
        for (auto& message : connection->host_messages) {
            u64 coid = message.size() >= 16 ? get64le(&message[8]) : 0;
            if (!order_of_coid.count(coid)) {
                Report::get().fail("session %d: peer received a message with unknown client order ID %016llx",
                                   connection->session, (unsigned long long)coid);
                continue;
            }
            OrderRecord& order = orders[order_of_coid[coid]];
            order.stream_copies++;
            if (order.bytes != message) Report::get().fail("order %zu arrived with different bytes", order.index);
            if (order.session != connection->session)
                Report::get().fail("order %zu sent on session %d, expected %d", order.index, connection->session,
                                   order.session);
        }
        TB_CHECK(connection->pending.empty() || connection->aborted, "session %d: %zu bytes of a partial message left",
                 connection->session, connection->pending.size());
        TB_CHECK(connection->tcp->mismatched_bytes == 0, "session %d: peer saw resent bytes that differ",
                 connection->session);
    }
    for (auto& entry : by_session) {
        size_t position = 0;
        std::vector<size_t> sent;
        for (auto& connection : peer->connections) {
            if (connection->session != entry.first) continue;
            for (auto& message : connection->host_messages) {
                u64 coid = get64le(&message[8]);
                if (order_of_coid.count(coid)) sent.push_back(order_of_coid[coid]);
            }
        }
        for (size_t index : sent) {
            while (position < entry.second.size() && entry.second[position] != index) position++;
            if (position == entry.second.size()) {
                Report::get().fail("session %d: order %zu reached the peer out of order", entry.first, index);
                break;
            }
            position++;
        }
    }
}

void Bench::check_venue_responses() {
    for (int session = 0; session < 64; session++) {
        auto& cursor = venue_cursor_[session];
        size_t position = 0;
        for (auto& connection : peer->connections) {
            if (connection->session != session) continue;
            size_t delivered = position < cursor.first ? connection->venue_messages.size()
                                                       : (position == cursor.first ? cursor.second : 0);
            if (delivered < connection->venue_messages.size() && !connection->aborted)
                Report::get().fail("session %d: %zu venue messages never reached the response stream", session,
                                   connection->venue_messages.size() - delivered);
            position++;
        }
    }
}

void Bench::check_capture() {
    capture.close();
    aborted_capture.close();
    std::vector<TsharkRow> rows;
    std::string error;
    if (!run_tshark(capture.path, rows, error)) {
        Report::get().fail("tshark on %s: %s", capture.path.c_str(), error.c_str());
        return;
    }
    unsigned checksum_errors = 0, fcs_errors = 0, fcs_unchecked = 0;
    for (auto& row : rows) {
        if (row.ip_status == 0 || row.tcp_status == 0) checksum_errors++;
        if (row.fcs_status == 0) fcs_errors++;
        if (row.fcs_status != 0 && row.fcs_status != 1) fcs_unchecked++;
    }
    std::vector<FaultRecord> faults = to_peer.records;
    faults.insert(faults.end(), to_engine.records.begin(), to_engine.records.end());
    faults.insert(faults.end(), extra_faults.begin(), extra_faults.end());
    RetransmissionAudit audit = audit_retransmissions(
        rows, kEngineIp, [this](unsigned port) { return session_of_port(port); }, faults, true);
    Report::get().note("tshark: %zu frames, %u checksum errors, %u FCS errors, %u retransmissions (%u explained), "
                       "%u of %u losses retransmitted",
                       rows.size(), checksum_errors, fcs_errors, audit.flagged, audit.explained, audit.losses_covered,
                       audit.losses);
    TB_CHECK(checksum_errors == 0, "tshark found %u checksum errors", checksum_errors);
    TB_CHECK(fcs_errors == 0, "tshark found %u FCS errors among good frames", fcs_errors);
    TB_CHECK(fcs_unchecked == 0, "tshark checked no FCS on %u frames", fcs_unchecked);
    TB_CHECK(audit.unexplained == 0, "%u retransmissions with no loss injected before them", audit.unexplained);
    TB_CHECK(audit.losses_covered == audit.losses, "%u losses never retransmitted", audit.losses - audit.losses_covered);

    std::vector<TsharkRow> aborted_rows;
    if (!run_tshark(aborted_capture.path, aborted_rows, error)) {
        Report::get().fail("tshark on %s: %s", aborted_capture.path.c_str(), error.c_str());
        return;
    }
    unsigned aborted_bad = 0;
    for (auto& row : aborted_rows) aborted_bad += row.fcs_status == 0;
    TB_CHECK(aborted_rows.size() == monitor.aborted && aborted_bad == aborted_rows.size(),
             "tshark sees %u bad FCS in %zu aborted frames, %u aborts counted", aborted_bad, aborted_rows.size(),
             monitor.aborted);
}

void Bench::final_checks(bool tshark) {
    Report::get().note("final checks at %.3f us, %llu core cycles", now_ps / 1e6, (unsigned long long)core_cycle);
    check_streams();
    check_outcomes();
    check_venue_responses();
    TB_CHECK(phy_rx.violations == 0, "25GMII from the engine: %u violations, last: %s", phy_rx.violations,
             phy_rx.last_violation.c_str());
    if (phy_rx.cut_frames) Report::get().note("%u frames cut by a MAC reset", phy_rx.cut_frames);
    for (auto& entry : monitor.sessions) {
        Peer::Connection* connection = peer->current(entry.first);
        TB_CHECK(entry.second.ahead.empty() || !connection || connection->aborted,
                 "session %d: a hole after a cut frame was never filled (%zu segments beyond it)", entry.first,
                 entry.second.ahead.size());
    }
    unsigned injected = 0;
    for (auto& record : to_peer.records) injected += record.kind.rfind("bad checksum", 0) == 0;
    TB_CHECK(peer->ip_checksum_errors == 0 && peer->tcp_checksum_errors == injected,
             "peer found %u IPv4 and %u TCP checksum errors, %u injected", peer->ip_checksum_errors,
             peer->tcp_checksum_errors, injected);
    TB_CHECK(peer->header_errors == 0, "peer found %u header errors, last: %s", peer->header_errors,
             peer->last_problem.c_str());
    // ORDER_LIMIT bounds a batch. A segment of a session with several closed
    // batches waiting can carry more than one, so this count is only reported.
    if (monitor.limit_exceeded)
        Report::get().note("%u segments carried more orders than ORDER_LIMIT", monitor.limit_exceeded);
    Report::get().note("line: %u good frames, %u aborted (%u with data), FCS checked with zlib", monitor.good,
                       monitor.aborted, monitor.data_aborts);
    if (tshark) check_capture();
}

// Session test entry used by the runner
int run_bench_test(const Options& options, const std::function<void(Bench&)>& body) {
    Bench bench(options);
    try {
        if (!bench.startup()) throw Stall{"startup failed"};
        body(bench);
    } catch (const Stall& stall) {
        Report::get().fail("%s at %.3f us (core cycle %llu)", stall.what.c_str(), bench.now_ps / 1e6,
                           (unsigned long long)bench.core_cycle);
    }
#if VM_COVERAGE
    bench.context->coveragep()->write((options.out + "/coverage_" + options.test + ".dat").c_str());
#endif
    return Report::get().failures ? 1 : 0;
}
