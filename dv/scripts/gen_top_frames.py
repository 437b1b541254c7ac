#!/usr/bin/env python3
"""Build the top-level test frames with scapy and write their snoop bytes and parsed fields."""

import ipaddress
import logging
import random
from pathlib import Path

logging.getLogger("scapy").setLevel(logging.ERROR)

from scapy.all import (  # noqa: E402
    IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, Raw, conf, raw)
from scapy.layers.ipsec import AH  # noqa: E402

conf.verb = 0

SEED = 4711
SNOOP = 128
OUT = Path("dv/tests/cases/top_frames.txt")

TPIDS = (0x8100, 0x88A8)
EXT_TYPES = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 44: IPv6ExtHdrFragment,
             60: IPv6ExtHdrDestOpt, 51: AH}
L4_FIXED = {6: 20, 17: 8}

# Small address pools, so labels, routes and rules hit often
DST_MACS = ["02:10:00:00:00:01", "02:10:00:00:00:02", "02:10:00:00:00:03",
            "02:10:00:00:00:04", "02:20:00:00:00:05", "02:20:00:00:00:06"]
SRC_MACS = ["02:30:00:00:00:01", "02:30:00:00:00:02", "02:30:00:00:00:03",
            "02:30:00:00:00:04"]
VIDS = [10, 20, 100]
IPV4 = ["10.1.1.1", "10.1.2.7", "10.2.0.9", "10.3.4.5", "192.168.7.1", "192.168.9.20",
        "172.16.0.3", "10.1.1.200"]
IPV6 = ["fd00:1:2:3::1", "fd00:1:2:4::2", "fd00:1:9:3::3", "fd00:7:2:3::4",
        "2001:db8:0:1::5", "2001:db8:0:2::6"]


# EXPECTED FIELDS

def mac_int(text):
    return int(text.replace(":", ""), 16)


def ip_int(text):
    return int(ipaddress.ip_address(text))


def parse(snoop):
    """Fields of one snoop by the parse rules, values read with scapy from the zero-filled bytes."""
    size = len(snoop)
    pad = snoop + bytes(4096)
    fields = dict(kind=0, malformed=0, truncated=0, beyond=0, dst_mac=0, src_mac=0,
                  vlan_count=0, vid=0, pcp=0, ethertype=0, src_ip=0, dst_ip=0,
                  ip_proto=0, dscp=0, fragment=0, non_first=0, l4_valid=0, l4_src=0,
                  l4_dst=0, tcp_flags=0, length_hint=0, length_exact=0)

    def cut():
        if size < SNOOP:
            fields["truncated"] = 1
        else:
            fields["beyond"] = 1

    # Plain dissect, so a type below 1536 is not taken for an 802.3 length
    ether = Ether()
    ether.dissect(pad[:14])
    fields["dst_mac"] = mac_int(ether.dst)
    fields["src_mac"] = mac_int(ether.src)

    # A tag counts once both of its TPID bytes arrived
    kind_type = ether.type
    tags = 0
    while kind_type in TPIDS and tags < 2 and size >= 14 + 4 * tags:
        tag = Dot1Q(pad[14 + 4 * tags:18 + 4 * tags])
        if tags == 0:
            fields["pcp"] = tag.prio
            fields["vid"] = tag.vlan
        kind_type = tag.type
        tags += 1
    fields["vlan_count"] = tags
    fields["ethertype"] = kind_type
    l2 = 14 + 4 * tags
    if l2 > size:
        cut()
        return finish(fields, size, None)

    if kind_type == 0x0800:
        fields["kind"] = 1
        return ipv4(fields, pad, size, l2, cut)
    if kind_type == 0x86DD:
        fields["kind"] = 2
        return ipv6(fields, pad, size, l2, cut)
    return finish(fields, size, None)


def ipv4(fields, pad, size, l2, cut):
    head = IP(pad[l2:l2 + 60])
    fields["dscp"] = head.tos >> 2
    fields["ip_proto"] = head.proto
    fields["src_ip"] = ip_int(head.src)
    fields["dst_ip"] = ip_int(head.dst)
    fields["fragment"] = int(bool(head.flags.MF) or head.frag != 0)
    fields["non_first"] = int(head.frag != 0)
    fields["malformed"] = int(head.version != 4 or head.ihl < 5 or head.len < head.ihl * 4)
    length = head.len + l2 + 4
    header_bytes = max(head.ihl, 5) * 4
    if l2 + header_bytes > size:
        cut()
        return finish(fields, size, length)
    if fields["malformed"] or fields["non_first"]:
        return finish(fields, size, length)
    return l4(fields, pad, size, l2 + header_bytes, head.proto, cut, length)


def ipv6(fields, pad, size, l2, cut):
    head = IPv6(pad[l2:l2 + 40])
    fields["dscp"] = head.tc >> 2
    fields["src_ip"] = ip_int(head.src)
    fields["dst_ip"] = ip_int(head.dst)
    fields["ip_proto"] = head.nh
    fields["malformed"] = int(head.version != 6)
    length = head.plen + 40 + l2 + 4
    if l2 + 40 > size:
        cut()
        return finish(fields, size, length)
    if fields["malformed"]:
        return finish(fields, size, length)
    offset = l2 + 40
    proto = head.nh
    walked = 0
    while proto in EXT_TYPES:
        if walked == 2:
            fields["beyond"] = 1
            return finish(fields, size, length)
        ext = EXT_TYPES[proto](pad[offset:offset + 2048])
        if proto == 44:
            ext_len = 8
        elif proto == 51:
            ext_len = (ext.payloadlen + 2) * 4
        else:
            ext_len = (ext.len + 1) * 8

        # A cut extension header gives nothing
        if offset + ext_len > size:
            cut()
            return finish(fields, size, length)
        if proto == 44:
            fields["fragment"] = int(ext.m == 1 or ext.offset != 0)
            fields["non_first"] = int(ext.offset != 0)
        proto = ext.nh
        fields["ip_proto"] = proto
        offset += ext_len
        walked += 1
        if fields["non_first"]:
            return finish(fields, size, length)
    return l4(fields, pad, size, offset, proto, cut, length)


def l4(fields, pad, size, offset, proto, cut, length):
    if proto not in L4_FIXED:
        return finish(fields, size, length)
    if proto == 6:
        seg = TCP(pad[offset:offset + 20])
        fields["tcp_flags"] = int(seg.flags) & 0x3F
    else:
        seg = UDP(pad[offset:offset + 8])
    fields["l4_src"] = seg.sport
    fields["l4_dst"] = seg.dport

    # A cut L4 header keeps its zero-filled ports and flags
    if offset + L4_FIXED[proto] > size:
        cut()
    else:
        fields["l4_valid"] = 1
    return finish(fields, size, length)


def finish(fields, size, length):
    if size < SNOOP:
        fields["length_exact"] = 1
        fields["length_hint"] = min(size + 4, 65535)
    elif length is not None:
        fields["length_hint"] = min(length, 65535)
    return fields


# FRAMES

def ether(rng, tags=0):
    frame = Ether(dst=rng.choice(DST_MACS), src=rng.choice(SRC_MACS))
    if tags >= 2:
        frame = frame / Dot1AD(vlan=rng.choice(VIDS), prio=rng.randrange(8))
        frame = frame / Dot1Q(vlan=rng.randrange(4096), prio=rng.randrange(8))
    elif tags == 1:
        frame = frame / Dot1Q(vlan=rng.choice(VIDS), prio=rng.randrange(8))
    return frame


def tcp(rng):
    return TCP(sport=rng.choice([80, 443, 1234, 30490]), dport=rng.choice([22, 80, 502, 13400]),
               flags=rng.randrange(64))


def udp(rng):
    return UDP(sport=rng.choice([53, 30490, 5000]), dport=rng.choice([53, 123, 30501]))


def to_size(packet, total):
    """Pad or cut to a frame of total bytes including the FCS."""
    data = raw(packet)
    want = total - 4
    if len(data) < want:
        data = data + bytes(want - len(data))
    return data[:want]


def frames(rng):
    out = []

    def add(name, data, minimum=False):
        out.append((name, data, minimum))

    # Minimum-size frames of every kind the key uses
    for _ in range(3):
        add("l2", to_size(ether(rng) / Raw(b"\x00" * 2), 64), True)
        add("l2_tag", to_size(ether(rng, 1) / Raw(b"\x00" * 2), 64), True)
        add("l2_qinq", to_size(ether(rng, 2) / Raw(b"\x00" * 2), 64), True)
        add("ipv4_tcp", to_size(ether(rng) / IP(src=rng.choice(IPV4), dst=rng.choice(IPV4),
                                                tos=rng.randrange(256)) / tcp(rng), 64), True)
        add("ipv4_udp", to_size(ether(rng, 1) / IP(src=rng.choice(IPV4), dst=rng.choice(IPV4))
                                / udp(rng), 64), True)
        add("ipv4_opt", to_size(ether(rng) / IP(src=rng.choice(IPV4), dst=rng.choice(IPV4),
                                                ihl=7, options=[]) / udp(rng), 64), True)
        add("ipv4_frag1", to_size(ether(rng) / IP(src=rng.choice(IPV4), dst=rng.choice(IPV4),
                                                  flags="MF") / udp(rng), 64), True)
        add("ipv4_fragn", to_size(ether(rng) / IP(src=rng.choice(IPV4), dst=rng.choice(IPV4),
                                                  frag=rng.randrange(1, 100)) / udp(rng), 64), True)
        add("ipv4_badver", to_size(ether(rng) / IP(version=5, src=rng.choice(IPV4),
                                                   dst=rng.choice(IPV4)) / udp(rng), 64), True)
        add("ipv4_badihl", to_size(ether(rng) / IP(ihl=4, src=rng.choice(IPV4),
                                                   dst=rng.choice(IPV4)) / udp(rng), 64), True)
        add("ipv4_badlen", to_size(ether(rng) / IP(len=12, src=rng.choice(IPV4),
                                                   dst=rng.choice(IPV4)) / udp(rng), 64), True)
        add("ipv4_trunc_l3", to_size(ether(rng) / IP(ihl=15, src=rng.choice(IPV4),
                                                     dst=rng.choice(IPV4)) / tcp(rng), 64), True)
        add("ipv4_trunc_l4", to_size(ether(rng, 1) / IP(ihl=10, src=rng.choice(IPV4),
                                                        dst=rng.choice(IPV4)) / tcp(rng), 64), True)
        add("ipv6_trunc", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                  / udp(rng), 64), True)

    # IPv6 with extension headers, fragments and malformed versions
    for _ in range(3):
        add("ipv6_tcp", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6),
                                                  tc=rng.randrange(256)) / tcp(rng), 90))
        add("ipv6_udp_tag", to_size(ether(rng, 1) / IPv6(src=rng.choice(IPV6),
                                                         dst=rng.choice(IPV6)) / udp(rng), 80))
        add("ipv6_ext1", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                 / IPv6ExtHdrHopByHop() / tcp(rng), 100))
        add("ipv6_ext2", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                 / IPv6ExtHdrRouting() / IPv6ExtHdrDestOpt() / udp(rng), 110))
        add("ipv6_ah", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                               / AH(spi=7, icv=b"\x00" * 12) / tcp(rng), 120))
        add("ipv6_ext3", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                 / IPv6ExtHdrHopByHop() / IPv6ExtHdrDestOpt()
                                 / IPv6ExtHdrRouting() / udp(rng), 120))
        add("ipv6_frag1", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                  / IPv6ExtHdrFragment(m=1) / udp(rng), 90))
        add("ipv6_fragn", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                  / IPv6ExtHdrFragment(offset=rng.randrange(1, 50)) / udp(rng), 90))
        add("ipv6_badver", to_size(ether(rng) / IPv6(version=4, src=rng.choice(IPV6),
                                                     dst=rng.choice(IPV6)) / udp(rng), 80))
        add("ipv6_trunc_ext", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                      / IPv6ExtHdrDestOpt(len=3) / udp(rng), 80))

    # Long frames, beyond the window
    for _ in range(3):
        add("ipv4_long", to_size(ether(rng, 1) / IP(src=rng.choice(IPV4), dst=rng.choice(IPV4))
                                 / tcp(rng) / Raw(b"\x55" * 400), 462))
        add("ipv6_long", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                 / udp(rng) / Raw(b"\xAA" * 200), 266))
        add("ipv6_beyond", to_size(ether(rng, 2) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                   / IPv6ExtHdrHopByHop(len=5, options=[])
                                   / tcp(rng) / Raw(b"\x11" * 64), 200))
        add("ipv6_beyond_ext", to_size(ether(rng) / IPv6(src=rng.choice(IPV6), dst=rng.choice(IPV6))
                                       / IPv6ExtHdrDestOpt(len=9, options=[])
                                       / IPv6ExtHdrRouting(len=2) / udp(rng), 220))
        add("l2_long", to_size(ether(rng, 1) / Raw(b"\x42" * 300), 320))
    return out


def main():
    rng = random.Random(SEED)
    lines = ["# Generated by dv/scripts/gen_top_frames.py, do not edit.",
             "# name min frame_bytes snoop_hex kind malformed truncated beyond dst_mac src_mac "
             "vlan_count vid pcp ethertype src_ip dst_ip ip_proto dscp fragment non_first "
             "l4_valid l4_src l4_dst tcp_flags length_hint length_exact"]
    for name, data, minimum in frames(rng):
        snoop = data[:SNOOP]
        f = parse(snoop)
        values = [f["kind"], f["malformed"], f["truncated"], f["beyond"]]
        text = [name, str(int(minimum)), str(len(data) + 4), snoop.hex()]
        text += [str(v) for v in values]
        text += ["%012x" % f["dst_mac"], "%012x" % f["src_mac"], str(f["vlan_count"]),
                 "%03x" % f["vid"], str(f["pcp"]), "%04x" % f["ethertype"],
                 "%032x" % f["src_ip"], "%032x" % f["dst_ip"], "%02x" % f["ip_proto"],
                 "%02x" % f["dscp"], str(f["fragment"]), str(f["non_first"]),
                 str(f["l4_valid"]), "%04x" % f["l4_src"], "%04x" % f["l4_dst"],
                 "%02x" % f["tcp_flags"], "%04x" % f["length_hint"], str(f["length_exact"])]
        lines.append(" ".join(text))
    OUT.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
