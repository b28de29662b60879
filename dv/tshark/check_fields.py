#!/usr/bin/env python3
"""Parser fields against tshark"""

import argparse
import ipaddress
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

TSHARK_FIELDS = [
    "frame.number", "ip.version", "ip.hdr_len", "ip.len", "ip.flags.mf", "ip.frag_offset",
    "ip.proto", "ip.src", "ip.dst", "ipv6.src", "ipv6.dst", "ipv6.nxt", "ipv6.plen",
    "tcp.srcport", "tcp.dstport", "tcp.flags", "tcp.seq_raw", "tcp.len", "tcp.hdr_len",
    "udp.srcport", "udp.dstport",
]

# Frames where tshark and the block legitimately differ, and what is left out for them
EXCLUSIONS = {
    "unsupported": "tshark dissects a third VLAN tag, IPv6 extension headers, IPv4 frames "
                   "with version 6 and IP inside other protocols, so its L4 fields are not "
                   "compared",
    "length_error": "tshark stops at a bogus IPv4 total length before the addresses and "
                    "still shows ports of a bogus TCP or UDP header, so only the IP fields "
                    "it shows are compared",
    "ends_in_headers": "tshark shows the fields of a partial header, which the block does "
                       "not use, so L4 fields are not compared",
    "first_fragment": "tshark gives no tcp.len for a fragment when defragmentation is off, "
                      "so the TCP payload length is compared through the IP length only",
    "truncated": "tshark caps tcp.len at the bytes present, so it is compared with the "
                 "payload bytes present rather than with the payload length",
}


def first(value):
    return value.split(",")[0] if value else ""


def run_tshark(pcap):
    command = ["tshark", "-n", "-r", str(pcap), "-T", "fields", "-E", "separator=/t",
               "-E", "occurrence=a", "-o", "ip.defragment:FALSE", "-o", "ipv6.defragment:FALSE"]
    for field in TSHARK_FIELDS:
        command += ["-e", field]
    output = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    frames = []
    for line in output.splitlines():
        values = line.split("\t")
        if len(values) != len(TSHARK_FIELDS):
            raise ValueError(f"unparsed tshark line: {line!r}")
        frames.append({name: first(value) for name, value in zip(TSHARK_FIELDS, values)})
    return frames


def run_model(fields_program, pcap):
    output = subprocess.run([str(fields_program), str(pcap)], capture_output=True, text=True,
                            check=True).stdout
    frames = []
    for line in output.splitlines():
        entry = {}
        for item in line.split():
            key, separator, value = item.partition("=")
            if not separator:
                raise ValueError(f"unparsed model line: {line!r}")
            entry[key] = value
        frames.append(entry)
    return frames


def compare_frame(model, shark, used):
    """Return a list of mismatches between one model line and one tshark line."""
    errors = []
    flag = {name: model[name] == "1" for name in
            ("ip", "l4", "unsupported", "fragment", "first_fragment", "length_error",
             "truncated", "ends_in_headers")}

    def expect(name, model_value, shark_value):
        if str(model_value) != str(shark_value):
            errors.append(f"{name}: model {model_value}, tshark {shark_value or 'absent'}")

    def shark_int(name):
        text = shark[name]
        if text.startswith("0x"):
            return int(text, 16)
        return int(text) if text else None

    # IP fields
    ipv6 = model.get("family") == "6"
    shark_src = shark["ipv6.src"] if ipv6 else shark["ip.src"]
    if flag["ip"] and (shark_src or not flag["length_error"]):
        if flag["length_error"]:
            used.add("length_error")
        model_src = ipaddress.ip_address(model["src"])
        model_dst = ipaddress.ip_address(model["dst"])
        expect("source address", model_src, shark_src and ipaddress.ip_address(shark_src))
        dst = shark["ipv6.dst"] if ipv6 else shark["ip.dst"]
        expect("destination address", model_dst, dst and ipaddress.ip_address(dst))
        expect("protocol", model["proto"], shark["ipv6.nxt"] if ipv6 else shark["ip.proto"])
        if not ipv6:
            more = shark["ip.flags.mf"] in ("True", "1")
            offset = shark_int("ip.frag_offset") or 0
            expect("fragment", flag["fragment"], more or offset != 0)
            expect("first fragment", flag["first_fragment"], more and offset == 0)
    elif flag["ip"]:
        used.add("length_error")
    elif not (flag["unsupported"] or flag["length_error"] or flag["truncated"]):
        expect("IP present", False, bool(shark["ip.src"] or shark["ipv6.src"]))

    # IPv4 header lengths that tshark calls bogus
    header_length = shark_int("ip.hdr_len")
    total_length = shark_int("ip.len")
    if shark["ip.version"] == "4" and not flag["unsupported"] and header_length is not None:
        if header_length < 20 or (total_length is not None and total_length < header_length):
            expect("length error", True, flag["length_error"])

    # L4 fields
    tcp = model.get("proto") == "6"
    layer = "tcp" if tcp else "udp"
    if flag["l4"]:
        expect("source port", model["sport"], shark[f"{layer}.srcport"])
        expect("destination port", model["dport"], shark[f"{layer}.dstport"])
        if ipv6:
            ip_payload = shark_int("ipv6.plen")
        else:
            ip_payload = (total_length - header_length) if total_length is not None else None
        l4_header = shark_int("tcp.hdr_len") if tcp else 8
        payload = ip_payload - l4_header if ip_payload is not None and l4_header else None
        expect("payload length", model["plen"], payload)
        if tcp:
            flags = shark_int("tcp.flags")
            expect("TCP flags", model["tcpflags"], flags & 0xFF if flags is not None else None)
            expect("sequence number", model["seq"], shark["tcp.seq_raw"])
            if flag["first_fragment"]:
                used.add("first_fragment")
            elif flag["truncated"]:
                used.add("truncated")
                expect("TCP bytes present", model["present"], shark["tcp.len"])
            else:
                expect("TCP length", model["plen"], shark["tcp.len"])
    else:
        reasons = [name for name in ("unsupported", "length_error", "ends_in_headers")
                   if flag[name]]
        if reasons:
            used.update(reasons)
        elif not flag["fragment"]:
            for name in ("tcp.srcport", "udp.srcport"):
                expect(f"{name} present", False, bool(shark[name]))
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--fields", required=True, help="thr_fields program")
    parser.add_argument("inputs", nargs="*", help="pcap files or folders")
    args = parser.parse_args()

    passed = failed = 0
    used = set()

    def fail(message):
        nonlocal failed
        failed += 1
        print(f"check-fields: FAIL {message}")

    # Collect the pcaps
    inputs = [Path(item) for item in args.inputs] or [REPO / "dv" / "tests" / "cases"]
    pcaps = []
    for item in inputs:
        if item.is_dir():
            found = sorted(item.glob("*.pcap"))
            if not found:
                fail(f"no pcap in {item}")
            pcaps += found
        elif item.is_file():
            pcaps.append(item)
        else:
            fail(f"{item} does not exist")
    if shutil.which("tshark") is None:
        fail("tshark is not installed")
        pcaps = []

    # Compare frame by frame
    for pcap in pcaps:
        try:
            shark_frames = run_tshark(pcap)
            model_frames = run_model(args.fields, pcap)
        except (subprocess.CalledProcessError, ValueError) as error:
            fail(f"{pcap.name}: {error}")
            continue
        if len(shark_frames) != len(model_frames):
            fail(f"{pcap.name}: tshark has {len(shark_frames)} frames, model "
                 f"{len(model_frames)}")
            continue
        file_failures = 0
        for model, shark in zip(model_frames, shark_frames):
            try:
                errors = compare_frame(model, shark, used)
            except (KeyError, ValueError) as error:
                errors = [f"cannot compare: {error}"]
            if errors:
                file_failures += 1
                fail(f"{pcap.name} frame {model.get('frame')}: " + "; ".join(errors))
            else:
                passed += 1
        print(f"check-fields: {pcap.name}: {len(model_frames)} frames, "
              f"{file_failures} mismatched")

    if passed == 0 and failed == 0:
        fail("no frame was compared")
    for name in sorted(used):
        print(f"check-fields: excluded where {name}: {EXCLUSIONS[name]}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
