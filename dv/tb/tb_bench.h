// Top-level bench around bk_toe
#pragma once

#include "tb_common.h"
#include "tb_line.h"
#include "tb_model.h"
#include "tb_packet.h"
#include "tb_peer.h"
#include "tb_score.h"

#include <memory>

class Vbk_toe;
class VerilatedContext;

constexpr u32 kEngineIp = 0x0A000001;
constexpr u64 kEngineMac = 0x02CCDD000001ull;
constexpr u64 kGatewayMac = 0x02AABB000001ull;
constexpr u16 kLocalPortBase = 41000;
constexpr u16 kRemotePortBase = 9000;

inline u32 venue_ip(int session) { return 0x0A010101u + u32(session % 4); }

struct Beat {
    u8 data[32] = {0};
    u32 keep = 0;
    bool last = false;
};

struct SessionSettings {
    u32 ctrl = 0;
    u32 mss = 1460;
    u32 wscale = 7;
    u32 receive_profile = 0;
    u32 receive_window = 262144;
    u32 cutoff = 2000;
    u32 order_limit = 0;
    u32 queue_limit = 0;
    u32 partition_base = 0;
    u32 partition_size = 4;
    u32 min_rto = 200000;
    u32 max_rto = 10000000;
    u32 delack = 20000;
    u32 keepalive = 0;
    bool static_next_hop = true;
};

struct Options {
    u64 seed = 1;
    std::string out = ".";
    std::string test;
    bool verbose = false;
    unsigned assertion_limit = 20;
};

class Bench {
public:
    explicit Bench(const Options& options);
    ~Bench();
    Options options;
    Random random;
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vbk_toe> top;

    // Timeline
    u64 now_ps = 0;
    u64 core_cycle = 0, mac_cycle = 0;
    void step();
    bool run_until(const std::function<bool()>& done, double timeout_us, const char* what);
    void run_ns(double ns);
    u64 watchdog_cycles = 20000000;
    // No rising edge of clk before this time, as from a core clock slower than mac_clk
    u64 core_hold_until_ps = 0;
    u64 progress_cycle = 0;

    // Resets of each domain
    void core_reset(unsigned cycles);
    void mac_reset(unsigned cycles);
    bool core_in_reset() const { return core_reset_left_ > 0; }
    bool mac_in_reset() const { return mac_reset_left_ > 0; }
    u64 core_release_cycle = 0, mac_release_cycle = 0, mac_release_ps = 0;
    std::function<void()> on_core_release, on_mac_release;
    bool startup();

    // Order source
    size_t push_message(const std::vector<Beat>& beats, int kind, int dest, const Bytes& bytes, bool malformed,
                        bool readable);
    size_t push_order(u16 user, u8 type, u16 length, u64* coid_out = nullptr);
    size_t push_session_message(int session, u8 type, u16 length);
    size_t push_flush(int session);
    static std::vector<Beat> beats_of(const Bytes& bytes);
    Bytes make_message(u8 type, u16 length, u64 coid);
    u64 next_coid(u16 user) { return (coid_serial_++ << 14) | user; }
    double ingress_gap = 0.2;
    bool ingress_idle() const { return ingress_.empty() && !ingress_active_; }
    size_t ingress_pending() const { return ingress_.size() + (ingress_active_ ? 1 : 0); }
    std::function<void(size_t)> on_order_accepted;

    // Response sink
    double response_backpressure = 0.3;
    std::vector<ResponseRecord> responses;
    std::vector<EventRecord> events;
    std::function<void(const ResponseRecord&)> on_response;

    // Register port
    u8 write(u16 address, u32 data, u8 strobe = 0xF);
    u32 read(u16 address, u8* response = nullptr);
    struct AxiWrite {
        u16 address;
        u32 data;
        u8 strobe;
        int address_delay, data_delay;
        bool address_done = false, data_done = false, done = false, lost = false;
        u8 response = 0;
        u64 issue_cycle = 0, accept_cycle = 0, response_cycle = 0;
    };
    struct AxiRead {
        u16 address;
        int delay;
        bool address_done = false, done = false, lost = false;
        u32 data = 0;
        u8 response = 0;
        u64 issue_cycle = 0, response_cycle = 0;
    };
    std::shared_ptr<AxiWrite> post_write(u16 address, u32 data, u8 strobe = 0xF);
    std::shared_ptr<AxiRead> post_read(u16 address);
    double axil_delay_probability = 0.3;
    u64 last_write_accept_cycle = 0, last_write_response_cycle = 0;

    // Register helpers
    void program_globals();
    void program_profile(int profile, const u16 lengths[32]);
    bool write_user(u16 user, int session, int profile, bool enable);
    bool write_bucket(u32 index, u64 rate, u32 burst);
    bool read_bucket(u32 index, u32& tokens);
    bool table_done(u16 command_address, u64 accept_cycle);
    void write_session(int session, const SessionSettings& settings);
    void command(int session, u32 command);
    bool open_session(int session, const SessionSettings& settings, double timeout_us = 400);
    bool wait_state(int session, int state, double timeout_us, size_t since = 0);
    int session_state(int session);
    void load_timebase(u64 value);
    u16 session_port(int session) const { return u16(kLocalPortBase + 64 * epoch + session); }
    int session_of_port(unsigned port) const {
        return port >= kLocalPortBase ? int((port - kLocalPortBase) % 64) : -1;
    }

    // Reference model state
    ProfileModel profiles;
    UserEntry users[16384];
    struct BucketWrite {
        u32 index;
        u64 rate;
        u32 burst;
        u64 early, late;
        size_t before_order;
        unsigned backward;
    };
    unsigned backward_loads = 0;
    std::vector<BucketWrite> bucket_writes;
    TimeBaseModel timebase;
    SessionSettings settings[64];
    bool queue_may_fill[64] = {false};
    std::vector<std::pair<u64, u64>> unstable[64];   // times a session may change state
    u64 unstable_since[64] = {0};
    int epoch = 0;

    // Line
    XgmiiEncoder phy_tx;
    XgmiiDecoder phy_rx;
    TransmitMonitor monitor;
    std::unique_ptr<Peer> peer;
    FaultInjector to_peer{0, &random}, to_engine{1, &random};
    PcapWriter capture, aborted_capture;
    double lane4_probability = 0.5;
    bool line_enabled = true;
    std::function<void(const LineFrame&)> on_engine_frame;
    // Frame sent to the engine, with the time its terminate reaches the port
    std::function<void(const Bytes&, u64)> on_engine_receive;
    std::deque<Bytes> receive_in_flight;
    // Sampling edge of the last byte of the frame being handed to on_engine_receive
    u64 receive_last_byte_ps = 0;
    std::vector<FaultRecord> extra_faults;

    // Scoreboard
    std::vector<OrderRecord> orders;
    std::map<u64, size_t> order_of_coid;
    void final_checks(bool tshark = true);
    unsigned irq_changes = 0;
    bool irq_level = false;
    unsigned sva_errors = 0;
    bool started = false;

    void trace_frame(const char* side, const Bytes& frame, u64 time_ps);

private:
    u64 core_reset_start_ = 0;
    int trace_line_ = 12;
    void core_rise();
    void mac_rise();
    void drive_core();
    void handle_response(const ResponseRecord& response);
    void check_streams();
    void check_outcomes();
    void check_venue_responses();
    void check_capture();
    Bytes response_buffer_;
    int response_kind_ = -1, response_dest_ = -1;
    std::deque<size_t> ingress_;
    bool ingress_active_ = false;
    size_t ingress_beat_ = 0;
    bool ingress_valid_ = false;
    std::deque<std::shared_ptr<AxiWrite>> writes_, writes_waiting_;
    std::deque<std::shared_ptr<AxiRead>> reads_, reads_waiting_;
    std::map<size_t, std::vector<Beat>> beats_;
    std::map<int, std::pair<size_t, size_t>> venue_cursor_;
    u64 coid_serial_ = 1;
    u64 next_core_ps_ = 0, next_mac_ps_ = 0;
    bool core_high_ = false, mac_high_ = false;
    unsigned core_reset_left_ = 0, mac_reset_left_ = 0;
    bool rsp_ready_ = false, bready_ = false, rready_ = false;
};

struct TestEntry {
    const char* name;
    std::function<void(Bench&)> body;
};
const std::vector<TestEntry>& test_list();
int run_bench_test(const Options& options, const std::function<void(Bench&)>& body);
