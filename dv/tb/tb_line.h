// 25GMII coding and pcap capture
#pragma once

#include "tb_common.h"

constexpr u8 kXgIdle = 0x07;
constexpr u8 kXgStart = 0xFB;
constexpr u8 kXgTerminate = 0xFD;
constexpr u8 kXgError = 0xFE;
constexpr u8 kXgPreamble = 0x55;
constexpr u8 kXgSfd = 0xD5;

// Frame as seen on a 25GMII, FCS included
struct LineFrame {
    Bytes bytes;
    u64 start_ps = 0;
    u64 end_ps = 0;
    u64 start_cycle = 0;
    int start_lane = 0;
    bool error_character = false;
    bool bad_preamble = false;
    unsigned gap_before = 0;
    bool cut = false;
};

// Frames to 25GMII characters, start in lane 0 or lane 4
class XgmiiEncoder {
public:
    struct Pending {
        Bytes bytes;
        int lane = 0;
        unsigned gap = 12;
        bool error_character = false;
    };
    void push(const Bytes& frame_with_fcs, int lane, unsigned gap, bool error_character = false);
    void next(u64& data, u8& control, u64 now_ps, std::vector<u64>* terminate_times = nullptr);
    bool idle() const { return characters_.empty() && queue_.empty(); }
    size_t queued() const { return queue_.size(); }
    void clear() { queue_.clear(); characters_.clear(); }
    // Time of the beat that carried each frame's terminate, and the terminate's lane
    std::function<void(u64, int)> on_terminate;
private:
    void expand();
    std::deque<Pending> queue_;
    std::deque<std::pair<u8, bool>> characters_;
    u64 position_ = 0;
};

// 25GMII characters to frames
class XgmiiDecoder {
public:
    void feed(u64 data, u8 control, u64 now_ps, u64 cycle);
    std::deque<LineFrame> frames;
    unsigned violations = 0;
    std::string last_violation;
    bool in_frame() const { return state_ != kIdle; }
    bool lane0_only = true;
    unsigned minimum_gap = 12;
    // A MAC reset may cut a frame with idles, which then ends the frame without a violation
    bool cut_allowed = false;
    unsigned cut_frames = 0;
    std::deque<LineFrame> cut;
    // Time of the most recent start character
    u64 last_start_ps = 0;
    std::function<void(u64, u64)> on_start;
private:
    void violation(const std::string& text);
    void end_cut(u64 now_ps);
    enum State { kIdle, kPreamble, kData } state_ = kIdle;
    LineFrame current_;
    int preamble_count_ = 0;
    unsigned gap_count_ = 1000;
    bool gap_counting_ = false;
};

// Capture file, LINKTYPE_ETHERNET with the FCS kept
class PcapWriter {
public:
    bool open(const std::string& path);
    void write(const Bytes& frame, u64 time_ps);
    void close();
    ~PcapWriter() { close(); }
    unsigned count = 0;
    std::string path;
private:
    FILE* file_ = nullptr;
};
