// TCP endpoint after RFC 9293
#include "tb_tcp.h"

std::string TcpEndpoint::state_name() const {
    static const char* names[] = {"CLOSED", "LISTEN", "SYN-SENT", "SYN-RECEIVED", "ESTABLISHED", "FIN-WAIT-1",
                                  "FIN-WAIT-2", "CLOSE-WAIT", "CLOSING", "LAST-ACK", "TIME-WAIT"};
    return names[state];
}

u32 TcpEndpoint::advertised_window() const {
    u64 room = config_.receive_buffer > inbox.size() ? config_.receive_buffer - inbox.size() : 0;
    u64 window = room >> receive_shift;
    return u32(window > 65535 ? 65535 : window);
}

void TcpEndpoint::emit(u8 flags, u32 seq, const Bytes& payload, bool options) {
    TcpSegment segment;
    segment.source_ip = local_ip;
    segment.dest_ip = remote_ip;
    segment.source_port = local_port;
    segment.dest_port = remote_port;
    segment.seq = seq;
    segment.ack = (flags & kTcpAck) ? rcv_nxt : 0;
    segment.flags = flags;
    segment.payload = payload;
    if (flags & kTcpSyn) {
        u64 room = config_.receive_buffer > 65535 ? 65535 : config_.receive_buffer;
        segment.window = u16(room);
    } else {
        segment.window = u16(advertised_window());
    }
    last_window_sent_ = segment.window;
    if (options) {
        segment.mss_option = config_.mss;
        bool offer = config_.wscale >= 0 && (state == kSynSent || state == kClosed || peer_sent_wscale);
        if (offer) segment.wscale_option = config_.wscale;
    }
    output.push_back(segment);
    if (on_segment_sent) on_segment_sent(segment);
}

void TcpEndpoint::connect(u64 now_ps) {
    iss = config_.iss;
    snd_una = iss;
    snd_nxt = iss + 1;
    rto_current_ = config_.rto_ps;
    emit(kTcpSyn, iss, Bytes(), true);
    state = kSynSent;
    syn_deadline_ = now_ps + rto_current_;
}

void TcpEndpoint::reset(u64) {
    if (state == kClosed || state == kListen) return;
    emit(kTcpRst | kTcpAck, snd_nxt, Bytes(), false);
    state = kClosed;
    if (on_event) on_event("reset sent");
}

void TcpEndpoint::consumed(size_t count, u64) {
    u32 before = advertised_window();
    for (size_t i = 0; i < count && !inbox.empty(); i++) inbox.pop_front();
    u32 after = advertised_window();
    // Announce a window that reopens or grows by two segments
    u32 step = (2u * config_.mss) >> receive_shift;
    if (state >= kEstablished && ((before == 0 && after > 0) || after >= before + (step ? step : 1)))
        send_ack();
}

void TcpEndpoint::process_ack(const TcpSegment& segment, u64 now_ps) {
    if (!(segment.flags & kTcpAck)) return;
    u32 ack = segment.ack;
    if (state == kSynReceived) {
        if (seq_lt(snd_una, ack) && seq_le(ack, snd_nxt)) {
            state = kEstablished;
            snd_una = ack;
            snd_wnd = u32(segment.window) << send_shift;
            wl1_ = segment.seq;
            wl2_ = ack;
            rto_deadline_ = 0;
            if (on_event) on_event("established");
        } else {
            emit(kTcpRst, ack, Bytes(), false);
            return;
        }
    }
    if (seq_lt(snd_una, ack) && seq_le(ack, snd_nxt)) {
        u32 acked = ack - snd_una;
        u32 data_acked = acked;
        if (fin_sent_ && seq_ge(ack, fin_seq_ + 1)) data_acked--;
        for (u32 i = 0; i < data_acked && !send_buffer_.empty(); i++) send_buffer_.pop_front();
        snd_una = ack;
        dup_count_ = 0;
        rto_current_ = config_.rto_ps;
        if (recovery_ && seq_lt(ack, recovery_point_)) retransmit_one(now_ps);
        else recovery_ = false;
        rto_deadline_ = snd_una == snd_nxt ? 0 : now_ps + rto_current_;
        if (fin_sent_ && ack == fin_seq_ + 1) {
            if (state == kFinWait1) state = kFinWait2;
            else if (state == kClosing) { state = kTimeWait; time_wait_deadline_ = now_ps + config_.time_wait_ps; }
            else if (state == kLastAck) { state = kClosed; if (on_event) on_event("closed"); }
        }
    } else if (ack == snd_una && segment.payload.empty() && snd_nxt != snd_una &&
               !(segment.flags & (kTcpSyn | kTcpFin)) && (u32(segment.window) << send_shift) == snd_wnd) {
        dup_acks_received++;
        if (++dup_count_ == 3 && !recovery_) {
            recovery_ = true;
            recovery_point_ = snd_nxt;
            retransmit_one(now_ps);
        }
    } else if (seq_gt(ack, snd_nxt)) {
        send_ack();
        return;
    }

    // Window update
    if (seq_lt(wl1_, segment.seq) || (wl1_ == segment.seq && seq_le(wl2_, ack))) {
        snd_wnd = u32(segment.window) << send_shift;
        wl1_ = segment.seq;
        wl2_ = ack;
    }
}

void TcpEndpoint::take_data(const TcpSegment& segment, u64 now_ps) {
    u32 length = u32(segment.payload.size());
    u32 seq = segment.seq;
    if (length == 0) return;
    u32 window = advertised_window() << receive_shift;

    // Compare any part received before
    if (seq_lt(seq, rcv_nxt)) {
        u32 old = rcv_nxt - seq;
        if (old > length) old = length;
        u64 base = stream.size() - u64(rcv_nxt - seq);
        for (u32 i = 0; i < old; i++)
            if (base + i < stream.size() && stream[base + i] != segment.payload[i]) mismatched_bytes++;
        if (old == length) {
            duplicates++;
            send_ack();
            return;
        }
        seq += old;
    }
    if (seq != rcv_nxt) {
        out_of_order++;
        if (config_.reassemble && u32(seq - rcv_nxt) < window) {
            bool known = false;
            for (auto& item : held_) {
                if (item.first != seq) continue;
                known = true;
                for (size_t i = 0; i < item.second.size() && i < length; i++)
                    if (item.second[i] != segment.payload[i]) mismatched_bytes++;
            }
            if (!known) held_.push_back({seq, segment.payload});
        }
        send_ack();
        return;
    }
    u32 offset = seq - segment.seq;
    u32 take = length - offset;
    if (take > window) take = window;
    if (take == 0) {
        send_ack();
        return;
    }
    for (u32 i = 0; i < take; i++) {
        inbox.push_back(segment.payload[offset + i]);
        stream.push_back(segment.payload[offset + i]);
    }
    rcv_nxt += take;
    bytes_received += take;
    ack_pending_++;

    // A segment that fills a gap is acknowledged at once (RFC 5681 section 4.2)
    if (config_.reassemble && drain_held(window - take) && !ack_hold) {
        send_ack();
        return;
    }
    if (ack_hold) {
        if (!delack_deadline_) delack_deadline_ = now_ps + config_.delack_ps;
    } else if (take < length - offset || config_.ack_every_segment || ack_pending_ >= 2) {
        send_ack();
    } else if (!delack_deadline_) {
        delack_deadline_ = now_ps + config_.delack_ps;
    }
}

bool TcpEndpoint::drain_held(u32 window) {
    bool moved = false;
    for (bool found = true; found;) {
        found = false;
        for (size_t i = 0; i < held_.size(); i++) {
            u32 start = held_[i].first;
            if (seq_gt(start, rcv_nxt)) continue;
            Bytes data = held_[i].second;
            held_.erase(held_.begin() + long(i));
            found = true;
            u32 skip = rcv_nxt - start;
            u32 take = data.size() > skip ? u32(data.size()) - skip : 0;
            if (take > window) take = window;
            for (u32 k = 0; k < take; k++) {
                inbox.push_back(data[skip + k]);
                stream.push_back(data[skip + k]);
            }
            rcv_nxt += take;
            bytes_received += take;
            window -= take;
            moved |= take > 0;
            break;
        }
    }
    return moved;
}

void TcpEndpoint::receive(const TcpSegment& segment, u64 now_ps) {
    // Closed and listening states
    if (state == kClosed) return;
    if (state == kListen) {
        if (segment.flags & kTcpRst) return;
        if (segment.flags & kTcpAck) {
            emit(kTcpRst, segment.ack, Bytes(), false);
            return;
        }
        if (!(segment.flags & kTcpSyn)) return;
        irs = segment.seq;
        rcv_nxt = irs + 1;
        send_mss = segment.mss_option >= 0 ? u32(segment.mss_option) : 536;
        peer_sent_wscale = segment.wscale_option >= 0 && config_.wscale >= 0;
        send_shift = peer_sent_wscale ? (segment.wscale_option > 14 ? 14 : segment.wscale_option) : 0;
        receive_shift = peer_sent_wscale ? config_.wscale : 0;
        snd_wnd = segment.window;
        iss = config_.iss;
        snd_una = iss;
        snd_nxt = iss + 1;
        state = kSynReceived;
        rto_current_ = config_.rto_ps;
        emit(kTcpSyn | kTcpAck, iss, Bytes(), true);
        syn_deadline_ = now_ps + rto_current_;
        return;
    }
    if (state == kSynSent) {
        if ((segment.flags & kTcpAck) && segment.ack != iss + 1) {
            if (!(segment.flags & kTcpRst)) emit(kTcpRst, segment.ack, Bytes(), false);
            return;
        }
        if (segment.flags & kTcpRst) {
            if (segment.flags & kTcpAck) { state = kClosed; resets_received++; if (on_event) on_event("refused"); }
            return;
        }
        if ((segment.flags & kTcpSyn) && (segment.flags & kTcpAck)) {
            irs = segment.seq;
            rcv_nxt = irs + 1;
            snd_una = segment.ack;
            send_mss = segment.mss_option >= 0 ? u32(segment.mss_option) : 536;
            peer_sent_wscale = segment.wscale_option >= 0 && config_.wscale >= 0;
            send_shift = peer_sent_wscale ? segment.wscale_option : 0;
            receive_shift = peer_sent_wscale ? config_.wscale : 0;
            snd_wnd = segment.window;
            wl1_ = segment.seq;
            wl2_ = segment.ack;
            state = kEstablished;
            syn_deadline_ = 0;
            send_ack();
            if (on_event) on_event("established");
        }
        return;
    }

    // Reset
    u32 window = advertised_window() << receive_shift;
    if (segment.flags & kTcpRst) {
        bool in_window = segment.seq == rcv_nxt || (seq_ge(segment.seq, rcv_nxt) && seq_lt(segment.seq, rcv_nxt + window));
        if (in_window) {
            state = kClosed;
            resets_received++;
            if (on_event) on_event("reset received");
        }
        return;
    }

    // SYN in a synchronized state
    if (segment.flags & kTcpSyn) {
        if (state == kSynReceived && segment.seq == irs) {
            emit(kTcpSyn | kTcpAck, iss, Bytes(), true);
        } else {
            send_ack();
        }
        return;
    }

    process_ack(segment, now_ps);
    if (state == kClosed || state == kListen) return;
    if (!(segment.flags & kTcpAck)) return;

    // Answer a keepalive probe, which RFC 9293 section 3.10.7.4 treats as unacceptable
    if (config_.answer_keepalive && segment.payload.empty() && !(segment.flags & kTcpFin) &&
        seq_lt(segment.seq, rcv_nxt)) {
        send_ack();
        return;
    }

    // Data, then FIN
    if (state == kEstablished || state == kFinWait1 || state == kFinWait2) take_data(segment, now_ps);
    if ((segment.flags & kTcpFin) && segment.seq + u32(segment.payload.size()) == rcv_nxt) {
        rcv_nxt++;
        fin_received = true;
        if (state == kEstablished) {
            state = kCloseWait;
            close_requested_ = true;
        } else if (state == kFinWait1) {
            state = kClosing;
        } else if (state == kFinWait2) {
            state = kTimeWait;
            time_wait_deadline_ = now_ps + config_.time_wait_ps;
        }
        send_ack();
        if (on_event) on_event("FIN received");
    } else if ((segment.flags & kTcpFin) && fin_received && segment.seq + u32(segment.payload.size()) + 1 == rcv_nxt) {
        // Acknowledge a resent FIN again, and restart TIME-WAIT as RFC 9293 asks
        send_ack();
        if (state == kTimeWait) time_wait_deadline_ = now_ps + config_.time_wait_ps;
    }
}

void TcpEndpoint::retransmit_one(u64 now_ps) {
    if (snd_nxt == snd_una) return;
    size_t length = size_t(snd_nxt - snd_una);
    if (fin_sent_ && seq_lt(fin_seq_, snd_nxt)) length--;
    if (length > send_mss) length = send_mss;
    if (length > send_buffer_.size()) length = send_buffer_.size();
    Bytes payload(send_buffer_.begin(), send_buffer_.begin() + long(length));
    u8 flags = kTcpAck | (length ? kTcpPsh : 0);
    if (fin_sent_ && snd_una + u32(length) == fin_seq_) flags |= kTcpFin;
    emit(flags, snd_una, payload, false);
    retransmissions++;
    if (on_retransmit && length) on_retransmit(snd_una, u32(length));
    ack_pending_ = 0;
    delack_deadline_ = 0;
    rto_deadline_ = now_ps + rto_current_;
}

void TcpEndpoint::transmit(u64 now_ps) {
    if (state != kEstablished && state != kCloseWait && state != kFinWait1 && state != kLastAck && state != kClosing)
        return;
    for (int burst = 0; burst < 64; burst++) {
        if (fin_sent_) break;
        size_t queued_unsent = send_buffer_.size() - size_t(snd_nxt - snd_una);
        if (queued_unsent == 0) break;
        u32 flight = snd_nxt - snd_una;
        u32 room = snd_wnd > flight ? snd_wnd - flight : 0;
        if (room == 0) {
            // Persist timer probes a closed window with one byte
            if (flight == 0) {
                if (!persist_deadline_) persist_deadline_ = now_ps + config_.persist_ps;
                if (now_ps >= persist_deadline_) {
                    size_t offset = size_t(snd_nxt - snd_una);
                    Bytes payload(1, send_buffer_[offset]);
                    emit(kTcpAck, snd_nxt, payload, false);
                    snd_nxt += 1;
                    rto_deadline_ = now_ps + rto_current_;
                    persist_deadline_ = 0;
                }
            }
            break;
        }
        persist_deadline_ = 0;
        size_t length = queued_unsent;
        if (length > send_mss) length = send_mss;
        if (length > room) length = room;
        if (config_.split_segments) {
            size_t limit = random_->range(1, config_.split_segments);
            if (length > limit) length = limit;
        }
        size_t offset = size_t(snd_nxt - snd_una);
        Bytes payload(send_buffer_.begin() + long(offset), send_buffer_.begin() + long(offset + length));
        emit(kTcpAck | kTcpPsh, snd_nxt, payload, false);
        ack_pending_ = 0;
        delack_deadline_ = 0;
        snd_nxt += u32(length);
        if (!rto_deadline_) rto_deadline_ = now_ps + rto_current_;
    }

    // FIN after the last byte
    bool may_close = state == kEstablished || state == kCloseWait || state == kFinWait1 || state == kLastAck;
    if (close_requested_ && !fin_sent_ && unsent() == 0 && may_close) {
        fin_seq_ = snd_nxt;
        emit(kTcpFin | kTcpAck, snd_nxt, Bytes(), false);
        fin_sent_ = true;
        snd_nxt++;
        if (state == kEstablished) state = kFinWait1;
        if (state == kCloseWait) state = kLastAck;
        if (!rto_deadline_) rto_deadline_ = now_ps + rto_current_;
    }
}

void TcpEndpoint::poll(u64 now_ps) {
    // Handshake retry
    if ((state == kSynSent || state == kSynReceived) && syn_deadline_ && now_ps >= syn_deadline_) {
        rto_current_ = rto_current_ * 2 > config_.max_rto_ps ? config_.max_rto_ps : rto_current_ * 2;
        if (state == kSynSent) emit(kTcpSyn, iss, Bytes(), true);
        else emit(kTcpSyn | kTcpAck, iss, Bytes(), true);
        syn_deadline_ = now_ps + rto_current_;
    }
    if (state == kTimeWait && now_ps >= time_wait_deadline_) {
        state = kClosed;
        if (on_event) on_event("closed");
    }
    if (state < kEstablished || state == kTimeWait) return;

    // Retransmission timeout goes back to the oldest byte
    if (rto_deadline_ && now_ps >= rto_deadline_ && snd_nxt != snd_una) {
        rto_expiries++;
        rto_current_ = rto_current_ * 2 > config_.max_rto_ps ? config_.max_rto_ps : rto_current_ * 2;
        u32 resent = (fin_sent_ ? fin_seq_ : snd_nxt) - snd_una;
        if (on_retransmit && resent) on_retransmit(snd_una, resent);
        retransmissions++;
        snd_nxt = snd_una;
        fin_sent_ = false;
        recovery_ = false;
        rto_deadline_ = 0;
    }
    transmit(now_ps);

    // Delayed ACK
    if (delack_deadline_ && now_ps >= delack_deadline_ && !ack_hold) send_ack();
}
