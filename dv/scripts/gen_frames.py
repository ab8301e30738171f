#!/usr/bin/env python3
# =============================================================================
# gen_frames.py : input frames of the top-level tests
# =============================================================================
"""Writes the input frames of one top-level test as a pcap file, with a side
file (<pcap>.meta) of per-frame sideband and defects that the testbench
applies, and global settings on a line starting with "global"."""

import argparse
import os
import random
import struct
import sys

from scapy.all import (IP, TCP, UDP, Dot1Q, Ether, IPOption, IPv6,
                       IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop,
                       IPv6ExtHdrRouting, Raw, wrpcap)
from scapy.contrib.geneve import GENEVE
from scapy.layers.vxlan import VXLAN

# -----------------------------------------------------------------------------
# Settings shared with the testbench
# -----------------------------------------------------------------------------

SHIM_PORT = 5555
SHIM_DSCP = 0x15
DSCP_MASK = 0x3F
NODE_ID = 0x4E4F4445
VXLAN_PORT = 4789
GENEVE_PORT = 6081
SOURCE_PORT = 49999
OTHER_PORT = 49998
MAX_FRAME = 9216

WORDS_OF_BIT = {15: 1, 14: 1, 13: 1, 12: 1, 11: 2, 10: 2, 9: 1, 8: 1, 7: 1, 6: 1}


def bitmap_words(bitmap):
    return sum(w for b, w in WORDS_OF_BIT.items() if bitmap >> b & 1)


# -----------------------------------------------------------------------------
# Headers
# -----------------------------------------------------------------------------


class Frames:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.frames = []
        self.meta = []
        self.settings = {"shim_port": SHIM_PORT, "dscp_value": SHIM_DSCP,
                         "dscp_mask": DSCP_MASK, "node_id": NODE_ID}

    def add(self, frame, **meta):
        self.frames.append(frame)
        self.meta.append(meta)
        return len(self.frames) - 1

    def random_bytes(self, count):
        return bytes(self.rng.getrandbits(8) for _ in range(count))

    def tel(self, bitmap=0xF000, hop_ml=None, rhc=8, stack=0, shim_type=1,
            version=1, flags=0, next_field=0x1234, domain=0x0042):
        words = bitmap_words(bitmap)
        if hop_ml is None:
            hop_ml = words
        shim = (shim_type << 28) | (((3 + stack) & 0xFF) << 16) | next_field
        tel0 = (version << 28) | (flags << 24) | ((hop_ml & 0x1F) << 8) | rhc
        tel1 = (bitmap << 16) | domain
        return struct.pack("!III", shim, tel0, tel1) + self.random_bytes(4 * stack)

    def ether(self, vlans=0, inner=False):
        mac = ":".join("%02x" % (self.rng.getrandbits(8) & 0xFE) for _ in range(6))
        layer = Ether(dst=mac, src="02:00:00:00:00:%02x" % (len(self.frames) & 0xFF))
        for tag in range(vlans):
            layer = layer / Dot1Q(vlan=100 + tag)
        return layer

    def ip(self, ipv6=False, dscp=0, options=0, ext=()):
        if ipv6:
            layer = IPv6(src="2001:db8::1", dst="2001:db8::%x" % self.rng.randrange(1, 65535),
                         tc=dscp << 2, hlim=64)
            for kind in ext:
                layer = layer / kind()
            return layer
        opts = [IPOption(b"\x01" * 4 * options)] if options else []
        return IP(src="10.0.0.1", dst="10.1.%d.%d" % (self.rng.randrange(256),
                                                        self.rng.randrange(1, 255)),
                  tos=dscp << 2, ttl=64, options=opts)

    @staticmethod
    def fill(packet, length, rng):
        """Appends payload so the frame has exactly length bytes."""
        head = len(bytes(packet))
        if length is None:
            return packet
        if length < head:
            raise ValueError("frame of %d bytes cannot hold %d bytes of headers" % (length, head))
        return packet / Raw(bytes(rng.getrandbits(8) for _ in range(length - head)))

    def udp(self, length, ipv6=False, vlans=0, tel=None, dport=SHIM_PORT, options=0, ext=(),
            chksum=None):
        packet = self.ether(vlans) / self.ip(ipv6, options=options, ext=ext)
        udp = UDP(sport=SOURCE_PORT, dport=dport)
        if chksum is not None:
            udp.chksum = chksum
        packet = packet / udp
        if tel is not None:
            packet = packet / Raw(tel)
        return self.fill(packet, length, self.rng)

    def tcp(self, length, ipv6=False, tel=None, dscp=SHIM_DSCP, options=False):
        tcp_opts = [("MSS", 1460), ("NOP", None), ("WScale", 7)] if options else []
        packet = (self.ether() / self.ip(ipv6, dscp=dscp) /
                  TCP(sport=SOURCE_PORT, dport=OTHER_PORT, flags="PA", seq=self.rng.getrandbits(32),
                      ack=self.rng.getrandbits(32), options=tcp_opts))
        if tel is not None:
            packet = packet / Raw(tel)
        return self.fill(packet, length, self.rng)

    def vxlan(self, length, tel, inner_ipv6=False):
        """VXLAN on UDP with the shim behind the inner UDP header."""
        packet = (self.ether() / self.ip() / UDP(sport=SOURCE_PORT, dport=VXLAN_PORT) /
                  VXLAN(vni=42) / self.ether(inner=True) / self.ip(inner_ipv6) /
                  UDP(sport=OTHER_PORT, dport=SHIM_PORT) / Raw(tel))
        return self.fill(packet, length, self.rng)

    def geneve(self, length, tel, outer_ipv6=False, vlans=0, ext=(), inner_ipv6=False):
        # one option of one data word, so optionlen is 2
        option = struct.pack("!HBB", 0x0102, 0x03, 0x01) + self.random_bytes(4)
        packet = (self.ether(vlans) / self.ip(outer_ipv6, ext=ext) /
                  UDP(sport=SOURCE_PORT, dport=GENEVE_PORT) /
                  GENEVE(vni=7, proto=0x6558, optionlen=2, options=option) /
                  self.ether(inner=True) / self.ip(inner_ipv6) /
                  UDP(sport=OTHER_PORT, dport=SHIM_PORT) / Raw(tel))
        return self.fill(packet, length, self.rng)

    def write(self, path):
        wrpcap(path, [Ether(bytes(f)) for f in self.frames])
        with open(path + ".meta", "w", encoding="ascii") as side:
            side.write("global " + " ".join("%s=%d" % kv for kv in self.settings.items()) + "\n")
            for index, meta in enumerate(self.meta):
                if meta:
                    side.write("%d " % index +
                               " ".join("%s=%d" % (k, int(v)) for k, v in meta.items()) + "\n")


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


def smoke(f):
    f.add(f.udp(150, tel=f.tel(0xF000, rhc=5)))
    f.add(f.udp(200, ipv6=True, tel=f.tel(0xFFFF, rhc=3)))
    f.add(f.udp(100, dport=OTHER_PORT))
    f.add(f.tcp(120, tel=f.tel(0xC000, next_field=0x0015)))
    f.add(f.udp(300, vlans=1, tel=f.tel(0x8000, stack=4)))
    f.add(f.tcp(64, dscp=0))
    f.add(f.udp(700, tel=f.tel(0xFFFF, rhc=1)))
    f.add(f.tcp(80, ipv6=True, dscp=0))


def sweep(f):
    for length in range(60, 301):
        ipv6 = length >= 74 and length % 2 == 0
        f.add(f.udp(length, ipv6=ipv6, tel=f.tel(0xFFFF, rhc=64)))


def random_frame(f, low, high):
    length = f.rng.randint(low, high)
    kind = f.rng.randrange(5)
    bitmap = f.rng.getrandbits(16)
    tel = f.tel(bitmap, rhc=f.rng.randrange(1, 256), stack=f.rng.randrange(0, 8))
    if kind == 0:
        return f.udp(length, dport=OTHER_PORT)
    if kind == 1:
        return f.tcp(max(length, 90), ipv6=True, tel=f.tel(bitmap))
    return f.udp(max(length, 120), ipv6=kind == 2, vlans=kind - 2 if kind > 2 else 0, tel=tel)


def jumbo(f):
    for _ in range(30):
        f.add(random_frame(f, 64, MAX_FRAME))
    f.add(f.udp(MAX_FRAME, tel=f.tel(0)))
    f.add(f.udp(MAX_FRAME - 48, tel=f.tel(0xFFFF)))


def latency(f):
    for length in (64, 100, 128, 129, 200, 256, 600, 1500):
        f.add(f.udp(length, tel=f.tel(0xFFFF)))
    f.settings["paced_first"] = len(f.frames)
    f.settings["pace"] = 2
    for _ in range(40):
        f.add(f.udp(100, tel=f.tel(0xFFFF)))


def backpressure(f):
    for _ in range(200):
        f.add(random_frame(f, 60, 1600))


def rx_errors(f):
    f.add(f.udp(59, dport=OTHER_PORT))
    for length in (60, 61, 62, 63):
        f.add(f.udp(length, tel=f.tel(0x8000)))
    f.add(f.udp(9300, tel=f.tel(0xF000)))
    f.add(f.udp(600, tel=f.tel(0xF000)), bad_keep_beat=2)
    f.add(f.udp(600, tel=f.tel(0xF000)), bad_keep_beat=1)
    f.add(f.udp(100, tel=f.tel(0xF000)), bad_keep_beat=0)
    f.add(f.udp(700, tel=f.tel(0xF000)), abort_after=3)
    f.add(f.udp(200, tel=f.tel(0xF000)))
    f.add(f.udp(300, tel=f.tel(0xF000)), abort_after=1)
    f.add(f.udp(100, tel=f.tel(0xF000)))
    f.add(f.udp(200, tel=f.tel(0xF000)))
    f.add(f.udp(150, tel=f.tel(0xF000)), sb_err=1)
    f.add(f.udp(200, tel=f.tel(0xF000)), zero_keep_last=1)
    f.add(f.udp(100, tel=f.tel(0xF000)), zero_keep=1)
    f.add(f.udp(100, tel=f.tel(0xF000)), stray=1)
    f.add(f.udp(128, tel=f.tel(0xF000)))
    f.add(f.udp(500, tel=f.tel(0xF000)), abort_after=2)
    f.add(f.udp(90, tel=f.tel(0xF000)))


def bitmap(f):
    f.settings.update(qavg_k=2, util_k=1, util_interval=500, user_cont=6)
    bitmaps = [1 << b for b in range(16)] + [0, 0xFFFF]
    bitmaps += [f.rng.getrandbits(16) for _ in range(20)]
    for value in bitmaps:
        f.add(f.udp(200, tel=f.tel(value, rhc=10, stack=f.rng.randrange(0, 7))))


def hops(f):
    f.add(f.udp(200, tel=f.tel(0xF000, rhc=0)))
    f.add(f.udp(200, tel=f.tel(0xF000, rhc=1)))
    f.add(f.udp(200, tel=f.tel(0xF000, rhc=255)))
    f.add(f.udp(200, tel=f.tel(0xF000, hop_ml=5)))
    f.add(f.udp(200, tel=f.tel(0xF000, hop_ml=3)))
    f.add(f.udp(200, tel=f.tel(0xF000, hop_ml=0)))
    f.add(f.udp(200, tel=f.tel(0x0000, rhc=4)))
    f.add(f.udp(200, tel=f.tel(0xF000, shim_type=2)))
    f.add(f.udp(200, tel=f.tel(0xF000, version=2)))
    f.add(f.udp(200, tel=f.tel(0xF000, flags=3)))
    f.add(f.udp(200, tel=f.tel(0xF000, rhc=0, flags=2)))


def time_wrap(f):
    bitmap = 0xBC00
    for index in range(60):
        f.add(f.udp(200, tel=f.tel(bitmap)), ts_offset=index * 40)
    f.add(f.udp(200, tel=f.tel(bitmap)), ts_offset=1 << 40)
    f.add(f.udp(200, tel=f.tel(bitmap)), ts_offset=(1 << 32) - 1)
    f.add(f.udp(200, tel=f.tel(bitmap)), ts_offset=(1 << 32) - 2000)
    f.add(f.udp(200, tel=f.tel(bitmap)), ts_ahead=1000)
    f.add(f.udp(200, tel=f.tel(bitmap)), ts_offset=(1 << 48) - 1)


def mtu(f):
    f.settings.update(mtu1=200, mtu2=200, mtu4=2000)
    f.add(f.udp(152, tel=f.tel(0xFFFF)), eg_port=1)
    f.add(f.udp(153, tel=f.tel(0xFFFF)), eg_port=2)
    f.add(f.udp(MAX_FRAME - 48, tel=f.tel(0xFFFF)), eg_port=3)
    f.add(f.udp(MAX_FRAME - 47, tel=f.tel(0xFFFF)), eg_port=3)
    f.add(f.udp(MAX_FRAME - 4, tel=f.tel(0x8000)), eg_port=3)
    f.add(f.udp(1200, tel=f.tel(0xFFFF, stack=240)), eg_port=4)
    f.add(f.udp(1200, tel=f.tel(0xFFFF, stack=241)), eg_port=4)
    f.add(f.udp(200, vlans=2, tel=f.tel(0xFFFF)), eg_port=1)
    f.add(f.udp(148, vlans=1, tel=f.tel(0xFFFF)), eg_port=1)


def parser(f):
    for options in (1, 4, 10):
        f.add(f.udp(200, tel=f.tel(0xF000), options=options))
    f.add(f.udp(200, ipv6=True, tel=f.tel(0xF000), ext=(IPv6ExtHdrHopByHop,)))
    f.add(f.udp(200, ipv6=True, tel=f.tel(0xF000), ext=(IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt)))
    f.add(f.udp(200, ipv6=True, tel=f.tel(0xF000),
                ext=(IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt, IPv6ExtHdrRouting)))
    f.add(f.vxlan(250, f.tel(0xF000)))
    f.add(f.vxlan(250, f.tel(0xFFFF), inner_ipv6=True))
    f.add(f.geneve(250, f.tel(0xF000)))
    f.add(f.geneve(300, f.tel(0xFFFF), outer_ipv6=True, vlans=2, ext=(IPv6ExtHdrHopByHop,)))
    f.add(f.geneve(300, f.tel(0xFFFF), outer_ipv6=True, vlans=2,
                   ext=(IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt)))
    f.add(f.tcp(200, tel=f.tel(0xF000), options=True))
    f.add(f.tcp(200, ipv6=True, tel=f.tel(0xF000)))
    f.add(f.tcp(200, tel=f.tel(0xF000), dscp=SHIM_DSCP ^ 1))
    f.add(f.udp(200, vlans=2, tel=f.tel(0xF000)))
    f.add(f.udp(200, tel=f.tel(0xF000), chksum=0))
    f.add(f.udp(200, tel=f.tel(0xF000), chksum=0x1234), exclude=1)
    bad_ip = f.ether() / IP(src="10.0.0.1", dst="10.0.0.2", chksum=0x4321) / UDP(
        sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(0xF000))
    f.add(Frames.fill(bad_ip, 200, f.rng), exclude=1)
    # frames that end inside their headers
    f.add(Ether(bytes(f.udp(None, ipv6=True, tel=f.tel(0xF000)))[:60]), exclude=1)
    f.add(Ether(bytes(f.udp(None, ipv6=True, tel=f.tel(0xF000)))[:70]), exclude=1)
    f.add(Ether(bytes(f.udp(None, tel=f.tel(0xF000), options=10))[:60]), exclude=1)
    f.add(Ether(bytes(f.udp(None, tel=f.tel(0xF000, stack=20)))[:100]), exclude=1)
    f.add(Ether(bytes(f.vxlan(None, f.tel(0xF000)))[:74]), exclude=1)


def ones_sum(data):
    if len(data) % 2:
        data += b"\x00"
    total = sum(struct.unpack("!%dH" % (len(data) // 2), data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def udp_zero_frame(f, ipv6, ig_port, eg_port):
    """A frame whose UDP checksum is 0x0000 once this hop has inserted its
    Node and Ports words and decremented the remaining hop count."""
    stack = f.random_bytes(8)
    payload = bytearray(bytes(2) + f.random_bytes(38))
    rhc = 5
    inserted = struct.pack("!II", NODE_ID, (ig_port << 16) | eg_port)

    def build(hop, length_words, extra, pad):
        tel = f.tel(0xC000, rhc=hop)
        tel = tel[:0] + struct.pack("!I", (1 << 28) | (length_words << 16) | 0x1234) + tel[4:12]
        body = tel + extra + stack + bytes(pad)
        ip = IPv6(src="2001:db8::1", dst="2001:db8::2") if ipv6 else IP(src="10.0.0.1",
                                                                        dst="10.0.0.2")
        return Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02") / ip / UDP(
            sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(body)

    # output frame with a zero checksum field, then the adjusting word
    out = build(rhc - 1, 3 + 2 + 2, inserted, payload)
    out[UDP].chksum = 0
    raw = bytes(out)
    l3 = raw[14:]
    if ipv6:
        udp = l3[40:]
        pseudo = l3[8:40] + struct.pack("!IxxxB", len(udp), 17)
    else:
        udp = l3[20:]
        pseudo = l3[12:20] + struct.pack("!xBH", 17, len(udp))
    adjust = (~ones_sum(pseudo + udp)) & 0xFFFF
    payload[0:2] = struct.pack("!H", adjust)
    return build(rhc, 3 + 2, b"", payload)


def udp_zero(f):
    for index in range(4):
        ig_port, eg_port = 0x100 + index, 0x10 + index
        f.add(udp_zero_frame(f, index % 2 == 1, ig_port, eg_port), ig_port=ig_port,
              eg_port=eg_port)


def insert_128_129(f):
    for length in (125, 126, 127, 128):
        for value in (0x8000, 0xC000, 0xE000, 0xFFFF):
            f.add(f.udp(length, tel=f.tel(value)))
    f.add(f.udp(124, tel=f.tel(0x8000)))
    f.add(f.udp(128, tel=f.tel(0x0000)))
    for length in range(81, 129):
        f.add(f.udp(length, tel=f.tel(0xFFFF)))


def reset_mid(f):
    for _ in range(40):
        f.add(f.udp(f.rng.randint(600, 1500), tel=f.tel(0xFFFF)))


def util_qavg(f):
    f.settings.update(qavg_k=3, util_k=2, util_interval=300, rounds=5)
    for index in range(200):
        port = (f.rng.getrandbits(13) << 3) | (index % 8)
        f.add(f.udp(f.rng.choice((100, 300, 700)), tel=f.tel(0x8380)), eg_port=port,
              qid=index % 4, deq_depth=f.rng.getrandbits(21))


STAGE_DESTINATIONS = ["10.9.0.%d" % k for k in range(8)]


def stage_frame(f, destination, bitmap):
    packet = (f.ether() / IP(src="10.0.0.1", dst=destination, ttl=f.rng.randrange(2, 255)) /
              UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(bitmap, rhc=20)))
    return Frames.fill(packet, f.rng.choice((90, 200, 400)), f.rng)


def stages(f):
    f.settings.update(user_cont=47)
    for index in range(160):
        f.add(stage_frame(f, STAGE_DESTINATIONS[index % 8], 0xF040), qid=f.rng.randrange(4),
              deq_depth=f.rng.getrandbits(21))


def report_templates(f):
    for collector in range(4):
        template = bytes(Ether(dst="02:00:00:00:01:%02x" % collector, src="02:00:00:00:00:fe") /
                         IP(src="10.0.0.254", dst="10.200.0.%d" % collector, ttl=64, chksum=0,
                            len=0) / UDP(sport=OTHER_PORT, dport=SOURCE_PORT, len=0, chksum=0))
        template += bytes(44 - len(template))
        for word in range(11):
            f.settings["template%d_%d" % (collector, word)] = struct.unpack(
                "!I", template[4 * word:4 * word + 4])[0]


def reports(f):
    report_templates(f)
    f.settings.update(user_cont=47, report_bitmap=0xC000)
    for index in range(120):
        destination = STAGE_DESTINATIONS[f.rng.randrange(8)]
        bitmap = 0xF000 if index % 3 else 0
        f.add(stage_frame(f, destination, bitmap), qid=f.rng.randrange(4),
              deq_depth=f.rng.choice((10, 1000, 100000, 1 << 20)),
              ts_offset=f.rng.choice((100, 5000, 200000)))
    f.add(f.udp(200, dport=OTHER_PORT), qid=1)


def report_rate(f):
    report_templates(f)
    f.settings.update(fw_refresh=1, repeat=100000)
    for index in range(8):
        f.add(stage_frame(f, STAGE_DESTINATIONS[index], 0), qid=index % 4)


# -----------------------------------------------------------------------------
# Reset under traffic, late-errored first frames, random-length throughput
# -----------------------------------------------------------------------------


def reset_mid_report(f):
    report_templates(f)
    f.settings.update(fw_refresh=1, user_cont=47, report_bitmap=0xC000)
    destinations = STAGE_DESTINATIONS + ["10.8.%d.%d" % (k, k + 1) for k in range(8)]
    for _ in range(160):
        bitmap = f.rng.choice((0xFFFF, 0xF000, f.rng.getrandbits(16)))
        packet = (f.ether() / IP(src="10.0.0.1", dst=f.rng.choice(destinations),
                                 ttl=f.rng.randrange(2, 255)) /
                  UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(bitmap, rhc=20)))
        f.add(Frames.fill(packet, f.rng.randint(200, 1500), f.rng), qid=f.rng.randrange(4),
              deq_depth=f.rng.getrandbits(21))


def late_giant(f):
    """Groups of one flow each: a giant first frame, then good frames. The
    giant limit is lowered so that most giants are short enough to insert."""
    report_templates(f)
    f.settings.update(giant_limit=1000, groups=8, group_size=5,
                      **{"mtu%d" % port: 16383 for port in range(8)})
    for group in range(8):
        destination = "10.7.%d.%d" % (group, f.rng.randrange(1, 255))
        ttl = f.rng.randrange(2, 255)
        for member in range(5):
            if member == 0:
                length = 9300 if group == 3 else f.rng.randint(1001, 3000)
            else:
                length = f.rng.randint(120, 1000)
            packet = (Ether(dst="02:00:00:00:07:%02x" % group, src="02:00:00:00:00:07") /
                      IP(src="10.0.0.7", dst=destination, ttl=ttl) /
                      UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(0xFFFF, rhc=30)))
            f.add(Frames.fill(packet, length, f.rng), qid=0, deq_depth=4096, ts_offset=300,
                  flow_first=int(member == 0))


def throughput_random(f):
    """Random lengths to 9,216 bytes, each with twelve inserted words. The MTU
    is raised so that the longest frames still take their insertion."""
    f.settings.update(**{"mtu%d" % port: MAX_FRAME + 48 for port in range(8)})
    for _ in range(2000):
        length = f.rng.randint(60, MAX_FRAME)
        ipv6 = length >= 74 and f.rng.getrandbits(1) == 1
        packet = (f.ether() / f.ip(ipv6) / UDP(sport=SOURCE_PORT, dport=SHIM_PORT) /
                  Raw(f.tel(0xFFFF, rhc=64)))
        f.add(packet / Raw(f.rng.randbytes(length - len(packet))))


def axil(f):
    f.add(f.udp(100, tel=f.tel(0xF000)))


TESTS = {"smoke": smoke, "sweep": sweep, "jumbo": jumbo, "latency": latency,
         "backpressure": backpressure, "rx_errors": rx_errors, "bitmap": bitmap, "hops": hops,
         "time_wrap": time_wrap, "mtu": mtu, "parser": parser, "udp_zero": udp_zero,
         "insert_128_129": insert_128_129, "reset_mid": reset_mid, "axil": axil,
         "util_qavg": util_qavg, "stages": stages, "reports": reports,
         "reset_mid_report": reset_mid_report, "report_rate": report_rate}


TESTS.update({"late_giant": late_giant, "throughput_random": throughput_random})


def main():
    parser_args = argparse.ArgumentParser(description=__doc__)
    parser_args.add_argument("--test", required=True, choices=sorted(TESTS))
    parser_args.add_argument("--seed", type=int, default=1)
    parser_args.add_argument("--out", required=True)
    args = parser_args.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    frames = Frames(args.seed)
    TESTS[args.test](frames)
    frames.write(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
