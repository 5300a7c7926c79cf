// Ethernet, ARP, IPv4 and TCP frames
#pragma once

#include "tb_common.h"

constexpr u16 kEtherTypeIpv4 = 0x0800;
constexpr u16 kEtherTypeArp = 0x0806;
constexpr u8 kTcpFin = 0x01;
constexpr u8 kTcpSyn = 0x02;
constexpr u8 kTcpRst = 0x04;
constexpr u8 kTcpPsh = 0x08;
constexpr u8 kTcpAck = 0x10;

struct MacAddress {
    u8 bytes[6] = {0, 0, 0, 0, 0, 0};
    bool operator==(const MacAddress& other) const {
        for (int i = 0; i < 6; i++) if (bytes[i] != other.bytes[i]) return false;
        return true;
    }
    u64 value() const { u64 v = 0; for (int i = 0; i < 6; i++) v = (v << 8) | bytes[i]; return v; }
    static MacAddress from(u64 v) { MacAddress m; for (int i = 5; i >= 0; i--) { m.bytes[i] = u8(v); v >>= 8; } return m; }
};

struct TcpSegment {
    u32 source_ip = 0, dest_ip = 0;
    u16 source_port = 0, dest_port = 0;
    u32 seq = 0, ack = 0;
    u8 flags = 0;
    u16 window = 0;
    int mss_option = -1;
    int wscale_option = -1;
    Bytes payload;
    u8 ttl = 64, tos = 0;
    u16 ip_id = 0;
    bool ip_checksum_ok = true;
    bool tcp_checksum_ok = true;
    u32 seq_length() const {
        return u32(payload.size()) + ((flags & kTcpSyn) ? 1 : 0) + ((flags & kTcpFin) ? 1 : 0);
    }
};

struct ArpPacket {
    u16 operation = 0;
    MacAddress sender_mac, target_mac;
    u32 sender_ip = 0, target_ip = 0;
};

struct ParsedFrame {
    enum Kind { kOther, kArp, kTcp, kMalformed } kind = kOther;
    MacAddress dest, source;
    u16 ether_type = 0;
    ArpPacket arp;
    TcpSegment tcp;
    std::string problem;
};

u32 frame_crc(const u8* data, size_t length);
u16 ones_sum(const u8* data, size_t length, u32 initial = 0);
Bytes build_tcp_frame(const MacAddress& dest, const MacAddress& source, const TcpSegment& segment,
                      bool corrupt_tcp_checksum = false);
Bytes build_arp_frame(const MacAddress& dest, const MacAddress& source, const ArpPacket& arp);
void append_fcs(Bytes& frame, bool poison = false);
ParsedFrame parse_frame(const Bytes& frame_without_fcs);
std::string ip_text(u32 address);
