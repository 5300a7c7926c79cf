// Helpers shared by the top-level test files
#pragma once

#include "tb_bench.h"

#include <set>

constexpr u64 kRatePerSecond = 1099;             // 2^-40 tokens per ns for one order per second
constexpr u64 kRateTenMillion = 10995116277ull;   // ten million orders per second

extern const u8 kOrderTypes[];
extern const size_t kOrderTypeCount;

void standard_profile(u16 lengths[32]);
u16 type_length(u8 type);
void setup_common(Bench& bench, int sessions, int users_per_session, bool venue_buckets = true);
u16 random_user(Bench& bench, int session, int users_per_session);
void push_random_orders(Bench& bench, int count, int sessions, int users_per_session);
bool settle(Bench& bench, double timeout_us, double quiet_us = 60);
void end_test(Bench& bench);
void quiet_venue(Bench& bench);
void close_venue_side(Peer::Connection* connection);
void release_orders(Bench& bench, int session, size_t first);
bool wait_event(Bench& bench, int session, int state, size_t since, double timeout_us);
u32 counter(Bench& bench, int session, int index);
unsigned count_rejects(Bench& bench, int reason, int session = -1);
std::vector<Beat> truncate_beats(const Bytes& bytes, size_t keep_beats);
size_t abort_under_stream(Bench& bench, int users);

// One rate and burst of a bucket bound measurement, and what its orders came to
struct BucketCase {
    u16 user;
    double per_second;
    u32 burst;
    u64 rate = 0;
    u64 start_tb = 0;
    size_t first = 0;
    u64 cycles = 0;
    unsigned admitted = 0, rejected = 0, rate_rejects = 0, queue_rejects = 0, queue_rejects_late = 0;
    double wait_ns = 0, elapsed_ns = 0, bound = 0, shortfall = 0;
};
void bucket_case_start(Bench& bench, BucketCase& item);
void bucket_case_finish(Bench& bench, BucketCase& item, double settle_us);
void bucket_verdict(const char* name, double worst, bool measured, const char* unmeasured);

// One corner of a bucket sweep, which drains the burst and jumps the time base or offers orders for a while
struct BucketCorner {
    double per_second;
    u32 burst;
    double jump_s;
    int jumps;
    double offer_us;
};

// How a bucket sweep offers its orders, moves the time base and judges each corner
struct BucketSweep {
    double settle_us = 3000;
    std::function<void(const BucketCorner&, BucketCase&)> prepare;
    std::function<void(const BucketCorner&, BucketCase&)> drain;
    std::function<u64(const BucketCorner&, const BucketCase&)> step;
    std::function<void(const BucketCorner&, BucketCase&, int)> after_jump;
    std::function<bool(const BucketCase&)> reached;
    std::function<void(const BucketCorner&, const BucketCase&)> report;
};
double run_bucket_corners(Bench& bench, const std::vector<BucketCorner>& corners, const BucketSweep& sweep,
                          bool& measured);
bool open_bucket_session(Bench& bench, const char* name, const SessionSettings& settings);
void judge_bucket_corners(Bench& bench, const char* name, const std::vector<BucketCorner>& corners,
                          const BucketSweep& sweep, const char* unmeasured);

// Engine frames with their FCS checked by zlib
struct EngineFrame {
    ParsedFrame parsed;
    u64 start_ps = 0;
    bool good = false, poisoned = false, error_character = false;
    size_t size = 0;
    Bytes bytes;
};

struct EngineLog {
    std::vector<EngineFrame> frames;
    std::function<void(const EngineFrame&)> also;
    void attach(Bench& bench) {
        bench.on_engine_frame = [this](const LineFrame& frame) {
            EngineFrame entry;
            entry.start_ps = frame.start_ps;
            entry.size = frame.bytes.size();
            entry.error_character = frame.error_character;
            entry.bytes = frame.bytes;
            if (frame.bytes.size() >= 18) {
                size_t length = frame.bytes.size() - 4;
                u32 crc = frame_crc(frame.bytes.data(), length);
                u32 fcs = get32le(&frame.bytes[length]);
                entry.good = fcs == crc;
                entry.poisoned = fcs == ~crc;
                entry.parsed = parse_frame(Bytes(frame.bytes.begin(), frame.bytes.begin() + long(length)));
            }
            frames.push_back(entry);
            if (also) also(entry);
        };
    }
};

// Frames that reached the engine's receive port
struct ArrivalLog {
    struct Entry {
        ParsedFrame parsed;
        u64 arrival_ps;
        bool good;
        Bytes bytes;
        u64 last_byte_ps;
    };
    std::vector<Entry> frames;
    std::function<void(const Entry&)> also;
    void attach(Bench& bench) {
        bench.on_engine_receive = [this, &bench](const Bytes& frame, u64 arrival_ps) {
            Entry entry{ParsedFrame(), arrival_ps, false, frame, bench.receive_last_byte_ps};
            if (frame.size() >= 18) {
                size_t length = frame.size() - 4;
                entry.good = frame_crc(frame.data(), length) == get32le(&frame[length]);
                entry.parsed = parse_frame(Bytes(frame.begin(), frame.begin() + long(length)));
            }
            frames.push_back(entry);
            if (also) also(frames.back());
        };
    }
};

// Time on the line of a frame of this many bytes with its FCS, preamble and minimum gap
constexpr u64 kLinePsPerByte = 320;
inline u64 line_ps(size_t bytes) { return u64(bytes + 8 + 12) * kLinePsPerByte; }

// End of a frame on the line, from its start character
inline u64 frame_end_ps(const EngineFrame& frame) { return frame.start_ps + u64(frame.size + 8) * kLinePsPerByte; }

// A due delayed ACK may wait for the frame on the line at its deadline and for one 1,518-byte frame granted
// before it, and takes up to 200 ns through the receive path, the timer and the way to the line
constexpr u64 kDelackFramePs = (1518 + 8 + 12) * kLinePsPerByte;
constexpr u64 kDelackMarginPs = 200000;
u64 delack_bound_ps(const EngineLog& log, size_t from, u64 due_ps);

// Good TCP frame of a session's port
inline bool is_tcp_of(const EngineFrame& frame, u16 port) {
    return frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port;
}

// Good data frame of a session's port at a sequence number
inline bool is_tcp_data(const EngineFrame& frame, u16 port, u32 seq) {
    return frame.good && frame.parsed.kind == ParsedFrame::kTcp && frame.parsed.tcp.source_port == port &&
           frame.parsed.tcp.seq == seq && !frame.parsed.tcp.payload.empty();
}

// Scans of the engine's data frames of a port from a log position on
const EngineFrame* first_data_frame(const EngineLog& log, size_t from, u16 port);
std::vector<const EngineFrame*> data_copies(const EngineLog& log, size_t from, u16 port, u32 seq);
bool first_data_resent(const EngineLog& log, size_t from, u16 port, u32& first_seq);

// Closed window of session 0 toward a paused venue, and the engine's first probe into it
void mark_zero_window(Bench& bench);
const EngineFrame* fill_window_to_probe(Bench& bench, const EngineLog& log, u16 port, Peer::Connection* connection,
                                        int orders, const char* what);

// Quiet peer, sessions opened in turn, segments for no session and their answers, and long frames on the line
bool open_quiet(Bench& bench, const std::vector<SessionSettings>& sessions, int users_per_session = 2,
                const std::function<void()>& before_open = nullptr, double settle_us = 200, double quiet_us = 60);
SessionSettings jumbo_session();
TcpSegment stranger_segment(u16 source_port, u8 flags, u32 seq, u32 ack, size_t length, Random& random,
                            u32 source_ip = venue_ip(1));
std::vector<const EngineFrame*> answers_to(const EngineLog& log, size_t from, const TcpSegment& segment,
                                           bool poisoned = false);
bool in_long_frame(Bench& bench, u64& frame_start_ps, u64 cycles = 100, double timeout_us = 200);

inline void run_to(Bench& bench, u64 time_ps) {
    while (bench.now_ps < time_ps) bench.step();
}

// Frame from the line side, queued behind the peer's own frames
inline void inject(Bench& bench, Bytes frame, bool bad_fcs = false, bool error_character = false) {
    append_fcs(frame);
    if (bad_fcs) frame[frame.size() - 1] ^= 0x5A;
    bench.phy_tx.push(frame, 0, 12, error_character);
    bench.receive_in_flight.push_back(frame);
}

inline Bytes tcp_to_engine(const TcpSegment& segment) {
    return build_tcp_frame(MacAddress::from(kEngineMac), MacAddress::from(kGatewayMac), segment);
}

inline Bytes arp_frame(u64 dest, u64 source, u16 operation, u64 sender_mac, u32 sender_ip, u64 target_mac,
                       u32 target_ip) {
    ArpPacket arp;
    arp.operation = operation;
    arp.sender_mac = MacAddress::from(sender_mac);
    arp.sender_ip = sender_ip;
    arp.target_mac = MacAddress::from(target_mac);
    arp.target_ip = target_ip;
    return build_arp_frame(MacAddress::from(dest), MacAddress::from(source), arp);
}

// Segment of the peer's connection for a session, as the peer would send it next
inline TcpSegment peer_segment(Bench& bench, int session, const Bytes& payload) {
    TcpSegment segment;
    Peer::Connection* connection = bench.peer->current(session);
    segment.source_ip = venue_ip(session);
    segment.dest_ip = kEngineIp;
    segment.source_port = u16(kRemotePortBase + session);
    segment.dest_port = bench.session_port(session);
    if (connection) {
        segment.seq = connection->tcp->snd_nxt;
        segment.ack = connection->tcp->rcv_nxt;
        segment.window = u16(connection->tcp->advertised_window());
    }
    segment.flags = kTcpAck | (payload.empty() ? 0 : kTcpPsh);
    segment.payload = payload;
    return segment;
}

// Last ACK and window that the peer sent to a session's port, leaving out the frames the test made itself
struct PeerAck {
    u32 ack = 0;
    u16 window = 0;
    bool seen = false;
    std::set<Bytes> crafted_frames;
    std::set<u16> crafted_ids;
    void follow(ArrivalLog& arrivals, u16 port) {
        arrivals.also = [this, port](const ArrivalLog::Entry& entry) {
            if (!entry.good || entry.parsed.kind != ParsedFrame::kTcp || entry.parsed.tcp.dest_port != port) return;
            if (crafted_frames.count(entry.bytes) || crafted_ids.count(entry.parsed.tcp.ip_id)) return;
            ack = entry.parsed.tcp.ack;
            window = entry.parsed.tcp.window;
            seen = true;
        };
    }
};

// Attach both logs with the follower of a port's venue ACKs, and let the venue acknowledge one order of session 0
// so that its last ACK and window are known
inline bool learn_venue_ack(Bench& bench, EngineLog& log, ArrivalLog& arrivals, PeerAck& peer_ack, u16 port,
                            double settle_us, double quiet_us) {
    log.attach(bench);
    peer_ack.follow(arrivals, port);
    arrivals.attach(bench);
    bench.push_order(1, 3, 32);
    settle(bench, settle_us, quiet_us);
    return peer_ack.seen;
}

// Fault from the peer's side, so that the scoreboard allows what follows from it
inline void record_fault(Bench& bench, int session, const char* kind) {
    FaultRecord record;
    record.direction = 1;
    record.session = session;
    record.time_ps = bench.now_ps;
    record.kind = kind;
    bench.extra_faults.push_back(record);
}

// Hold the peer's ACKs of session 0 and send three segments of one order each, which stay unacknowledged
inline void hold_three_segments(Bench& bench) {
    bench.peer->hold_acks(0, true);
    unsigned sent_before = bench.monitor.sessions[0].first_segments;
    for (unsigned i = 0; i < 3; i++) {
        bench.push_order(1, 3, 32);
        bench.run_until([&] { return bench.monitor.sessions[0].first_segments > sent_before + i; }, 50,
                        "a segment of session 0");
    }
}

// Three duplicate ACKs of session 0, told apart by their IP identification from first_id on
inline std::vector<Bytes> duplicate_acks(Bench& bench, u32 una, u16 window, u16 first_id) {
    std::vector<Bytes> frames;
    for (int k = 0; k < 3; k++) {
        TcpSegment ack = peer_segment(bench, 0, Bytes());
        ack.ack = una;
        ack.window = window;
        ack.ip_id = u16(first_id + k);
        frames.push_back(tcp_to_engine(ack));
    }
    return frames;
}

// Hold three segments of session 0 and inject the first two of its duplicate ACKs, which the follower of
// the peer's ACKs ignores. The caller sends the third, the last of the frames returned.
struct DuplicateAcks {
    u32 una;
    std::vector<Bytes> frames;
};

inline DuplicateAcks inject_two_duplicate_acks(Bench& bench, PeerAck& peer_ack, u16 first_id) {
    DuplicateAcks dup;
    dup.una = peer_ack.ack;
    u16 window = peer_ack.window;
    hold_three_segments(bench);
    dup.frames = duplicate_acks(bench, dup.una, window, first_id);
    for (int k = 0; k < 3; k++) peer_ack.crafted_ids.insert(u16(first_id + k));
    record_fault(bench, 0, "duplicate ACKs");
    inject(bench, dup.frames[0]);
    inject(bench, dup.frames[1]);
    bench.run_ns(1000);
    return dup;
}

// Where a frame met a resend on the line
enum class ResendMeeting { kBefore, kAborted, kAfter, kUnseen };
const char* meeting_name(ResendMeeting meeting, const char* after);
void sweep_meetings(const char* name, const char* frame, const char* after, double low_ns, double high_ns,
                    int half_width, const std::function<ResendMeeting(double)>& play);

// Lost segment of session 0 whose RTO deadline a round's stimulus is placed against
const EngineFrame* lose_next_segment(Bench& bench, const EngineLog& log, u16 port, u32 lost_seq, const char* name,
                                     int round);
void run_to_stimulus(Bench& bench, u64 deadline_ps, double offset_ns, u64 lead_ps);

// Report a sweep and fail it when it did not reach its premise often enough
void judge_sweep(const char* name, unsigned rounds, unsigned reached, unsigned needed, const char* premise);

// Global error counter by index
u32 error_counter(Bench& bench, int index);

// Venue message of a type and length, valid or forbidden by the session's receive profile
Bytes venue_message(Bench& bench, u8 type, u16 length);

// First event of a session and state, and the latest event of a session, from an event position on
const EventRecord* find_event(Bench& bench, int session, int state, size_t since);
const EventRecord* last_event(Bench& bench, int session, size_t since);

// Cause of a session's first event of a state from an event position on, -1 if none
int event_cause(Bench& bench, int session, int state, size_t since);

// Check one RST against RFC 9293 section 3.10.7.1 and the specification's frame
void check_reset(const char* name, const EngineFrame& frame, const TcpSegment& segment, u64 source_mac, u8 ttl,
                 u8 tos);

// First good frame of a port from a log position on that acknowledges a sequence number
const EngineFrame* acknowledging(const EngineLog& log, size_t from, u16 port, u32 ack);

// Last byte of the last venue data segment of a port that reached the engine, from an arrival position on
u64 venue_data_ps(const ArrivalLog& arrivals, size_t from, u16 port);

// Test lists of the other test files, joined into test_list()
const std::vector<TestEntry>& fast_path_tests();
const std::vector<TestEntry>& recovery_tests();
const std::vector<TestEntry>& link_tests();
const std::vector<TestEntry>& scale_tests();
const std::vector<TestEntry>& preempt_tests();
const std::vector<TestEntry>& settings_tests();
const std::vector<TestEntry>& send_tests();
const std::vector<TestEntry>& conn_tests();
const std::vector<TestEntry>& probe_tests();
const std::vector<TestEntry>& review_tests();
const std::vector<TestEntry>& window_tests();
const std::vector<TestEntry>& control_tests();
const std::vector<TestEntry>& control_fin_tests();
const std::vector<TestEntry>& cover_tests();
const std::vector<TestEntry>& place_tests();
