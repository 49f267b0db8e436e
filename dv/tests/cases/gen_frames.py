#!/usr/bin/env python3
import os
import random
import struct
import sys

from scapy.layers.inet import IP, TCP, UDP, ICMP
from scapy.layers.inet import IPOption_NOP, IPOption_Router_Alert
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

SEED = 20261220
HERE = os.path.dirname(os.path.abspath(__file__))
WINDOW = 128
ACL_REASON = 0x20
DENY_REASON = 0x21
STATE_REASON = 0x22
POLICE_REASON = 0x23
RUNT_REASON = 0x01
MISS_PORTMAP = 0x03FF
N_PORTS = 10
OUTSIDE_PORT = 9
BURST_PORT = 6

# the stream crosses a wrap of timestamp bits [31:0] about 2 ms in
TS_START = 5 * (1 << 32) - 2_000_000

# zonal tables
L2 = [
    ("02:00:00:00:01:01", 0, 0x0004, 1),
    ("02:00:00:00:01:02", 0, 0x0008, 2),
    ("02:00:00:00:01:03", 0, 0x0010, 0),
    ("02:00:00:00:01:04", 0, 0x0300, 3),
    ("02:00:00:00:02:01", 100, 0x0001, 4),
    ("02:00:00:00:02:02", 100, 0x0020, 5),
    ("02:00:00:00:02:03", 200, 0x0040, 6),
    ("02:00:00:00:02:04", 200, 0x0080, 7),
    ("02:00:00:00:03:01", 300, 0x0100, 1),
    ("02:00:00:00:03:02", 300, 0x0200, 2),
    ("02:00:00:00:01:01", 100, 0x0002, 3),
    ("ff:ff:ff:ff:ff:ff", 0, 0x03FE, 0),
]
PUSH = [(0, 100), (1, 200), (2, 300)]
POP = [8, 9]
L3 = [
    ("10.1.0.1", "02:00:00:00:0a:01", "02:00:00:00:ff:01", 0x0001),
    ("10.1.0.2", "02:00:00:00:0a:02", "02:00:00:00:ff:01", 0x0002),
    ("10.2.0.1", "02:00:00:00:0b:01", "02:00:00:00:ff:02", 0x0100),
    ("10.2.0.2", "02:00:00:00:0b:02", "02:00:00:00:ff:02", 0x0200),
    ("192.168.7.9", "02:00:00:00:0c:01", "02:00:00:00:ff:03", 0x0030),
    ("172.16.0.5", "02:00:00:00:0d:01", "02:00:00:00:ff:04", 0x0300),
]
ACL = [
    ("10.9.0.1", "10.1.0.1", 6, 40000, 22),
    ("10.9.0.2", "10.2.0.1", 17, 5353, 5353),
    ("10.9.0.3", "192.168.7.9", 6, 1234, 80),
    ("10.9.0.4", "10.20.30.40", 17, 9999, 53),
    ("10.9.0.5", "172.16.0.5", 6, 443, 50000),
]


# firewall stage: exact 5-tuples in either direction, then ternary rules in order
POLYS = [0x04C11DB7, 0x1EDC6F41, 0x741B8CD7, 0x814141AB]
FW_HASH_SEL = 0
FW_SEED = 0x12340003
FW_ACL, FW_DENY, FW_OPEN, FW_CHECK = 0, 1, 2, 3
ACL_COUNT_BASE = 16
FW_RULES = [
    # port, proto, tcp flags, source address, destination port: (value, mask) each, then instruction
    ((0, 0), (0, 0), (0, 0), ("10.66.0.0", 0xFFFF0000), (0, 0), FW_DENY),
    ((0, 0), (0, 0), (0, 0), ("0.0.0.0", 0), (5000, 0xFFF8), FW_DENY),
    ((0, 0), (0, 0), (0, 0), ("0.0.0.0", 0), (5008, 0xFFFE), FW_DENY),
    ((0, 0), (0, 0), (0, 0), ("0.0.0.0", 0), (5010, 0xFFFF), FW_DENY),
    ((0, 0xF8), (6, 0xFF), (0x02, 0x12), ("0.0.0.0", 0), (0, 0), FW_OPEN),
    ((OUTSIDE_PORT, 0xFF), (6, 0xFF), (0, 0), ("0.0.0.0", 0), (0, 0), FW_CHECK),
]

# stages of the zonal program that keep state
METER_STAGE = 0
FW_STAGE = 3
COUNT_STAGE = 4

# policing, one byte-mode meter per ingress port, all on profile 0, about 100 and 200 Mb/s in 512 ns quanta
MTR_CIR_M, MTR_PIR_M, MTR_X = 1638, 3277, 9
MTR_CBS, MTR_PBS = 3000, 6000
MTR_TIME_BITS = 56

L2_MAP = {(mac, vid): (pm, q) for mac, vid, pm, q in reversed(L2)}
PUSH_MAP = dict(PUSH)
L3_MAP = {dip: (dmac, smac, pm) for dip, dmac, smac, pm in reversed(L3)}


def csum_add(a, b):
    s = a + b
    return (s & 0xFFFF) + (s >> 16)


def ip_sum(hdr20):
    s = 0
    for w in range(10):
        if w != 5:
            s = csum_add(s, (hdr20[2 * w] << 8) | hdr20[2 * w + 1])
    return s


def ip_csum_ok(hdr):
    s = 0
    for w in range(len(hdr) // 2):
        s = csum_add(s, (hdr[2 * w] << 8) | hdr[2 * w + 1])
    return s == 0xFFFF


def incremental_csum(old_csum, old_sum, new_sum):
    s = csum_add(~old_csum & 0xFFFF, ~old_sum & 0xFFFF)
    s = csum_add(s, new_sum)
    return ~s & 0xFFFF


# parse graph of the zonal program
def zonal_parse(raw, flen):
    hdrs = {}
    pos = 0

    def take(name, length):
        nonlocal pos
        if pos + length > flen:
            return RUNT_REASON
        if pos + length > WINDOW:
            return 0x02
        hdrs[name] = pos
        pos += length
        return 0

    def byte(offset):
        return raw[offset] if offset < min(len(raw), WINDOW) else 0

    def short(offset):
        return (byte(offset) << 8) | byte(offset + 1)

    reason = take("eth", 14)
    if reason:
        return reason, hdrs, pos
    etype = short(12)
    for name in ("vlan0", "vlan1"):
        if etype != 0x8100:
            break
        reason = take(name, 4)
        if reason:
            return reason, hdrs, pos
        etype = short(pos - 2)
    if etype != 0x0800:
        return 0, hdrs, pos
    first = byte(pos)
    assert first >> 4 == 4 and first & 0xF >= 5, "frame outside the zonal parse graph"
    reason = take("ipv4", 20)
    if reason or first != 0x45:
        return reason, hdrs, pos
    proto = byte(pos - 11)
    if proto == 6:
        reason = take("tcp", 20)
    elif proto == 17:
        reason = take("udp", 8)
    return reason, hdrs, pos


def crc128(key, poly, seed):
    value = int.from_bytes(key, "little")
    crc = seed
    for i in range(127, -1, -1):
        feedback = (crc >> 31) ^ ((value >> i) & 1)
        crc = ((crc << 1) & 0xFFFFFFFF) ^ (poly if feedback else 0)
    return crc


def fw_key(sip, dip, proto, sport, dport):
    low, high = min(sip, dip), max(sip, dip)
    key = low.to_bytes(4, "big") + high.to_bytes(4, "big") + bytes([proto])
    key += min(sport, dport).to_bytes(2, "big") + max(sport, dport).to_bytes(2, "big")
    return key + bytes(16 - len(key))


def fw_cell(key):
    return crc128(key, POLYS[FW_HASH_SEL], FW_SEED) >> 21


class ZonalState:
    def __init__(self):
        self.meters = {}
        self.cells = {}
        self.rule_counts = {}
        self.port_counts = {}
        self.acl = {fw_key(ip_int(e[0]), ip_int(e[1]), e[2], e[3], e[4]): k for k, e in reversed(list(enumerate(ACL)))}

    @staticmethod
    def count(table, index, flen):
        packets, octets = table.get(index, (0, 0))
        table[index] = (packets + 1, octets + flen)

    # two-rate three-color meter, color blind, byte mode
    def meter(self, index, ts, flen):
        level_c, level_p, last = self.meters.get(index, (0, 0, 0))
        time_mask = (1 << MTR_TIME_BITS) - 1
        now = ts & time_mask
        elapsed = (now - last) & time_mask

        # whole quanta, none for a timestamp older than the meter time
        if elapsed >> (MTR_TIME_BITS - 1):
            quanta = 0
        elif elapsed >> 32:
            quanta, last = ((1 << 32) - 1) >> MTR_X, now
        else:
            quanta = elapsed >> MTR_X
            last = (last + (quanta << MTR_X)) & time_mask
        level_c = min(level_c + quanta * MTR_CIR_M, 256 * MTR_CBS)
        level_p = min(level_p + quanta * MTR_PIR_M, 256 * MTR_PBS)

        size = 256 * flen
        if level_p < size:
            color = 2
        elif level_c < size:
            color = 1
            level_p -= size
        else:
            color = 0
            level_c -= size
            level_p -= size
        self.meters[index] = (level_c, level_p, last)
        return color

    # returns drop, reason and the state verdict of the check rule
    def firewall(self, fields, flen):
        port, proto, flags, sip, dip, sport, dport = fields
        drop, reason, verdict, index = 0, 0, 0, 0
        if proto in (6, 17):
            key = fw_key(sip, dip, proto, sport, dport)
            if key in self.acl:
                drop, reason, index = 1, ACL_REASON, ACL_COUNT_BASE + self.acl[key]
            else:
                for number, rule in enumerate(FW_RULES):
                    if not rule_match(rule, port, proto, flags, sip, dport):
                        continue
                    index = number + 1
                    cell = fw_cell(key)
                    if rule[5] == FW_DENY:
                        drop, reason = 1, DENY_REASON
                    elif rule[5] == FW_OPEN:
                        self.cells[cell] = min(self.cells.get(cell, 0) + 1, 0xFFFFFFFF)
                    else:
                        self.cells.setdefault(cell, 0)
                        verdict = 1 if self.cells[cell] == 0 else 0
                    break
        self.count(self.rule_counts, index, flen)
        return drop, reason, verdict


def rule_match(rule, port, proto, flags, sip, dport):
    fields = (port, proto, flags, sip, dport)
    values = (rule[0][0], rule[1][0], rule[2][0], ip_int(rule[3][0]), rule[4][0])
    masks = (rule[0][1], rule[1][1], rule[2][1], rule[3][1], rule[4][1])
    return all((f ^ v) & m == 0 for f, v, m in zip(fields, values, masks))


# container values the firewall sees, zero for a header that is not valid
def fw_fields(raw, port, hdrs):
    proto = sip = dip = sport = dport = flags = 0
    if "ipv4" in hdrs:
        at = hdrs["ipv4"]
        proto = raw[at + 9]
        sip = int.from_bytes(raw[at + 12:at + 16], "big")
        dip = int.from_bytes(raw[at + 16:at + 20], "big")
    l4 = hdrs.get("tcp", hdrs.get("udp"))
    if l4 is not None:
        sport, dport = struct.unpack("!HH", raw[l4:l4 + 4])
    if "tcp" in hdrs:
        flags = raw[hdrs["tcp"] + 13]
    return port, proto, flags, sip, dip, sport, dport


def expected(raw, port, ts, state):
    flen = len(raw)
    reason, hdrs, pend = zonal_parse(raw, flen)
    if reason:
        return reason, 0, 0, None

    # stage 0 meters every header, stage 3 runs the firewall, stage 4 turns verdicts into drops
    color = state.meter(port, ts, flen)
    drop, reason, verdict = state.firewall(fw_fields(raw, port, hdrs), flen)
    if not drop and verdict:
        drop, reason = 1, STATE_REASON
    elif not drop and color == 2:
        drop, reason = 1, POLICE_REASON
    state.count(state.port_counts, port, flen)
    if drop:
        return reason, 0, 0, None

    eth = Ether(raw[0:14])
    tags = []
    for name in ("vlan0", "vlan1"):
        if name in hdrs:
            tags.append(Dot1Q(raw[hdrs[name]:hdrs[name] + 4]))
    vid = tags[0].vlan if tags else 0

    # stage 1, l2 on the VID as received
    portmap, queue = L2_MAP.get((eth.dst.lower(), vid), (MISS_PORTMAP, 0))

    # stage 0, vlan push and pop
    if not tags and port in PUSH_MAP:
        tags = [Dot1Q(prio=0, dei=0, vlan=PUSH_MAP[port], type=eth.type)]
        eth.type = 0x8100
    elif tags and port in POP:
        eth.type = tags[0].type
        tags = tags[1:]

    # stage 2, l3
    ip_bytes = b""
    ip_full = None
    if "ipv4" in hdrs:
        ip_at = hdrs["ipv4"]
        ihl = raw[ip_at] & 0xF
        ip_full = IP(raw[ip_at:ip_at + 4 * ihl])
        ip_full.remove_payload()
        old20 = raw[ip_at:ip_at + 20]
        if ip_full.dst in L3_MAP:
            dmac, smac, portmap = L3_MAP[ip_full.dst]
            eth.dst = dmac
            eth.src = smac
            ip_full.ttl = (ip_full.ttl - 1) & 0xFF
        new20 = bytes(ip_full)[:20]
        arrived_ok = ip_csum_ok(raw[ip_at:ip_at + 4 * ihl])
        incr = incremental_csum(ip_full.chksum, ip_sum(old20), ip_sum(new20))
        if arrived_ok:
            fresh = ip_full.copy()
            del fresh.chksum
            fresh = IP(bytes(fresh))
            assert fresh.chksum == incr, "incremental checksum disagrees with scapy"
            ip_full.chksum = fresh.chksum
        else:
            ip_full.chksum = incr
        ip_bytes = bytes(ip_full)[:20]

    header = bytes(eth) + b"".join(bytes(t) for t in tags) + ip_bytes
    l4 = hdrs.get("tcp", hdrs.get("udp"))
    if l4 is not None:
        header += raw[l4:pend]
    return 0, portmap, queue, header + raw[pend:]


def pick_dst(rng, hit, tagged):
    if hit:
        entries = [e for e in L2 if (e[1] != 0) == tagged]
        dst, vid, _, _ = rng.choice(entries)
        return dst, vid
    dst = "02:00:00:%02x:%02x:%02x" % (rng.randrange(0x10, 0x100), rng.randrange(256), rng.randrange(256))
    return dst, rng.choice([100, 200, 300, 55])


def ipaddr(rng, pool):
    if pool and rng.random() < 0.5:
        return rng.choice(pool)
    return "10.%d.%d.%d" % (rng.randrange(30, 250), rng.randrange(256), rng.randrange(1, 255))


def l4_layer(rng, proto, sport=None, dport=None):
    sport = sport if sport is not None else rng.randrange(1024, 65536)
    dport = dport if dport is not None else rng.choice([22, 53, 80, 443, 1883, rng.randrange(1, 65536)])
    if proto == 6:
        return TCP(sport=sport, dport=dport, seq=rng.getrandbits(32), flags="PA", window=rng.randrange(1, 65536))
    if proto == 17:
        return UDP(sport=sport, dport=dport)
    return ICMP(id=rng.randrange(65536), seq=rng.randrange(65536))


def ipv4(rng, proto, options=False, acl=None, dst=None):
    opts = []
    if options:
        opts = rng.choice([[IPOption_Router_Alert()], [IPOption_NOP()] * 4,
                           [IPOption_Router_Alert(), IPOption_NOP()] + [IPOption_NOP()] * 3])
    if acl:
        src, dst, proto, sport, dport = acl
        layer = IP(src=src, dst=dst, ttl=rng.randrange(2, 256), id=rng.randrange(65536), options=opts)
        return layer / l4_layer(rng, proto, sport, dport)
    dst = dst or ipaddr(rng, [d for d, _, _, _ in L3])
    layer = IP(src=ipaddr(rng, []), dst=dst, ttl=rng.randrange(2, 256), id=rng.randrange(65536),
               flags=rng.choice([0, 2]), tos=rng.choice([0, 0, 0xB8]), options=opts)
    return layer / l4_layer(rng, proto)


def frame(rng, tags, inner, payload_len, hit=None):
    hit = rng.random() < 0.6 if hit is None else hit
    dst, vid = pick_dst(rng, hit, tags >= 1)
    pkt = Ether(dst=dst, src="02:00:00:%02x:%02x:%02x" % (rng.randrange(0x20, 0x100), rng.randrange(256),
                                                      rng.randrange(256)))
    if tags >= 1:
        pkt = pkt / Dot1Q(prio=rng.randrange(8), dei=rng.randrange(2), vlan=vid)
    if tags >= 2:
        pkt = pkt / Dot1Q(prio=rng.randrange(8), vlan=rng.randrange(1, 4095))
    pkt = pkt / inner / Raw(bytes(rng.getrandbits(8) for _ in range(payload_len)))
    raw = bytes(pkt)
    if len(raw) < 60:
        raw += bytes(60 - len(raw))
    return raw


def other_inner(rng):
    kind = rng.randrange(3)
    if kind == 0:
        return ARP(op=1, hwsrc="02:00:00:00:77:01", psrc="10.1.0.9", pdst=ipaddr(rng, []))
    if kind == 1:
        return Raw(struct.pack("!H", 0x86DD) + bytes([0x60, 0, 0, 0]))
    return Raw(struct.pack("!H", 0x88F7) + bytes(rng.getrandbits(8) for _ in range(34)))


def build_frames(rng):
    frames = []

    def add(raw, port=None):
        port = rng.randrange(N_PORTS) if port is None else port
        frames.append((raw, port, None))

    def other_frame(tags):
        inner = other_inner(rng)
        if isinstance(inner, Raw):
            etype = struct.unpack("!H", inner.load[:2])[0]
            body = Raw(inner.load[2:])
            raw = frame(rng, tags, body, rng.randrange(0, 40))
            at = 12 + 4 * tags
            return raw[:at] + struct.pack("!H", etype) + raw[at + 2:]
        return frame(rng, tags, inner, rng.randrange(0, 20))

    # untagged other ethertypes
    for _ in range(24):
        add(other_frame(0))

    # ipv4, tcp, udp and others, untagged and tagged
    for tags in (0, 1, 2):
        count = {0: 30, 1: 22, 2: 14}[tags]
        for proto in (6, 17):
            for _ in range(count):
                add(frame(rng, tags, ipv4(rng, proto), rng.randrange(0, 80)))
        for _ in range(count // 3):
            add(frame(rng, tags, ipv4(rng, 1), rng.randrange(0, 40)))
        for _ in range(count // 3):
            add(frame(rng, tags, ipv4(rng, rng.choice([6, 17, 1]), options=True), rng.randrange(0, 60)))
    for tags in (1, 2):
        for _ in range(8):
            add(other_frame(tags))

    # push and pop ports
    for port, _ in PUSH:
        for tags in (0, 0, 0, 1):
            add(frame(rng, tags, ipv4(rng, rng.choice([6, 17])), rng.randrange(0, 60)), port)
        add(other_frame(0), port)
    for port in POP:
        for tags in (1, 1, 2, 2, 0):
            add(frame(rng, tags, ipv4(rng, rng.choice([6, 17])), rng.randrange(0, 60)), port)
        add(other_frame(1), port)

    # checksum that arrived wrong
    for _ in range(12):
        tags = rng.randrange(3)
        pkt = Ether(frame(rng, tags, ipv4(rng, rng.choice([6, 17]), options=rng.random() < 0.3),
                          rng.randrange(0, 60)))
        ip = pkt[IP]
        good = ip.chksum
        bad = good
        while bad in (good, 0xFFFF):
            bad = rng.randrange(0x10000)
        ip.chksum = bad
        add(bytes(pkt))

    # acl hits, and the same tuples where the acl cannot see them
    for entry in ACL:
        for tags in (0, 1):
            add(frame(rng, tags, ipv4(rng, 0, acl=entry), rng.randrange(0, 60)))
        add(frame(rng, 0, ipv4(rng, 0, acl=entry, options=True), rng.randrange(0, 30)))
    near = list(ACL[0])
    near[4] += 1
    add(frame(rng, 0, ipv4(rng, 0, acl=tuple(near)), 10))

    # longer than the window
    for _ in range(28):
        tags = rng.randrange(3)
        proto = rng.choice([6, 17, 1, 0])
        if proto:
            inner = ipv4(rng, proto, options=rng.random() < 0.2)
            add(frame(rng, tags, inner, rng.randrange(100, 400)))
        else:
            raw = other_frame(tags) + bytes(rng.getrandbits(8) for _ in range(rng.randrange(80, 300)))
            add(raw)

    # runts cut inside each header
    for _ in range(3):
        add(frame(rng, 0, ipv4(rng, 6), 0)[:rng.randrange(8, 14)])
    for tags in (1, 2):
        for _ in range(2):
            raw = frame(rng, tags, ipv4(rng, 17), 0)
            add(raw[:14 + 4 * tags - rng.randrange(1, 3)])
    for tags in (0, 1, 2):
        base = 14 + 4 * tags
        raw = frame(rng, tags, ipv4(rng, 6), 20)
        add(raw[:base + rng.randrange(1, 20)])
        raw = frame(rng, tags, ipv4(rng, 6), 20)
        add(raw[:base + 20 + rng.randrange(1, 20)])
        raw = frame(rng, tags, ipv4(rng, 17), 20)
        add(raw[:base + 20 + rng.randrange(1, 8)])
    raw = frame(rng, 0, ipv4(rng, 6, options=True), 20)
    add(raw[:14 + 12])

    # udp to the denied port range and next to it
    for dport in (5000, 5009, 5010, 5011, 4999):
        add(frame(rng, 0, IP(src=ipaddr(rng, []), dst="10.2.0.2") / UDP(sport=rng.randrange(1024, 65536), dport=dport),
                  rng.randrange(0, 40)))

    # firewall sequences keep their order, the policed burst stays together
    rng.shuffle(frames)
    for sequence in firewall_sequences(rng):
        spots = sorted(rng.randrange(len(frames) + 1) for _ in sequence)
        for offset, (spot, item) in enumerate(zip(spots, sequence)):
            frames.insert(spot + offset, item)
    spot = rng.randrange(len(frames) // 4, len(frames) + 1)
    frames[spot:spot] = policed_burst(rng)
    return frames


def tcp_frame(rng, src, dst, sport, dport, flags, payload_len=0):
    layer = IP(src=src, dst=dst, ttl=64, id=rng.randrange(65536), flags=2)
    layer = layer / TCP(sport=sport, dport=dport, flags=flags, seq=rng.getrandbits(32), window=rng.randrange(1, 65536))
    return frame(rng, 0, layer, payload_len)


def firewall_sequences(rng):
    outside = OUTSIDE_PORT
    sequences = []

    # connections opened from the inside, then traffic both ways
    for port, inside, remote, sport, dport in ((3, "10.1.0.20", "172.16.0.5", 50001, 443),
                                               (4, "10.2.0.2", "192.168.7.9", 41000, 80),
                                               (7, "10.1.0.2", "10.200.1.1", 33333, 8883)):
        sequence = [(tcp_frame(rng, inside, remote, sport, dport, "S"), port, None),
                    (tcp_frame(rng, remote, inside, dport, sport, "SA"), outside, None),
                    (tcp_frame(rng, inside, remote, sport, dport, "A"), port, None)]
        for _ in range(3):
            sequence.append((tcp_frame(rng, remote, inside, dport, sport, "PA", rng.randrange(10, 60)), outside, None))
            sequence.append((tcp_frame(rng, inside, remote, sport, dport, "PA", rng.randrange(10, 60)), port, None))
        sequences.append(sequence)

    # unsolicited packets from the outside
    sequences.append([(tcp_frame(rng, "172.16.0.5", "10.1.0.30", 443, 22, "S"), outside, None),
                      (tcp_frame(rng, "10.200.1.1", "10.1.0.31", 80, 40000, "A"), outside, None)])

    # a flow seen from the outside first, then opened and answered
    sequences.append([(tcp_frame(rng, "192.168.7.9", "10.2.0.1", 80, 45000, "PA", 20), outside, None),
                      (tcp_frame(rng, "10.2.0.1", "192.168.7.9", 45000, 80, "S"), 5, None),
                      (tcp_frame(rng, "192.168.7.9", "10.2.0.1", 80, 45000, "SA"), outside, None),
                      (tcp_frame(rng, "192.168.7.9", "10.2.0.1", 80, 45000, "PA", 30), outside, None)])

    # openings that the ternary rules deny, so that their replies are dropped
    sequences.append([(tcp_frame(rng, "10.1.0.1", "172.16.0.5", 42000, 5005, "S"), 2, None),
                      (tcp_frame(rng, "172.16.0.5", "10.1.0.1", 5005, 42000, "SA"), outside, None),
                      (tcp_frame(rng, "10.66.4.4", "172.16.0.5", 42001, 443, "S"), 5, None),
                      (tcp_frame(rng, "172.16.0.5", "10.66.4.4", 443, 42001, "SA"), outside, None)])

    # udp from the outside is not tracked
    sequences.append([(frame(rng, 0, IP(src="172.16.0.5", dst="10.1.0.2") / UDP(sport=53, dport=40053), 30), outside,
                       None)])
    return sequences


# 200-byte frames 100 ns apart on one port, past both burst sizes
def policed_burst(rng):
    burst = []
    for number in range(60):
        layer = IP(src="10.1.0.40", dst="10.2.0.1", ttl=64, id=number) / UDP(sport=7000, dport=7001)
        burst.append((frame(rng, 0, layer, 158, hit=True), BURST_PORT, 100))
    return burst


def write_pcap(path, records):
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for raw, ts in records:
            out.write(struct.pack("<IIII", ts // 1000000000, ts % 1000000000, len(raw), len(raw)))
            out.write(raw)


def sv_array(kind, name, count_name, width, values):
    items = ["%d'h%0*x" % (width, (width + 3) // 4, v) for v in values]
    head = "localparam %s %s[%s] = '{" % (kind, name, count_name)
    line = head + ", ".join(items) + "};"
    # Past 100 columns the table takes one element per line, as
    # verible-verilog-format lays it out, so the file passes its --verify.
    if len(line) <= 100:
        return line + "\n"
    return head + "\n" + ",\n".join("    " + item for item in items) + "\n};\n"


def mac_int(text):
    return int(text.replace(":", ""), 16)


def ip_int(text):
    return struct.unpack("!I", bytes(int(p) for p in text.split(".")))[0]


def write_tables(path):
    lines = ["// generated by dv/tests/cases/gen_frames.py, do not edit\n"]

    # l2
    lines.append("localparam int ZN_L2_N = %d;\n" % len(L2))
    lines.append(sv_array("logic [47:0]", "ZN_L2_MAC", "ZN_L2_N", 48, [mac_int(e[0]) for e in L2]))
    lines.append(sv_array("logic [11:0]", "ZN_L2_VID", "ZN_L2_N", 12, [e[1] for e in L2]))
    lines.append(sv_array("logic [15:0]", "ZN_L2_PORTMAP", "ZN_L2_N", 16, [e[2] for e in L2]))
    lines.append(sv_array("logic [3:0]", "ZN_L2_QUEUE", "ZN_L2_N", 4, [e[3] for e in L2]))

    # vlan
    lines.append("localparam int ZN_PUSH_N = %d;\n" % len(PUSH))
    lines.append(sv_array("logic [7:0]", "ZN_PUSH_PORT", "ZN_PUSH_N", 8, [p for p, _ in PUSH]))
    lines.append(sv_array("logic [11:0]", "ZN_PUSH_VID", "ZN_PUSH_N", 12, [v for _, v in PUSH]))
    lines.append("localparam int ZN_POP_N = %d;\n" % len(POP))
    lines.append(sv_array("logic [7:0]", "ZN_POP_PORT", "ZN_POP_N", 8, POP))

    # l3
    lines.append("localparam int ZN_L3_N = %d;\n" % len(L3))
    lines.append(sv_array("logic [31:0]", "ZN_L3_DIP", "ZN_L3_N", 32, [ip_int(e[0]) for e in L3]))
    lines.append(sv_array("logic [47:0]", "ZN_L3_DMAC", "ZN_L3_N", 48, [mac_int(e[1]) for e in L3]))
    lines.append(sv_array("logic [47:0]", "ZN_L3_SMAC", "ZN_L3_N", 48, [mac_int(e[2]) for e in L3]))
    lines.append(sv_array("logic [15:0]", "ZN_L3_PORTMAP", "ZN_L3_N", 16, [e[3] for e in L3]))

    # acl
    lines.append("localparam int ZN_ACL_N = %d;\n" % len(ACL))
    lines.append(sv_array("logic [31:0]", "ZN_ACL_SIP", "ZN_ACL_N", 32, [ip_int(e[0]) for e in ACL]))
    lines.append(sv_array("logic [31:0]", "ZN_ACL_DIP", "ZN_ACL_N", 32, [ip_int(e[1]) for e in ACL]))
    lines.append(sv_array("logic [7:0]", "ZN_ACL_PROTO", "ZN_ACL_N", 8, [e[2] for e in ACL]))
    lines.append(sv_array("logic [15:0]", "ZN_ACL_SPORT", "ZN_ACL_N", 16, [e[3] for e in ACL]))
    lines.append(sv_array("logic [15:0]", "ZN_ACL_DPORT", "ZN_ACL_N", 16, [e[4] for e in ACL]))

    # firewall
    lines.append("localparam int ZN_FW_HASH_SEL = %d;\n" % FW_HASH_SEL)
    lines.append("localparam logic [31:0] ZN_FW_SEED = 32'h%08x;\n" % FW_SEED)
    lines.append("localparam int ZN_FW_I_ACL = %d;\n" % FW_ACL)
    lines.append("localparam int ZN_FW_I_DENY = %d;\n" % FW_DENY)
    lines.append("localparam int ZN_FW_I_OPEN = %d;\n" % FW_OPEN)
    lines.append("localparam int ZN_FW_I_CHECK = %d;\n" % FW_CHECK)
    lines.append("localparam int ZN_ACL_COUNT_BASE = %d;\n" % ACL_COUNT_BASE)
    lines.append("localparam int ZN_OUTSIDE_PORT = %d;\n" % OUTSIDE_PORT)
    for name, code in (("ACL", ACL_REASON), ("DENY", DENY_REASON), ("STATE", STATE_REASON), ("POLICE", POLICE_REASON)):
        lines.append("localparam logic [7:0] ZN_RSN_%s = 8'h%02x;\n" % (name, code))
    lines.append("localparam int ZN_FW_N = %d;\n" % len(FW_RULES))
    fields = (("PORT", 0, 8), ("PROTO", 1, 8), ("FLAGS", 2, 8), ("SIP", 3, 32), ("DPORT", 4, 16))
    for name, at, width in fields:
        values = [ip_int(r[at][0]) if name == "SIP" else r[at][0] for r in FW_RULES]
        lines.append(sv_array("logic [%d:0]" % (width - 1), "ZN_FW_" + name, "ZN_FW_N", width, values))
        lines.append(sv_array("logic [%d:0]" % (width - 1), "ZN_FW_%s_MASK" % name, "ZN_FW_N", width,
                              [r[at][1] for r in FW_RULES]))
    lines.append(sv_array("logic [4:0]", "ZN_FW_INSTR", "ZN_FW_N", 5, [r[5] for r in FW_RULES]))

    # policing
    for name, value in (("CIR_M", MTR_CIR_M), ("PIR_M", MTR_PIR_M), ("X", MTR_X), ("CBS", MTR_CBS), ("PBS", MTR_PBS)):
        lines.append("localparam int ZN_MTR_%s = %d;\n" % (name, value))

    with open(path, "w") as out:
        out.writelines(lines)


# final counters, stateful cells and meters after the whole stream
def write_state(path, state):
    lines = ["# kind stage index values\n"]
    rule_indexes = set(range(len(FW_RULES) + 1)) | set(ACL_COUNT_BASE + k for k in range(len(ACL)))
    for index in sorted(rule_indexes | set(state.rule_counts)):
        lines.append("count %d %d %d %d\n" % ((FW_STAGE, index) + state.rule_counts.get(index, (0, 0))))
    for port in range(N_PORTS):
        lines.append("count %d %d %d %d\n" % ((COUNT_STAGE, port) + state.port_counts.get(port, (0, 0))))
    for cell in sorted(state.cells):
        lines.append("reg %d 0 %d %d\n" % (FW_STAGE, cell, state.cells[cell]))
    for port in range(N_PORTS):
        lines.append("meter %d %d %d %d %d\n" % ((METER_STAGE, port) + state.meters.get(port, (0, 0, 0))))
    with open(path, "w") as out:
        out.writelines(lines)


# egress part of the zonal program, on stages 5 to 7 in the egress pass. The
# ingress pass marks a forwarded frame for the egress pass when its portmap
# holds one of MARK_PORTS, with its IPv4 source address as the bridge value.
EGR_SEED = 20261222
MARK_PORTS = 0x0334
EGR_VLAN_STAGE = 5
EGR_FILTER_STAGE = 6
EGR_COUNT_STAGE = 7
EGR_PUSH = [(2, 0x2190), (5, 0x0191)]
EGR_REWRITE = [(4, 0x4192), (8, 0x0193)]
EGR_POP = [9]
HAIRPIN_REASON = 0x30
ISOLATE_REASON = 0x31
STALE_REASON = 0x32
# the inside zone 10.1.0.0/16 never leaves on the outside port
ISOLATE_NET = 0x0A01
STALE_NS = 500_000
EGR_PUSH_MAP = dict(EGR_PUSH)
EGR_REWRITE_MAP = dict(EGR_REWRITE)


class EgressState:
    def __init__(self):
        self.port_counts = {}


def ingress_mark(raw, reason, portmap):
    if reason or not portmap & MARK_PORTS:
        return 0, 0
    _, hdrs, _ = zonal_parse(raw, len(raw))
    bridge = 0
    if "ipv4" in hdrs:
        at = hdrs["ipv4"]
        bridge = int.from_bytes(raw[at + 12:at + 16], "big")
    return 1, bridge


# one egress header: stage 5 tags, stage 6 filters, stage 7 counts
def egress_expected(raw, side, state):
    eport, iport, queue, qdepth, qdelay, bridge = (side[k] for k in
                                                   ("eport", "iport", "queue", "qdepth", "qdelay", "bridge"))
    flen = len(raw)
    reason, hdrs, pend = zonal_parse(raw, flen)
    assert reason == 0, "egress frame outside the zonal parse graph"

    if qdelay >= STALE_NS:
        drop = STALE_REASON
    elif eport == iport:
        drop = HAIRPIN_REASON
    elif eport == OUTSIDE_PORT and bridge >> 16 == ISOLATE_NET:
        drop = ISOLATE_REASON
    else:
        drop = 0
    if drop:
        return {"drop": 1, "reason": drop, "queue": 0, "mcast": 0, "bridge": 0, "frame": None}
    state.port_counts[eport] = (state.port_counts.get(eport, (0, 0))[0] + 1,
                                state.port_counts.get(eport, (0, 0))[1] + flen)

    eth = Ether(raw[0:14])
    tags = []
    for name in ("vlan0", "vlan1"):
        if name in hdrs:
            tags.append(Dot1Q(raw[hdrs[name]:hdrs[name] + 4]))
    if not tags and eport in EGR_PUSH_MAP:
        tci = EGR_PUSH_MAP[eport]
        tags = [Dot1Q(prio=tci >> 13, dei=(tci >> 12) & 1, vlan=tci & 0xFFF, type=eth.type)]
        eth.type = 0x8100
    elif tags and eport in EGR_REWRITE_MAP:
        tci = EGR_REWRITE_MAP[eport]
        tags[0].prio, tags[0].dei, tags[0].vlan = tci >> 13, (tci >> 12) & 1, tci & 0xFFF
    elif tags and eport in EGR_POP:
        eth.type = tags[0].type
        tags = tags[1:]

    # the deparser recomputes an unchanged IPv4 header incrementally
    ip_bytes = b""
    if "ipv4" in hdrs:
        at = hdrs["ipv4"]
        old20 = raw[at:at + 20]
        chksum = incremental_csum(IP(old20).chksum, ip_sum(old20), ip_sum(old20))
        ip_bytes = old20[:10] + struct.pack("!H", chksum) + old20[12:20]
    l4 = hdrs.get("tcp", hdrs.get("udp"))
    header = bytes(eth) + b"".join(bytes(t) for t in tags) + ip_bytes
    if l4 is not None:
        header += raw[l4:pend]
    return {"drop": 0, "reason": 0, "queue": queue & 0xF, "mcast": qdepth, "bridge": bridge,
            "frame": header + raw[pend:]}


def egress_tuser(rng, raw, eport, iport, queue, ts, bridge):
    # one in twelve waited past the stale limit
    qdelay = rng.randrange(STALE_NS, 4 * STALE_NS) if rng.randrange(12) == 0 else rng.randrange(0, STALE_NS)
    return {"eport": eport, "flen": len(raw), "ts": ts + qdelay + rng.randrange(100, 2000), "iport": iport,
            "queue": (rng.randrange(16) << 4) | queue, "qdepth": rng.randrange(0x10000), "qdelay": qdelay,
            "iepoch": 1, "bridge": bridge}


# Marked ingress outputs return on up to two of their marked ports, then
# frames built here reach every egress rule on every port.
def build_egress(rng, marked):
    frames = []
    for raw, port, queue, ts, portmap, bridge in marked:
        ports = [p for p in range(N_PORTS) if portmap >> p & MARK_PORTS >> p & 1]
        for eport in rng.sample(ports, min(2, len(ports))):
            frames.append((raw, egress_tuser(rng, raw, eport, port, queue, ts, bridge)))
    ts = TS_START + 50_000_000
    for eport in range(N_PORTS):
        for tags in (0, 1, 2):
            for proto in (6, 17):
                raw = frame(rng, tags, ipv4(rng, proto), rng.randrange(0, 120))
                iport = rng.choice([p for p in range(N_PORTS) if p != eport])
                bridge = rng.choice([0x0A010000 | rng.randrange(0x10000), rng.getrandbits(32)])
                ts += rng.randrange(600, 20000)
                frames.append((raw, egress_tuser(rng, raw, eport, iport, rng.randrange(8), ts, bridge)))
        raw = frame(rng, 0, ipv4(rng, 17), rng.randrange(0, 40))
        frames.append((raw, egress_tuser(rng, raw, eport, eport, 0, ts, 0)))
    rng.shuffle(frames)
    return frames


def write_egress(outdir, ingress, tables_path):
    rng = random.Random(EGR_SEED)
    marked, marks = [], []
    for raw, port, ts, reason, portmap, queue, out in ingress:
        egr, bridge = ingress_mark(raw, reason, portmap)
        marks.append("%d %08x\n" % (egr, bridge))
        if egr:
            marked.append((out, port, queue, ts, portmap, bridge))

    state = EgressState()
    inputs, side_in, side_out, outputs = [], [], [], []
    for raw, side in build_egress(rng, marked):
        want = egress_expected(raw, side, state)
        inputs.append((raw, side["ts"]))
        side_in.append(" ".join(str(side[k]) for k in ("eport", "flen", "ts", "iport", "queue", "qdepth", "qdelay",
                                                      "iepoch", "bridge")) + "\n")
        side_out.append("%d %02x %d %d %08x\n" % (want["drop"], want["reason"], want["queue"], want["mcast"],
                                                  want["bridge"]))
        if want["frame"] is not None:
            outputs.append((want["frame"], side["ts"]))

    write_pcap(os.path.join(outdir, "zonal_egr_in.pcap"), inputs)
    write_pcap(os.path.join(outdir, "zonal_egr_expected.pcap"), outputs)
    for name, lines in (("zonal_egr_in.txt", side_in), ("zonal_egr_expected.txt", side_out),
                        ("zonal_egr_mark.txt", marks)):
        with open(os.path.join(outdir, name), "w") as out:
            out.writelines(lines)
    with open(os.path.join(outdir, "zonal_egr_state.txt"), "w") as out:
        out.write("# kind stage index values\n")
        for port in range(N_PORTS):
            out.write("count %d %d %d %d\n" % ((EGR_COUNT_STAGE, port) + state.port_counts.get(port, (0, 0))))
    write_egress_tables(tables_path)

    drops = [int(line.split()[1], 16) for line in side_out if line[0] == "1"]
    print("egress: %d of %d ingress outputs marked, %d egress frames, %d forwarded" %
          (len(marked), sum(1 for item in ingress if item[3] == 0), len(inputs), len(outputs)))
    for code in (HAIRPIN_REASON, ISOLATE_REASON, STALE_REASON):
        print("egress reason 0x%02x: %d" % (code, drops.count(code)))


def write_egress_tables(path):
    lines = ["\n// egress part\n"]
    lines.append("localparam logic [15:0] ZE_MARK_PORTS = 16'h%04x;\n" % MARK_PORTS)
    lines.append("localparam int ZE_VLAN = %d;\n" % EGR_VLAN_STAGE)
    lines.append("localparam int ZE_FILTER = %d;\n" % EGR_FILTER_STAGE)
    lines.append("localparam int ZE_COUNT = %d;\n" % EGR_COUNT_STAGE)
    lines.append("localparam int ZE_PUSH_N = %d;\n" % len(EGR_PUSH))
    lines.append(sv_array("logic [7:0]", "ZE_PUSH_PORT", "ZE_PUSH_N", 8, [p for p, _ in EGR_PUSH]))
    lines.append(sv_array("logic [15:0]", "ZE_PUSH_TCI", "ZE_PUSH_N", 16, [t for _, t in EGR_PUSH]))
    lines.append("localparam int ZE_REWRITE_N = %d;\n" % len(EGR_REWRITE))
    lines.append(sv_array("logic [7:0]", "ZE_REWRITE_PORT", "ZE_REWRITE_N", 8, [p for p, _ in EGR_REWRITE]))
    lines.append(sv_array("logic [15:0]", "ZE_REWRITE_TCI", "ZE_REWRITE_N", 16, [t for _, t in EGR_REWRITE]))
    lines.append("localparam int ZE_POP_N = %d;\n" % len(EGR_POP))
    lines.append(sv_array("logic [7:0]", "ZE_POP_PORT", "ZE_POP_N", 8, EGR_POP))
    for name, code in (("HAIRPIN", HAIRPIN_REASON), ("ISOLATE", ISOLATE_REASON), ("STALE", STALE_REASON)):
        lines.append("localparam logic [7:0] ZE_RSN_%s = 8'h%02x;\n" % (name, code))
    lines.append("localparam logic [15:0] ZE_ISOLATE_NET = 16'h%04x;\n" % ISOLATE_NET)
    lines.append("localparam logic [31:0] ZE_STALE_NS = 32'd%d;\n" % STALE_NS)
    with open(path, "a") as out:
        out.writelines(lines)

# Link aggregation variant of the zonal program. Ports 8 and 9, the two
# 10 Gb/s ports, form one aggregated port, and every forwarded header whose
# portmap names both of them leaves on one member chosen by its flow. The
# firewall stage writes hash h1 of its exact key into a container, and the
# group in stage 5 picks bucket h1[K-1:0] of 2^K buckets.
LAG_RNG_SEED = 20261223
LAG_STAGE = 5
LAG_PORTS = 0x0300
LAG_MEMBERS = (0x0100, 0x0200)
LAG_K = 6
LAG_BASE = 128
LAG_COUNT_BASE = 64
LAG_HASH_SEL = 1
LAG_HASH_SEED = 0x56780030
LAG_FLOWS = 256
LAG_MAC = "02:00:00:00:01:04"
LAG_ROUTE = "172.16.0.5"
DENY_DPORTS = range(5000, 5011)


def lag_bucket_ports(rng):
    members = [LAG_MEMBERS[b % 2] for b in range(1 << LAG_K)]
    rng.shuffle(members)
    return members


# exact key of the firewall stage as its crossbar builds it, for any parsed header
def lag_key(raw, port, hdrs):
    _, proto, _, sip, dip, sport, dport = fw_fields(raw, port, hdrs)
    return fw_key(sip, dip, proto, sport, dport)


def lag_select(raw, port, reason, portmap, buckets):
    if reason or portmap & LAG_PORTS != LAG_PORTS:
        return portmap, -1, None
    _, hdrs, _ = zonal_parse(raw, len(raw))
    key = lag_key(raw, port, hdrs)
    bucket = crc128(key, POLYS[LAG_HASH_SEL], LAG_HASH_SEED) & ((1 << LAG_K) - 1)
    return (portmap & ~LAG_PORTS) | buckets[bucket], bucket, key


def lag_address(rng, first):
    while True:
        second = rng.randrange(30, 250)
        if second not in (66, 9):
            return "%d.%d.%d.%d" % (first, second, rng.randrange(256), rng.randrange(1, 255))


def lag_dport(rng):
    while True:
        dport = rng.choice([80, 443, 1883, 8883, 53, 123, rng.randrange(1, 65536)])
        if dport not in DENY_DPORTS:
            return dport


def lag_frame(rng, dst, tags, vid, inner, payload_len):
    pkt = Ether(dst=dst, src="02:00:00:%02x:%02x:%02x" % (rng.randrange(0x20, 0x100), rng.randrange(256),
                                                      rng.randrange(256)))
    if tags:
        pkt = pkt / Dot1Q(prio=rng.randrange(8), vlan=vid)
    raw = bytes(pkt / inner / Raw(bytes(rng.getrandbits(8) for _ in range(payload_len))))
    return raw + bytes(max(0, 60 - len(raw)))


# Flows from the inside ports to the aggregated port: bridged to its MAC,
# routed to an address behind it, or flooded. Some TCP flows open with a SYN,
# which the firewall's open rule counts.
def lag_flows(rng, acl_keys):
    sequences = []
    keys = set()
    while len(sequences) < LAG_FLOWS:
        kind = rng.choice(["bridged"] * 5 + ["routed"] * 3 + ["flood"] * 2)
        port = rng.randrange(8)
        proto = rng.choice([6] * 5 + [17] * 4 + [1])
        src = lag_address(rng, 10)
        dst = LAG_ROUTE if kind == "routed" else lag_address(rng, rng.choice([10, 192]))
        sport = rng.randrange(1024, 65536) if proto != 1 else 0
        dport = lag_dport(rng) if proto != 1 else 0
        key = fw_key(ip_int(src), ip_int(dst), proto, sport, dport)
        if key in keys or key in acl_keys or dst in L3_MAP and kind != "routed":
            continue
        keys.add(key)

        tags, vid = 0, 0
        if kind == "bridged":
            mac = LAG_MAC
        elif kind == "routed":
            mac = "02:00:00:00:ff:%02x" % rng.randrange(1, 5)
            tags = rng.randrange(2)
            vid = rng.choice([100, 200, 300])
        else:
            mac = rng.choice(["ff:ff:ff:ff:ff:ff", "02:00:00:%02x:%02x:%02x" % (
                rng.randrange(0x10, 0x100), rng.randrange(256), rng.randrange(256))])
            tags = rng.randrange(2)
            vid = rng.choice([100, 200, 300, 55])

        sequence = []
        opened = proto == 6 and rng.random() < 0.4
        ident = rng.randrange(65536)
        for number in range(rng.choice([1, 2, 2, 3, 3, 4])):
            layer = IP(src=src, dst=dst, ttl=rng.randrange(2, 256), id=(ident + number) & 0xFFFF, flags=2)
            if proto == 6:
                flags = "S" if opened and number == 0 else "PA"
                layer = layer / TCP(sport=sport, dport=dport, flags=flags, seq=rng.getrandbits(32),
                                    window=rng.randrange(1, 65536))
            elif proto == 17:
                layer = layer / UDP(sport=sport, dport=dport)
            else:
                layer = layer / ICMP(id=ident, seq=number)
            payload = 0 if proto == 6 and opened and number == 0 else rng.randrange(0, 150)
            sequence.append((lag_frame(rng, mac, tags, vid, layer, payload), port, None))
        sequences.append(sequence)
    return sequences


# The zonal frames with the flows inserted, each flow in its own order, and
# the policed burst kept together.
def lag_merge(rng, base, sequences):
    inside = {i for i in range(1, len(base)) if base[i - 1][2] is not None and base[i][2] is not None}
    spots = [s for s in range(len(base) + 1) if s not in inside]
    placed = []
    for sequence in sequences:
        for spot, item in zip(sorted(rng.choice(spots) for _ in sequence), sequence):
            placed.append((spot, len(placed), item))
    placed.sort(key=lambda entry: entry[:2])
    merged = []
    at = 0
    for spot in range(len(base) + 1):
        while at < len(placed) and placed[at][0] == spot:
            merged.append(placed[at][2])
            at += 1
        if spot < len(base):
            merged.append(base[spot])
    return merged


def write_lag(outdir, base):
    rng = random.Random(LAG_RNG_SEED)
    buckets = lag_bucket_ports(rng)
    state = ZonalState()
    frames = lag_merge(rng, base, lag_flows(rng, set(state.acl)))

    note = "# generated by dv/tests/cases/gen_frames.py, do not edit\n"
    ts = TS_START
    inputs, outputs, side_in, side_out = [], [], [note], [note]
    bucket_counts = {}
    flow_ids = {}
    members = {}
    for raw, port, gap in frames:
        ts += gap if gap is not None else rng.randrange(600, 20000)
        reason, portmap, queue, out = expected(raw, port, ts, state)
        portmap, bucket, key = lag_select(raw, port, reason, portmap, buckets)
        flow = -1
        if key is not None:
            flow = flow_ids.setdefault(key, len(flow_ids))
            members.setdefault(flow, set()).add(portmap & LAG_PORTS)
            ZonalState.count(bucket_counts, bucket, len(raw))
        inputs.append((raw, ts))
        side_in.append("%d %d\n" % (port, ts))
        side_out.append("%d %02x %04x %d %d %d\n" % (1 if reason else 0, reason, portmap, queue, bucket, flow))
        if out is not None:
            outputs.append((out, ts))

    write_pcap(os.path.join(outdir, "zonal_lag_in.pcap"), inputs)
    write_pcap(os.path.join(outdir, "zonal_lag_expected.pcap"), outputs)
    with open(os.path.join(outdir, "zonal_lag_in.txt"), "w") as out:
        out.writelines(side_in)
    with open(os.path.join(outdir, "zonal_lag_expected.txt"), "w") as out:
        out.writelines(side_out)
    state_path = os.path.join(outdir, "zonal_lag_state.txt")
    write_state(state_path, state)
    with open(state_path, "a") as out:
        for bucket in range(1 << LAG_K):
            out.write("count %d %d %d %d\n" % ((LAG_STAGE, LAG_COUNT_BASE + bucket) +
                                              bucket_counts.get(bucket, (0, 0))))
    write_lag_tables(os.path.join(outdir, "zonal_lag_tables.svh"), buckets)

    assert all(len(m) == 1 for m in members.values()), "a flow changed member"
    split = [sum(1 for m in members.values() if m == {bit}) for bit in LAG_MEMBERS]
    selected = sum(1 for line in side_out if line[0] != "#" and int(line.split()[4]) >= 0)
    print("lag: %d frames, %d forwarded, %d selected a member, %d flows (ports 8 and 9: %d and %d flows), "
          "%d of %d buckets used" % (len(inputs), len(outputs), selected, len(members), split[0], split[1],
                                     len(bucket_counts), 1 << LAG_K))


def write_lag_tables(path, buckets):
    lines = ["// generated by dv/tests/cases/gen_frames.py, do not edit\n"]
    lines.append("localparam int ZL_STAGE = %d;\n" % LAG_STAGE)
    lines.append("localparam logic [15:0] ZL_PORTS = 16'h%04x;\n" % LAG_PORTS)
    lines.append("localparam int ZL_K = %d;\n" % LAG_K)
    lines.append("localparam int ZL_BASE = %d;\n" % LAG_BASE)
    lines.append("localparam int ZL_COUNT_BASE = %d;\n" % LAG_COUNT_BASE)
    lines.append("localparam int ZL_HASH_SEL = %d;\n" % LAG_HASH_SEL)
    lines.append("localparam logic [31:0] ZL_HASH_SEED = 32'h%08x;\n" % LAG_HASH_SEED)
    lines.append("localparam int ZL_BUCKETS = %d;\n" % len(buckets))
    lines.append(sv_array("logic [15:0]", "ZL_BUCKET_PORT", "ZL_BUCKETS", 16, buckets))
    with open(path, "w") as out:
        out.writelines(lines)


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else HERE
    rng = random.Random(SEED)
    frames = build_frames(rng)

    state = ZonalState()
    ts = TS_START
    inputs, outputs, side_in, side_out, ingress = [], [], [], [], []
    for raw, port, gap in frames:
        ts += gap if gap is not None else rng.randrange(600, 20000)
        reason, portmap, queue, out = expected(raw, port, ts, state)
        ingress.append((raw, port, ts, reason, portmap, queue, out))
        inputs.append((raw, ts))
        side_in.append("%d %d\n" % (port, ts))
        side_out.append("%d 0x%02x 0x%04x %d\n" % (1 if reason else 0, reason, portmap, queue))
        if out is not None:
            outputs.append((out, ts))

    write_pcap(os.path.join(outdir, "zonal_in.pcap"), inputs)
    write_pcap(os.path.join(outdir, "zonal_expected.pcap"), outputs)
    with open(os.path.join(outdir, "zonal_in.txt"), "w") as out:
        out.writelines(side_in)
    with open(os.path.join(outdir, "zonal_expected.txt"), "w") as out:
        out.writelines(side_out)
    write_tables(os.path.join(outdir, "zonal_tables.svh"))
    write_state(os.path.join(outdir, "zonal_state.txt"), state)
    write_egress(outdir, ingress, os.path.join(outdir, "zonal_tables.svh"))
    write_lag(outdir, frames)

    drops = sum(1 for line in side_out if line[0] == "1")
    print("%d frames, %d forwarded, %d dropped" % (len(inputs), len(outputs), drops))
    for code in (ACL_REASON, DENY_REASON, STATE_REASON, POLICE_REASON):
        print("reason 0x%02x: %d" % (code, sum(1 for line in side_out if line.split()[1] == "0x%02x" % code)))


if __name__ == "__main__":
    main()
