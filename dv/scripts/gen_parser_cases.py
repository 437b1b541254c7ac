#!/usr/bin/env python3
"""Build Ethernet parser test frames with scapy and write their expected fields."""

import argparse
import ipaddress
import logging
import random
import sys
from pathlib import Path

logging.getLogger("scapy").setLevel(logging.ERROR)

from scapy.all import (  # noqa: E402
    ARP, ICMP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPOption_NOP, IPv6, IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Raw, conf, raw)
from scapy.layers.ipsec import AH  # noqa: E402

conf.verb = 0

SEED = 20240611
SNOOP = 128
STORED = 144          # bytes of a frame written to the file; the rest is filler
PAD = 4096            # zero fill behind the snoop for scapy

TPIDS = (0x8100, 0x88A8)
ETH_IPV4 = 0x0800
ETH_IPV6 = 0x86DD
EXT_CLASSES = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 44: IPv6ExtHdrFragment,
               60: IPv6ExtHdrDestOpt, 51: AH}
L4_FIXED = {6: 20, 17: 8}
KIND_L2, KIND_IPV4, KIND_IPV6 = 0, 1, 2

OUT = Path("dv/tests/cases/parser_frames.txt")


# EXPECTED FIELDS

def mac_int(text):
    return int(text.replace(":", ""), 16)


def ip_int(text):
    return int(ipaddress.ip_address(text))


def ext_length(layer):
    if isinstance(layer, IPv6ExtHdrFragment):
        return 8
    if isinstance(layer, AH):
        return (layer.payloadlen + 2) * 4
    return (layer.len + 1) * 8


def expect(frame):
    """Fields of the lookup request for one frame, from scapy layers on the zero-filled snoop."""
    n = min(len(frame), SNOOP)
    data = frame[:n] + bytes(PAD)
    f = dict(kind=KIND_L2, malformed=0, truncated=0, beyond=0, dst_mac=0, src_mac=0,
             vlan_count=0, vid=0, pcp=0, dei=0, ethertype=0, src_ip=0, dst_ip=0, ip_proto=0,
             dscp=0, fragment=0, non_first=0, l4_valid=0, l4_src=0, l4_dst=0, tcp_flags=0,
             length_hint=0, length_exact=0)
    cut = False

    # Ethernet and tags
    eth = Ether()
    eth.dissect(data[:14])  # skip the 802.3 dispatch for types up to 1500
    f["dst_mac"] = mac_int(eth.dst)
    f["src_mac"] = mac_int(eth.src)
    ethertype = eth.type
    offset = 14
    for _ in range(2):
        if ethertype not in TPIDS or offset > n:
            break
        tag = (Dot1Q if ethertype == 0x8100 else Dot1AD)(data[offset:offset + 4])
        if f["vlan_count"] == 0:
            f["vid"] = tag.vlan
            f["pcp"] = tag.prio
            f["dei"] = tag.dei
        f["vlan_count"] += 1
        ethertype = tag.type
        offset += 4
    f["ethertype"] = ethertype
    l2_len = offset
    if n < l2_len:
        cut = True
        ethertype = None

    # IPv4
    l4 = None
    if ethertype == ETH_IPV4:
        f["kind"] = KIND_IPV4
        ip = IP(data[l2_len:l2_len + 64])
        f["src_ip"] = ip_int(ip.src)
        f["dst_ip"] = ip_int(ip.dst)
        f["ip_proto"] = ip.proto
        f["dscp"] = ip.tos >> 2
        more = int(ip.flags) & 1
        f["fragment"] = int(more == 1 or ip.frag != 0)
        f["non_first"] = int(ip.frag != 0)
        f["malformed"] = int(ip.version != 4 or ip.ihl < 5 or ip.len < ip.ihl * 4)
        header = ip.ihl * 4 if ip.ihl >= 5 else 20
        if n < l2_len + header:
            cut = True
        elif not f["malformed"] and not f["non_first"]:
            l4 = (l2_len + ip.ihl * 4, ip.proto)
        if n == SNOOP:
            f["length_hint"] = min(ip.len + l2_len + 4, 0xFFFF)

    # IPv6 and extension headers
    if ethertype == ETH_IPV6:
        f["kind"] = KIND_IPV6
        ip6 = IPv6(data[l2_len:l2_len + 40])
        f["src_ip"] = ip_int(ip6.src)
        f["dst_ip"] = ip_int(ip6.dst)
        f["dscp"] = ip6.tc >> 2
        f["malformed"] = int(ip6.version != 6)
        next_header = ip6.nh
        f["ip_proto"] = next_header
        position = l2_len + 40
        if n == SNOOP:
            f["length_hint"] = min(ip6.plen + 40 + l2_len + 4, 0xFFFF)
        if n < position:
            cut = True
        elif not f["malformed"]:
            walked = 0
            fragment_data = False
            while next_header in EXT_CLASSES and walked < 2 and not fragment_data:
                ext = EXT_CLASSES[next_header](data[position:position + 2100])
                length = ext_length(ext)
                if n < position + length:
                    cut = True
                    break
                if isinstance(ext, IPv6ExtHdrFragment):
                    f["fragment"] = int(ext.m == 1 or ext.offset != 0)
                    f["non_first"] = int(ext.offset != 0)
                next_header = ext.nh
                f["ip_proto"] = next_header
                position += length
                walked += 1

                # scapy reads what follows a non-first fragment as raw data
                if isinstance(ext, IPv6ExtHdrFragment):
                    fragment_data = ext.guess_payload_class(data[position:]) is Raw
            if not cut and not fragment_data:
                if next_header in EXT_CLASSES:
                    f["beyond"] = 1
                else:
                    l4 = (position, next_header)

    # TCP and UDP
    if l4 is not None and l4[1] in L4_FIXED:
        position, proto = l4
        if proto == 6:
            tcp = TCP(data[position:position + 60])
            f["l4_src"], f["l4_dst"] = tcp.sport, tcp.dport
            f["tcp_flags"] = int(tcp.flags) & 0x3F
        else:
            udp = UDP(data[position:position + 8])
            f["l4_src"], f["l4_dst"] = udp.sport, udp.dport
        if n < position + L4_FIXED[proto]:
            cut = True
        else:
            f["l4_valid"] = 1

    if cut:
        if n < SNOOP:
            f["truncated"] = 1
        else:
            f["beyond"] = 1
    if n < SNOOP:
        f["length_exact"] = 1
        f["length_hint"] = n + 4
    return f


def line_of(frame, note):
    f = expect(frame)
    flags = (f["malformed"] << 2) | (f["truncated"] << 1) | f["beyond"]
    stored = frame[:STORED].hex() or "-"
    words = [
        str(len(frame)), stored, "%x" % f["kind"], "%x" % flags,
        "%012x" % f["dst_mac"], "%012x" % f["src_mac"], "%x" % f["vlan_count"], "%x" % f["vid"],
        "%x" % f["pcp"], "%x" % f["dei"], "%04x" % f["ethertype"], "%x" % f["src_ip"],
        "%x" % f["dst_ip"], "%x" % f["ip_proto"], "%x" % f["dscp"], "%x" % f["fragment"],
        "%x" % f["non_first"],
        "%x" % f["l4_valid"], "%x" % f["l4_src"], "%x" % f["l4_dst"], "%x" % f["tcp_flags"],
        "%x" % f["length_hint"], "%x" % f["length_exact"], note]
    return " ".join(words)


# FRAME BUILDERS

class Builder:
    def __init__(self, rng):
        self.rng = rng

    def mac(self):
        return ":".join("%02x" % self.rng.randrange(256) for _ in range(6))

    def ip4(self):
        return ".".join(str(self.rng.randrange(256)) for _ in range(4))

    def ip6(self):
        return ":".join("%x" % self.rng.randrange(65536) for _ in range(8))

    def payload(self, low=0, high=40):
        return bytes(self.rng.randrange(256) for _ in range(self.rng.randint(low, high)))

    def l2(self, tags):
        frame = Ether(dst=self.mac(), src=self.mac())
        for tpid in tags:
            cls = Dot1Q if tpid == 0x8100 else Dot1AD
            frame = frame / cls(vlan=self.rng.randrange(4096), prio=self.rng.randrange(8),
                                dei=self.rng.randrange(2))
        return frame

    def l4(self, proto):
        if proto == 6:
            return TCP(sport=self.rng.randrange(65536), dport=self.rng.randrange(65536),
                       flags=self.rng.randrange(256), seq=self.rng.randrange(1 << 32))
        if proto == 17:
            return UDP(sport=self.rng.randrange(65536), dport=self.rng.randrange(65536))
        if proto == 1:
            return ICMP(type=self.rng.randrange(256))
        return Raw(self.payload(4, 12))

    def ipv4(self, tags=(), proto=6, ihl=5, frag=0, more=0, **fields):
        options = [IPOption_NOP()] * ((ihl - 5) * 4)
        ip = IP(src=self.ip4(), dst=self.ip4(), tos=self.rng.randrange(256), frag=frag,
                flags=more, options=options, id=self.rng.randrange(65536), **fields)
        if proto not in (6, 17, 1):
            ip.proto = proto
        return raw(self.l2(tags) / ip / self.l4(proto) / self.payload())

    def ext(self, number, following, size=0):
        if number == 44:
            return IPv6ExtHdrFragment(offset=self.rng.choice([0, 0, self.rng.randrange(1, 8192)]),
                                      m=self.rng.randrange(2), id=self.rng.randrange(1 << 32))
        if number == 51:
            words = size if size else self.rng.randint(1, 4)
            # scapy fills neither the next header nor the length of AH
            return AH(nh=following, payloadlen=words + 1, spi=self.rng.randrange(1 << 32),
                      icv=bytes(4 * words))
        if number == 43:
            return IPv6ExtHdrRouting(addresses=[self.ip6() for _ in range(size)])
        pad = 6 + 8 * (size if size else self.rng.randint(0, 3))
        cls = IPv6ExtHdrHopByHop if number == 0 else IPv6ExtHdrDestOpt
        return cls(options=[PadN(optdata=bytes(pad - 2))])

    def ipv6(self, tags=(), exts=(), proto=6, sizes=None, **fields):
        packet = self.l2(tags) / IPv6(src=self.ip6(), dst=self.ip6(), tc=self.rng.randrange(256),
                                      fl=self.rng.randrange(1 << 20), **fields)
        for index, number in enumerate(exts):
            following = exts[index + 1] if index + 1 < len(exts) else proto
            packet = packet / self.ext(number, following, size=(sizes[index] if sizes else 0))
        body = self.l4(proto)
        packet = packet / body / self.payload()
        frame = bytearray(raw(packet))
        if proto not in (6, 17, 1):
            self.patch_last_nh(frame, len(tags), exts, proto)
        return bytes(frame)

    @staticmethod
    def patch_last_nh(frame, tag_count, exts, proto):
        l3 = 14 + 4 * tag_count
        if not exts:
            frame[l3 + 6] = proto
            return
        position = l3 + 40
        for number in exts[:-1]:
            position += Builder.raw_ext_length(frame, position, number)
        frame[position] = proto

    @staticmethod
    def raw_ext_length(frame, position, number):
        if number == 44:
            return 8
        if number == 51:
            return (frame[position + 1] + 2) * 4
        return (frame[position + 1] + 1) * 8

    def fragment(self, following, offset, more=0):
        return IPv6ExtHdrFragment(nh=following, offset=offset, m=more,
                                  id=self.rng.randrange(1 << 32))

    def options(self, following, size=0):
        return IPv6ExtHdrDestOpt(nh=following, options=[PadN(optdata=bytes(4 + 8 * size))])

    def ipv6_chain(self, tags, headers, data):
        packet = self.l2(tags) / IPv6(src=self.ip6(), dst=self.ip6(), tc=self.rng.randrange(256),
                                      fl=self.rng.randrange(1 << 20))
        for header in headers:
            packet = packet / header
        return raw(packet / Raw(data))


def set_u16(frame, offset, value):
    frame = bytearray(frame)
    frame[offset:offset + 2] = value.to_bytes(2, "big")
    return bytes(frame)


def cases(rng):
    b = Builder(rng)
    tag_sets = [(), (0x8100,), (0x88A8,), (0x88A8, 0x8100), (0x8100, 0x8100), (0x88A8, 0x88A8)]
    out = []

    # plain L2, including a third tag
    for tags in tag_sets + [(0x88A8, 0x8100, 0x8100)]:
        out.append((raw(b.l2(tags) / ARP(psrc=b.ip4(), pdst=b.ip4())), "arp"))
        out.append((raw(b.l2(tags)) + b.payload(0, 60), "l2"))

    # IPv4 over every tag set, IHL 5 to 15
    for tags in tag_sets:
        for proto in (6, 17, 1, 47, 132):
            out.append((b.ipv4(tags, proto), "ipv4 p%d" % proto))
    for ihl in range(5, 16):
        for proto in (6, 17):
            tags = rng.choice(tag_sets)
            out.append((b.ipv4(tags, proto, ihl=ihl), "ipv4 ihl%d" % ihl))

    # fragments
    for tags in tag_sets[:3]:
        for proto in (6, 17):
            out.append((b.ipv4(tags, proto, more=1), "ipv4 first fragment"))
            out.append((b.ipv4(tags, proto, frag=rng.randrange(1, 8192)), "ipv4 last fragment"))
            out.append((b.ipv4(tags, proto, frag=rng.randrange(1, 8192), more=1), "ipv4 mid fragment"))

    # IPv4 malformed
    for tags in tag_sets[:4]:
        for version in (0, 5, 6, 15):
            out.append((b.ipv4(tags, 6, version=version), "ipv4 version"))
        for ihl in range(0, 5):
            frame = bytearray(b.ipv4(tags, 17))
            l3 = 14 + 4 * len(tags)
            frame[l3] = 0x40 | ihl
            out.append((bytes(frame), "ipv4 ihl%d" % ihl))
        for ihl in (5, 7):
            frame = b.ipv4(tags, 6, ihl=ihl)
            l3 = 14 + 4 * len(tags)
            out.append((set_u16(frame, l3 + 2, rng.randrange(ihl * 4)), "ipv4 short total"))
            out.append((set_u16(frame, l3 + 2, ihl * 4), "ipv4 total equal"))

    # IPv6 with zero to three extension headers
    ext_types = list(EXT_CLASSES)
    for tags in tag_sets:
        for proto in (6, 17, 58, 47):
            out.append((b.ipv6(tags, (), proto), "ipv6"))
    for first in ext_types:
        for proto in (6, 17, 59):
            out.append((b.ipv6(rng.choice(tag_sets), (first,), proto), "ipv6 ext %d" % first))
    for first in ext_types:
        for second in ext_types:
            proto = rng.choice((6, 17))
            out.append((b.ipv6(rng.choice(tag_sets), (first, second), proto, sizes=[1, 1]),
                        "ipv6 ext %d %d" % (first, second)))
    for third in ext_types:
        exts = (rng.choice(ext_types), rng.choice(ext_types), third)
        out.append((b.ipv6((), exts, 6, sizes=[1, 1, 1]), "ipv6 three ext"))
    for version in (0, 4, 7):
        out.append((b.ipv6(rng.choice(tag_sets), (0,), 6, version=version), "ipv6 version"))

    # beyond the window
    for tags in tag_sets[:4]:
        for size in range(6, 12):
            out.append((b.ipv6(tags, (0,), rng.choice((6, 17)), sizes=[size]), "ipv6 deep"))
            out.append((b.ipv6(tags, (60, 43), 6, sizes=[size - 4, 1]) + b.payload(40, 80),
                        "ipv6 deep two"))
        out.append((b.ipv6(tags, (51,), 6, sizes=[20]), "ipv6 deep ah"))

    # truncated at every byte of a few headers
    bases = [b.ipv4((), 6), b.ipv4((0x8100,), 17, ihl=7), b.ipv4((0x88A8, 0x8100), 6, ihl=6),
             b.ipv6((), (), 17), b.ipv6((0x8100,), (0, 44), 6, sizes=[1, 0]),
             b.ipv6((0x88A8, 0x8100), (51,), 17, sizes=[2])]
    for base in bases:
        for cut in range(1, min(len(base), SNOOP)):
            out.append((base[:cut], "cut %d" % cut))

    # runts and frames of exactly 128 bytes
    for length in range(1, 14):
        out.append((b.payload(length, length), "runt"))
        out.append((bytes(12) + bytes([0x81, 0x00])[:length - 12] if length > 12 else
                    bytes(length), "runt zero"))
    for tags in tag_sets[:3]:
        frame = b.ipv4(tags, 6)
        out.append(((frame + b.payload(128, 128))[:128], "exact 128 ipv4"))
        frame = b.ipv6(tags, (60,), 17)
        out.append(((frame + b.payload(128, 128))[:128], "exact 128 ipv6"))
        out.append(((raw(b.l2(tags)) + b.payload(128, 128))[:128], "exact 128 l2"))
        out.append(((frame + b.payload(128, 128))[:127], "127"))
        out.append(((frame + b.payload(128, 128))[:129], "129"))

    # jumbo frames
    for length in (1514, 9018):
        for kind in range(3):
            tags = rng.choice(tag_sets)
            if kind == 0:
                frame = b.ipv4(tags, 6)
            elif kind == 1:
                frame = b.ipv6(tags, (0,), 17)
            else:
                frame = raw(b.l2(tags))
            frame = frame + bytes(rng.randrange(256) for _ in range(max(0, length - len(frame))))
            out.append((frame, "jumbo"))

    # random frames
    for _ in range(300):
        choice = rng.randrange(4)
        tags = rng.choice(tag_sets)
        if choice == 0:
            frame = b.ipv4(tags, rng.choice((6, 17, 1, 89)), ihl=rng.randint(5, 15),
                           frag=rng.choice((0, 0, 0, rng.randrange(8192))), more=rng.randrange(2))
        elif choice == 1:
            exts = tuple(rng.choice(ext_types) for _ in range(rng.randint(0, 3)))
            frame = b.ipv6(tags, exts, rng.choice((6, 17, 58)))
        elif choice == 2:
            frame = raw(b.l2(tags)) + b.payload(0, 200)
            frame = set_u16(frame, 12 + 4 * len(tags), rng.randrange(65536))
        else:
            frame = bytes(rng.randrange(256) for _ in range(rng.randint(1, 300)))
        if rng.randrange(4) == 0:
            frame = frame[:rng.randint(1, len(frame))]
        out.append((frame, "random"))

    # IPv6 fragment data that reads as further headers
    def offset():
        return rng.randrange(1, 8192)

    fake_tcp = raw(b.l4(6))
    fake_options = bytes([6, 0]) + bytes(6)
    for tags in tag_sets[:3]:
        chains = [
            ([b.fragment(60, 100)], fake_options + b.payload(20, 40), "ipv6 frag1 data ext"),
            ([b.options(44), b.fragment(44, offset())], bytes(20), "ipv6 frag2 data third"),
            ([b.options(44, 1), b.fragment(6, offset(), 1)], fake_tcp + b.payload(),
             "ipv6 frag2 data tcp"),
            ([b.fragment(6, offset())], fake_tcp + b.payload(), "ipv6 frag1 data tcp"),
            ([b.fragment(44, offset())], raw(b.fragment(6, 0)) + fake_tcp, "ipv6 frag1 data first"),
            ([b.options(44), b.fragment(60, offset())], bytes([17, 0]) + bytes(6) + raw(b.l4(17)),
             "ipv6 frag2 data udp"),
        ]
        for headers, data, note in chains:
            frame = b.ipv6_chain(tags, headers, data)
            out.append((frame, note))

            # cut in the fragment header and in its data, untagged only
            if not tags:
                data_start = len(frame) - len(data)
                for cut in range(data_start - 8, min(data_start + 28, len(frame))):
                    out.append((frame[:cut], note + " cut %d" % cut))

    # a 128-byte snoop whose fragment data reads as headers past the window
    for tags in tag_sets[:2]:
        frame = b.ipv6_chain(tags, [b.fragment(0, offset())], bytes([6, 20]) + b.payload(200, 200))
        out.append((frame, "ipv6 frag1 data past window"))
        frame = b.ipv6_chain(tags, [b.options(44, 1), b.fragment(60, offset())],
                             bytes([6, 30]) + b.payload(200, 200))
        out.append((frame, "ipv6 frag2 data past window"))
        frame = b.ipv6_chain(tags, [b.options(44, 6), b.fragment(43, offset())],
                             bytes([6, 4]) + b.payload(200, 200))
        out.append((frame[:128], "ipv6 frag2 data exact 128"))

    # first fragments walk on to their L4 header
    for tags in tag_sets[:3]:
        out.append((b.ipv6_chain(tags, [b.fragment(6, 0, 1)], raw(b.l4(6))),
                    "ipv6 frag1 first tcp"))
        out.append((b.ipv6_chain(tags, [b.options(44), b.fragment(17, 0, 1)], raw(b.l4(17))),
                    "ipv6 frag2 first udp"))
        out.append((b.ipv6_chain(tags, [b.fragment(60, 0, 1), b.options(6)], raw(b.l4(6))),
                    "ipv6 frag1 first ext tcp"))
        frame = b.ipv6_chain(tags, [b.options(44), b.fragment(6, 0, 1)], raw(b.l4(6)))
        out.append((frame[:14 + 4 * len(tags) + 40 + 16 + 12], "ipv6 frag2 first tcp cut"))

    # IPv4 non-first fragments cut inside their data
    for tags in tag_sets[:2]:
        frame = b.ipv4(tags, 6, frag=offset())
        l3_end = 14 + 4 * len(tags) + 20
        for cut in (l3_end + 4, l3_end + 12, l3_end + 19):
            out.append((frame[:cut], "ipv4 fragment data cut %d" % cut))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=OUT)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = ["# Generated by dv/scripts/gen_parser_cases.py, do not edit.",
             "# length bytes kind flags(malformed,truncated,beyond) dst_mac src_mac vlan_count vid"
             " pcp dei ethertype src_ip dst_ip ip_proto dscp fragment non_first l4_valid l4_src"
             " l4_dst tcp_flags length_hint length_exact note"]
    for frame, note in cases(rng):
        lines.append(line_of(frame, note.replace(" ", "_")))
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print("%s: %d frames" % (args.out, len(lines) - 2), file=sys.stderr)


if __name__ == "__main__":
    main()
