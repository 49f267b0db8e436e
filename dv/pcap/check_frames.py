#!/usr/bin/env python3
import argparse
import os
import shutil
import struct
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
MAX_REPORT = 10

FIELDS = [
    "frame.len",
    "eth.dst",
    "eth.src",
    "eth.type",
    "vlan.priority",
    "vlan.dei",
    "vlan.id",
    "vlan.etype",
    "ip.version",
    "ip.hdr_len",
    "ip.dsfield",
    "ip.len",
    "ip.id",
    "ip.flags",
    "ip.frag_offset",
    "ip.ttl",
    "ip.proto",
    "ip.checksum",
    "ip.checksum.status",
    "ip.src",
    "ip.dst",
    "tcp.srcport",
    "tcp.dstport",
    "tcp.seq_raw",
    "udp.srcport",
    "udp.dstport",
    "udp.length",
]


def fail(message):
    print(message)
    print("FAIL")
    sys.exit(1)


def decode(tshark, path):
    command = [tshark, "-n", "-r", path, "-o", "ip.check_checksum:TRUE", "-T", "fields",
               "-E", "separator=/t", "-E", "occurrence=a", "-E", "aggregator=,"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    if result.returncode != 0:
        fail("tshark failed on %s: %s" % (path, result.stderr.strip()))
    rows = []
    for line in result.stdout.splitlines():
        values = line.split("\t")
        values += [""] * (len(FIELDS) - len(values))
        rows.append(values)
    return rows


def read_pcap(path):
    with open(path, "rb") as source:
        data = source.read()
    if len(data) < 24:
        fail("%s: not a pcap file" % path)
    magic = struct.unpack("<I", data[:4])[0]
    if magic in (0xA1B2C3D4, 0xA1B23C4D):
        order = "<"
    elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
        order = ">"
    else:
        fail("%s: bad pcap magic 0x%08x" % (path, magic))
    frames = []
    at = 24
    while at + 16 <= len(data):
        _, _, caplen, _ = struct.unpack(order + "IIII", data[at:at + 16])
        frames.append(data[at + 16:at + 16 + caplen])
        at += 16 + caplen
    if at != len(data):
        fail("%s: truncated record at byte %d" % (path, at))
    return frames


def compare(tshark, got_path, want_path, label):
    for path in (got_path, want_path):
        if not os.path.isfile(path):
            fail("missing %s" % path)
    got = decode(tshark, got_path)
    want = decode(tshark, want_path)
    got_bytes = read_pcap(got_path)
    want_bytes = read_pcap(want_path)
    if len(want) == 0:
        fail("%s holds no frames" % want_path)

    errors = []
    if len(got) != len(want):
        errors.append("%s frame count %d, expected %d" % (label, len(got), len(want)))

    # field by field
    for index, (got_row, want_row) in enumerate(zip(got, want)):
        for field, got_value, want_value in zip(FIELDS, got_row, want_row):
            if got_value != want_value:
                errors.append("%s frame %d %s: %r, expected %r" % (label, index + 1, field, got_value, want_value))

    # whole frames, to catch payload splice faults that decode alike
    for index, (got_frame, want_frame) in enumerate(zip(got_bytes, want_bytes)):
        if got_frame != want_frame:
            diff = next((i for i in range(min(len(got_frame), len(want_frame)))
                         if got_frame[i] != want_frame[i]), min(len(got_frame), len(want_frame)))
            errors.append("%s frame %d bytes differ from offset %d" % (label, index + 1, diff))

    checked = sum(1 for row in want if row[FIELDS.index("ip.checksum.status")])
    tagged = sum(1 for row in want if row[FIELDS.index("vlan.id")])
    print("%s: %d frames compared, %d with a checked IPv4 checksum, %d tagged" %
          (label, min(len(got), len(want)), checked, tagged))
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--got", default=os.path.join(ROOT, "build", "test", "zonal_out.pcap"))
    parser.add_argument("--expected", default=os.path.join(ROOT, "dv", "tests", "cases", "zonal_expected.pcap"))
    # the egress pass of the zonal program, checked when both are named
    parser.add_argument("--egress-got")
    parser.add_argument("--egress-expected")
    # the link aggregation variant, checked when both are named
    parser.add_argument("--lag-got")
    parser.add_argument("--lag-expected")
    args = parser.parse_args()
    if (args.egress_got is None) != (args.egress_expected is None):
        fail("--egress-got and --egress-expected go together")
    if (args.lag_got is None) != (args.lag_expected is None):
        fail("--lag-got and --lag-expected go together")

    tshark = shutil.which("tshark")
    if tshark is None:
        fail("tshark not found")
    errors = compare(tshark, args.got, args.expected, "ingress")
    if args.egress_got is not None:
        errors += compare(tshark, args.egress_got, args.egress_expected, "egress")
    if args.lag_got is not None:
        errors += compare(tshark, args.lag_got, args.lag_expected, "lag")
    if errors:
        for line in errors[:MAX_REPORT]:
            print(line)
        if len(errors) > MAX_REPORT:
            print("%d more differences" % (len(errors) - MAX_REPORT))
        print("FAIL")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
