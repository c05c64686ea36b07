#!/usr/bin/env python3
"""Builds the parser test frames with scapy and dissects them with tshark."""

import argparse
import ipaddress
import json
import os
import random
import subprocess
import sys

from scapy.all import (
    ARP,
    GRE,
    ICMP,
    IP,
    TCP,
    UDP,
    VXLAN,
    Dot1Q,
    Ether,
    ICMPv6EchoRequest,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
    PadN,
    Raw,
    RawPcapWriter,
)
from scapy.layers.l2 import Dot1AD
import scapy

SEED = 20261220
WINDOW = 128
MIN_FRAME = 60
VXLAN_PORT = 4789

EXC_NONE = 0
EXC_MAC_ERROR = 1
EXC_TRUNCATED = 2
EXC_BAD_IP = 3
EXC_L4_BEYOND = 4
EXC_UNSUPPORTED = 5

# UDP ports that tshark decodes as tunnels or that we use ourselves
AVOID_PORTS = {VXLAN_PORT, 4790, 6081, 8472, 2152, 1701, 4754}

rng = random.Random(SEED)


class Frame:
    """One test frame with its intended exceptions and layout notes."""

    def __init__(self, category, packet, exc_outer=EXC_NONE, exc_inner=None):
        self.category = category
        self.data = bytes(packet)
        if len(self.data) < MIN_FRAME:
            self.data += bytes(MIN_FRAME - len(self.data))
        self.frame_len = len(self.data)
        self.mac_error = 0
        self.exc_outer = exc_outer
        self.exc_inner = exc_outer if exc_inner is None else exc_inner


# FIELD HELPERS


def mac():
    return "02:%02x:%02x:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(5))


def ipv4_addr():
    return "%d.%d.%d.%d" % (rng.randrange(1, 224), rng.randrange(256), rng.randrange(256),
                            rng.randrange(1, 255))


def ipv6_addr():
    return str(ipaddress.IPv6Address(rng.getrandbits(128) | (0x2001 << 112)))


def l4_port():
    while True:
        port = rng.randrange(1024, 65536)
        if port not in AVOID_PORTS:
            return port


def ether(tags=0):
    packet = Ether(src=mac(), dst=mac())
    for _ in range(tags):
        if rng.random() < 0.5:
            packet = packet / Dot1Q(vlan=rng.randrange(1, 4095), prio=rng.randrange(8))
        else:
            packet = packet / Dot1AD(vlan=rng.randrange(1, 4095), prio=rng.randrange(8))
    return packet


def ipv4(**fields):
    return IP(src=ipv4_addr(), dst=ipv4_addr(), id=rng.randrange(65536), **fields)


def ipv4_options(words):
    # NOP padding gives any header length from 24 to 60 bytes
    return IP(src=ipv4_addr(), dst=ipv4_addr(), id=rng.randrange(65536),
              options=[b"\x01" * (4 * words)]) if words else ipv4()


def ipv6(**fields):
    return IPv6(src=ipv6_addr(), dst=ipv6_addr(), **fields)


def ext_header(kind, words=None):
    """Hop-by-Hop, Routing or Destination Options of (words + 1) * 8 bytes."""
    if words is None:
        words = rng.randrange(0, 3)
    if kind == "rt" and words % 2:
        kind = "dst"
    if kind == "hbh":
        return IPv6ExtHdrHopByHop(options=[PadN(optdata=bytes(8 * words + 4))])
    if kind == "dst":
        return IPv6ExtHdrDestOpt(options=[PadN(optdata=bytes(8 * words + 4))])
    return IPv6ExtHdrRouting(addresses=[ipv6_addr() for _ in range(words // 2)])


def ext_chain(count, words=None):
    layers = None
    for _ in range(count):
        header = ext_header(rng.choice(["hbh", "rt", "dst"]), words)
        layers = header if layers is None else layers / header
    return layers


def stack(*layers):
    packet = None
    for layer in layers:
        if layer is None:
            continue
        packet = layer if packet is None else packet / layer
    return packet


def transport(kind, payload=None):
    if payload is None:
        payload = bytes(rng.randrange(0, 24))
    if kind == "tcp":
        return TCP(sport=l4_port(), dport=l4_port(), flags="S") / Raw(payload)
    if kind == "udp":
        return UDP(sport=l4_port(), dport=l4_port()) / Raw(payload)
    if kind == "icmp":
        return ICMP() / Raw(payload)
    if kind == "icmp6":
        return ICMPv6EchoRequest(data=payload)
    return Raw(payload)


def ip_level(version, l4, ext=0, options=0):
    if version == 4:
        header = ipv4_options(options)
        if l4 == "icmp6":
            l4 = "icmp"
        if l4 == "other":
            header.proto = 132
        return header / transport(l4)
    if l4 == "icmp":
        l4 = "icmp6"
    header = ipv6(nh=132) if l4 == "other" else ipv6()
    return stack(header, ext_chain(ext), transport(l4))


def gre_nvgre(vsid):
    return GRE(key_present=1, key=(vsid << 8) | rng.randrange(256), proto=0x6558)


def vxlan_header(vni):
    return UDP(sport=l4_port(), dport=VXLAN_PORT) / VXLAN(vni=vni)


# FRAME SETS

frames = []


def add(category, packet, exc_outer=EXC_NONE, exc_inner=None):
    frame = Frame(category, packet, exc_outer, exc_inner)
    frames.append(frame)
    return frame


def build_plain():
    for tags in range(3):
        for version in (4, 6):
            for l4 in ("tcp", "udp", "icmp", "other"):
                add("plain_v%d_%s_tag%d" % (version, l4, tags),
                    ether(tags) / ip_level(version, l4))
    for tags in range(3):
        for _ in range(3):
            add("tags_v4_%d" % tags,
                ether(tags) / ip_level(4, rng.choice(["tcp", "udp"])))
    for _ in range(4):
        add("tag3", ether(3) / ip_level(rng.choice([4, 6]), "tcp"), EXC_UNSUPPORTED)
    for words in range(1, 11):
        add("v4_options_%d" % words,
            ether(rng.randrange(3)) / ipv4_options(words) / transport(rng.choice(["tcp", "udp"])))
    for _ in range(4):
        payload = bytes(rng.randrange(100, 300))
        add("long_frame", ether(rng.randrange(3)) / ip_level(4, "tcp") / Raw(payload))


def build_ipv6():
    for count in range(5):
        for l4 in ("tcp", "udp", "icmp6"):
            add("v6_ext%d_%s" % (count, l4),
                ether(rng.randrange(2)) / stack(ipv6(), ext_chain(count, 0), transport(l4)))
    for _ in range(6):
        count = rng.randrange(1, 3)
        add("v6_ext_long", ether() / stack(ipv6(), ext_chain(count, rng.randrange(3)),
                                           transport("udp")))
    for _ in range(4):
        add("v6_ext5", ether() / stack(ipv6(), ext_chain(5, 0), transport("tcp")),
            EXC_UNSUPPORTED)
    for _ in range(3):
        add("v6_two_frag_headers",
            ether() / stack(ipv6(), IPv6ExtHdrFragment(id=rng.getrandbits(32)),
                            IPv6ExtHdrFragment(id=rng.getrandbits(32)), transport("udp")),
            EXC_UNSUPPORTED)
    for _ in range(3):
        add("v6_ah", ether() / ipv6(nh=51) / Raw(bytes(24)))


def build_fragments():
    for _ in range(8):
        l4 = rng.choice(["tcp", "udp"])
        add("v4_frag_first",
            ether(rng.randrange(3)) / ipv4(flags="MF", frag=0) / transport(l4, bytes(32)))
        proto = 6 if l4 == "tcp" else 17
        more = rng.random() < 0.5
        add("v4_frag_later",
            ether(rng.randrange(3)) / ipv4(flags="MF" if more else 0,
                                          frag=rng.randrange(1, 8192), proto=proto)
            / Raw(bytes(rng.randrange(8, 64))))
    for _ in range(3):
        add("v4_frag_later_icmp",
            ether() / ipv4(frag=rng.randrange(1, 200), proto=1) / Raw(bytes(40)))
    for _ in range(8):
        l4 = rng.choice(["tcp", "udp"])
        before = ext_chain(rng.randrange(3), 0)
        after = ext_chain(rng.randrange(2), 0)
        add("v6_frag_first",
            ether(rng.randrange(2)) / stack(ipv6(), before,
                                            IPv6ExtHdrFragment(offset=0, m=1,
                                                               id=rng.getrandbits(32)),
                                            after, transport(l4, bytes(24))))
        add("v6_frag_later",
            ether(rng.randrange(2)) / stack(ipv6(), before,
                                            IPv6ExtHdrFragment(offset=rng.randrange(1, 8192),
                                                               m=rng.randrange(2),
                                                               id=rng.getrandbits(32),
                                                               nh=6 if l4 == "tcp" else 17),
                                            Raw(bytes(rng.randrange(8, 48)))))
    for _ in range(2):
        add("v6_ext4_frag_first",
            ether() / stack(ipv6(), ext_chain(2, 0),
                            IPv6ExtHdrFragment(offset=0, m=1, id=rng.getrandbits(32)),
                            ext_chain(2, 0), transport("tcp", bytes(8))))
        add("v6_ext4_frag_later",
            ether() / stack(ipv6(), ext_chain(4, 0),
                            IPv6ExtHdrFragment(offset=rng.randrange(1, 8192), m=1,
                                               id=rng.getrandbits(32), nh=60),
                            Raw(bytes(24))))
        add("v6_ext4_frag_ext5",
            ether() / stack(ipv6(), ext_chain(3, 0),
                            IPv6ExtHdrFragment(offset=0, m=1, id=rng.getrandbits(32)),
                            ext_chain(2, 0), transport("udp", bytes(8))), EXC_UNSUPPORTED)
    for _ in range(3):
        # a later fragment whose payload looks like a VxLAN UDP header
        payload = UDP(sport=l4_port(), dport=VXLAN_PORT) / VXLAN(vni=rng.getrandbits(24))
        add("v4_frag_later_vxlan_lookalike",
            ether() / ipv4(frag=rng.randrange(1, 100), proto=17) / Raw(bytes(payload) + bytes(30)))
    for _ in range(2):
        add("v6_frag_later_vxlan_lookalike",
            ether() / ipv6() / IPv6ExtHdrFragment(offset=rng.randrange(1, 100), m=1,
                                                  id=rng.getrandbits(32), nh=17)
            / Raw(bytes(UDP(sport=l4_port(), dport=VXLAN_PORT) / VXLAN(vni=1)) + bytes(30)))
    for _ in range(2):
        add("v6_frag_atomic",
            ether() / stack(ipv6(), IPv6ExtHdrFragment(offset=0, m=0, id=rng.getrandbits(32)),
                            transport("udp")))
    for _ in range(3):
        add("vxlan_in_v4_first_fragment",
            ether() / ipv4(flags="MF") / vxlan_header(rng.getrandbits(24))
            / ether() / ip_level(4, "tcp"))


def build_tunnels():
    for outer in (4, 6):
        for inner in (4, 6):
            for l4 in ("tcp", "udp", "icmp"):
                for kind in ("vxlan", "nvgre"):
                    outer_tags = rng.randrange(2)
                    inner_tags = rng.randrange(2)
                    if kind == "vxlan":
                        encap = vxlan_header(rng.getrandbits(24))
                        encap_len = 16
                    else:
                        encap = gre_nvgre(rng.getrandbits(24))
                        encap_len = 8
                    outer_ip = ipv4() if outer == 4 else ipv6()
                    inner_ports = (14 + 4 * outer_tags + (20 if outer == 4 else 40) + encap_len
                                   + 14 + 4 * inner_tags + (20 if inner == 4 else 40))
                    exc_inner = EXC_NONE
                    if l4 != "icmp" and inner_ports + 4 > WINDOW:
                        exc_inner = EXC_L4_BEYOND
                    add("%s_v%d_v%d_%s" % (kind, outer, inner, l4),
                        ether(outer_tags) / outer_ip / encap / ether(inner_tags)
                        / ip_level(inner, l4, 0) / Raw(bytes(8)), EXC_NONE, exc_inner)
    for _ in range(3):
        add("vxlan_inner_arp", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether() / ARP(psrc=ipv4_addr(), pdst=ipv4_addr()))
        add("nvgre_inner_arp", ether() / ipv6() / gre_nvgre(rng.getrandbits(24))
            / ether(1) / ARP(psrc=ipv4_addr(), pdst=ipv4_addr()))
    for _ in range(3):
        add("vxlan_inner_tag3", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether(3) / ip_level(4, "udp"), EXC_NONE, EXC_UNSUPPORTED)
    for _ in range(2):
        add("vxlan_inner_ext_beyond", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether() / stack(ipv6(), ext_chain(5, 0), transport("udp")),
            EXC_NONE, EXC_L4_BEYOND)
    for _ in range(3):
        add("vxlan_inner_v6_ext", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether() / stack(ipv6(), ext_chain(1, 0), transport("tcp")))
    for _ in range(3):
        # inner ports lie past byte 127
        add("vxlan_inner_l4_beyond", ether(1) / ipv6() / vxlan_header(rng.getrandbits(24))
            / ether(1) / ip_level(6, "tcp") / Raw(bytes(16)), EXC_NONE, EXC_L4_BEYOND)
    for _ in range(3):
        add("vxlan_inner_v4_frag_first", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether() / ipv4(flags="MF") / transport("udp", bytes(16)))
        add("vxlan_inner_v4_frag_later", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether() / ipv4(frag=rng.randrange(1, 300), proto=17) / Raw(bytes(16)))
        add("nvgre_inner_v6_frag_later", ether() / ipv4() / gre_nvgre(rng.getrandbits(24))
            / ether() / ipv6() / IPv6ExtHdrFragment(offset=rng.randrange(1, 300), m=1,
                                                     id=rng.getrandbits(32), nh=6)
            / Raw(bytes(16)))
    for _ in range(2):
        add("vxlan_source_port_only", ether() / ipv4()
            / UDP(sport=VXLAN_PORT, dport=l4_port()) / VXLAN(vni=rng.getrandbits(24))
            / ether() / ip_level(4, "tcp"))
        add("nvgre_recursion_bits", ether() / ipv4()
            / GRE(key_present=1, recursion_control=rng.randrange(1, 8), key=rng.getrandbits(32),
                  proto=0x6558) / ether() / ip_level(4, "tcp"))
        add("vxlan_inner_v4_options", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
            / ether(rng.randrange(3)) / ipv4_options(rng.randrange(1, 8)) / transport("udp"))
    for _ in range(3):
        add("gre_plain", ether() / ipv4() / GRE(proto=0x0800) / ip_level(4, "udp"))
        add("gre_key_not_teb", ether() / ipv4() / GRE(key_present=1, key=rng.getrandbits(32),
                                                     proto=0x0800) / ip_level(4, "udp"))
        add("gre_teb_without_key", ether() / ipv6() / GRE(proto=0x6558) / ether()
            / ip_level(4, "udp"))
        add("gre_teb_with_checksum", ether() / ipv4()
            / GRE(chksum_present=1, key_present=1, key=rng.getrandbits(32), proto=0x6558)
            / ether() / ip_level(4, "udp"))


def build_non_ip():
    for tags in range(3):
        add("arp_tag%d" % tags, ether(tags) / ARP(psrc=ipv4_addr(), pdst=ipv4_addr()))
        add("lldp_tag%d" % tags, ether(tags) / Raw(bytes(46)))
        frames[-1].data = frames[-1].data[:12 + 4 * tags] + b"\x88\xcc" + \
            frames[-1].data[14 + 4 * tags:]
        add("mpls_tag%d" % tags, ether(tags) / Raw(b"\x00\x01\x01\x40" + bytes(42)))
        frames[-1].data = frames[-1].data[:12 + 4 * tags] + b"\x88\x47" + \
            frames[-1].data[14 + 4 * tags:]


def patch(frame, offset, value):
    data = bytearray(frame.data)
    data[offset] = value
    frame.data = bytes(data)


def cut(frame, length, exc_outer, exc_inner=None):
    frame.data = frame.data[:length]
    frame.frame_len = length
    frame.exc_outer = exc_outer
    frame.exc_inner = exc_outer if exc_inner is None else exc_inner


def build_malformed():
    # truncated inside the Ethernet header
    for length in (0, 1, 7, 12, 13):
        frame = add("trunc_l2", ether() / ip_level(4, "udp"))
        cut(frame, length, EXC_TRUNCATED)
    for tags in (1, 2):
        frame = add("trunc_l2_tag", ether(tags) / ip_level(4, "udp"))
        cut(frame, 14 + rng.randrange(4 * tags), EXC_TRUNCATED)

    # truncated inside the IP header
    for version in (4, 6):
        for _ in range(3):
            tags = rng.randrange(3)
            l3 = 14 + 4 * tags
            frame = add("trunc_ip_v%d" % version, ether(tags) / ip_level(version, "tcp", 0, 2))
            header = 28 if version == 4 else 40
            cut(frame, l3 + rng.randrange(header), EXC_TRUNCATED)
    for _ in range(2):
        frame = add("trunc_v6_ext", ether() / stack(ipv6(), ext_chain(2, 1), transport("udp")))
        cut(frame, 14 + 40 + 16 + rng.randrange(1, 16), EXC_TRUNCATED)

    # truncated inside the ports, and after them
    for version in (4, 6):
        for l4 in ("tcp", "udp"):
            frame = add("trunc_ports_v%d_%s" % (version, l4), ether() / ip_level(version, l4))
            l4_start = 14 + (20 if version == 4 else 40)
            cut(frame, l4_start + rng.randrange(4), EXC_TRUNCATED)
            frame = add("trunc_after_ports_v%d_%s" % (version, l4),
                        ether() / ip_level(version, l4, 0) / Raw(bytes(20)))
            cut(frame, l4_start + 4 + rng.randrange(8), EXC_BAD_IP)
    for _ in range(2):
        frame = add("trunc_gre", ether() / ipv4() / gre_nvgre(rng.getrandbits(24)) / ether()
                    / ip_level(4, "udp"))
        cut(frame, 34 + rng.randrange(4), EXC_TRUNCATED)

    # truncated inside the tunnel or the inner headers
    for _ in range(3):
        frame = add("trunc_vxlan", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
                    / ether() / ip_level(4, "udp"))
        cut(frame, 34 + 4 + rng.randrange(12), EXC_BAD_IP, EXC_TRUNCATED)
        frame = add("trunc_nvgre_key", ether() / ipv4() / gre_nvgre(rng.getrandbits(24))
                    / ether() / ip_level(4, "udp"))
        cut(frame, 34 + 4 + rng.randrange(4), EXC_BAD_IP, EXC_TRUNCATED)
        frame = add("trunc_inner", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
                    / ether() / ip_level(6, "tcp"))
        cut(frame, 50 + rng.randrange(14 + 40 + 4), EXC_BAD_IP, EXC_TRUNCATED)

    # IPv4 header fields
    for ihl in (0, 3, 4):
        frame = add("bad_ihl_%d" % ihl, ether() / ip_level(4, "udp"), EXC_BAD_IP)
        patch(frame, 14, 0x40 | ihl)
    for version in (0, 5, 6, 15):
        frame = add("bad_version_v4_%d" % version, ether() / ip_level(4, "tcp"), EXC_BAD_IP)
        patch(frame, 14, (version << 4) | 5)
    for version in (4, 7):
        frame = add("bad_version_v6_%d" % version, ether() / ip_level(6, "tcp"), EXC_BAD_IP)
        patch(frame, 14, (version << 4) | (frame.data[14] & 0x0F))
    for total in (0, 19, 23):
        frame = add("bad_total_short_%d" % total, ether() / ipv4_options(1) / transport("udp"),
                    EXC_BAD_IP)
        patch(frame, 16, total >> 8)
        patch(frame, 17, total & 0xFF)
    for _ in range(3):
        tags = rng.randrange(3)
        frame = add("bad_total_long", ether(tags) / ip_level(4, "tcp"), EXC_BAD_IP)
        l3 = 14 + 4 * tags
        total = frame.frame_len - l3 + rng.randrange(1, 200)
        patch(frame, l3 + 2, total >> 8)
        patch(frame, l3 + 3, total & 0xFF)
    for _ in range(3):
        frame = add("bad_payload_v6", ether() / ip_level(6, "udp"), EXC_BAD_IP)
        payload = frame.frame_len - 54 + rng.randrange(1, 300)
        patch(frame, 18, payload >> 8)
        patch(frame, 19, payload & 0xFF)
    for _ in range(2):
        frame = add("inner_bad_ihl", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
                    / ether() / ip_level(4, "udp"), EXC_NONE, EXC_BAD_IP)
        patch(frame, 64, 0x44)

    # ports or extension headers past the window
    for _ in range(3):
        frame = add("l4_beyond_v6_ports", ether(2) / stack(ipv6(), ext_chain(4, 1),
                                                           transport("tcp", bytes(40))))
        frame.exc_outer = frame.exc_inner = EXC_L4_BEYOND
    for _ in range(3):
        frame = add("l4_beyond_v6_chain", ether() / stack(ipv6(), ext_chain(3, 4),
                                                          transport("udp", bytes(40))))
        frame.exc_outer = frame.exc_inner = EXC_L4_BEYOND
    for _ in range(2):
        frame = add("l4_beyond_cut", ether(2) / stack(ipv6(), ext_chain(4, 1),
                                                      transport("tcp", bytes(40))))
        cut(frame, 22 + 40 + 64 + 1 + rng.randrange(3), EXC_TRUNCATED)

    # MAC error on otherwise good frames, and with other faults
    for _ in range(4):
        frame = add("mac_error", ether(rng.randrange(3)) / ip_level(rng.choice([4, 6]), "udp"),
                    EXC_MAC_ERROR)
        frame.mac_error = 1
    frame = add("mac_error_trunc", ether() / ip_level(4, "udp"))
    cut(frame, 20, EXC_MAC_ERROR)
    frame.mac_error = 1


def patch16(frame, offset, value):
    patch(frame, offset, value >> 8)
    patch(frame, offset + 1, value & 0xFF)


def fit_ipv6(frame, offset):
    patch16(frame, offset + 4, frame.frame_len - offset - 40)


def fit_ipv4(frame, offset):
    patch16(frame, offset + 2, frame.frame_len - offset)


def vxlan_to(inner_start, inner, l4="tcp", outer_tags=2, inner_tags=1):
    """Outer IPv6 with VxLAN, with an Options chain sized so that the inner IP header starts at
    inner_start. Returns the frame and the outer IPv6 offset."""
    outer_ip = 14 + 4 * outer_tags
    chain = inner_start - 14 - 4 * inner_tags - 16 - outer_ip - 40
    assert chain % 8 == 0 and 0 <= chain <= 32
    packet = stack(ether(outer_tags), ipv6(), ext_chain(chain // 8, 0) if chain else None,
                   vxlan_header(rng.getrandbits(24)), ether(inner_tags),
                   ip_level(inner, l4) / Raw(bytes(40)))
    return packet, outer_ip


def build_precedence():
    # MAC error with each parser code
    frame = add("prec_mac_trunc", ether() / ip_level(4, "udp"))
    cut(frame, 30, EXC_MAC_ERROR)
    frame.mac_error = 1
    frame = add("prec_mac_bad_ip", ether() / ip_level(4, "tcp"), EXC_MAC_ERROR)
    patch(frame, 14, 0x55)
    frame.mac_error = 1
    frame = add("prec_mac_l4_beyond", ether(2) / stack(ipv6(), ext_chain(4, 1),
                                                      transport("tcp", bytes(40))),
                EXC_MAC_ERROR)
    frame.mac_error = 1
    frame = add("prec_mac_unsupported", ether(3) / ip_level(6, "udp"), EXC_MAC_ERROR)
    frame.mac_error = 1

    # TRUNCATED with BAD_IP, in one header and in a later one
    frame = add("prec_trunc_bad_version", ether() / ip_level(4, "tcp"))
    patch(frame, 14, 0x65)
    cut(frame, 14 + 10, EXC_TRUNCATED)
    frame = add("prec_trunc_v4_len_ports", ether() / ip_level(4, "udp"))
    cut(frame, 14 + 20 + 2, EXC_TRUNCATED)
    packet, outer_ip = vxlan_to(128, 4)
    frame = add("prec_trunc_v6_len_inner_v4_at_128", packet)
    cut(frame, 140, EXC_BAD_IP, EXC_TRUNCATED)
    packet, outer_ip = vxlan_to(124, 4, inner_tags=0)
    frame = add("prec_trunc_bad_version_inner_at_124", packet)
    patch(frame, 124, 0x75)
    cut(frame, 131, EXC_NONE, EXC_TRUNCATED)
    fit_ipv6(frame, outer_ip)

    # TRUNCATED with L4_BEYOND, one header cut by both limits
    packet, outer_ip = vxlan_to(128, 4)
    frame = add("prec_trunc_beyond_inner_v4_at_128", packet)
    cut(frame, 147, EXC_NONE, EXC_TRUNCATED)
    fit_ipv6(frame, outer_ip)
    packet, outer_ip = vxlan_to(128, 6)
    frame = add("prec_trunc_beyond_inner_v6_at_128", packet)
    cut(frame, 160, EXC_NONE, EXC_TRUNCATED)
    fit_ipv6(frame, outer_ip)
    for length, code in ((133, EXC_TRUNCATED), (140, EXC_L4_BEYOND)):
        # an inner Hop-by-Hop header at byte 128 counts as 8 bytes
        frame = add("prec_options_at_128_len_%d" % length,
                    ether() / ipv4() / vxlan_header(rng.getrandbits(24)) / ether()
                    / stack(ipv6(), ext_chain(3, 0), IPv6ExtHdrHopByHop(
                        options=[PadN(optdata=bytes(20))]), transport("udp", bytes(40))))
        cut(frame, length, EXC_NONE, code)
        fit_ipv4(frame, 14)
        fit_ipv6(frame, 64)

    # TRUNCATED with UNSUPPORTED, the unsupported header named inside a cut one
    frame = add("prec_trunc_tag3", ether(3) / ip_level(4, "udp"))
    cut(frame, 21, EXC_TRUNCATED)
    frame = add("prec_trunc_ext5", ether() / stack(ipv6(), ext_chain(5, 0), transport("tcp")))
    cut(frame, 14 + 40 + 24 + 5, EXC_TRUNCATED)

    # BAD_IP with L4_BEYOND
    packet, outer_ip = vxlan_to(124, 4, inner_tags=0)
    frame = add("prec_bad_version_beyond_inner_at_124", packet)
    patch(frame, 124, 0x75)
    cut(frame, 150, EXC_NONE, EXC_BAD_IP)
    fit_ipv6(frame, outer_ip)
    packet, outer_ip = vxlan_to(128, 4)
    frame = add("prec_v6_len_beyond_inner_v4_at_128", packet)
    cut(frame, 150, EXC_BAD_IP, EXC_BAD_IP)

    # BAD_IP with UNSUPPORTED
    frame = add("prec_v6_len_ext5", ether() / stack(ipv6(), ext_chain(5, 0), transport("tcp")),
                EXC_BAD_IP)
    patch16(frame, 18, frame.frame_len)
    frame = add("prec_v4_len_inner_tag3", ether() / ipv4() / vxlan_header(rng.getrandbits(24))
                / ether(3) / ip_level(4, "udp"), EXC_BAD_IP)
    patch16(frame, 16, frame.frame_len)


# TSHARK FIELDS


def pairs(obj):
    return obj if isinstance(obj, list) else []


def first(obj, name, default=None):
    for key, value in pairs(obj):
        if key == name:
            return value
    return default


def to_int(text):
    # truncated frames leave fields out, and those count as zero
    if not isinstance(text, str) or not text:
        return 0
    return int(text, 16) if text.startswith("0x") else int(text)


def addr_hex(text):
    if not isinstance(text, str):
        return "0" * 32
    return "%032x" % int(ipaddress.ip_address(text))


class Level:
    def __init__(self):
        self.l3 = 0
        self.src = "0" * 32
        self.dst = "0" * 32
        self.proto = 0
        self.sport = 0
        self.dport = 0
        self.vlans = 0
        self.frag = 0
        self.first = 0
        self.more = 0
        self.offset = 0
        self.ident = 0
        self.frag_len = 0

    def tokens(self):
        return [self.l3, self.src, self.dst, self.proto, self.sport, self.dport, self.vlans,
                self.frag, self.first, self.more, self.offset, "%08x" % self.ident,
                self.frag_len]


def ipv4_level(level, fields):
    level.l3 = 4
    level.src = addr_hex(first(fields, "ip.src"))
    level.dst = addr_hex(first(fields, "ip.dst"))
    level.proto = to_int(first(fields, "ip.proto"))
    flags = first(fields, "ip.flags_tree")
    more = to_int(first(flags, "ip.flags.mf", "0"))
    offset = to_int(first(fields, "ip.frag_offset", "0"))
    if more or offset:
        level.frag = 1
        level.first = int(offset == 0)
        level.more = more
        level.offset = offset
        level.ident = to_int(first(fields, "ip.id"))
        level.frag_len = to_int(first(fields, "ip.len")) - to_int(first(fields, "ip.hdr_len"))


def ipv6_level(level, fields):
    level.l3 = 6
    level.src = addr_hex(first(fields, "ipv6.src"))
    level.dst = addr_hex(first(fields, "ipv6.dst"))
    next_header = to_int(first(fields, "ipv6.nxt"))
    chain_bytes = 0
    for key, value in pairs(fields):
        if key in ("ipv6.hopopts", "ipv6.routing", "ipv6.dstopts"):
            prefix = key + "."
            next_header = to_int(first(value, prefix + "nxt"))
            chain_bytes += to_int(first(value, prefix + "len_oct"))
        elif key == "ah":
            # tshark walks on through AH, which the specification takes as the protocol
            break
        elif key == "ipv6.fraghdr":
            next_header = to_int(first(value, "ipv6.fraghdr.nxt"))
            chain_bytes += 8
            level.frag = 1
            level.offset = to_int(first(value, "ipv6.fraghdr.offset"))
            level.first = int(level.offset == 0)
            level.more = to_int(first(value, "ipv6.fraghdr.more"))
            level.ident = to_int(first(value, "ipv6.fraghdr.ident"))
            level.frag_len = to_int(first(fields, "ipv6.plen")) - chain_bytes
            if level.offset:
                break
    level.proto = next_header


def dissect(layers):
    levels = [Level(), Level()]
    current = 0
    tunnel = 0
    vni = 0
    previous = None
    for name, fields in layers:
        level = levels[current]
        after_ip = previous == "level_ip"
        previous = name
        if name == "vlan" and level.l3 == 0:
            level.vlans += 1
        elif name == "ieee8021ad" and level.l3 == 0:
            # tshark shows two stacked 802.1ad tags as one layer with an S-VID and a C-VID
            tags = ("ieee8021ad.id", "ieee8021ad.svid", "ieee8021ad.cvid")
            level.vlans += sum(item[0] in tags for item in pairs(fields))
        elif name == "ip" and level.l3 == 0:
            ipv4_level(level, fields)
            previous = "level_ip"
        elif name == "ipv6" and level.l3 == 0:
            ipv6_level(level, fields)
            previous = "level_ip"
        elif name in ("tcp", "udp") and after_ip and level.sport == 0 and level.dport == 0:
            if level.frag and not level.first:
                continue
            level.sport = to_int(first(fields, name + ".srcport"))
            level.dport = to_int(first(fields, name + ".dstport"))
        elif name == "vxlan" and current == 0 and level.dport == VXLAN_PORT:
            tunnel = 1
            vni = to_int(first(fields, "vxlan.vni"))
            current = 1
        elif name == "gre" and current == 0 and after_ip:
            flags = to_int(first(fields, "gre.flags_and_version"))
            protocol = to_int(first(fields, "gre.proto", "0"))
            if (flags & 0xB007) == 0x2000 and protocol == 0x6558:
                tunnel = 2
                vni = to_int(first(fields, "gre.key")) >> 8
                current = 1
    return tunnel, vni, levels


def run_tshark(pcap):
    command = ["tshark", "-r", pcap, "-o", "ip.defragment:FALSE", "-o", "ipv6.defragment:FALSE",
               "-T", "json"]
    output = subprocess.run(command, check=True, capture_output=True).stdout
    packets = json.loads(output, object_pairs_hook=lambda items: items)
    result = []
    for packet in packets:
        layers = first(first(packet, "_source"), "layers")
        result.append(dissect(layers))
    return result


def tshark_version():
    output = subprocess.run(["tshark", "--version"], check=True, capture_output=True, text=True)
    return output.stdout.split("\n")[0].rstrip(".")


def main():
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pcap",
                        default=os.path.join(root, "build", "cases", "parser_frames.pcap"))
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                      "parser_frames.txt"))
    args = parser.parse_args()

    build_plain()
    build_ipv6()
    build_fragments()
    build_tunnels()
    build_non_ip()
    build_malformed()
    build_precedence()

    os.makedirs(os.path.dirname(args.pcap), exist_ok=True)
    writer = RawPcapWriter(args.pcap, linktype=1)
    for frame in frames:
        writer.write(frame.data)
    writer.close()
    dissected = run_tshark(args.pcap)
    if len(dissected) != len(frames):
        sys.exit("tshark returned %d packets for %d frames" % (len(dissected), len(frames)))

    with open(args.out, "w") as out:
        out.write("# generated by dv/tests/cases/gen_frames.py (scapy %s, %s, seed %d)\n"
                  % (scapy.VERSION, tshark_version(), SEED))
        out.write("# category frame_len mac_error exc_outer exc_inner window_hex tunnel vni"
                  " then for the outer and the inner level: l3 src dst protocol sport dport"
                  " vlans fragment first more offset id fragment_bytes\n")
        for frame, (tunnel, vni, levels) in zip(frames, dissected):
            window = frame.data[:WINDOW].hex() or "-"
            tokens = [frame.category, frame.frame_len, frame.mac_error, frame.exc_outer,
                      frame.exc_inner, window, tunnel, vni]
            tokens += levels[0].tokens() + levels[1].tokens()
            out.write(" ".join(str(token) for token in tokens) + "\n")
    print("%d frames written to %s" % (len(frames), args.out))


if __name__ == "__main__":
    main()
