// TCP endpoint after RFC 9293
#pragma once

#include "tb_common.h"
#include "tb_packet.h"

struct TcpConfig {
    u16 mss = 1460;
    int wscale = 7;
    u32 receive_buffer = 1u << 20;
    u64 delack_ps = 20000000;
    u64 rto_ps = 200000000;
    u64 max_rto_ps = 3200000000ull;
    u64 persist_ps = 50000000;
    u64 time_wait_ps = 10000000;
    u32 iss = 0;
    u32 split_segments = 0;   // when set, each segment carries 1 to this many bytes
    bool ack_every_segment = false;
    bool reassemble = false;  // hold out-of-order segments until the gap fills
    bool answer_keepalive = false;   // ACK an empty segment below rcv_nxt
};

class TcpEndpoint {
public:
    enum State {
        kClosed, kListen, kSynSent, kSynReceived, kEstablished, kFinWait1, kFinWait2,
        kCloseWait, kClosing, kLastAck, kTimeWait
    };
    TcpEndpoint(const TcpConfig& config, Random* random) : config_(config), random_(random) {}

    u32 local_ip = 0, remote_ip = 0;
    u16 local_port = 0, remote_port = 0;

    void listen() { state = kListen; }
    void connect(u64 now_ps);
    void receive(const TcpSegment& segment, u64 now_ps);
    void poll(u64 now_ps);
    void send(const Bytes& data) { send_buffer_.insert(send_buffer_.end(), data.begin(), data.end()); }
    void close() { close_requested_ = true; }
    void reset(u64 now_ps);

    // Delivered bytes waiting for the application
    std::deque<u8> inbox;
    void consumed(size_t count, u64 now_ps);
    // Every in-order byte received, from offset 0
    Bytes stream;

    std::deque<TcpSegment> output;
    State state = kClosed;
    std::string state_name() const;
    u32 config_mss() const { return config_.mss; }
    TcpConfig& config() { return config_; }

    // Negotiated values
    u32 send_mss = 536;
    int send_shift = 0;
    int receive_shift = 0;
    bool peer_sent_wscale = false;
    u32 irs = 0, iss = 0;
    u32 snd_una = 0, snd_nxt = 0, snd_wnd = 0, rcv_nxt = 0;
    u32 advertised_window() const;
    size_t unsent() const {
        return send_buffer_.size() - size_t(snd_nxt - snd_una - (fin_sent_ && seq_le(snd_una, fin_seq_) ? 1 : 0));
    }
    size_t in_flight() const { return size_t(snd_nxt - snd_una); }
    bool fin_received = false;

    // Statistics
    unsigned out_of_order = 0, duplicates = 0, retransmissions = 0, rto_expiries = 0;
    unsigned dup_acks_received = 0, resets_received = 0, mismatched_bytes = 0;
    u64 bytes_received = 0;

    std::function<void(const std::string&)> on_event;
    std::function<void(const TcpSegment&)> on_segment_sent;
    // Sequence number of a data segment the endpoint resent
    std::function<void(u32, u32)> on_retransmit;
    bool ack_hold = false;
    // Send a pure ACK with the current window, also when it shrinks
    void announce_window() { send_ack(); }
private:
    void emit(u8 flags, u32 seq, const Bytes& payload, bool options);
    void send_ack() { emit(kTcpAck, snd_nxt, Bytes(), false); ack_pending_ = 0; delack_deadline_ = 0; }
    void transmit(u64 now_ps);
    void retransmit_one(u64 now_ps);
    void take_data(const TcpSegment& segment, u64 now_ps);
    void process_ack(const TcpSegment& segment, u64 now_ps);
    TcpConfig config_;
    Random* random_;
    std::deque<u8> send_buffer_;
    bool close_requested_ = false;
    bool fin_sent_ = false;
    u32 fin_seq_ = 0;
    u32 wl1_ = 0, wl2_ = 0;
    u64 rto_deadline_ = 0;
    u64 rto_current_ = 0;
    u64 delack_deadline_ = 0;
    u64 persist_deadline_ = 0;
    u64 time_wait_deadline_ = 0;
    u64 syn_deadline_ = 0;
    unsigned ack_pending_ = 0;
    unsigned dup_count_ = 0;
    u32 last_window_sent_ = 0;
    bool recovery_ = false;
    u32 recovery_point_ = 0;
    std::vector<std::pair<u32, Bytes>> held_;
    bool drain_held(u32 window);
};
