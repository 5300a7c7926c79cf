// Venue gateway peer and line faults
#pragma once

#include "tb_common.h"
#include "tb_packet.h"
#include "tb_tcp.h"

#include <memory>

// Venue message lengths in bytes by type, 0 when not allowed
struct VenueProfile {
    u16 length[32] = {0};
};

struct FaultRecord {
    int direction = 0;          // 0 engine to peer, 1 peer to engine
    int session = -1;
    u32 seq = 0;
    u32 length = 0;
    u64 time_ps = 0;
    std::string kind;
};

struct FaultPlan {
    double drop = 0, duplicate = 0, reorder = 0, corrupt_checksum = 0, corrupt_fcs = 0;
    unsigned reorder_distance = 3;
    u64 reorder_timeout_ps = 3000000;
    bool data_only = true;
    bool enabled = false;
    std::set<int> spared;   // sessions the random faults leave alone
};

// Faults on one direction of the line, frames carry their FCS
class FaultInjector {
public:
    FaultInjector(int direction, Random* random) : direction_(direction), random_(random) {}
    FaultPlan plan;
    std::function<int(const TcpSegment&)> session_of;
    void process(const Bytes& frame, u64 now_ps, std::vector<Bytes>& out);
    void poll(u64 now_ps, std::vector<Bytes>& out);
    void drop_next_data(int session, unsigned count) { directed_drop_[session] += count; }
    void corrupt_next_data(int session, bool fcs) { directed_corrupt_[session] = fcs ? 2 : 1; }
    void hold_next_data(int session, unsigned distance) { directed_reorder_[session] = distance; }
    // Drop the next frames of a session that match, control segments and pure ACKs included
    void drop_matching(int session, const std::function<bool(const TcpSegment&)>& match, unsigned count = 1) {
        directed_matches_.push_back({session, match, count});
    }
    void clear_matches() { directed_matches_.clear(); }
    std::vector<FaultRecord> records;
    bool blackhole = false;
    // Every frame that passes is held this long, in order, as a longer line would
    u64 latency_ps = 0;
private:
    struct Match {
        int session;
        std::function<bool(const TcpSegment&)> match;
        unsigned count;
    };
    std::vector<Match> directed_matches_;
    std::deque<std::pair<u64, Bytes>> delayed_;
    void process_now(const Bytes& frame, u64 now_ps, std::vector<Bytes>& out);
    void poll_now(u64 now_ps, std::vector<Bytes>& out);
    void release(u64 now_ps, std::vector<Bytes>& ready, std::vector<Bytes>& out);
    struct Held {
        Bytes frame;
        unsigned remaining;
        u64 deadline_ps;
        unsigned distance;
        int session;
        TcpSegment segment;
        u64 held_ps;
    };
    void hold(const Bytes& frame, const TcpSegment& segment, int session, unsigned distance, u64 now_ps);
    void record(const TcpSegment& segment, int session, u64 now_ps, const char* kind);
    int direction_;
    Random* random_;
    std::vector<Held> held_;
    std::map<int, unsigned> directed_drop_;
    std::map<int, int> directed_corrupt_;
    std::map<int, unsigned> directed_reorder_;
    std::map<int, u32> highest_end_;
    std::map<int, bool> seen_data_;
    bool current_resend_ = false;
};

struct PeerConfig {
    MacAddress mac = MacAddress::from(0x02AABB000001ull);
    MacAddress engine_mac = MacAddress::from(0x02CCDD000001ull);
    u32 engine_ip = 0x0A000001;
    std::vector<u32> venue_ips;
    TcpConfig tcp;
    u32 iss_base = 0x10000000;
    bool random_iss = true;
    VenueProfile profile;
    double fill_probability = 0.3;
    double reject_probability = 0.1;
    double unsolicited_probability = 0.02;
    u8 expected_ttl = 64;
    u8 expected_tos = 0;
    std::vector<MacAddress> aliases;   // further addresses the gateway answers to
    u64 syn_ack_delay_ps = 0;          // each new connection's SYN-ACK is held this long
};

class Peer {
public:
    Peer(const PeerConfig& config, Random* random) : config(config), random_(random) {}
    PeerConfig config;

    struct Connection {
        int session = -1;
        int index = 0;
        std::unique_ptr<TcpEndpoint> tcp;
        Bytes pending;             // host bytes not yet parsed into messages
        bool paused = false;
        u64 established_ps = 0;
        std::vector<Bytes> host_messages;
        std::vector<Bytes> venue_messages;
        u64 venue_bytes_queued = 0;
        bool aborted = false;
    };

    void receive(const Bytes& frame_without_fcs, u64 now_ps);
    void poll(u64 now_ps);
    std::deque<Bytes> frames_out;   // without FCS

    std::function<int(u16)> session_of_port;
    std::map<int, u32> receive_buffer_of_session;
    std::map<int, u32> iss_of_session;
    std::vector<std::unique_ptr<Connection>> connections;
    Connection* current(int session);
    void pause(int session, bool paused);
    void reset(int session, u64 now_ps);
    void hold_acks(int session, bool hold);
    void set_receive_buffer(int session, u32 bytes);
    void send_unsolicited(int session, u8 type);

    // Checks of engine frames
    unsigned ip_checksum_errors = 0, tcp_checksum_errors = 0, header_errors = 0;
    unsigned arp_requests = 0, unmatched = 0, rst_received = 0, syn_received = 0;
    unsigned oversize_segments = 0;
    std::vector<TcpSegment> syns;
    std::string last_problem;
    std::function<void(int, const std::string&)> on_event;
    std::function<void(int, const TcpSegment&, u64)> on_engine_segment;
private:
    Connection* find(const TcpSegment& segment);
    void venue(Connection& connection, u64 now_ps);
    Bytes make_message(u8 type, u64 coid);
    void flush_output(Connection& connection);
    Random* random_;
    std::deque<std::pair<u64, Bytes>> held_;
};

const char* fault_direction_name(int direction);
