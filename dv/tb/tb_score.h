// Scoreboards and capture checks
#pragma once

#include "tb_common.h"
#include "tb_line.h"
#include "tb_model.h"
#include "tb_packet.h"
#include "tb_peer.h"

// One ingress message and everything seen about it
struct OrderRecord {
    size_t index = 0;
    int kind = 0;
    int dest = 0;
    Bytes bytes;
    bool malformed = false;
    bool readable = true;
    u16 user = 0;
    u64 coid = 0;
    u8 type = 0;
    int session = -1;
    UserEntry user_entry;
    u16 profile_length = 0;
    unsigned backward = 0;      // backward time-base loads before the message     // the profile's length for the type when the message entered
    u64 offer_cycle = 0;        // core cycle in which the harness queued the message
    u64 first_cycle = 0, last_cycle = 0, first_ps = 0, last_ps = 0;
    bool accepted = false;
    int reject = -1;
    unsigned rejects = 0;
    unsigned stream_copies = 0;
    bool lost_allowed = false;
    std::set<int> allowed;     // outcomes a test allows beyond the model's own
};

struct ResponseRecord {
    int kind;
    int dest;
    Bytes bytes;
    u64 time_ps;
};

struct EventRecord {
    int session, state, cause;
    u64 time_ps;
};

// Engine frames as they leave the MAC
class TransmitMonitor {
public:
    struct Session {
        bool open = false;
        u32 iss = 0;
        Bytes stream;
        bool abort_pending = false;
        u64 abort_offset = 0;
        u64 next_boundary = 0;
        unsigned first_segments = 0, resent_segments = 0, max_messages = 0, multi_message_segments = 0;
        unsigned mss_cap = 9000;
        unsigned order_limit = 0;
        bool hole_allowed = false;
        std::map<u64, Bytes> ahead;
    };
    std::function<int(u16)> session_of_port;
    // Returns the frame without its FCS when it passed, empty otherwise
    bool take(const LineFrame& frame, u64 now_ps, Bytes& body, bool& aborted);
    // A frame cut on the line leaves a hole in its session's stream, or in every stream when its header was cut
    void take_cut(const LineFrame& frame);
    unsigned cut = 0;
    std::map<int, Session> sessions;
    unsigned good = 0, aborted = 0, bad_fcs = 0, runts = 0, error_characters = 0, rst_frames = 0;
    unsigned data_aborts = 0, oversize = 0, limit_exceeded = 0;
    std::map<int, unsigned> peer_mss;
    std::function<void(int, u64, const TcpSegment&)> on_data;
};

struct TsharkRow {
    unsigned number = 0;
    double time = 0;
    std::string source;
    unsigned source_port = 0, dest_port = 0;
    u32 seq = 0;
    unsigned length = 0;
    int fcs_status = -1, ip_status = -1, tcp_status = -1;
    bool retransmission = false;
    bool zero_window_probe = false;
};
bool run_tshark(const std::string& path, std::vector<TsharkRow>& rows, std::string& error);

// Retransmissions on the capture against the injected faults
struct RetransmissionAudit {
    unsigned flagged = 0, explained = 0, unexplained = 0, losses = 0, losses_covered = 0;
};
RetransmissionAudit audit_retransmissions(const std::vector<TsharkRow>& rows, u32 engine_ip,
                                          const std::function<int(unsigned)>& session_of_port,
                                          const std::vector<FaultRecord>& faults, bool verbose);
