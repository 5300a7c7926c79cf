// Venue gateway peer and line faults
#include "tb_peer.h"

const char* fault_direction_name(int direction) { return direction ? "peer to engine" : "engine to peer"; }

void FaultInjector::record(const TcpSegment& segment, int session, u64 now_ps, const char* kind) {
    // A loss of bytes that were sent before only explains later resends
    std::string name = kind;
    if ((name == "drop" || name == "bad FCS" || name == "bad checksum") && current_resend_) name += " of a resend";
    FaultRecord entry;
    entry.direction = direction_;
    entry.session = session;
    entry.seq = segment.seq;
    entry.length = u32(segment.payload.size());
    entry.time_ps = now_ps;
    entry.kind = name;
    records.push_back(entry);
}

void FaultInjector::process(const Bytes& frame, u64 now_ps, std::vector<Bytes>& out) {
    std::vector<Bytes> ready;
    process_now(frame, now_ps, ready);
    release(now_ps, ready, out);
}

void FaultInjector::poll(u64 now_ps, std::vector<Bytes>& out) {
    std::vector<Bytes> ready;
    poll_now(now_ps, ready);
    release(now_ps, ready, out);
}

void FaultInjector::release(u64 now_ps, std::vector<Bytes>& ready, std::vector<Bytes>& out) {
    for (auto& frame : ready) delayed_.push_back({now_ps + latency_ps, frame});
    while (!delayed_.empty() && delayed_.front().first <= now_ps) {
        out.push_back(delayed_.front().second);
        delayed_.pop_front();
    }
}

void FaultInjector::process_now(const Bytes& frame, u64 now_ps, std::vector<Bytes>& out) {
    if (blackhole) return;
    if (frame.size() < 18) { out.push_back(frame); return; }

    Bytes body(frame.begin(), frame.end() - 4);
    ParsedFrame parsed = parse_frame(body);
    bool data = parsed.kind == ParsedFrame::kTcp && !parsed.tcp.payload.empty();
    int session = (parsed.kind == ParsedFrame::kTcp && session_of) ? session_of(parsed.tcp) : -1;

    // Tell a first transmission from a resend
    current_resend_ = false;
    if (data && session >= 0) {
        u32 end = parsed.tcp.seq + u32(parsed.tcp.payload.size());
        current_resend_ = seen_data_[session] && seq_le(end, highest_end_[session]);
        if (!seen_data_[session] || seq_gt(end, highest_end_[session])) highest_end_[session] = end;
        seen_data_[session] = true;
    }

    // Count data of the same session overtaking a held frame
    if (data)
        for (auto& held : held_)
            if (held.remaining && held.session == session) held.remaining--;
    bool eligible = parsed.kind == ParsedFrame::kTcp && (data || !plan.data_only) &&
                    !(parsed.tcp.flags & (kTcpSyn | kTcpRst)) && !plan.spared.count(session);

    // Directed faults
    bool matched = false;
    if (parsed.kind == ParsedFrame::kTcp)
        for (auto it = directed_matches_.begin(); it != directed_matches_.end(); ++it)
            if (it->session == session && it->match(parsed.tcp)) {
                matched = true;
                if (--it->count == 0) directed_matches_.erase(it);
                break;
            }
    if (matched) {
        record(parsed.tcp, session, now_ps, "drop");
    } else if (data && directed_drop_[session]) {
        directed_drop_[session]--;
        record(parsed.tcp, session, now_ps, "drop");
    } else if (data && directed_corrupt_[session]) {
        Bytes bad = frame;
        if (directed_corrupt_[session] == 2) {
            bad[bad.size() - 1] ^= 0x40;
            record(parsed.tcp, session, now_ps, "bad FCS");
        } else {
            bad[bad.size() - 5] ^= 0x01;
            bad.resize(bad.size() - 4);
            append_fcs(bad);
            record(parsed.tcp, session, now_ps, "bad checksum");
        }
        directed_corrupt_[session] = 0;
        out.push_back(bad);
    } else if (data && directed_reorder_[session]) {
        hold(frame, parsed.tcp, session, directed_reorder_[session], now_ps);
        directed_reorder_[session] = 0;
    } else if (plan.enabled && eligible && random_->chance(plan.drop)) {
        record(parsed.tcp, session, now_ps, "drop");
    } else if (plan.enabled && eligible && random_->chance(plan.corrupt_checksum) && data) {
        Bytes bad = frame;
        bad[bad.size() - 5] ^= 0x01;
        bad.resize(bad.size() - 4);
        append_fcs(bad);
        record(parsed.tcp, session, now_ps, "bad checksum");
        out.push_back(bad);
    } else if (plan.enabled && eligible && random_->chance(plan.corrupt_fcs)) {
        Bytes bad = frame;
        bad[bad.size() - 2] ^= 0x10;
        record(parsed.tcp, session, now_ps, "bad FCS");
        out.push_back(bad);
    } else if (plan.enabled && eligible && data && random_->chance(plan.reorder)) {
        hold(frame, parsed.tcp, session, plan.reorder_distance, now_ps);
    } else if (plan.enabled && eligible && random_->chance(plan.duplicate)) {
        out.push_back(frame);
        out.push_back(frame);
    } else {
        out.push_back(frame);
    }
    poll_now(now_ps, out);
}

void FaultInjector::hold(const Bytes& frame, const TcpSegment& segment, int session, unsigned distance, u64 now_ps) {
    held_.push_back({frame, distance, now_ps + plan.reorder_timeout_ps, distance, session, segment, now_ps});
}

void FaultInjector::poll_now(u64 now_ps, std::vector<Bytes>& out) {
    for (size_t i = 0; i < held_.size();) {
        if (held_[i].remaining == 0 || now_ps >= held_[i].deadline_ps) {
            // Only a reorder by three or more segments must end in a retransmission
            bool counted = held_[i].remaining == 0 && held_[i].distance >= 3;
            record(held_[i].segment, held_[i].session, held_[i].held_ps, counted ? "reorder" : "late");
            out.push_back(held_[i].frame);
            held_.erase(held_.begin() + long(i));
        } else {
            i++;
        }
    }
}

Peer::Connection* Peer::current(int session) {
    for (auto it = connections.rbegin(); it != connections.rend(); ++it)
        if ((*it)->session == session) return it->get();
    return nullptr;
}

Peer::Connection* Peer::find(const TcpSegment& segment) {
    for (auto it = connections.rbegin(); it != connections.rend(); ++it) {
        TcpEndpoint& tcp = *(*it)->tcp;
        if (tcp.remote_ip == segment.source_ip && tcp.remote_port == segment.source_port &&
            tcp.local_ip == segment.dest_ip && tcp.local_port == segment.dest_port)
            return it->get();
    }
    return nullptr;
}

void Peer::pause(int session, bool paused) {
    if (Connection* connection = current(session)) connection->paused = paused;
}

// Hold ACKs and the venue answers that would carry them
void Peer::hold_acks(int session, bool hold) {
    if (Connection* connection = current(session)) {
        connection->tcp->ack_hold = hold;
        connection->paused = hold;
    }
}

// Resize the receive buffer and announce the new window at once
void Peer::set_receive_buffer(int session, u32 bytes) {
    Connection* connection = current(session);
    if (!connection) return;
    connection->tcp->config().receive_buffer = bytes;
    if (connection->tcp->state == TcpEndpoint::kEstablished) connection->tcp->announce_window();
    flush_output(*connection);
}

void Peer::reset(int session, u64 now_ps) {
    Connection* connection = current(session);
    if (!connection) return;
    connection->tcp->reset(now_ps);
    connection->aborted = true;
    flush_output(*connection);
}

Bytes Peer::make_message(u8 type, u64 coid) {
    u16 length = config.profile.length[type & 31];
    Bytes message(length, 0);
    put16le(&message[0], length);
    message[2] = type;
    message[3] = u8(random_->next());
    put32le(&message[4], u32(random_->next()));
    put64le(&message[8], coid);
    for (size_t i = 16; i < length; i++) message[i] = u8(random_->next());
    return message;
}

void Peer::send_unsolicited(int session, u8 type) {
    Connection* connection = current(session);
    if (!connection || connection->tcp->state != TcpEndpoint::kEstablished) return;
    Bytes message = make_message(type, random_->next());
    connection->venue_messages.push_back(message);
    connection->tcp->send(message);
}

void Peer::venue(Connection& connection, u64 now_ps) {
    TcpEndpoint& tcp = *connection.tcp;
    if (connection.paused || tcp.inbox.empty()) return;
    size_t count = tcp.inbox.size();
    connection.pending.insert(connection.pending.end(), tcp.inbox.begin(), tcp.inbox.end());
    tcp.consumed(count, now_ps);

    // Answer each whole host message
    while (connection.pending.size() >= 2) {
        u16 length = get16le(&connection.pending[0]);
        if (length < 32 || length > 256) {
            last_problem = "host message with length " + std::to_string(length);
            header_errors++;
            connection.pending.clear();
            break;
        }
        if (connection.pending.size() < length) break;
        Bytes message(connection.pending.begin(), connection.pending.begin() + length);
        connection.pending.erase(connection.pending.begin(), connection.pending.begin() + length);
        connection.host_messages.push_back(message);
        if (tcp.state != TcpEndpoint::kEstablished && tcp.state != TcpEndpoint::kCloseWait) continue;
        u8 type = message[2] & 31;
        u64 coid = get64le(&message[8]);
        std::vector<Bytes> answers;
        if (type == 12) answers.push_back(make_message(24, coid));
        else if (type == 13) answers.push_back(make_message(25, coid));
        else {
            answers.push_back(make_message(16, coid));
            if (random_->chance(config.reject_probability)) answers.push_back(make_message(18, coid));
            else if (random_->chance(config.fill_probability)) answers.push_back(make_message(17, coid));
        }
        if (random_->chance(config.unsolicited_probability)) answers.push_back(make_message(26, random_->next()));
        for (auto& answer : answers) {
            connection.venue_messages.push_back(answer);
            tcp.send(answer);
        }
    }
}

void Peer::flush_output(Connection& connection) {
    TcpEndpoint& tcp = *connection.tcp;
    while (!tcp.output.empty()) {
        frames_out.push_back(build_tcp_frame(config.engine_mac, config.mac, tcp.output.front()));
        tcp.output.pop_front();
    }
}

void Peer::receive(const Bytes& frame, u64 now_ps) {
    ParsedFrame parsed = parse_frame(frame);
    bool alias = false;
    for (auto& address : config.aliases) alias |= parsed.dest == address;
    if (!(parsed.dest == config.mac) && !alias && parsed.dest.value() != 0xFFFFFFFFFFFFull) {
        unmatched++;
        return;
    }

    // ARP for a venue address
    if (parsed.kind == ParsedFrame::kArp) {
        if (parsed.arp.operation != 1) return;
        bool ours = false;
        for (u32 ip : config.venue_ips) ours |= ip == parsed.arp.target_ip;
        arp_requests++;
        if (!ours) return;
        ArpPacket reply;
        reply.operation = 2;
        reply.sender_mac = config.mac;
        reply.sender_ip = parsed.arp.target_ip;
        reply.target_mac = parsed.arp.sender_mac;
        reply.target_ip = parsed.arp.sender_ip;
        frames_out.push_back(build_arp_frame(parsed.arp.sender_mac, config.mac, reply));
        return;
    }
    if (parsed.kind != ParsedFrame::kTcp) {
        header_errors++;
        last_problem = "engine frame not TCP: " + parsed.problem;
        return;
    }
    const TcpSegment& segment = parsed.tcp;
    if (!segment.ip_checksum_ok) { ip_checksum_errors++; last_problem = "IPv4 checksum"; return; }
    if (!segment.tcp_checksum_ok) { tcp_checksum_errors++; last_problem = "TCP checksum"; return; }
    if (segment.ttl != config.expected_ttl || segment.tos != config.expected_tos) {
        header_errors++;
        last_problem = "TTL or TOS differs from IP_CONFIG";
    }
    bool venue_address = false;
    for (u32 ip : config.venue_ips) venue_address |= ip == segment.dest_ip;
    if (!venue_address) { unmatched++; return; }
    if (segment.flags & kTcpRst) rst_received++;

    // New connection on a SYN
    Connection* connection = find(segment);
    bool opening = (segment.flags & kTcpSyn) && !(segment.flags & kTcpAck);
    if (opening) {
        syn_received++;
        syns.push_back(segment);
        if (!connection || connection->tcp->state == TcpEndpoint::kClosed ||
            connection->tcp->state == TcpEndpoint::kTimeWait) {
            auto fresh = std::make_unique<Connection>();
            fresh->session = session_of_port ? session_of_port(segment.source_port) : 0;
            fresh->index = int(connections.size());
            TcpConfig tcp_config = config.tcp;
            if (receive_buffer_of_session.count(fresh->session))
                tcp_config.receive_buffer = receive_buffer_of_session[fresh->session];
            if (iss_of_session.count(fresh->session)) tcp_config.iss = iss_of_session[fresh->session];
            else tcp_config.iss = config.random_iss ? u32(random_->next()) : config.iss_base + u32(fresh->session) * 0x01000000u;
            fresh->tcp = std::make_unique<TcpEndpoint>(tcp_config, random_);
            TcpEndpoint& tcp = *fresh->tcp;
            tcp.local_ip = segment.dest_ip;
            tcp.local_port = segment.dest_port;
            tcp.remote_ip = segment.source_ip;
            tcp.remote_port = segment.source_port;
            int session = fresh->session;
            Connection* raw = fresh.get();
            tcp.on_event = [this, session, raw](const std::string& text) {
                if (text == "established") raw->established_ps = 1;
                if (text == "reset received") raw->aborted = true;
                if (on_event) on_event(session, text);
            };
            tcp.listen();
            connections.push_back(std::move(fresh));
            connection = connections.back().get();
        }
    }
    if (!connection) {
        unmatched++;
        return;
    }
    if (on_engine_segment) on_engine_segment(connection->session, segment, now_ps);
    if (segment.payload.size() > connection->tcp->config_mss()) oversize_segments++;
    connection->tcp->receive(segment, now_ps);
    venue(*connection, now_ps);
    connection->tcp->poll(now_ps);

    // Hold the SYN-ACK to shift the session's timing against the engine's
    if (opening && config.syn_ack_delay_ps) {
        TcpEndpoint& tcp = *connection->tcp;
        for (; !tcp.output.empty(); tcp.output.pop_front())
            held_.push_back({now_ps + config.syn_ack_delay_ps,
                             build_tcp_frame(config.engine_mac, config.mac, tcp.output.front())});
    }
    flush_output(*connection);
}

void Peer::poll(u64 now_ps) {
    for (; !held_.empty() && held_.front().first <= now_ps; held_.pop_front())
        frames_out.push_back(held_.front().second);
    for (auto& connection : connections) {
        venue(*connection, now_ps);
        connection->tcp->poll(now_ps);
        flush_output(*connection);
    }
}
