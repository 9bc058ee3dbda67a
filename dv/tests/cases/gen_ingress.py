#!/usr/bin/env python3
# Generates the ingress test inputs in this folder from a fixed seed: ingress_directed.pcap,
# ingress_random.pcap, ingress_table.pcap, ingress_groups.txt and ingress_directed.txt.
# Every run writes the same bytes.

import os
import random
import zlib

from scapy.all import IP, UDP, Dot1Q, Ether, IPOption_NOP, Raw, raw
from scapy.utils import RawPcapWriter

SEED = 20261220
HERE = os.path.dirname(os.path.abspath(__file__))
SET_BITS = 6
TABLE_SET = 0x2A
MAX_PAYLOAD = 1472

rng = random.Random(SEED)


def group_set(address, udp_port, bits=SET_BITS):
    key = (address << 16) | udp_port
    value = 0
    for shift in range(0, 48, bits):
        value ^= (key >> shift) & ((1 << bits) - 1)
    return value


assert group_set(0xEF0A040C, 0x7924) == 0x23


def dotted(address):
    return ".".join(str((address >> shift) & 0xFF) for shift in (24, 16, 8, 0))


def multicast_mac(address):
    return "01:00:5e:%02x:%02x:%02x" % ((address >> 16) & 0x7F, (address >> 8) & 0xFF, address & 0xFF)


class Group:
    def __init__(self, role, address, udp_port, channel, line):
        self.role = role
        self.address = address
        self.udp_port = udp_port
        self.channel = channel
        self.line = line


# group keys

groups = []
used_keys = set()
set_load = {}


def add_group(role, address, udp_port, channel, line):
    assert (address, udp_port) not in used_keys
    used_keys.add((address, udp_port))
    group = Group(role, address, udp_port, channel, line)
    groups.append(group)
    if role in ("stable", "churn"):
        index = group_set(address, udp_port)
        set_load[index] = set_load.get(index, 0) + 1
    return group


def random_key(want_set=None):
    while True:
        address = 0xE0000000 | rng.getrandbits(28)
        udp_port = rng.randrange(1024, 65536)
        if (address, udp_port) in used_keys:
            continue
        index = group_set(address, udp_port)
        if want_set is not None:
            if index == want_set:
                return address, udp_port
            continue
        if index == TABLE_SET:
            continue
        if set_load.get(index, 0) >= 3:
            continue
        return address, udp_port


stable = [add_group("stable", 0xEF0A040C, 31012, 12, 0), add_group("stable", 0xEF14040C, 31012, 12, 1)]
for number in range(22):
    address, udp_port = random_key()
    stable.append(add_group("stable", address, udp_port, rng.randrange(64), rng.randrange(2)))
churn = []
for number in range(8):
    address, udp_port = random_key()
    churn.append(add_group("churn", address, udp_port, rng.randrange(64), rng.randrange(2)))
absent = []
for number in range(6):
    address, udp_port = random_key()
    absent.append(add_group("absent", address, udp_port, 0, 0))
table = []
for number in range(14):
    address, udp_port = random_key(want_set=TABLE_SET)
    table.append(add_group("table", address, udp_port, rng.randrange(64), rng.randrange(2)))
assert all(load <= 4 for load in set_load.values())
assert TABLE_SET not in set_load


# frame builder


def build(group=None, payload=None, payload_len=18, vlan=None, ihl=5, flags=0, frag=0, proto=17,
          ip_len=None, udp_len=None, version=None, ihl_field=None, bad_checksum=False, pad_to=60,
          fcs=False, trailing=b"", truncate=None, ethertype=None, outer_type=None, address=None,
          udp_port=None, ip_extra=b""):
    if address is None:
        address = group.address
    if udp_port is None:
        udp_port = group.udp_port
    if payload is None:
        payload = bytes(rng.getrandbits(8) for _ in range(payload_len))
    ether = Ether(dst=multicast_mac(address), src="02:00:5e:%02x:%02x:%02x" % tuple(rng.getrandbits(8) for _ in range(3)))
    options = [IPOption_NOP()] * (4 * (ihl - 5)) if ihl > 5 else []
    ip = IP(src="10.%d.%d.%d" % tuple(rng.getrandbits(8) for _ in range(3)), dst=dotted(address), flags=flags,
            frag=frag, proto=proto, id=rng.getrandbits(16), ttl=rng.randrange(1, 256), options=options)
    if ip_len is not None:
        ip.len = ip_len
    elif ip_extra:
        ip.len = 4 * ihl + 8 + len(payload) + len(ip_extra)
    udp = UDP(sport=rng.randrange(1024, 65536), dport=udp_port, chksum=rng.getrandbits(16))
    if udp_len is not None:
        udp.len = udp_len
    else:
        udp.len = 8 + len(payload)
    if bad_checksum:
        probe = raw(IP(raw(ip / udp / Raw(payload))))
        checksum = int.from_bytes(probe[10:12], "big")
        ip.chksum = checksum ^ (1 << rng.randrange(16))
    packet = ip / udp / Raw(payload + ip_extra)
    if vlan is not None:
        data = bytearray(raw(ether / Dot1Q(vlan=vlan, prio=rng.randrange(8)) / packet))
        l2 = 18
    else:
        data = bytearray(raw(ether / packet))
        l2 = 14
    if outer_type is not None:
        data[12:14] = outer_type.to_bytes(2, "big")
    if ethertype is not None:
        data[l2 - 2:l2] = ethertype.to_bytes(2, "big")
    if version is not None:
        data[l2] = (version << 4) | (data[l2] & 0x0F)
    if ihl_field is not None:
        data[l2] = (data[l2] & 0xF0) | ihl_field
    data += trailing
    if truncate is not None:
        data = data[:truncate]
    if len(data) < pad_to:
        data += bytes(pad_to - len(data))
    if fcs:
        data += zlib.crc32(bytes(data)).to_bytes(4, "little")
    return bytes(data)


def headers(vlan=None, ihl=5):
    return (18 if vlan is not None else 14) + 4 * ihl + 8


# directed frames: (frame, reason, tuser, enable at the first beat, enable after it)

directed = []


def add(frame, reason="OK", tuser=0, enable_first=1, enable_rest=1):
    directed.append((frame, reason, tuser, enable_first, enable_rest))


G = stable
# sizes
add(build(G[0], payload_len=18))
add(build(G[1], payload_len=1))
add(build(G[2], payload_len=5, fcs=True))
add(build(G[3], payload_len=18, fcs=True))
add(build(G[4], payload_len=MAX_PAYLOAD, fcs=True))
add(build(G[5], payload_len=MAX_PAYLOAD, vlan=100, fcs=True))
add(build(G[6], payload_len=9000 - 28, fcs=True))
add(build(G[7], payload_len=1, vlan=7, pad_to=0))

# options, every IHL
for ihl in range(5, 16):
    vlan = 200 + ihl if ihl % 2 else None
    add(build(G[ihl % len(G)], payload_len=17 + 7 * ihl, ihl=ihl, vlan=vlan, fcs=ihl % 3 == 0))

# payload sizes against every alignment
for size in range(1, 41):
    ihl = 5 + size % 3
    vlan = 3 if size % 2 else None
    add(build(G[size % len(G)], payload_len=size, ihl=ihl, vlan=vlan, pad_to=60 if size % 4 else 0))

# fields that are not checked
add(build(G[8], payload_len=40, flags="DF"))
add(build(G[9], payload_len=30, ip_len=20 + 8 + 30 + 100))
add(build(G[10], payload_len=25, ip_extra=bytes(range(37))))
add(build(G[11], payload_len=64, trailing=bytes(200)))
add(build(G[12], payload_len=33, vlan=4095))

# row 4
add(build(G[0], ethertype=0x86DD), "NOT_IPV4")
add(build(G[0], ethertype=0x0806), "NOT_IPV4")
add(build(G[1], version=6), "NOT_IPV4")
add(build(G[1], vlan=10, ethertype=0x8100), "NOT_IPV4")
add(build(G[2], outer_type=0x88A8), "NOT_IPV4")
add(build(G[2], vlan=11, ethertype=0x86DD), "NOT_IPV4")
add(build(G[3], vlan=12, version=5, ihl=7), "NOT_IPV4")

# row 5
add(build(G[0], ihl_field=4), "LENGTH")
add(build(G[0], ihl_field=0, vlan=9), "LENGTH")
add(build(G[0], ihl_field=2, truncate=36, pad_to=0), "LENGTH")

# row 3
for length in (1, 13, 14, 33):
    add(build(G[0], truncate=length, pad_to=0), "RUNT")
add(build(G[0], vlan=5, truncate=37, pad_to=0), "RUNT")
add(build(G[0], outer_type=0x0800, truncate=15, pad_to=0), "RUNT")
add(build(G[0], ethertype=0x86DD, truncate=30, pad_to=0), "RUNT")
add(build(G[0], vlan=5, ethertype=0x0806, truncate=36, pad_to=0), "RUNT")
add(build(G[0], version=6, truncate=33, pad_to=0), "RUNT")

# row 6
add(build(G[1], truncate=14 + 20 + 7, pad_to=0), "RUNT")
add(build(G[1], ihl=15, truncate=14 + 60 + 7, pad_to=0), "RUNT")
add(build(G[1], ihl=15, truncate=14 + 40, pad_to=0), "RUNT")
add(build(G[1], ihl=8, vlan=5, truncate=18 + 32 + 4, pad_to=0), "RUNT")

# row 7
add(build(G[2], bad_checksum=True), "CHECKSUM")
add(build(G[2], ihl=12, bad_checksum=True, payload_len=100), "CHECKSUM")
add(build(G[2], vlan=6, bad_checksum=True), "CHECKSUM")
add(build(G[2], bad_checksum=True, flags="MF"), "CHECKSUM")

# row 8
add(build(G[3], flags="MF"), "FRAGMENT")
add(build(G[3], frag=100), "FRAGMENT")
add(build(G[3], flags="MF", frag=3, vlan=1), "FRAGMENT")
add(build(G[3], flags="MF", proto=6), "FRAGMENT")

# row 9
add(build(G[4], proto=6), "NOT_UDP")
add(build(G[4], proto=1, ihl=6), "NOT_UDP")
add(build(G[4], proto=255), "NOT_UDP")

# row 10
add(build(G[5], payload_len=10, ip_len=27), "LENGTH")
add(build(G[5], payload_len=10, ihl=6, ip_len=31), "LENGTH")
add(build(G[5], payload_len=10, udp_len=8), "LENGTH")
add(build(G[5], payload_len=10, udp_len=0), "LENGTH")
add(build(G[5], payload_len=10, udp_len=7), "LENGTH")
add(build(G[5], payload_len=10, ip_len=20 + 8 + 10, udp_len=8 + 11), "LENGTH")

# row 11
assert (G[0].address, G[0].udp_port ^ 1) not in used_keys
assert (G[0].address ^ 0x100, G[0].udp_port) not in used_keys
add(build(absent[0], payload_len=20), "NO_GROUP")
add(build(address=G[0].address, udp_port=G[0].udp_port ^ 1, payload_len=20), "NO_GROUP")
add(build(address=G[0].address ^ 0x100, udp_port=G[0].udp_port, payload_len=20), "NO_GROUP")
add(build(absent[1], payload_len=100, truncate=14 + 28 + 50, pad_to=0), "NO_GROUP")

# row 12
add(build(G[6], payload_len=100, truncate=headers() + 50, pad_to=0), "LENGTH")
add(build(G[6], payload_len=100, truncate=headers(), pad_to=0), "LENGTH")
add(build(G[7], payload_len=1000, truncate=headers(vlan=2) + 600, vlan=2, pad_to=0), "LENGTH")
add(build(G[7], payload_len=30, ihl=9, truncate=headers(ihl=9) + 29, pad_to=0), "LENGTH")

# MAC errors
add(build(G[8], payload_len=18), "MAC_ERROR", tuser=1)
add(build(G[8], payload_len=1000, fcs=True), "MAC_ERROR", tuser=1)
add(build(G[8], payload_len=3), "MAC_ERROR", tuser=1)
add(build(G[9], ethertype=0x86DD), "MAC_ERROR", tuser=1)
add(build(G[9], truncate=1, pad_to=0), "MAC_ERROR", tuser=1)
add(build(absent[2], payload_len=40), "MAC_ERROR", tuser=1)
add(build(G[9], payload_len=500, truncate=headers() + 300, pad_to=0), "MAC_ERROR", tuser=1)
add(build(G[9], bad_checksum=True), "MAC_ERROR", tuser=1)

# port enable
add(build(G[10], payload_len=50), "DISABLED", enable_first=0, enable_rest=0)
add(build(G[10], truncate=5, pad_to=0), "DISABLED", enable_first=0, enable_rest=0)
add(build(G[10], payload_len=50), "DISABLED", tuser=1, enable_first=0, enable_rest=0)
add(build(G[11], payload_len=200), "DISABLED", enable_first=0, enable_rest=1)
add(build(G[11], payload_len=200), "OK", enable_first=1, enable_rest=0)

# minimum frames back to back, then one-beat runts back to back
for number in range(30):
    add(build(G[number % len(G)], payload_len=18))
for number in range(8):
    add(build(G[number % len(G)], truncate=16, pad_to=0), "RUNT")
add(build(G[0], payload_len=18))


# random frames, with a defect in about one in four


def random_frame():
    draw = rng.random()
    if draw < 0.7:
        group = rng.choice(stable)
    elif draw < 0.9:
        group = rng.choice(churn)
    else:
        group = rng.choice(absent)
    vlan = rng.randrange(4096) if rng.random() < 0.3 else None
    ihl = 5 if rng.random() < 0.5 else rng.randrange(6, 16)
    draw = rng.random()
    limit = 1500 - 4 * ihl - 8
    if draw < 0.5:
        size = rng.randrange(1, 65)
    elif draw < 0.8:
        size = rng.randrange(65, 401)
    else:
        size = rng.randrange(401, limit + 1)
    options = dict(group=group, payload_len=size, vlan=vlan, ihl=ihl, fcs=rng.random() < 0.5)
    if rng.random() < 0.1:
        options["trailing"] = bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 40)))
    if rng.random() < 0.25:
        defect = rng.choice(["ethertype", "version", "stag", "ihl", "runt", "runt_udp", "checksum",
                             "fragment", "offset", "proto", "ip_len", "udp_short", "udp_long",
                             "truncate", "truncate", "truncate"])
        full = headers(vlan, ihl) + size
        if defect == "ethertype":
            options["ethertype"] = rng.choice([0x86DD, 0x0806, 0x8100, 0x88A8, 0x0000])
        elif defect == "version":
            options["version"] = rng.choice([0, 1, 5, 6, 15])
        elif defect == "stag":
            options["outer_type"] = 0x88A8
        elif defect == "ihl":
            options["ihl_field"] = rng.randrange(5)
        elif defect == "runt":
            options["truncate"] = rng.randrange(1, headers(vlan, 5) - 8)
            options["pad_to"] = 0
        elif defect == "runt_udp":
            options["truncate"] = rng.randrange(headers(vlan, 5) - 8, headers(vlan, ihl))
            options["pad_to"] = 0
        elif defect == "checksum":
            options["bad_checksum"] = True
        elif defect == "fragment":
            options["flags"] = "MF"
        elif defect == "offset":
            options["frag"] = rng.randrange(1, 8192)
        elif defect == "proto":
            options["proto"] = rng.choice([1, 2, 6, 47, 132])
        elif defect == "ip_len":
            options["ip_len"] = rng.randrange(0, 4 * ihl + 8)
        elif defect == "udp_short":
            options["udp_len"] = rng.randrange(0, 9)
        elif defect == "udp_long":
            options["udp_len"] = size + 9 + rng.randrange(0, 50)
            options["ip_len"] = 4 * ihl + size + 8
        elif defect == "truncate":
            options["truncate"] = rng.randrange(headers(vlan, ihl), full)
            options["pad_to"] = 0
            options["fcs"] = False
    return build(**options)


random_frames = [random_frame() for _ in range(400)]

# one valid frame per key of the table set, then per churn key, in list order
table_frames = [build(group, payload_len=rng.randrange(1, 120)) for group in table + churn]


# output


def write_pcap(name, frames):
    writer = RawPcapWriter(os.path.join(HERE, name), linktype=1, sync=True)
    writer.write_header(None)
    for index, frame in enumerate(frames):
        writer.write_packet(frame, sec=1798761600 + index // 1000, usec=(index % 1000) * 1000,
                            caplen=len(frame), wirelen=len(frame))
    writer.close()


write_pcap("ingress_directed.pcap", [entry[0] for entry in directed])
write_pcap("ingress_random.pcap", random_frames)
write_pcap("ingress_table.pcap", table_frames)

with open(os.path.join(HERE, "ingress_groups.txt"), "w") as handle:
    handle.write("# generated by gen_ingress.py\n")
    handle.write("# role address udp_port channel line\n")
    for group in groups:
        handle.write("%s %08x %04x %d %d\n" % (group.role, group.address, group.udp_port, group.channel, group.line))

with open(os.path.join(HERE, "ingress_directed.txt"), "w") as handle:
    handle.write("# generated by gen_ingress.py\n")
    handle.write("# frame reason tuser enable_first enable_rest\n")
    for index, entry in enumerate(directed):
        handle.write("%d %s %d %d %d\n" % (index, entry[1], entry[2], entry[3], entry[4]))
