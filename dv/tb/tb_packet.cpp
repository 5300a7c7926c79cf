// Ethernet, ARP, IPv4 and TCP frames
#include "tb_packet.h"

#include <zlib.h>

u32 frame_crc(const u8* data, size_t length) {
    return u32(crc32(crc32(0L, Z_NULL, 0), data, uInt(length)));
}

u16 ones_sum(const u8* data, size_t length, u32 initial) {
    u32 sum = initial;
    for (size_t i = 0; i + 1 < length; i += 2) sum += get16be(data + i);
    if (length & 1) sum += u32(data[length - 1]) << 8;
    while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
    return u16(sum);
}

static u32 pseudo_header_sum(u32 source, u32 dest, u32 tcp_length) {
    u8 pseudo[12];
    put32be(pseudo, source);
    put32be(pseudo + 4, dest);
    pseudo[8] = 0;
    pseudo[9] = 6;
    put16be(pseudo + 10, u16(tcp_length));
    return ones_sum(pseudo, 12);
}

Bytes build_tcp_frame(const MacAddress& dest, const MacAddress& source, const TcpSegment& segment,
                      bool corrupt_tcp_checksum) {
    Bytes options;
    if (segment.mss_option >= 0) {
        options.push_back(2);
        options.push_back(4);
        options.push_back(u8(segment.mss_option >> 8));
        options.push_back(u8(segment.mss_option));
    }
    if (segment.wscale_option >= 0) {
        options.push_back(1);
        options.push_back(3);
        options.push_back(3);
        options.push_back(u8(segment.wscale_option));
    }
    while (options.size() % 4) options.push_back(0);
    size_t tcp_header = 20 + options.size();
    size_t ip_length = 20 + tcp_header + segment.payload.size();
    Bytes frame(14 + ip_length, 0);

    // Ethernet header
    for (int i = 0; i < 6; i++) frame[i] = dest.bytes[i];
    for (int i = 0; i < 6; i++) frame[6 + i] = source.bytes[i];
    put16be(&frame[12], kEtherTypeIpv4);

    // IPv4 header
    u8* ip = &frame[14];
    ip[0] = 0x45;
    ip[1] = segment.tos;
    put16be(ip + 2, u16(ip_length));
    put16be(ip + 4, segment.ip_id);
    put16be(ip + 6, 0x4000);
    ip[8] = segment.ttl;
    ip[9] = 6;
    put32be(ip + 12, segment.source_ip);
    put32be(ip + 16, segment.dest_ip);
    put16be(ip + 10, u16(~ones_sum(ip, 20)));

    // TCP header and payload
    u8* tcp = ip + 20;
    put16be(tcp, segment.source_port);
    put16be(tcp + 2, segment.dest_port);
    put32be(tcp + 4, segment.seq);
    put32be(tcp + 8, segment.ack);
    tcp[12] = u8((tcp_header / 4) << 4);
    tcp[13] = segment.flags;
    put16be(tcp + 14, segment.window);
    for (size_t i = 0; i < options.size(); i++) tcp[20 + i] = options[i];
    for (size_t i = 0; i < segment.payload.size(); i++) tcp[tcp_header + i] = segment.payload[i];
    size_t tcp_length = tcp_header + segment.payload.size();
    u16 checksum = u16(~ones_sum(tcp, tcp_length, pseudo_header_sum(segment.source_ip, segment.dest_ip, u32(tcp_length))));
    if (corrupt_tcp_checksum) checksum ^= 0x0101;
    put16be(tcp + 16, checksum);

    // Pad to the minimum frame
    if (frame.size() < 60) frame.resize(60, 0);
    return frame;
}

Bytes build_arp_frame(const MacAddress& dest, const MacAddress& source, const ArpPacket& arp) {
    Bytes frame(60, 0);
    for (int i = 0; i < 6; i++) frame[i] = dest.bytes[i];
    for (int i = 0; i < 6; i++) frame[6 + i] = source.bytes[i];
    put16be(&frame[12], kEtherTypeArp);
    u8* p = &frame[14];
    put16be(p, 1);
    put16be(p + 2, kEtherTypeIpv4);
    p[4] = 6;
    p[5] = 4;
    put16be(p + 6, arp.operation);
    for (int i = 0; i < 6; i++) p[8 + i] = arp.sender_mac.bytes[i];
    put32be(p + 14, arp.sender_ip);
    for (int i = 0; i < 6; i++) p[18 + i] = arp.target_mac.bytes[i];
    put32be(p + 24, arp.target_ip);
    return frame;
}

void append_fcs(Bytes& frame, bool poison) {
    u32 crc = frame_crc(frame.data(), frame.size());
    if (poison) crc = ~crc;
    for (int i = 0; i < 4; i++) frame.push_back(u8(crc >> (8 * i)));
}

ParsedFrame parse_frame(const Bytes& frame) {
    ParsedFrame parsed;
    if (frame.size() < 14) {
        parsed.kind = ParsedFrame::kMalformed;
        parsed.problem = "runt";
        return parsed;
    }
    for (int i = 0; i < 6; i++) parsed.dest.bytes[i] = frame[i];
    for (int i = 0; i < 6; i++) parsed.source.bytes[i] = frame[6 + i];
    parsed.ether_type = get16be(&frame[12]);
    const u8* p = &frame[14];
    size_t available = frame.size() - 14;

    // ARP
    if (parsed.ether_type == kEtherTypeArp) {
        if (available < 28) { parsed.kind = ParsedFrame::kMalformed; parsed.problem = "short ARP"; return parsed; }
        parsed.kind = ParsedFrame::kArp;
        parsed.arp.operation = get16be(p + 6);
        for (int i = 0; i < 6; i++) parsed.arp.sender_mac.bytes[i] = p[8 + i];
        parsed.arp.sender_ip = get32be(p + 14);
        for (int i = 0; i < 6; i++) parsed.arp.target_mac.bytes[i] = p[18 + i];
        parsed.arp.target_ip = get32be(p + 24);
        return parsed;
    }
    if (parsed.ether_type != kEtherTypeIpv4) return parsed;

    // IPv4
    if (available < 20 || (p[0] >> 4) != 4 || (p[0] & 15) < 5) {
        parsed.kind = ParsedFrame::kMalformed;
        parsed.problem = "bad IPv4 header";
        return parsed;
    }
    size_t ihl = size_t(p[0] & 15) * 4;
    size_t ip_length = get16be(p + 2);
    if (ip_length < ihl + 20 || ip_length > available || p[9] != 6) {
        parsed.kind = ParsedFrame::kMalformed;
        parsed.problem = "bad IPv4 length or protocol";
        return parsed;
    }
    TcpSegment& s = parsed.tcp;
    s.tos = p[1];
    s.ip_id = get16be(p + 4);
    s.ttl = p[8];
    s.source_ip = get32be(p + 12);
    s.dest_ip = get32be(p + 16);
    s.ip_checksum_ok = ones_sum(p, ihl) == 0xFFFF;
    if (get16be(p + 6) & 0x3FFF) {
        parsed.kind = ParsedFrame::kMalformed;
        parsed.problem = "fragment";
        return parsed;
    }

    // TCP
    const u8* tcp = p + ihl;
    size_t tcp_length = ip_length - ihl;
    size_t tcp_header = size_t(tcp[12] >> 4) * 4;
    if (tcp_header < 20 || tcp_header > tcp_length) {
        parsed.kind = ParsedFrame::kMalformed;
        parsed.problem = "bad TCP offset";
        return parsed;
    }
    s.source_port = get16be(tcp);
    s.dest_port = get16be(tcp + 2);
    s.seq = get32be(tcp + 4);
    s.ack = get32be(tcp + 8);
    s.flags = tcp[13];
    s.window = get16be(tcp + 14);
    s.tcp_checksum_ok =
        ones_sum(tcp, tcp_length, pseudo_header_sum(s.source_ip, s.dest_ip, u32(tcp_length))) == 0xFFFF;
    for (size_t i = 20; i < tcp_header;) {
        u8 kind = tcp[i];
        if (kind == 0) break;
        if (kind == 1) { i++; continue; }
        if (i + 1 >= tcp_header || tcp[i + 1] < 2) break;
        u8 length = tcp[i + 1];
        if (kind == 2 && length == 4) s.mss_option = get16be(tcp + i + 2);
        if (kind == 3 && length == 3) s.wscale_option = tcp[i + 2];
        i += length;
    }
    s.payload.assign(tcp + tcp_header, tcp + tcp_length);
    parsed.kind = ParsedFrame::kTcp;
    return parsed;
}

std::string ip_text(u32 address) {
    char text[32];
    std::snprintf(text, sizeof text, "%u.%u.%u.%u", address >> 24, (address >> 16) & 255, (address >> 8) & 255,
                  address & 255);
    return text;
}
