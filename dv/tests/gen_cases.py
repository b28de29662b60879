#!/usr/bin/env python3
# Generates every pcap, .rules file and README.rst in dv/tests/cases.
# Run it from the repository root after any change, and commit its output.

import math
import os
import random
import sys
import zlib

from scapy.all import (ARP, ICMP, IP, UDP, Dot1Q, Ether, ICMPv6EchoRequest, IPOption, IPv6,
                       IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, Raw, TCP)
from scapy.utils import RawPcapWriter

OUT = os.path.join("dv", "tests", "cases")
NO_LIMIT = 16383
MAC_A = "02:00:00:00:00:01"
MAC_B = "02:00:00:00:00:02"

summary = []
passed = 0
failed = 0


def check(condition, name):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL {name}")


class Case:
    """One pcap with its rule file and notes for the README."""

    def __init__(self, name, text):
        self.name = name
        self.text = text
        self.frames = []
        self.mac_errors = []
        self.strings = []
        self.rules = []
        self.classes = {0: ""}
        self.addresses = {}
        self.ranges = {}

    def add(self, frame, mac_error=False):
        if mac_error:
            self.mac_errors.append(len(self.frames))
        self.frames.append(bytes(frame))

    def string(self, data, lo=0, hi=NO_LIMIT):
        assert 1 <= len(data) <= 64
        self.strings.append((bytes(data), lo, hi))
        return len(self.strings) - 1

    def rule(self, rule_id, header_class, *slots):
        assert 1 <= len(slots) <= 4
        self.rules.append((rule_id, header_class, slots))

    def write(self):
        path = os.path.join(OUT, self.name + ".pcap")
        writer = RawPcapWriter(path, linktype=1, snaplen=65535)
        writer.write_header(None)
        for index, frame in enumerate(self.frames):
            writer.write_packet(frame, sec=index // 1000000, usec=index % 1000000)
        writer.close()
        if self.strings or self.rules:
            self.write_rules()
        summary.append(self)

    def write_rules(self):
        lines = [f"# Rules of {self.name}.pcap, written by gen_cases.py"]
        for index, (data, lo, hi) in enumerate(self.strings):
            lines.append(f"string {index} {data.hex()} {lo} {hi}")
        for index, text in sorted(self.addresses.items()):
            lines.append(f"address {index} {text}")
        for index, (low, high) in sorted(self.ranges.items()):
            lines.append(f"range {index} {low} {high}")
        for index, text in sorted(self.classes.items()):
            lines.append(f"class {index} {text}".rstrip())
        for rule_id, header_class, slots in self.rules:
            fields = []
            for slot in slots:
                fields.append(str(slot) if isinstance(slot, int) else ":".join(map(str, slot)))
            lines.append(f"rule {rule_id} {header_class} {' '.join(fields)}")
        with open(os.path.join(OUT, self.name + ".rules"), "w") as handle:
            handle.write("\n".join(lines) + "\n")


def v4(index):
    return f"10.{index >> 16 & 255}.{index >> 8 & 255}.{index & 255}"


def v6(index):
    return f"2001:db8::{index >> 16 & 0xffff:x}:{index & 0xffff:x}"


def ip_layer(family, src, dst, **fields):
    if family == 4:
        return IP(src=v4(src), dst=v4(dst), **fields)
    if "proto" in fields:
        fields["nh"] = fields.pop("proto")
    return IPv6(src=v6(src), dst=v6(dst), **fields)


def eth(type_=None):
    return Ether(src=MAC_A, dst=MAC_B) if type_ is None else Ether(src=MAC_A, dst=MAC_B, type=type_)


def flow_key(family, src, dst, sport, dport, proto=6):
    def address(index):
        if family == 4:
            return bytes(10) + b"\xff\xff" + bytes(int(part) for part in v4(index).split("."))
        return bytes.fromhex("20010db8" + "0" * 16) + (index >> 16 & 0xffff).to_bytes(2, "big") + \
            (index & 0xffff).to_bytes(2, "big")
    return address(src) + address(dst) + sport.to_bytes(2, "big") + dport.to_bytes(2, "big") + bytes([proto])


def context_index(key, bits):
    return zlib.crc32(key) & ((1 << bits) - 1)


class Flow:
    """TCP flow that tracks its own next sequence number."""

    def __init__(self, family, src, dst, sport, dport, isn):
        self.family, self.src, self.dst, self.sport, self.dport = family, src, dst, sport, dport
        self.next = isn

    def segment(self, payload=b"", flags="PA", seq=None, advance=True):
        seq = self.next if seq is None else seq
        frame = eth() / ip_layer(self.family, self.src, self.dst) / \
            TCP(sport=self.sport, dport=self.dport, seq=seq & 0xffffffff, ack=1, flags=flags, window=8192)
        if payload:
            frame = frame / Raw(payload)
        if advance:
            self.next = (seq + len(payload) + ("S" in flags) + ("F" in flags)) & 0xffffffff
        return frame

    def payload_offset(self):
        return 54 if self.family == 4 else 74


def filler(length, seed):
    # Use lower-case letters only, so no upper-case or high-byte string matches by chance.
    rng = random.Random(seed)
    return bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz") for _ in range(length))


# Parser cases

def parse_cases(family):
    case = Case(f"parse_ipv{family}", "")
    marker = case.string(b"MARK")
    end_marker = case.string(b"END-OF-IP-PAYLOAD")
    case.rule(1, 0, marker)
    case.rule(2, 0, end_marker)
    notes = []
    port = [1000]

    def payload(length=40):
        body = b"MARK" + filler(max(0, length - 21), port[0]) + b"END-OF-IP-PAYLOAD"
        return body[:length]

    def ip(**fields):
        return ip_layer(family, 1, 2, **fields)

    def tcp(**fields):
        port[0] += 1
        return TCP(sport=port[0], dport=80, seq=1000, flags="PA", **fields)

    def udp():
        port[0] += 1
        return UDP(sport=port[0], dport=4000)

    def add(frame, note):
        case.add(frame)
        notes.append(note)

    # Plain headers
    add(eth() / ip() / tcp() / payload(), "TCP, payload searched")
    add(eth() / ip() / udp() / payload(), "UDP, payload searched")
    options = [("MSS", 1460), ("NOP", None), ("WScale", 7), ("SAckOK", b""), ("Timestamp", (1, 2)), ("EOL", None)]
    add(eth() / ip() / tcp(options=options) / payload(), "TCP with options")
    add(eth() / ip() / tcp(), "TCP without payload")

    # VLAN tags
    add(eth(0x8100) / Dot1Q(vlan=10) / ip() / tcp() / payload(), "one 0x8100 tag")
    add(eth(0x88A8) / Dot1Q(vlan=10) / ip() / udp() / payload(), "one 0x88A8 tag")
    add(eth(0x88A8) / Dot1Q(vlan=10, type=0x8100) / Dot1Q(vlan=20) / ip() / tcp() / payload(),
        "0x88A8 and 0x8100 tags")
    add(eth(0x8100) / Dot1Q(vlan=10, type=0x8100) / Dot1Q(vlan=20) / ip() / udp() / payload(), "two 0x8100 tags")
    add(eth(0x88A8) / Dot1Q(vlan=10, type=0x8100) / Dot1Q(vlan=20, type=0x8100) / Dot1Q(vlan=30) / ip() / tcp() /
        payload(), "three tags, unsupported")

    # IP options or extension headers
    if family == 4:
        add(eth() / ip(options=[IPOption(b"\x01\x01\x01\x00")]) / tcp() / payload(), "IPv4 options, IHL 6")
        add(eth() / ip(options=[IPOption(b"\x01" * 40)]) / udp() / payload(), "IPv4 options, IHL 15")
        add(eth() / ip(flags="MF", frag=0) / tcp() / payload(), "first fragment, searched")
        add(eth() / ip(flags="MF", frag=0) / udp() / payload(), "first UDP fragment, searched")
        add(eth() / ip(frag=10, proto=6) / Raw(payload(60)), "last fragment, not searched")
        add(eth() / ip(flags="MF", frag=3, proto=17) / Raw(payload(60)), "middle fragment, not searched")
        add(eth() / ip() / ICMP() / payload(), "ICMP, unsupported")
        add(eth() / ip(proto=47) / Raw(payload(60)), "GRE protocol, unsupported")
        add(eth() / ip(version=5) / tcp() / payload(), "version 5 under 0x0800, unsupported")
        add(eth() / ip(ihl=4) / tcp() / payload(), "IHL 4, length error")
        add(eth() / ip(ihl=0) / tcp() / payload(), "IHL 0, length error")
        add(eth() / ip(len=16) / tcp() / payload(), "total length below IHL x 4, length error")
        add(eth() / ip(options=[IPOption(b"\x01\x01\x01\x00")], len=22) / tcp() / payload(),
            "total length 22 below IHL 6 x 4, length error")
    else:
        add(eth() / ip() / IPv6ExtHdrHopByHop() / tcp() / payload(), "hop-by-hop header, unsupported")
        add(eth() / ip() / IPv6ExtHdrRouting() / udp() / payload(), "routing header, unsupported")
        add(eth() / ip() / IPv6ExtHdrFragment(m=1) / tcp() / payload(), "fragment header, unsupported")
        add(eth() / ip() / ICMPv6EchoRequest() / payload(), "ICMPv6, unsupported")
        add(eth() / ip(version=4) / tcp() / payload(), "version 4 under 0x86DD, unsupported")

    # L4 length errors
    add(eth() / ip() / tcp(dataofs=4) / payload(), "TCP data offset 4, length error")
    add(eth() / ip() / tcp(dataofs=0) / payload(), "TCP data offset 0, length error")
    add(eth() / ip() / tcp(dataofs=15) / payload(20), "TCP data offset 15 above IP payload, length error")
    add(eth() / ip(proto=6) / Raw(payload(19)), "TCP IP payload 19 bytes, length error")
    add(eth() / ip(proto=17) / Raw(payload(7)), "UDP IP payload 7 bytes, length error")
    add(eth() / ip(proto=17) / Raw(payload(8)), "UDP IP payload 8 bytes, no payload")
    add(eth() / ip() / UDP(sport=7, dport=7, len=200) / payload(), "UDP length field wrong, not checked")

    # Truncation
    full = bytes(eth() / ip() / tcp() / payload(80))
    header_end = full.index(b"MARK")
    add(full[:-10], "cut inside payload, searched over bytes present, end marker lost")
    add(full[:header_end + 2], "cut two bytes into payload")
    add(full[:header_end], "cut at the end of the TCP header")
    add(full[:header_end - 5], "cut inside the TCP header")
    add(full[:14 + 10], "cut inside the IP header")
    add(full[:14], "Ethernet header only")
    full_udp = bytes(eth() / ip() / udp() / payload(40))
    add(full_udp[:full_udp.index(b"MARK") - 3], "cut inside the UDP header")
    if family == 4:
        add(eth() / ip(len=20 + 20 + 400) / tcp() / payload(), "IP length beyond the frame")
        add(eth() / ip(proto=6, frag=10, len=600) / Raw(payload(20)), "non-first fragment beyond the frame")
    else:
        add(eth() / ip(plen=400) / tcp() / payload(), "IP length beyond the frame")
    add(bytes(eth(0x8100) / Dot1Q(vlan=10) / ip() / tcp() / payload())[:16], "cut inside the tag")

    # Padding beyond the IP end
    if family == 4:
        frame = bytes(eth() / ip() / tcp() / Raw(b"MA"))
        add(frame + b"MARK" + bytes(60 - 4 - len(frame)), "two-byte payload padded to 60 bytes, MARK in the padding")
        frame = bytes(eth() / ip() / udp() / Raw(b"Z"))
        add(frame + b"MARK" + bytes(60 - 4 - len(frame)), "one-byte UDP payload padded to 60 bytes, MARK in the padding")
    add(bytes(eth() / ip() / tcp() / payload(30)) + b"MARKEND-OF-IP-PAYLOAD", "bytes beyond the IP end")

    # Jumbo frame with markers near its end
    length = 9000 - (54 if family == 4 else 74)
    body = filler(length - 40, 9000) + b"MARK" + filler(19, 9001) + b"END-OF-IP-PAYLOAD"
    jumbo = eth() / ip() / tcp() / Raw(body)
    check(len(jumbo) == 9000, f"jumbo frame of IPv{family} is 9,000 bytes")
    add(jumbo, "9,000-byte frame, markers in its last 40 bytes")

    case.text = (f"Parser rows and flags with IPv{family}, one frame each: " + "; ".join(
        f"frame {index} {note}" for index, note in enumerate(notes)) + ".")
    return case


def ethernet_cases():
    case = Case("parse_ethernet", "")
    marker = case.string(b"MARK")
    case.rule(1, 0, marker)
    notes = []

    def add(frame, note):
        case.add(frame)
        notes.append(note)

    add(eth() / ARP(psrc="10.0.0.1", pdst="10.0.0.2", hwsrc=MAC_A), "ARP, unsupported")
    add(eth(0x8100) / Dot1Q(vlan=5) / ARP(psrc="10.0.0.1", pdst="10.0.0.2", hwsrc=MAC_A), "ARP under a tag")
    add(eth(0x88B5) / Raw(b"MARK" * 12), "local experimental EtherType, unsupported")
    add(b"\x02", "one-byte frame")
    add(bytes(eth(0x0800))[:13], "13-byte frame, inside the EtherType")
    add(bytes(eth(0x0800)), "14-byte frame, IPv4 EtherType and nothing more")
    add(bytes(eth(0x86DD)), "14-byte frame, IPv6 EtherType and nothing more")
    add(bytes(eth(0x8100) / Dot1Q(vlan=5, type=0x0800)), "tag and IPv4 EtherType, nothing more")
    add(bytes(eth(0x0800)) + bytes(46), "60 zero bytes after an IPv4 EtherType, version 0")
    case.text = "Ethernet-level frames: " + "; ".join(f"frame {index} {note}" for index, note in enumerate(notes)) + "."
    return case


# Flow cases

def straddle_case():
    case = Case("flow_straddle", "Strings of 4, 8, 16 and 64 bytes swept over 32 start alignments in the frame, "
                "so each crosses every beat boundary of both beat widths, then split across two segments of one "
                "flow at every split point.")
    strings = [b"W4xY", b"Octet-8!", b"SIXTEEN-BYTES-OK", bytes(range(0xC0, 0x100))]
    for index, data in enumerate(strings):
        case.rule(10 + index, 0, case.string(data))

    # Sweep each string over every start alignment
    for index, data in enumerate(strings):
        flow = Flow(4, 1, 2, 2000 + index, 80, 1000 * index)
        for start in range(32):
            gap = (start - flow.payload_offset()) % 32 + 32
            case.add(flow.segment(filler(gap, start) + data + filler(20, start + 50)))

    # Split across a segment boundary
    port = 3000
    for data in strings:
        for split in range(1, len(data), 1 if len(data) <= 16 else 3):
            flow = Flow(4 if split % 2 else 6, 3, 4, port, 80, 7 * port)
            port += 1
            lead = filler(40 + split % 11, split)
            case.add(flow.segment(lead + data[:split]))
            case.add(flow.segment(data[split:] + filler(10, split + 1)))
    return case


def nested_case():
    case = Case("flow_nested", "Nested and overlapping strings, repeated occurrences, and a five-string prefix "
                "group in the 8-byte class, in one-segment flows and across segments.")
    alphabet = b"ABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789"
    texts = [alphabet, alphabet[:16], alphabet[2:6], alphabet[3:11], alphabet[4:6], alphabet[4:5], alphabet[:32],
             b"ABAB", b"ABABAB", b"XYZXY", b"ZXYZX", b"ZZZ", b"ZZZZ", b"ZZZZZZZZZ",
             b"/cgi-bin/phf", b"/cgi-bin/test", b"/cgi-bin/count", b"/cgi-bin/php", b"/cgi-bin/view",
             b"/cgi-bin/"]
    for index, text in enumerate(texts):
        case.rule(20 + index, 0, case.string(text))
    payloads = [
        alphabet,
        b"ababABABABABxyz" + b"XYZXYZXYZX" + b"zzZZZZZZZZZZZZZzz",
        b"GET /cgi-bin/php HTTP/1.0 and /cgi-bin/phf and /cgi-bin/count?/cgi-bin/view /cgi-bin/tes",
        b"..ABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789ABCDEFGHIJKLMNOPQRSTUVWXYZ01234567",
    ]
    for index, payload in enumerate(payloads):
        flow = Flow(4 if index % 2 == 0 else 6, 5, 6, 4000 + index, 80, 100)
        case.add(flow.segment(payload))
    for split in (3, 5, 9, 17, 30):
        flow = Flow(4, 5, 6, 4100 + split, 80, 500)
        case.add(flow.segment(b"lead-in " + alphabet[:split]))
        case.add(flow.segment(alphabet[split:] + b" and /cgi-bin/t"))
        case.add(flow.segment(b"est ABABAB"))
    return case


def lengths_case():
    case = Case("flow_lengths", "One string of every length from 1 to 64 bytes, of high-byte values, each "
                "placed twice at random alignments in IPv4 and IPv6 flows over lower-case filler.")
    rng = random.Random(64)
    strings = []
    for length in range(1, 65):
        data = bytes(rng.randrange(0x80, 0x100) for _ in range(length))
        strings.append(data)
        case.rule(100 + length, 0, case.string(data))
    placements = [(length, pass_) for length in range(1, 65) for pass_ in range(2)]
    rng.shuffle(placements)
    for packet in range(0, len(placements), 8):
        family = 4 if packet % 16 == 0 else 6
        flow = Flow(family, 7, 8, 5000 + packet, 443, rng.randrange(1 << 32))
        body = b""
        for length, _ in placements[packet:packet + 8]:
            body += filler(rng.randrange(1, 40), len(body) + packet) + strings[length - 1]
        case.add(flow.segment(body + filler(5, packet)))
    return case


def segments_case():
    case = Case("flow_segments", "Segment sequences of one flow: a 64-byte string across four short segments, "
                "back-to-back segments, F G F interleaving, pure ACKs between parts of a string, a keep-alive "
                "and a repeated FIN between two halves of a string.")
    long_string = bytes(range(0x40, 0x80))
    strings = {
        "long": long_string,
        "b2b": b"BACK-TO-BACK-SEGMENTS",
        "ftail": b"F-TAIL-MUST-SURVIVE",
        "gtail": b"G-SEGMENT-CONTENT",
        "span3": b"SPANS-P1-ACK-P3",
        "acks": b"ACKS-DO-NOT-BREAK-THIS",
        "keep": b"KEEPALIVE-AND-FIN-SPLIT",
    }
    for index, (name, data) in enumerate(strings.items()):
        case.rule(200 + index, 0, case.string(data))

    # Long string over four segments
    flow = Flow(4, 9, 10, 6000, 80, 10)
    case.add(flow.segment(b"x" * 30 + long_string[:5]))
    case.add(flow.segment(long_string[5:25]))
    case.add(flow.segment(long_string[25:45]))
    case.add(flow.segment(long_string[45:] + b"yy"))

    # Back-to-back segments, one to three bytes each
    flow = Flow(6, 9, 10, 6001, 80, 20)
    data = b"lead " + strings["b2b"] + b" trail"
    at = 0
    while at < len(data):
        step = 1 + at % 3
        case.add(flow.segment(data[at:at + step]))
        at += step

    # F, G, F interleaving
    flow_f = Flow(4, 11, 12, 6002, 80, 30)
    flow_g = Flow(4, 13, 14, 6003, 80, 40)
    case.add(flow_f.segment(b"f-lead " + strings["ftail"][:9]))
    case.add(flow_g.segment(b"g-lead " + strings["gtail"][:8]))
    case.add(flow_f.segment(strings["ftail"][9:] + b" f-end"))
    case.add(flow_g.segment(strings["gtail"][8:] + b" g-end"))

    # P1, pure ACK, P3
    flow = Flow(4, 15, 16, 6004, 80, 50)
    case.add(flow.segment(b"p1 " + strings["span3"][:6]))
    case.add(flow.segment(flags="A"))
    case.add(flow.segment(strings["span3"][6:] + b" p3"))

    # Data, pure ACKs, data
    flow = Flow(6, 15, 16, 6005, 80, 60)
    case.add(flow.segment(b"data " + strings["acks"][:11]))
    for _ in range(3):
        case.add(flow.segment(flags="A"))
    case.add(flow.segment(strings["acks"][11:] + b" data"))

    # Keep-alive and repeated FIN between the halves
    flow = Flow(4, 17, 18, 6006, 80, 70)
    case.add(flow.segment(b"half " + strings["keep"][:10]))
    case.add(flow.segment(b"", flags="A", seq=flow.next - 1, advance=False))
    case.add(flow.segment(b"", flags="FA", seq=flow.next - 1, advance=False))
    case.add(flow.segment(strings["keep"][10:] + b" half"))
    return case


def sequence_case():
    case = Case("flow_sequence", "Sequence classification: exact and overlapping retransmissions, a gap, SYN, "
                "RST, sequence-number wrap, and a MAC-error segment followed by its clean retransmission.")
    names = ["RETRANSMIT-SPLIT", "OVERLAP-RESTART", "AFTER-THE-GAP", "LOST-BY-GAP", "SYN-THEN-DATA",
             "RST-KILLS-TAIL", "WRAP-AROUND-2^32", "MAC-ERROR-RETRY"]
    ids = {}
    for index, name in enumerate(names):
        ids[name] = case.string(name.encode())
        case.rule(300 + index, 0, ids[name])

    # Exact retransmission between two halves
    flow = Flow(4, 19, 20, 7000, 80, 1000)
    first = b"one " + b"RETRANSMIT-SPLIT"[:7]
    case.add(flow.segment(first))
    case.add(flow.segment(first, seq=flow.next - len(first), advance=False))
    case.add(flow.segment(b"RETRANSMIT-SPLIT"[7:] + b" two"))

    # Overlapping retransmission restarts the flow
    flow = Flow(6, 19, 20, 7001, 80, 2000)
    case.add(flow.segment(b"abcdefgh OVERLAP-"))
    case.add(flow.segment(b"OVERLAP-RESTART", seq=flow.next - 8))

    # Gap
    flow = Flow(4, 21, 22, 7002, 80, 3000)
    case.add(flow.segment(b"before LOST-BY"))
    flow.next += 100
    case.add(flow.segment(b"-GAP AFTER-THE-GAP"))

    # SYN, data, RST, data
    flow = Flow(4, 23, 24, 7003, 80, 4000)
    case.add(flow.segment(flags="S"))
    case.add(flow.segment(b"SYN-THEN-DATA and RST-KILLS"))
    case.add(flow.segment(flags="R"))
    case.add(flow.segment(b"-TAIL after reset"))
    case.add(flow.segment(b"SYN-THEN", flags="S"))
    case.add(flow.segment(b"-DATA across a SYN with data"))

    # Sequence-number wrap inside a string
    flow = Flow(6, 25, 26, 7004, 80, (1 << 32) - 9)
    case.add(flow.segment(b"wrap WRAP-AR"))
    case.add(flow.segment(b"OUND-2^32 done"))
    flow = Flow(4, 25, 26, 7005, 80, (1 << 32) - 1)
    case.add(flow.segment(flags="S"))
    case.add(flow.segment(b"WRAP-AROUND-2^32 after SYN at 2^32 - 1"))

    # MAC error, then the clean retransmission
    flow = Flow(4, 27, 28, 7006, 80, 5000)
    case.add(flow.segment(b"start MAC-ER"))
    segment = flow.segment(b"ROR-RETRY end")
    case.add(segment, mac_error=True)
    case.add(segment)
    case.add(flow.segment(b" more"))
    return case


def collision_case():
    case = Case("flow_collision", "Two flows on one context index: a pair whose CRC-32 agrees in its low 16 "
                "bits (one index in both builds), then a pair that agrees only in its low 14 bits (one index "
                "in the small build only). Each pair interleaves so the second flow takes the context over "
                "between the halves of the first flow's string.")
    target = case.string(b"SHARED-INDEX-SPLIT")
    case.rule(400, 0, target)

    # Search source hosts and ports for a key that shares the low bits
    def find_pair(base_host, bits, exclude_bits):
        base = flow_key(4, base_host, 32, 8000, 80)
        for host in range(base_host + 1, base_host + 32):
            for sport in range(8001, 65536):
                key = flow_key(4, host, 32, sport, 80)
                if context_index(key, bits) != context_index(base, bits):
                    continue
                if exclude_bits and context_index(key, exclude_bits) == context_index(base, exclude_bits):
                    continue
                return host, sport
        raise SystemExit(f"no {bits}-bit collision found")

    for base_host, bits, exclude in ((100, 16, None), (200, 14, 16)):
        host, sport = find_pair(base_host, bits, exclude)
        check(context_index(flow_key(4, base_host, 32, 8000, 80), bits) ==
              context_index(flow_key(4, host, 32, sport, 80), bits), f"the two flows share the low {bits} bits")
        first = Flow(4, base_host, 32, 8000, 80, 100 * bits)
        second = Flow(4, host, 32, sport, 80, 200 * bits)
        case.add(first.segment(b"first SHARED-INDEX"))
        case.add(second.segment(b"second flow takes the index"))
        case.add(first.segment(b"-SPLIT lost on a shared index"))
        case.add(first.segment(b"SHARED-INDEX-SPLIT whole"))
        case.text += (f" In {bits} bits, {v4(base_host)} port 8000 collides with {v4(host)} port {sport}, both "
                      "to 10.0.0.32 port 80.")
    return case


def rules_case():
    case = Case("flow_rules", "Rule evaluation: classes that do not match, more than three rules in one packet, "
                "rules of every residue, a rule with an unsatisfied slot, and offset and depth windows.")
    content = {name: case.string(name.encode()) for name in
               ["ALPHA-1", "BRAVO-2", "CHARLIE-3", "DELTA-4", "ECHO-5", "FOXTROT-6", "GOLF"]}
    case.addresses = {0: "10.0.0.0/8", 1: "2001:db8::/32", 2: "10.0.0.41/32"}
    case.ranges = {0: (80, 80), 1: (1024, 65535)}
    case.classes = {
        0: "",
        1: "family=ipv6",
        2: "family=ipv4 proto=6 dst=0 dport=0",
        3: "family=ip sport=1",
        4: "flags=0x02/0x02",
        5: "src=!2",
        6: "proto=17",
        7: "off",
        8: "dst=1",
        9: "flags=0x18/0x18",
    }

    # Class hits and misses on one string
    for class_index in range(10):
        case.rule(500 + class_index, class_index, content["ALPHA-1"])

    # Many rules and residues
    for offset, name in enumerate(["BRAVO-2", "CHARLIE-3", "DELTA-4", "ECHO-5", "FOXTROT-6"]):
        case.rule(600 + offset, 0, content[name])
    case.rule(611, 0, content["BRAVO-2"], content["CHARLIE-3"], content["DELTA-4"], content["ECHO-5"])
    case.rule(612, 0, content["BRAVO-2"], content["GOLF"])

    # Windows on end positions
    near = case.string(b"WINDOWED", 0, 40)
    far = case.string(b"WINDOWED", 100, NO_LIMIT)
    late = case.string(b"LATE-ONLY", 60, 200)
    case.rule(700, 0, near)
    case.rule(701, 0, far)
    case.rule(702, 0, (far, 100, 150))
    case.rule(703, 0, (far, 100, NO_LIMIT), (near, 0, 40))
    case.rule(704, 0, late)
    case.rule(705, 0, (late, 60, 70))

    flow = Flow(4, 40, 41, 9000, 80, 1)
    case.add(flow.segment(b"..ALPHA-1.."))
    flow = Flow(6, 40, 41, 9001, 80, 1)
    case.add(flow.segment(b"..ALPHA-1.."))
    flow = Flow(4, 41, 42, 2000, 8080, 1)
    case.add(flow.segment(b"ALPHA-1", flags="S"))
    case.add(flow.segment(b"ALPHA-1", flags="A"))
    case.add(eth() / ip_layer(4, 40, 41) / UDP(sport=4000, dport=4000) / Raw(b"ALPHA-1"))
    case.add(eth() / ip_layer(6, 40, 41) / UDP(sport=4000, dport=4000) / Raw(b"ALPHA-1"))

    flow = Flow(4, 42, 43, 9002, 80, 1)
    case.add(flow.segment(b"BRAVO-2 CHARLIE-3 DELTA-4 ECHO-5 FOXTROT-6"))
    case.add(flow.segment(b"GOLF and BRAVO-2 only"))

    for family, lead in ((4, 10), (4, 45), (6, 120), (4, 140), (6, 300)):
        flow = Flow(family, 44, 45, 9100 + lead, 80, 1)
        case.add(flow.segment(filler(lead, lead) + b"WINDOWED" + filler(60, lead + 1) + b"WINDOWED" +
                              filler(5, lead + 2) + b"LATE-ONLY" + filler(50, lead + 3) + b"LATE-ONLY"))
    return case


# Random mixes for throughput

def mix_case(name, text, lengths, flows, seed):
    case = Case(name, text)
    rng = random.Random(seed)
    pool = []
    for index in range(flows):
        family = 6 if index % 8 == 7 else 4
        pool.append(Flow(family, 1000 + index, 5000 + index, 10000 + index, 80, rng.randrange(1 << 32)))
    for length in lengths:
        flow = rng.choice(pool)
        if flow.family == 6 and length < 74 + 1:
            flow = pool[(pool.index(flow) + 1) % flows]
        size = length - flow.payload_offset()
        case.add(flow.segment(bytes(rng.randrange(256) for _ in range(size))))
    return case


def main():
    if not os.path.isdir(OUT):
        os.makedirs(OUT)
    print(f"gen_cases: writing into {OUT}")
    builders = [lambda: parse_cases(4), lambda: parse_cases(6), ethernet_cases, straddle_case, nested_case,
                lengths_case, segments_case, sequence_case, collision_case, rules_case]
    for builder in builders:
        case = builder()
        case.write()
        print(f"  {case.name}: {len(case.frames)} frames, {len(case.strings)} strings, {len(case.rules)} rules")

    rng = random.Random(9000)
    low, high = math.log(64), math.log(9000)
    lengths = [int(round(math.exp(rng.uniform(low, high)))) for _ in range(512)]
    mix = mix_case("mix_random", "Frames of 64 to 9,000 bytes, log-uniform in length, with random payload over "
                   "512 TCP flows (one in eight IPv6). Load full tables for it.", lengths, 512, 1)
    mix.write()
    print(f"  {mix.name}: {len(mix.frames)} frames")
    mix = mix_case("mix_64", "64-byte frames with random payload over 512 IPv4 TCP flows. Load full tables "
                   "for it.", [64] * 3072, 512, 2)
    mix.write()
    print(f"  {mix.name}: {len(mix.frames)} frames")

    # Check what was written
    for case in summary:
        sizes = [len(frame) for frame in case.frames]
        check(all(1 <= size <= 9216 for size in sizes), f"{case.name}: frame lengths within 1 to 9,216")
        with open(os.path.join(OUT, case.name + ".pcap"), "rb") as handle:
            header = handle.read(24)
        check(header[:4] == bytes.fromhex("d4c3b2a1") and header[20:24] == bytes([1, 0, 0, 0]),
              f"{case.name}: classic pcap, Ethernet link type")
    check(all(len(frame) == 64 for frame in summary[-1].frames), "mix_64: every frame 64 bytes")
    all_sizes = [len(frame) for case in summary for frame in case.frames]
    for size in (1, 13, 9000):
        check(size in all_sizes, f"a {size}-byte frame is present")
    write_readme()
    total = sum(os.path.getsize(os.path.join(OUT, name)) for name in os.listdir(OUT))
    print(f"gen_cases: {total} bytes in {OUT}")
    check(total < 2 * 1024 * 1024, "cases stay below 2 MB")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


README_HEAD = """\
..
   Rule file format. A .rules file holds one entry a line, and # starts a comment.
   Numbers are decimal or 0x hexadecimal.

   string INDEX HEX LO HI
      String INDEX (0 upward, no gaps) with its bytes in hex and its end bounds.
   rule ID CLASS SLOT [SLOT ...]
      Rule ID with header class CLASS and one to four slots. A slot is STRING, which
      takes the string's bounds as its window, or STRING:LO:HI.
   class INDEX [FIELD ...]
      Header class INDEX, valid, with every condition "any" unless a field is given:
      family=any|ipv4|ipv6|ip, proto=N, src=N, dst=N (address entry), sport=N,
      dport=N (port range), flags=VALUE/MASK, and off for an invalid entry. A ! in
      front of an address or range index inverts it.
   address INDEX ADDRESS/PREFIX
      Address entry, IPv4 dotted (held IPv4-mapped) or IPv6 text.
   range INDEX LOW HIGH
      Port range entry.

   Entries not listed are unused: invalid classes and addresses, ranges of 0 to 0.

Test cases
==========

The pcap files, the rule files and this page are generated by ``dv/tests/gen_cases.py``
with fixed seeds. You change a case in the script and run it again from the repository
root, never by editing its output. Every pcap is a classic pcap with Ethernet link
type, and its frames hold no FCS.

Each ``NAME.pcap`` has a ``NAME.rules`` beside it, which the harness loads with
``load_rule_set``. The random mixes have no rule file, and you load full tables for
them with ``full_rule_set``. The flow cases assume ``CTRL.INSPECT_EN`` and
``CTRL.FLOW_EN`` set. Frames are numbered from 0 in file order (tshark numbers
them from 1).

"""


def write_readme():
    rows = []
    for case in summary:
        files = f"``{case.name}.pcap``" + (f", ``{case.name}.rules``" if case.strings else "")
        size = os.path.getsize(os.path.join(OUT, case.name + ".pcap"))
        rows.append((files, f"{len(case.frames)} frames, {size:,} bytes. {case.text}"))
    lines = [README_HEAD, ".. list-table::", "   :header-rows: 1", "", "   * - Files", "     - Content"]
    for files, text in rows:
        lines += [f"   * - {files}", f"     - {text}"]
    lines += ["", "MAC errors", "----------", "",
              "The harness sets ``tuser`` on every beat of these frames, because a pcap cannot carry the flag.", "",
              ".. list-table::", "   :header-rows: 1", "", "   * - File", "     - Frames"]
    for case in summary:
        if case.mac_errors:
            lines += [f"   * - ``{case.name}.pcap``", "     - " + ", ".join(map(str, case.mac_errors))]
    with open(os.path.join(OUT, "README.rst"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    sys.exit(main())
