// 25GMII coding and pcap capture
#include "tb_line.h"

void XgmiiEncoder::push(const Bytes& frame, int lane, unsigned gap, bool error_character) {
    Pending pending;
    pending.bytes = frame;
    pending.lane = lane;
    pending.gap = gap < 12 ? 12 : gap;
    pending.error_character = error_character;
    queue_.push_back(pending);
}

void XgmiiEncoder::expand() {
    Pending frame = queue_.front();
    queue_.pop_front();

    // Align the start character
    u64 position = position_ + characters_.size();
    while ((position % 8) != u64(frame.lane)) {
        characters_.push_back({kXgIdle, true});
        position++;
    }

    // Preamble, data, terminate and gap
    characters_.push_back({kXgStart, true});
    for (int i = 0; i < 6; i++) characters_.push_back({kXgPreamble, false});
    characters_.push_back({kXgSfd, false});
    size_t error_at = frame.error_character ? frame.bytes.size() / 2 : size_t(-1);
    for (size_t i = 0; i < frame.bytes.size(); i++) {
        if (i == error_at) characters_.push_back({kXgError, true});
        else characters_.push_back({frame.bytes[i], false});
    }
    characters_.push_back({kXgTerminate, true});
    for (unsigned i = 1; i < frame.gap; i++) characters_.push_back({kXgIdle, true});
}

void XgmiiEncoder::next(u64& data, u8& control, u64 now_ps, std::vector<u64>*) {
    while (characters_.size() < 8 && !queue_.empty()) expand();
    data = 0;
    control = 0;
    int terminate = -1;
    for (int lane = 0; lane < 8; lane++) {
        u8 value = kXgIdle;
        bool is_control = true;
        if (!characters_.empty()) {
            value = characters_.front().first;
            is_control = characters_.front().second;
            characters_.pop_front();
        }
        if (is_control && value == kXgTerminate) terminate = lane;
        data |= u64(value) << (8 * lane);
        if (is_control) control |= u8(1 << lane);
    }
    position_ += 8;
    if (terminate >= 0 && on_terminate) on_terminate(now_ps, terminate);
}

void XgmiiDecoder::violation(const std::string& text) {
    violations++;
    last_violation = text;
}

void XgmiiDecoder::end_cut(u64 now_ps) {
    if (!cut_allowed) violation("frame cut by idles");
    cut_frames++;
    current_.end_ps = now_ps;
    current_.cut = true;
    cut.push_back(current_);
    state_ = kIdle;
    gap_count_ = 1;
    gap_counting_ = true;
}

void XgmiiDecoder::feed(u64 data, u8 control, u64 now_ps, u64 cycle) {
    for (int lane = 0; lane < 8; lane++) {
        u8 value = u8(data >> (8 * lane));
        bool is_control = (control >> lane) & 1;
        switch (state_) {
        case kIdle:
            if (is_control && value == kXgStart) {
                if (lane != 0 && lane0_only) violation("start character outside lane 0");
                if (lane != 0 && lane != 4) violation("start character in lane " + std::to_string(lane));
                if (gap_counting_ && gap_count_ < minimum_gap)
                    violation("inter-frame gap of " + std::to_string(gap_count_) + " characters");
                current_ = LineFrame();
                current_.start_ps = now_ps;
                current_.start_cycle = cycle;
                current_.start_lane = lane;
                current_.gap_before = gap_count_;
                last_start_ps = now_ps;
                if (on_start) on_start(now_ps, cycle);
                preamble_count_ = 0;
                state_ = kPreamble;
                gap_counting_ = false;
            } else if (is_control && value == kXgIdle) {
                gap_count_++;
            } else {
                violation("non-idle character between frames");
                gap_count_++;
            }
            break;
        case kPreamble:
            if (is_control && value == kXgIdle) {
                end_cut(now_ps);
            } else if (preamble_count_ < 6) {
                if (is_control || value != kXgPreamble) current_.bad_preamble = true;
                preamble_count_++;
            } else {
                if (is_control || value != kXgSfd) current_.bad_preamble = true;
                state_ = kData;
            }
            break;
        case kData:
            if (is_control && value == kXgTerminate) {
                current_.end_ps = now_ps;
                if (current_.bad_preamble) violation("bad preamble or SFD");
                frames.push_back(current_);
                state_ = kIdle;
                gap_count_ = 1;
                gap_counting_ = true;
            } else if (is_control && value == kXgIdle) {
                end_cut(now_ps);
            } else if (is_control) {
                current_.error_character = true;
                if (value != kXgError) violation("control character inside a frame");
            } else {
                current_.bytes.push_back(value);
                if (current_.bytes.size() > 20000) {
                    violation("frame without terminate");
                    state_ = kIdle;
                }
            }
            break;
        }
    }
}

bool PcapWriter::open(const std::string& file_path) {
    path = file_path;
    file_ = std::fopen(file_path.c_str(), "wb");
    if (!file_) return false;
    u8 header[24] = {0};
    put32le(header, 0xA1B23C4D);
    put16le(header + 4, 2);
    put16le(header + 6, 4);
    put32le(header + 16, 65535);
    put32le(header + 20, 1);
    std::fwrite(header, 1, 24, file_);
    return true;
}

void PcapWriter::write(const Bytes& frame, u64 time_ps) {
    if (!file_) return;
    u8 header[16];
    u64 ns = time_ps / 1000;
    put32le(header, u32(ns / 1000000000ull));
    put32le(header + 4, u32(ns % 1000000000ull));
    put32le(header + 8, u32(frame.size()));
    put32le(header + 12, u32(frame.size()));
    std::fwrite(header, 1, 16, file_);
    std::fwrite(frame.data(), 1, frame.size(), file_);
    count++;
}

void PcapWriter::close() {
    if (file_) std::fclose(file_);
    file_ = nullptr;
}
