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

from scapy.all import (ARP, ICMP, IP, TCP, UDP, Dot1Q, Ether, ICMPv6EchoRequest, IPOption, IPv6,
                       IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop,
                       IPv6ExtHdrRouting, PadN, Raw, wrpcap)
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
LOCAL_ETHERTYPE = 0x88B5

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


def util_zero(f):
    """The frames of util_qavg with UTIL_INTERVAL 0, which acts as one
    cycle."""
    util_qavg(f)
    f.settings.update(util_interval=0)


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
    """Sixteen one-beat flows that miss every stage table, so the default
    action of the last stage turns the flow watch on for each frame. A refresh
    after one time unit makes nearly every frame report, and the Egress word
    makes every report differ."""
    report_templates(f)
    f.settings.update(fw_refresh=1, repeat=100000, rate=214748365, burst=8)
    for index in range(16):
        packet = (f.ether() / IP(src="10.0.0.1", dst="10.8.0.%d" % index) /
                  UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(0x0400, rhc=255)))
        f.add(Frames.fill(packet, f.rng.randint(64, 120), f.rng), qid=2 * (index % 2))


def report_rate_burst(f, length, report_bitmap, beats):
    """The flows of report_rate as frames of one length without a telemetry
    block, so every report carries the REPORT_BITMAP words and has the given
    beats. The bucket holds exactly one report, and at 0.07 tokens per ns it
    fills in the cycle of nearly every report."""
    report_templates(f)
    f.settings.update(fw_refresh=1, repeat=100000, rate=300000000, burst=beats,
                      report_beats=beats, report_bitmap=report_bitmap)
    for index in range(16):
        packet = (f.ether() / IP(src="10.0.0.1", dst="10.8.0.%d" % index) /
                  UDP(sport=SOURCE_PORT, dport=OTHER_PORT))
        f.add(Frames.fill(packet, length, f.rng), qid=2 * (index % 2))


def report_rate_burst1(f):
    report_rate_burst(f, 60, 0x0000, 1)


def report_rate_burst2(f):
    report_rate_burst(f, 128, 0xFFC0, 2)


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


def oversize(f):
    """Frames with no IP header around the 16,383-byte limit of the received
    length, then frames whose IP header gives a length at or past 16,383. The
    testbench sends them under the reset giant limit and again under the
    largest one."""
    f.settings.update(giant_limit=16383)
    for length in (16256, 16383, 16384, 16385, 16511, 16512, 17000):
        packet = f.ether()
        packet.type = LOCAL_ETHERTYPE
        f.add(Frames.fill(packet, length, f.rng))
    # The IP lengths disagree with the frames, so tshark leaves them out
    for ip_len in (1000, 16369, 16370, 0xFFFF):
        packet = f.ether() / IP(src="10.0.0.1", dst="10.0.0.2", proto=253, len=ip_len)
        f.add(Frames.fill(packet, 400, f.rng), exclude=1)
    for payload in (16329, 16330, 0xFFFF):
        packet = f.ether() / IPv6(src="2001:db8::1", dst="2001:db8::2", nh=59, plen=payload)
        f.add(Frames.fill(packet, 400, f.rng), exclude=1)
    packet = (f.ether() / IP(src="10.0.0.1", dst="10.0.0.3", len=0xFFFF) /
              UDP(sport=SOURCE_PORT, dport=SHIM_PORT, len=0xFFEB) / Raw(f.tel(0xF000)))
    f.add(Frames.fill(packet, 600, f.rng), exclude=1)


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


RACE_DESTINATION = "10.9.0.1"
TUNNEL_SOURCE_PORT = 50000


def race(f):
    """One-beat frames of one flow and one exact-match key, each with its
    number in the first payload word so a report names its frame."""
    report_templates(f)
    f.settings.update(report_bitmap=0xC400)
    for index in range(64):
        packet = (f.ether() / IP(src="10.0.0.1", dst=RACE_DESTINATION, ttl=64) /
                  UDP(sport=SOURCE_PORT, dport=OTHER_PORT) /
                  Raw(struct.pack("!I", index) + f.random_bytes(12)))
        f.add(Frames.fill(packet, f.rng.choice((80, 100, 128)), f.rng), qid=index % 4)


# Checksum form cases, by the last byte of the outer IPv4 source address:
# (header whose checksum a program writes, form written, outer UDP checksum)
CSUM_CASES = {1: ("tcp", 0x0000), 2: ("tcp", 0xFFFF), 3: ("udp", 0x0000), 4: ("udp", 0xFFFF),
              5: ("inner_tcp", 0x0000), 6: ("inner_tcp", 0xFFFF),
              7: ("inner_ipv4", 0x0000), 8: ("inner_ipv4", 0xFFFF),
              9: ("ipv4", 0x0000), 10: ("ipv4", 0xFFFF),
              11: ("inner_tcp_outer_sum", 0x0000), 12: ("inner_tcp_outer_sum", 0xFFFF)}


def put16(raw, offset, value):
    raw[offset:offset + 2] = struct.pack("!H", value & 0xFFFF)


def l4_sum(raw, ip_off, l4_off, protocol):
    """Ones' sum of the IPv4 pseudo-header and the L4 bytes up to the end."""
    segment = bytes(raw[l4_off:])
    pseudo = bytes(raw[ip_off + 12:ip_off + 20]) + struct.pack("!xBH", protocol, len(segment))
    return ones_sum(pseudo + segment)


def set_l4_checksum(raw, ip_off, l4_off, field, protocol):
    put16(raw, field, 0)
    value = (~l4_sum(raw, ip_off, l4_off, protocol)) & 0xFFFF
    if protocol == 17 and value == 0:
        value = 0xFFFF
    put16(raw, field, value)


def zero_l4_sum(raw, ip_off, l4_off, field, adjust, protocol):
    """Sets a payload word so that the correct checksum is zero, which makes
    0x0000 and 0xFFFF both valid in the checksum field."""
    put16(raw, field, 0)
    put16(raw, adjust, 0)
    put16(raw, adjust, ~l4_sum(raw, ip_off, l4_off, protocol))


def zero_ipv4_sum(raw, ip_off):
    put16(raw, ip_off + 10, 0)
    put16(raw, ip_off + 4, 0)
    put16(raw, ip_off + 4, ~ones_sum(bytes(raw[ip_off:ip_off + 20])))


def csum_form_frame(f, case):
    kind, written = CSUM_CASES[case]
    inner = kind.startswith("inner")
    length = f.rng.choice((128, 180, 240) if inner else (80, 100, 128, 200))
    outer_ip = IP(src="10.0.0.%d" % case, dst="10.1.0.%d" % f.rng.randrange(1, 255), ttl=64)
    inner_tcp = TCP(sport=SOURCE_PORT, dport=OTHER_PORT, flags="PA", seq=f.rng.getrandbits(32),
                    ack=f.rng.getrandbits(32), urgptr=0)
    if inner:
        # A source port outside PORTS_AS_DATA of check_pcap.py, so that tshark
        # dissects the inner headers and checks their checksums
        packet = (f.ether() / outer_ip / UDP(sport=TUNNEL_SOURCE_PORT, dport=VXLAN_PORT, chksum=0) /
                  VXLAN(vni=42) / f.ether(inner=True) /
                  IP(src="10.2.0.1", dst="10.2.0.2", ttl=32) / inner_tcp)
    elif kind == "udp":
        packet = f.ether() / outer_ip / UDP(sport=SOURCE_PORT, dport=OTHER_PORT)
    else:
        packet = f.ether() / outer_ip / inner_tcp
    packet = Frames.fill(packet / Raw(bytes(4)), length, f.rng)
    raw = bytearray(bytes(packet))

    # Offsets in the frame
    ip_off = 14
    l4_off = 34
    inner_ip = 14 + 20 + 8 + 8 + 14
    inner_l4 = inner_ip + 20
    # The input field holds the other form, or a wrong value for UDP
    other = 0xFFFF if written == 0 else 0x0000
    if kind == "tcp":
        zero_l4_sum(raw, ip_off, l4_off, l4_off + 16, l4_off + 20, 6)
        put16(raw, l4_off + 16, other)
    elif kind == "udp":
        zero_l4_sum(raw, ip_off, l4_off, l4_off + 6, l4_off + 8, 17)
        put16(raw, l4_off + 6, 0x1234)
    elif kind == "ipv4":
        zero_ipv4_sum(raw, ip_off)
        put16(raw, ip_off + 10, other)
    elif kind == "inner_ipv4":
        zero_ipv4_sum(raw, inner_ip)
        put16(raw, inner_ip + 10, other)
    else:
        zero_l4_sum(raw, inner_ip, inner_l4, inner_l4 + 16, inner_l4 + 20, 6)
        put16(raw, inner_l4 + 16, other)
    if kind == "inner_tcp_outer_sum":
        set_l4_checksum(raw, ip_off, l4_off, l4_off + 6, 17)
    return Ether(bytes(raw))


def csum_form(f):
    for _ in range(4):
        for case in sorted(CSUM_CASES):
            kind, written = CSUM_CASES[case]
            # tshark flags a TCP checksum of 0xFFFF where it computes 0x0000
            meta = {"tshark_bad_tcp": 1} if kind != "udp" and "ipv4" not in kind and \
                written == 0xFFFF else {}
            f.add(csum_form_frame(f, case), **meta)
# -----------------------------------------------------------------------------
# Flow watch
# -----------------------------------------------------------------------------

MASK30 = (1 << 30) - 1
MASK48 = (1 << 48) - 1
# Flow records of the build under test, set from --records
FW_RECORDS = 65536
REASON_LATENCY, REASON_DEPTH, REASON_NEW, REASON_EVICT = 0x01, 0x02, 0x04, 0x08
REASON_REFRESH, REASON_UP, REASON_DOWN = 0x10, 0x20, 0x40
FW_SOURCE = "10.0.0.1"
FW_REGISTERS = ("fw_lat_shift", "fw_depth_shift", "fw_lat_delta", "fw_depth_delta",
                "fw_refresh", "fw_time_shift", "ctrl", "report_bitmap")
# Hashed containers: IPv4 destination (or IPv6 source word 2), then IPv4
# source (IPv6 source word 1), through FW_HASH_SEL0 and FW_HASH_SEL3
FW_HASH_SEL = {0: 10, 3: 9}
FW_DISABLE_PORT = 4
TOKENS_PER_NS = 0xFFFFFFFF / 2 ** 32
BURST = 255


def crc32_words(words):
    crc = 0
    for word in words:
        for bit in range(31, -1, -1):
            feedback = ((crc >> 31) ^ (word >> bit)) & 1
            crc = ((crc << 1) & 0xFFFFFFFF) ^ (0x04C11DB7 if feedback else 0)
    return crc


def flow_words(frame_bytes, vlans=0):
    """Containers 10 and 9 of the default container map: words 4 and 3 of
    the outer IP header."""
    offset = 14 + 4 * vlans
    return [struct.unpack("!I", frame_bytes[offset + 16:offset + 20])[0],
            struct.unpack("!I", frame_bytes[offset + 12:offset + 16])[0]]


class Watch:
    """Report reasons of the flow watch as the specification gives them, kept
    apart from the C model so that each checks the other."""

    def __init__(self, f):
        self.f = f
        self.regs = {name: 0 for name in FW_REGISTERS}
        self.regs["ctrl"] = 3
        self.records = {}
        self.hyst = {}
        self.now = None
        self.tokens = [0.0] * 4
        self.batch_reports = 0

    def setting(self, **values):
        self.regs.update(values)
        self.f.settings.update(values)

    def queue(self, qid, high, low, depth_metric, enable=True):
        self.hyst[qid] = [high, low, depth_metric, enable, 0]
        self.f.settings["hyst%d_high" % qid] = high & 0xFFFFFFFF
        self.f.settings["hyst%d_low" % qid] = low & 0xFFFFFFFF
        self.f.settings["hyst%d_ctl" % qid] = ((high >> 32) & 1) | ((low >> 32) & 1) << 1 | \
            int(depth_metric) << 2 | int(enable) << 3

    def index_of(self, words):
        return crc32_words(words) & (FW_RECORDS - 1)

    def reasons(self, words, latency, depth, egress, qid, enabled):
        regs = self.regs
        if not enabled or not regs["ctrl"] & 1:
            return 0
        crc = crc32_words(words)
        index, signature = crc & (FW_RECORDS - 1), crc >> 16
        latency_word = min(latency, 0xFFFFFFFF)
        lat_bucket = min(latency_word >> regs["fw_lat_shift"], 255)
        depth_bucket = min(depth >> regs["fw_depth_shift"], 255)
        now = (egress >> regs["fw_time_shift"]) & MASK30
        record = self.records.get(index)
        reasons = 0
        if record is None:
            reasons |= REASON_NEW
        elif record["signature"] != signature:
            reasons |= REASON_EVICT
        else:
            delta = regs["fw_lat_delta"]
            if delta and abs(lat_bucket - record["lat"]) >= delta:
                reasons |= REASON_LATENCY
            delta = regs["fw_depth_delta"]
            if delta and abs(depth_bucket - record["depth"]) >= delta:
                reasons |= REASON_DEPTH
            refresh = regs["fw_refresh"]
            if record["due"] or (refresh and ((now - record["time"]) & MASK30) >= refresh):
                reasons |= REASON_REFRESH
        if reasons:
            self.records[index] = {"signature": signature, "lat": lat_bucket,
                                   "depth": depth_bucket, "time": now, "due": False}
        entry = self.hyst.get(qid)
        if entry and entry[3]:
            metric = depth if entry[2] else min(latency, 1 << 32)
            if not entry[4] and metric >= entry[0]:
                entry[4] = 1
                reasons |= REASON_UP
            elif entry[4] and metric <= entry[1]:
                entry[4] = 0
                reasons |= REASON_DOWN
        return reasons

    def age(self, now_ns):
        now = (now_ns >> self.regs["fw_time_shift"]) & MASK30
        for record in self.records.values():
            if ((now - record["time"]) & MASK30) >= 1 << 29:
                record["due"] = True

    def record_of(self, packet, vlans=0):
        crc = crc32_words(flow_words(bytes(packet), vlans))
        return crc & (FW_RECORDS - 1), crc >> 16

    def write_record(self, meta, index, valid, due, signature, lat, depth, time):
        """A flow record written through the table registers before the frame."""
        value = valid << 63 | due << 62 | signature << 46 | lat << 38 | depth << 30 | time
        meta.update(record_index=index, record_lo=value & 0xFFFFFFFF, record_hi=value >> 32)
        if valid:
            self.records[index] = {"signature": signature, "lat": lat, "depth": depth,
                                   "time": time, "due": bool(due)}
        else:
            self.records.pop(index, None)

    def send(self, packet, at, latency=100, depth=0, qid=0, collector=1, enabled=True, vlans=0,
             record=None, **extra):
        """Adds one frame at egress time 'at' with an exact hop latency, and
        its expected reasons. Time only moves forward."""
        raw = bytes(packet)
        meta = dict(extra)
        if self.now is None or at != self.now:
            if self.now is not None and at < self.now:
                raise ValueError("time moves back from %d to %d" % (self.now, at))
            gained = BURST if self.now is None else (at - self.now) * TOKENS_PER_NS
            self.tokens = [min(BURST, value + gained) for value in self.tokens]
            self.batch_reports = 0
            meta["at"] = at
            self.now = at
        for name in FW_REGISTERS:
            if name in meta:
                self.regs[name] = meta[name]
        if record is not None:
            self.write_record(meta, *record)
        reasons = self.reasons(flow_words(raw, vlans), latency & MASK48, depth, at, qid,
                               enabled)
        if reasons and self.regs["ctrl"] & 2:
            self.tokens[collector] -= 1
            self.batch_reports += 1
            if self.tokens[collector] < 0:
                raise ValueError("frame %d would find no token" % len(self.f.frames))
        meta.update(ts_offset=latency, deq_depth=depth, qid=qid, expect=reasons,
                    ig_port=collector | (0 if enabled else FW_DISABLE_PORT))
        return self.f.add(Ether(raw), **meta)


def fw_packet(f, destination, kind="udp", length=200, bitmap=0xF000, **tel_args):
    """One frame of the flow to 'destination' from FW_SOURCE."""
    ether = Ether(dst="02:00:00:00:10:01", src="02:00:00:00:10:02")
    if kind == "tcp":
        packet = (ether / IP(src=FW_SOURCE, dst=destination, tos=SHIM_DSCP << 2) /
                  TCP(sport=SOURCE_PORT, dport=OTHER_PORT, flags="A") /
                  Raw(f.tel(bitmap, **tel_args)))
    elif kind == "plain":
        packet = ether / IP(src=FW_SOURCE, dst=destination) / UDP(sport=SOURCE_PORT,
                                                                   dport=OTHER_PORT)
    elif kind == "ipv6":
        packet = (ether / IPv6(src="2001:db8:%s::1" % destination.replace(".", ":"),
                               dst="2001:db8::2") /
                  UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(bitmap, **tel_args)))
    else:
        packet = (ether / IP(src=FW_SOURCE, dst=destination) /
                  UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(bitmap, **tel_args)))
    return Frames.fill(packet, length, f.rng)


def source_word():
    return struct.unpack("!I", bytes(int(x) for x in FW_SOURCE.split(".")))[0]


def index_basis():
    """Row-reduced effect of each of the low 24 destination bits on the
    record index, which is linear in them, and the combinations of bits that
    leave the index unchanged."""
    pivots = {}
    kernel = []
    for bit in range(24):
        vector, combination = crc32_words([1 << bit, 0]) & 0xFFFF, 1 << bit
        while vector:
            top = vector.bit_length() - 1
            if top not in pivots:
                pivots[top] = (vector, combination)
                break
            vector ^= pivots[top][0]
            combination ^= pivots[top][1]
        if not vector:
            kernel.append(combination)
    return pivots, kernel


def dotted(address):
    return ".".join(str(address >> shift & 0xFF) for shift in (24, 16, 8, 0))


def destination_for_index(index):
    """An IPv4 destination 10.x.y.z whose flow from FW_SOURCE has the given
    record index."""
    base = 10 << 24
    pivots, _ = index_basis()
    target = index ^ (crc32_words([base, source_word()]) & 0xFFFF)
    change = 0
    while target:
        top = target.bit_length() - 1
        if top not in pivots:
            raise ValueError("record index %d cannot be reached" % index)
        target ^= pivots[top][0]
        change ^= pivots[top][1]
    return dotted(base ^ change)


def colliding_destinations(count):
    """Destinations whose flows share one record index. A nonzero change in
    the kernel keeps the index and changes the signature, because the CRC of
    one word is one to one."""
    _, kernel = index_basis()
    if len(kernel) < 2 or count > 4:
        raise ValueError("no record index shared by %d flows" % count)
    base = (10 << 24) | (30 << 16) | 1
    changes = [0, kernel[0], kernel[1], kernel[0] ^ kernel[1]][:count]
    return [dotted(base ^ change) for change in changes]


def report_stall(f):
    """Frames of two to four beats, each raising a refresh, spread over the
    four collectors."""
    report_templates(f)
    f.settings.update(fw_refresh=1, fw_time_shift=0)
    for index in range(3000):
        destination = "10.21.0.%d" % (index % 24)
        f.add(fw_packet(f, destination, length=f.rng.randint(200, 500), bitmap=0xFFFF),
              ig_port=index % 4, qid=0, deq_depth=f.rng.getrandbits(20))


def fw_ageing(f):
    """Flows idle across the wrap of the report time, aged by the scrub walk
    while time stands in the second half of the wrap. Every record sits in
    the first flow-record words of the walk, so the test ends soon after the
    walk reaches them."""
    report_templates(f)
    watch = Watch(f)
    shift = 3
    watch.setting(fw_time_shift=shift, fw_refresh=1 << 29, fw_lat_delta=0, fw_depth_delta=0)
    unit = 1 << shift
    wrap = (1 << 30) * unit
    start = 1 << 40
    window = start + wrap // 2 + wrap // 8

    # Idle flows in words 0 and 1
    idle = [destination_for_index(index) for index in (0, 3, 4, 7)]
    for destination in idle:
        watch.send(fw_packet(f, destination), start)

    # Ages of half the wrap and one unit less in word 2 when the walk passes
    edge = [destination_for_index(index) for index in (8, 9)]
    watch.send(fw_packet(f, edge[0]), window - wrap // 2)
    watch.send(fw_packet(f, edge[1]), window - wrap // 2 + unit)
    f.settings["window_at"] = window
    f.settings["aged_first"] = len(f.frames)
    f.settings["aged_words"] = 3
    watch.age(window)

    # A flow new in the window is too young for a mark after the wrap
    late = "10.22.99.1"
    if watch.record_of(fw_packet(f, late))[0] < 4 * f.settings["aged_words"]:
        raise ValueError("flow %s falls in the aged words" % late)
    watch.send(fw_packet(f, late), window)

    # After the wrap the idle flows look young, so only the mark refreshes them
    for destination in idle + edge + [late]:
        watch.send(fw_packet(f, destination), start + wrap + 100)
    f.settings["read_records"] = len(watch.records)
    for number, index in enumerate(sorted(watch.records)):
        f.settings["record%d" % number] = index


def fw_scrub(f):
    """One-beat frames of eight flows whose records fill the first two
    flow-record words of the walk. Each flow is refreshed every few frames,
    so the records change while the walk scrubs them."""
    report_templates(f)
    f.settings.update(fw_time_shift=0, fw_refresh=96, fw_lat_delta=0, fw_depth_delta=0)
    destinations = [destination_for_index(index) for index in range(8)]
    for number in range(64):
        f.add(fw_packet(f, destinations[number % 8], length=64, bitmap=0), ig_port=1, qid=0,
              deq_depth=0)


def fw_spacing(f):
    """One-beat frames of four flows whose records share flow-record word 1,
    and four flows elsewhere, one frame each. The testbench finds the shared
    word through the model's hash and sets each frame's buckets."""
    report_templates(f)
    f.settings.update(fw_time_shift=0, fw_refresh=0, fw_lat_shift=10, fw_depth_shift=6,
                      fw_lat_delta=2, fw_depth_delta=2)
    destinations = [destination_for_index(index) for index in range(4, 8)]
    destinations += ["10.24.%d.%d" % (f.rng.randrange(256), f.rng.randrange(1, 255))
                     for _ in range(4)]
    for destination in destinations:
        f.add(fw_packet(f, destination, length=64, bitmap=0), qid=0)


def fill(f):
    """Frames that each raise a report, one flow spread over the four
    collectors, then nine-beat, two-beat and one-beat frames with the flow
    watch off, which the testbench offers in turn until the input holds them
    off."""
    report_templates(f)
    f.settings.update(fw_refresh=1, fw_time_shift=0)
    for index in range(16):
        f.add(fw_packet(f, "10.23.0.1", length=200, bitmap=0xFFFF), ig_port=index % 4, qid=0,
              deq_depth=f.rng.getrandbits(20))
    groups = (("long_first", "10.23.0.2", 1025, 1100, 0xFFFF),
              ("pair_first", "10.23.0.3", 129, 200, 0),
              ("single_first", "10.23.0.4", 64, 64, 0))
    for key, destination, shortest, longest, bitmap in groups:
        f.settings[key] = len(f.frames)
        for index in range(8):
            f.add(fw_packet(f, destination, length=f.rng.randint(shortest, longest),
                            bitmap=bitmap), ig_port=FW_DISABLE_PORT, qid=1)


def fw_reasons(f):
    """Every report reason with its edges, on frozen time so that each
    frame's egress time and hop latency are exact."""
    report_templates(f)
    watch = Watch(f)
    watch.setting(fw_lat_shift=4, fw_depth_shift=6, fw_lat_delta=3, fw_depth_delta=2,
                  fw_refresh=0, fw_time_shift=4, report_bitmap=0xA4C0)
    watch.queue(1, 1, 0, depth_metric=False)
    watch.queue(2, 1 << 32, (1 << 32) - 1, depth_metric=False)
    watch.queue(3, 1000, 500, depth_metric=True)
    watch.queue(4, 1 << 20, (1 << 20) - 1, depth_metric=True)
    watch.queue(5, 1, 0, depth_metric=False, enable=False)
    send = watch.send
    at = 1 << 40

    # New flows of every frame kind and collector
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=170, depth=640, collector=0)
    send(fw_packet(f, "10.20.0.2", "plain", 150), at, latency=170, depth=640)
    send(fw_packet(f, "10.20.0.3", "tcp", 120), at, latency=170, depth=640, collector=2)
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    send(fw_packet(f, "10.20.0.5", "ipv6", 300, bitmap=0x8C00), at, depth=640)
    send(fw_packet(f, "10.20.0.6", length=100, shim_type=2), at, collector=0, quiet=1)
    send(fw_packet(f, "10.20.0.7", length=180, bitmap=0xC000, rhc=0), at, collector=2)
    send(fw_packet(f, "10.20.0.8", length=100), at, enabled=False, quiet=1)
    send(fw_packet(f, "10.20.0.9", length=128, bitmap=0xFFFF, hop_ml=3), at, collector=3)
    send(fw_packet(f, "10.20.0.8", length=100), at, quiet=1)

    # Latency bucket edges, shift 4 and delta 3, back to back on one flow
    at += 10000
    for latency in (200, 208, 150, 159, 191, 192, 0xFFFFFFFF, 1 << 40, 252 * 16, 253 * 16 + 15,
                    250 * 16):
        send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=latency, depth=640,
             collector=0)

    # Depth bucket edges, shift 6 and delta 2
    for depth in (700, 767, 768, 600, 1 << 20, (1 << 21) - 1, 0, 127, 128):
        send(fw_packet(f, "10.20.0.2", "plain", 150), at, latency=170, depth=depth)
    send(fw_packet(f, "10.20.0.3", "tcp", 120), at, latency=400, depth=1000, collector=2)

    # A delta of zero turns its reason off, and the stored bucket stays
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=16, depth=640, collector=0,
         fw_lat_delta=0)
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=16, depth=64000, collector=0)
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=16, depth=0, collector=0,
         fw_depth_delta=0)
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=16, depth=0, collector=0,
         fw_lat_delta=3, fw_depth_delta=2)
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=16, depth=0, collector=0)

    # Shifts at their ends: 32 and more leave latency bucket 0
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=0xFFFFFFFF, depth=0,
         collector=0, fw_lat_shift=32)
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=0xFFFFFFFF, depth=0,
         collector=0)
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=0xFFFFFFFF, depth=0,
         collector=0, fw_lat_shift=31)
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=3 << 30, depth=0, collector=0,
         fw_lat_shift=29)
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=3 << 30, depth=(1 << 21) - 1,
         collector=0, fw_lat_shift=63, fw_depth_shift=31)
    at += 10000
    send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=170, depth=640, collector=0,
         fw_lat_shift=4, fw_depth_shift=6)

    # Refresh after FW_REFRESH time units of 16 ns, and across the 30-bit wrap
    at = (at + 0x2000) & ~0xFFF
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3,
         fw_refresh=100)
    at += 99 * 16
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 16
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 100 * 16 - 1
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 1
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += (1 << 30) * 16 + 50 * 16
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 60 * 16
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 2000
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3,
         fw_time_shift=0, fw_refresh=1)
    at += (1 << 29) - 1
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3,
         fw_refresh=1 << 29)
    at += 1
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 1
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3)
    at += 5000
    send(fw_packet(f, "10.20.0.4", length=64, bitmap=0), at, depth=640, collector=3,
         fw_time_shift=4, fw_refresh=0)

    # Records written with refresh_due set: a refresh for the same signature
    # even with the timeout off, an eviction for another, a new flow if invalid
    at += 10000
    now = (at >> watch.regs["fw_time_shift"]) & MASK30
    packet = fw_packet(f, "10.20.0.4", length=64, bitmap=0)
    index, signature = watch.record_of(packet)
    send(packet, at, depth=640, collector=3, record=(index, 1, 1, signature, 6, 10, now))
    send(packet, at, depth=640, collector=3)
    at += 10000
    send(packet, at, depth=640, collector=3,
         record=(index, 1, 1, signature ^ 0x8001, 6, 10, now))
    at += 10000
    send(packet, at, depth=640, collector=3, record=(index, 0, 1, signature, 6, 10, now))

    # Hysteresis at 1 ns, at 2^32 ns and on depth up to 2^20 cells
    at += 10000
    for latency in (0, 1, 1, 5, 0, 0, 1):
        send(fw_packet(f, "10.20.1.1"), at, latency=latency, qid=1)
    for latency in ((1 << 32) - 1, 1 << 32, 1 << 40, (1 << 32) - 1, MASK48, 1 << 32, 0):
        send(fw_packet(f, "10.20.1.2"), at, latency=latency, qid=2)
    for depth in (999, 1000, 501, 500, 1 << 20, 1000, 500):
        send(fw_packet(f, "10.20.1.3"), at, depth=depth, qid=3)
    for depth in ((1 << 20) - 1, 1 << 20, (1 << 21) - 1, (1 << 20) - 1, 1 << 20):
        send(fw_packet(f, "10.20.1.4"), at, depth=depth, qid=4)
    send(fw_packet(f, "10.20.1.5"), at, latency=1 << 40, qid=5)
    send(fw_packet(f, "10.20.1.1"), at, latency=0, qid=1, enabled=False)
    send(fw_packet(f, "10.20.1.1"), at, latency=0, qid=1)

    # Egress time and latency across the 2^48 wrap of the timestamps
    at = ((at >> 48) + 1 << 48) + 100
    for latency in (50, 100, 101, 5000, 1 << 33):
        send(fw_packet(f, "10.20.0.1", bitmap=0xFFFF), at, latency=latency, depth=640,
             collector=0, qid=2)
    at += 10000
    send(fw_packet(f, "10.20.0.5", "ipv6", 300, bitmap=0x8C00), at, latency=MASK48 - 5,
         depth=640)

    # Flows that share a record index with other signatures, one frame per
    # cycle, then one at a time
    first, second, third = colliding_destinations(3)
    at += 10000
    for destination in (first, second, second, first, first, second, third, first):
        send(fw_packet(f, destination, length=64, bitmap=0), at)
    at += 10000
    for destination in (first, second, first, second):
        send(fw_packet(f, destination, length=200, bitmap=0xF000), at, quiet=1)

    # Serial results: one flow every cycle, each frame depending on the last
    at += 10000
    for latency in (160, 224, 224, 176, 176, 240, 240, 160, 161, 210):
        send(fw_packet(f, "10.20.2.1", length=64, bitmap=0x2000), at, latency=latency)
    for depth in (0, 1000, 1000, 0, 0, 1000):
        send(fw_packet(f, "10.20.2.2", length=64, bitmap=0), at, depth=depth, qid=3)

    # Reports off, then the flow watch off
    at += 10000
    send(fw_packet(f, "10.20.3.1"), at, ctrl=1)
    send(fw_packet(f, "10.20.3.2", "plain", 90), at)
    at += 10000
    send(fw_packet(f, "10.20.3.1"), at, ctrl=3)
    send(fw_packet(f, "10.20.3.3"), at, ctrl=2)
    at += 10000
    send(fw_packet(f, "10.20.3.3"), at, ctrl=3)

    # Frames without a telemetry block and REPORT_BITMAP of no word
    at += 10000
    send(fw_packet(f, "10.20.3.4", "plain", 70), at, report_bitmap=0)
    send(fw_packet(f, "10.20.3.5", length=100, shim_type=3), at, collector=2)
    send(fw_packet(f, "10.20.3.6", "tcp", 300, bitmap=0x0300), at, collector=3)

    # Records and queue entries read back at the end
    f.settings["read_records"] = len(watch.records)
    for number, index in enumerate(sorted(watch.records)):
        f.settings["record%d" % number] = index


TESTS = {"smoke": smoke, "sweep": sweep, "jumbo": jumbo, "latency": latency,
         "backpressure": backpressure, "rx_errors": rx_errors, "bitmap": bitmap, "hops": hops,
         "time_wrap": time_wrap, "mtu": mtu, "parser": parser, "udp_zero": udp_zero,
         "insert_128_129": insert_128_129, "reset_mid": reset_mid, "axil": axil,
         "util_qavg": util_qavg, "stages": stages, "reports": reports,
         "reset_mid_report": reset_mid_report, "report_rate": report_rate,
         "report_rate_burst1": report_rate_burst1, "report_rate_burst2": report_rate_burst2,
         "race": race, "csum_form": csum_form,
         "fw_reasons": fw_reasons, "report_stall": report_stall, "fw_ageing": fw_ageing,
         "fw_scrub": fw_scrub, "fill": fill, "fw_spacing": fw_spacing}


TESTS.update({"late_giant": late_giant, "throughput_random": throughput_random,
              "oversize": oversize, "util_zero": util_zero})


# -----------------------------------------------------------------------------
# Every entry of the default parse graph, insertion points across the beat
# -----------------------------------------------------------------------------


def parse_paths(f):
    tel = f.tel(0xF000)
    other = Raw(b"\x00" * 28)
    inner_ip = IP(src="10.2.0.1", dst="10.2.0.2", ttl=64)
    inner_ip6 = IPv6(src="2001:db8::a", dst="2001:db8::b", hlim=64)

    # Ethernet and VLAN tags in front of IPv4, IPv6 and other types
    for vlans in (0, 1, 2):
        f.add(f.udp(160, vlans=vlans, tel=tel))
        f.add(f.udp(180, ipv6=True, vlans=vlans, tel=tel))
        f.add(Frames.fill(f.ether(vlans) / ARP(), 64, f.rng))
    qinq = (Ether(dst="02:00:00:00:00:01", type=0x88A8) / Dot1Q(vlan=200) / Dot1Q(vlan=201) /
            f.ip() / UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(tel))
    f.add(Frames.fill(qinq, 170, f.rng))

    # IPv4 and IPv6 with other protocols, and every extension header order
    f.add(Frames.fill(f.ether() / f.ip() / ICMP() / other, 90, f.rng))
    f.add(Frames.fill(f.ether() / f.ip(ipv6=True) / ICMPv6EchoRequest() / other, 110, f.rng))
    for ext in ((IPv6ExtHdrRouting,), (IPv6ExtHdrDestOpt,), (IPv6ExtHdrHopByHop,),
                (IPv6ExtHdrHopByHop, IPv6ExtHdrRouting), (IPv6ExtHdrDestOpt, IPv6ExtHdrDestOpt)):
        f.add(f.udp(200, ipv6=True, tel=tel, ext=ext))
    for ext in ((IPv6ExtHdrHopByHop,), (IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt)):
        f.add(Frames.fill(f.ether() / f.ip(ipv6=True, ext=ext) /
                          TCP(sport=SOURCE_PORT, dport=OTHER_PORT, flags="PA"), 150, f.rng))
        f.add(Frames.fill(f.ether() / f.ip(ipv6=True, ext=ext) / ICMPv6EchoRequest() / other,
                          150, f.rng))
    f.add(Frames.fill(f.ether() / f.ip(ipv6=True, ext=(IPv6ExtHdrHopByHop, IPv6ExtHdrHopByHop)) /
                      UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(tel), 200, f.rng), exclude=1)

    # Layer 4 with and without the shim
    f.add(f.udp(120, dport=OTHER_PORT))
    f.add(f.tcp(150, tel=tel))
    f.add(f.tcp(150, dscp=0))

    # Tunnels with every inner header
    def vxlan(inner):
        return (f.ether() / f.ip() / UDP(sport=TUNNEL_SOURCE_PORT, dport=VXLAN_PORT) / VXLAN(vni=42) /
                f.ether(inner=True) / inner)
    f.add(Frames.fill(vxlan(ARP()), 120, f.rng))
    for ip in (inner_ip, inner_ip6):
        f.add(Frames.fill(vxlan(ip / ICMP() if ip is inner_ip else ip / ICMPv6EchoRequest()) /
                          other, 160, f.rng))
        f.add(Frames.fill(vxlan(ip / UDP(sport=OTHER_PORT, dport=OTHER_PORT)), 160, f.rng))
        f.add(Frames.fill(vxlan(ip / TCP(sport=OTHER_PORT, dport=OTHER_PORT, flags="PA")), 160,
                          f.rng))
        dscp_ip = ip.copy()
        if ip is inner_ip:
            dscp_ip.tos = SHIM_DSCP << 2
        else:
            dscp_ip.tc = SHIM_DSCP << 2
        f.add(Frames.fill(vxlan(dscp_ip / TCP(sport=OTHER_PORT, dport=OTHER_PORT, flags="PA") /
                                Raw(tel)), 200, f.rng))
    f.add(f.geneve(250, tel, inner_ipv6=True))

    # Insertion points from byte 104 to 144 and across the beat end
    for options in range(11):
        for bitmap in (0x8000, 0xFFFF):
            packet = (f.ether() / f.ip(options=options) /
                      UDP(sport=TUNNEL_SOURCE_PORT, dport=VXLAN_PORT) / VXLAN(vni=42) /
                      f.ether(inner=True) / inner_ip / UDP(sport=OTHER_PORT, dport=SHIM_PORT) /
                      Raw(f.tel(bitmap)))
            f.add(Frames.fill(packet, 220, f.rng))
    f.add(f.udp(200, tel=f.tel(0x003F)))
    f.add(f.udp(112, tel=f.tel(0xF000)))
    f.add(f.udp(125, tel=f.tel(0x8000)))

    # Every hop word count from 0 to 12
    singles = (15, 14, 13, 12, 9, 8, 7, 6)
    for words in range(13):
        doubles = (11, 10) if words >= 11 else (11,) if words >= 9 else ()
        chosen = singles[:words - 2 * len(doubles)] + doubles
        f.add(f.udp(200, tel=f.tel(sum(1 << b for b in chosen))))

    # An extension header that runs past byte 256 is a parse error
    long_ext = IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * 200)] * 2)
    f.add(Frames.fill(f.ether() / f.ip(ipv6=True) / long_ext /
                      UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(tel), 600, f.rng), exclude=1)

    # The same parse error with a late malformed keep and a late abort, the
    # abort made by the start beat of a last good frame
    for late in ({"bad_keep_beat": 3}, {"abort_after": 3}):
        f.add(Frames.fill(f.ether() / f.ip(ipv6=True) / long_ext /
                          UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(tel), 600, f.rng),
              exclude=1, **late)
    f.add(f.udp(200, tel=tel))




# Exact-match keys of every bank and way, queue IDs that pick the ALU
# instruction, and runs of one-beat frames for the short forwarding distances
def stage_ops(f):
    for index in range(320):
        key = f.rng.randrange(14)
        if index % 40 < 12:
            length = 64
        else:
            length = f.rng.choice((f.rng.randint(64, 128), f.rng.randint(129, 300)))
        packet = (f.ether() / IP(src="10.0.0.1", dst="10.9.1.%d" % key, ttl=64) /
                  UDP(sport=SOURCE_PORT, dport=SHIM_PORT) / Raw(f.tel(0xF000)))
        f.add(Frames.fill(packet, length, f.rng), qid=f.rng.randrange(16))


TESTS.update({"parse_paths": parse_paths, "stage_ops": stage_ops})


# -----------------------------------------------------------------------------
# Every header class and word count the reduced parse program handles
# -----------------------------------------------------------------------------


def smoke_reduced(f):
    tel = f.tel(0xF000)
    other = Raw(b"\x00" * 28)

    # The telemetry block behind UDP and TCP, over IPv4 and IPv6, with
    # IPv4 and TCP options
    f.add(f.udp(150, tel=f.tel(0xF000, rhc=5)))
    f.add(f.udp(200, ipv6=True, tel=f.tel(0xFFFF, rhc=3)))
    f.add(f.tcp(120, tel=f.tel(0xC000, next_field=0x0015)))
    f.add(f.tcp(160, ipv6=True, tel=f.tel(0x8C00)))
    f.add(f.udp(220, tel=f.tel(0xFFFF), options=10))
    f.add(f.tcp(200, tel=f.tel(0xFFFF), options=True))
    f.add(f.udp(700, tel=f.tel(0xFFFF, rhc=1)))

    # Every accepting path without a telemetry block
    f.add(f.udp(100, dport=OTHER_PORT))
    f.add(f.udp(120, ipv6=True, dport=OTHER_PORT))
    f.add(f.tcp(64, dscp=0))
    f.add(f.tcp(80, ipv6=True, dscp=0))
    f.add(Frames.fill(f.ether() / f.ip() / ICMP() / other, 90, f.rng))
    f.add(Frames.fill(f.ether() / f.ip(ipv6=True) / ICMPv6EchoRequest() / other, 110, f.rng))
    f.add(Frames.fill(f.ether() / ARP(), 64, f.rng))

    # Headers the reduced program leaves out, so the shim behind them is
    # not found and the frame leaves unchanged
    f.add(f.udp(200, vlans=1, tel=tel))
    f.add(f.udp(200, ipv6=True, tel=tel, ext=(IPv6ExtHdrHopByHop,)))
    f.add(f.vxlan(250, tel))

    # Every hop word count from 0 to 12 on each carrier in turn
    singles = (15, 14, 13, 12, 9, 8, 7, 6)
    for words in range(13):
        doubles = (11, 10) if words >= 11 else (11,) if words >= 9 else ()
        chosen = singles[:words - 2 * len(doubles)] + doubles
        bitmap = sum(1 << b for b in chosen)
        carrier = words % 4
        if carrier < 2:
            f.add(f.udp(180, ipv6=carrier == 1, tel=f.tel(bitmap)))
        else:
            f.add(f.tcp(180, ipv6=carrier == 3, tel=f.tel(bitmap)))

    # Growth from 128 to 129 bytes, and frames that end inside their headers
    f.add(f.udp(125, tel=f.tel(0x8000)))
    f.add(f.udp(128, tel=f.tel(0x0000)))
    f.add(Ether(bytes(f.udp(None, ipv6=True, tel=tel))[:60]), exclude=1)
    f.add(Ether(bytes(f.tcp(None, tel=tel, options=True))[:60]), exclude=1)

    # Stacks of 4 to 6 VLAN tags for the step limit, parsed with a program
    # that takes one step for each tag
    f.settings["limit_first"] = len(f.frames)
    for tags in (4, 5, 6):
        for length in (100, 200):
            f.add(f.udp(length, vlans=tags, tel=tel))


TESTS.update({"smoke_reduced": smoke_reduced})


# -----------------------------------------------------------------------------
# Stateful ALU output past the containers
# -----------------------------------------------------------------------------


def sal_range(f):
    """Frames of one queue and one flow, each carrying the User word."""
    report_templates(f)
    f.settings.update(fw_time_shift=0, fw_refresh=0, fw_lat_delta=0, fw_depth_delta=0)
    for phase in range(2):
        f.settings["phase%d_first" % phase] = len(f.frames)
        for _ in range(12):
            f.add(fw_packet(f, "10.30.0.1", length=f.rng.choice((90, 150, 300)),
                            bitmap=0xF040), qid=3)


TESTS.update({"sal_range": sal_range})


# -----------------------------------------------------------------------------
# A header in the instance of the shim or the telemetry header
# -----------------------------------------------------------------------------


def shim_reuse(f):
    """Telemetry frames with bytes behind the telemetry header, which the
    testbench parses as one more header in the instance of the telemetry
    header and then of the shim."""
    for phase in range(2):
        f.settings["phase%d_first" % phase] = len(f.frames)
        for bitmap in (0xF000, 0xFFFF, 0x8040, 0x0000):
            f.add(f.udp(f.rng.randint(100, 300), tel=f.tel(bitmap, rhc=4)))
            f.add(f.udp(180, ipv6=True, tel=f.tel(bitmap, stack=2)))
            f.add(f.tcp(200, tel=f.tel(bitmap)))
        f.add(f.udp(200, tel=f.tel(0xF000, rhc=0)))
        f.add(f.udp(120, dport=OTHER_PORT))


TESTS.update({"shim_reuse": shim_reuse})


def shim_length(f):
    """Telemetry frames, and frames with a shim word and one other word in
    front of the telemetry block, for programs that parse the shim at 4 and
    8 bytes. In the latter the shim's next field reads as a telemetry header
    word 0 of version 1, hop_ml 1 and rhc 5, and the telemetry header word 0
    as a bitmap of one word, so a telemetry header taken 8 bytes behind the
    front shim would be processed."""
    for bitmap in (0xF000, 0xFFFF, 0x8040, 0x0000):
        f.add(f.udp(f.rng.randint(100, 300), tel=f.tel(bitmap, rhc=4)))
        f.add(f.udp(180, ipv6=True, tel=f.tel(bitmap, stack=2)))
        f.add(f.tcp(200, tel=f.tel(bitmap)))
        front = f.tel(bitmap)[:4] + f.random_bytes(4)
        f.add(f.udp(f.rng.randint(100, 300),
                    tel=front + f.tel(bitmap, rhc=6, next_field=0x0105)))
        f.add(f.tcp(220, tel=front + f.tel(bitmap, stack=1, next_field=0x0105)))
    f.add(f.udp(200, tel=f.tel(0xF000, rhc=0)))
    f.add(f.udp(120, dport=OTHER_PORT))


def shim_unknown(f):
    """The telemetry block directly behind an Ethernet header of the local
    type, so the header-path length is unknown past two beats, around the
    MTU of three ports, with IPv4 frames of the same lengths beside them."""
    f.settings.update(mtu1=200, mtu2=2000)

    def local(length, **tel_args):
        packet = f.ether()
        packet.type = LOCAL_ETHERTYPE
        return Frames.fill(packet / Raw(f.tel(**tel_args)), length, f.rng)

    for length, port in ((150, 1), (190, 1), (256, 2), (257, 2), (600, 2), (1990, 2),
                         (3000, 2), (9000, 3)):
        f.add(local(length, bitmap=0xF000), eg_port=port)
        f.add(f.udp(length, tel=f.tel(0xF000)), eg_port=port)
    f.add(local(600, bitmap=0xF000, rhc=0), eg_port=2)
    f.add(local(600, bitmap=0xF000, hop_ml=3), eg_port=2)
    f.add(local(600, bitmap=0x0000), eg_port=2)
    f.add(local(1200, bitmap=0xFFFF, stack=240), eg_port=3)
    f.add(local(120, bitmap=0xFFFF), eg_port=3)


TESTS.update({"shim_length": shim_length, "shim_unknown": shim_unknown})


# -----------------------------------------------------------------------------
# Sink mode
# -----------------------------------------------------------------------------

SINK_PORT_ALL = 0xFF
SINK_PORTS_SOME = 0x0F
SINK_ORIGINAL_DSCP = 0x0A


def sink_block(f, words, bitmap=0xF000, rhc=32, shim_type=1, version=1, next_field=0x1234,
               shim_length=None):
    """A telemetry block of 'words' words; 'shim_length' overrides the shim
    length field."""
    block = bytearray(f.tel(bitmap, rhc=rhc, stack=max(words - 3, 0), shim_type=shim_type,
                            version=version, next_field=next_field))
    block[1] = (words if shim_length is None else shim_length) & 0xFF
    return bytes(block)


def sink_carrier(f, kind, ipv6=False, inner_ipv6=False, udp_zero=False, dport=SHIM_PORT,
                 dscp=SHIM_DSCP, ecn=0, ext=()):
    """Headers up to the carrier: kind is udp, tcp, vxlan or geneve."""
    tos = (dscp << 2) | ecn
    if kind == "tcp":
        if ipv6:
            ip = IPv6(src="2001:db8::7", dst="2001:db8::%x" % f.rng.randrange(1, 65535),
                      tc=tos, hlim=64)
        else:
            ip = IP(src="10.0.0.7", dst="10.6.%d.%d" % (f.rng.randrange(256),
                                                         f.rng.randrange(1, 255)), tos=tos)
        return (f.ether() / ip / TCP(sport=SOURCE_PORT, dport=OTHER_PORT, flags="PA",
                                     seq=f.rng.getrandbits(32), ack=f.rng.getrandbits(32)))
    carrier = UDP(sport=OTHER_PORT, dport=dport)
    if udp_zero:
        carrier.chksum = 0
    if kind == "udp":
        return f.ether() / f.ip(ipv6, ext=ext) / carrier
    if kind == "vxlan":
        return (f.ether() / f.ip(ipv6, ext=ext) / UDP(sport=SOURCE_PORT, dport=VXLAN_PORT) /
                VXLAN(vni=42) / f.ether(inner=True) / f.ip(inner_ipv6) / carrier)
    option = struct.pack("!HBB", 0x0102, 0x03, 0x01) + f.random_bytes(4)
    return (f.ether() / f.ip(ipv6, ext=ext) / UDP(sport=SOURCE_PORT, dport=GENEVE_PORT) /
            GENEVE(vni=7, proto=0x6558, optionlen=2, options=option) / f.ether(inner=True) /
            f.ip(inner_ipv6) / carrier)


def sink_frame(f, kind, length, words, **args):
    """A frame as a sink receives it: the block behind the carrier, then
    payload up to 'length' bytes. Block arguments go to sink_block."""
    block_args = {k: args.pop(k) for k in ("bitmap", "rhc", "shim_type", "version",
                                           "next_field", "shim_length") if k in args}
    head = sink_carrier(f, kind, **args)
    return Frames.fill(head / Raw(sink_block(f, words, **block_args)), length, f.rng)


def sink_round_trip(f):
    """Pairs of frames: the frame a source receives, then the same frame as
    the source sends it, with a block of three words behind its carrier
    (carrier restored from the shim's next field, lengths and checksums
    computed afresh). The driver's source instruments frames without a
    tunnel, and must give the second. The testbench passes it through
    transit hops on
    the model and into the sink, which must give back the first. Port 3 has an
    MTU that stops the hops, and there every frame takes as many hops as it
    allows (hops=0)."""
    report_templates(f)
    f.settings.update(sink_ports=SINK_PORT_ALL, mtu3=1500)
    cases = [("udp", False, False, False), ("udp", True, False, False),
             ("udp", False, False, True), ("vxlan", True, False, True),
             ("tcp", False, False, False), ("tcp", True, False, False),
             ("vxlan", False, False, False), ("vxlan", False, False, True),
             ("geneve", False, False, False), ("geneve", True, True, False),
             ("geneve", True, False, True), ("vxlan", True, True, False)]
    for round_number in range(3):
        for kind, ipv6, inner_ipv6, udp_zero in cases:
            length = f.rng.choice((64, 100, 128, 200, 256, 300, 700, 1400))
            bitmap = f.rng.choice((0xFFFF, 0xF000, 0x8000, 0x0000, f.rng.getrandbits(16)))
            port = f.rng.randrange(8)
            hops = 0 if port == 3 else f.rng.randint(1, 6)
            ecn = f.rng.randrange(4)
            state = f.rng.getstate()
            if kind == "tcp":
                original = sink_carrier(f, kind, ipv6, dscp=SINK_ORIGINAL_DSCP, ecn=ecn)
                block = sink_block(f, 3, bitmap, rhc=255, next_field=SINK_ORIGINAL_DSCP)
            else:
                original = sink_carrier(f, kind, ipv6, inner_ipv6, udp_zero, dport=OTHER_PORT)
                block = sink_block(f, 3, bitmap, rhc=255, next_field=OTHER_PORT)
            original = Frames.fill(original, max(length, len(bytes(original))), f.rng)
            f.rng.setstate(state)
            if kind == "tcp":
                sent = sink_carrier(f, kind, ipv6, ecn=ecn)
            else:
                sent = sink_carrier(f, kind, ipv6, inner_ipv6, udp_zero)
            sent = Frames.fill(sent / Raw(block), max(length, len(bytes(original))) + 12, f.rng)
            f.add(original, eg_port=port, original=1)
            f.add(sent, eg_port=port, bitmap=bitmap, hops=hops, rhc=255, domain=0x0042,
                  tunnel=int(kind in ("vxlan", "geneve")))


def sink_blocks(f):
    """Blocks that end before, at and past byte 256 of the frame, in the
    tenth beat and at the last byte of the frame, behind IPv4 and IPv6
    carriers. 'end' gives the end of the block, E, as the generator placed
    it."""
    report_templates(f)
    f.settings.update(sink_ports=SINK_PORT_ALL)
    ipv4_head, ipv6_head = 42, 62
    vxlan4, vxlan6 = 92, 112
    geneve_ext = 136

    def add(kind, shim_offset, end, length, **args):
        words = (end - shim_offset) // 4
        if shim_offset + 4 * words != end:
            raise ValueError("block from %d cannot end at %d" % (shim_offset, end))
        frame = sink_frame(f, kind, length, words, bitmap=f.rng.getrandbits(16), **args)
        f.add(frame, eg_port=f.rng.randrange(8), end=end, strip=4 * words)

    for ipv6, head, tunnel in ((False, ipv4_head, vxlan4), (True, ipv6_head, vxlan6)):
        for end in (head + 12, 150 + head % 4, 254, 258, 262, 400 + head % 4):
            end = head + (end - head) // 4 * 4
            for length in (end, end + 1, end + 2 + f.rng.randrange(100), end + 300):
                add("udp", head, end, max(length, 64), ipv6=ipv6)
        add("udp", head, head + 1020, head + 1020, ipv6=ipv6)
        add("udp", head, head + 1020, 1600, ipv6=ipv6)
        add("tcp", head + 12, 256 + 2, 600, ipv6=ipv6, dscp=SHIM_DSCP)
        for length in (256, 257, 384, 1000):
            add("vxlan", tunnel, 256, length, inner_ipv6=ipv6)
        # A zero UDP checksum is legal over IPv4 only
        add("vxlan", tunnel, 256 + 4, 260, inner_ipv6=ipv6, udp_zero=not ipv6)
    ext = (IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt)
    for length in (1156, 1157, 1280, 1281, 3000):
        add("geneve", geneve_ext, geneve_ext + 1020, length, ipv6=True, ext=ext)
    add("geneve", geneve_ext, 1152 + 4, 1400, ipv6=True, ext=ext)


def sink_errors(f):
    """Sink frames that must leave unedited: a shim length of 0 to 2, a block
    past the header-path length, a block past the end of a frame whose IP
    length promises more than arrives, and a shim type or telemetry version
    that is not 1. 'expect' is 0 for no processing, 1 for a sink error and 2
    for a strip."""
    report_templates(f)
    f.settings.update(sink_ports=SINK_PORT_ALL)
    for ipv6 in (False, True):
        for length_field in (0, 1, 2):
            for length in (100, 600):
                f.add(sink_frame(f, "udp", length, 3, shim_length=length_field, ipv6=ipv6), expect=1)
        for length, words in ((100, 30), (200, 40), (400, 100), (256, 60)):
            f.add(sink_frame(f, "udp", length, 3, shim_length=words, ipv6=ipv6), expect=1)
        f.add(sink_frame(f, "udp", 300, 3, shim_type=2, ipv6=ipv6), expect=0)
        f.add(sink_frame(f, "udp", 300, 3, shim_type=0, ipv6=ipv6), expect=0)
        f.add(sink_frame(f, "udp", 300, 3, version=2, ipv6=ipv6), expect=0)
        f.add(sink_frame(f, "udp", 700, 20, version=0, ipv6=ipv6), expect=0)
        f.add(sink_frame(f, "tcp", 300, 3, version=15, ipv6=ipv6), expect=0)

        # IP length of 1,400 bytes on frames that end sooner
        for received, words in ((300, 100), (700, 200), (300, 40), (1000, 200)):
            head = 62 if ipv6 else 42
            expect = 1 if head + 4 * words > received else 2
            packet = sink_frame(f, "udp", received, words if expect == 2 else 3,
                                shim_length=words, ipv6=ipv6)
            if ipv6:
                packet[IPv6].plen = 1400 - 54
            else:
                packet[IP].len = 1400 - 14
                del packet[IP].chksum
            f.add(packet, expect=expect, exclude=1, strip=4 * words if expect == 2 else 0)


def sink_late(f):
    """Sink frames with late receive errors: giants past a lowered limit and
    malformed keep found after the second beat ('bad_keep_beat')."""
    report_templates(f)
    f.settings.update(sink_ports=SINK_PORT_ALL, giant_limit=600)
    for index in range(24):
        ipv6 = index % 2 == 1
        words = f.rng.choice((3, 15, 60, 200, 255))
        head = 62 if ipv6 else 42
        length = f.rng.randint(max(head + 4 * words, 300), 2500)
        meta = {"strip": 4 * words}
        if index % 3 == 1:
            meta["bad_keep_beat"] = f.rng.randint(2, (length - 1) // 128)
        elif index % 3 == 2:
            meta["bad_keep_beat"] = (length - 1) // 128
        if length <= 600 and "bad_keep_beat" not in meta:
            length = 601 + f.rng.randrange(400)
        if (length - 1) // 128 < 2:
            length = 384
        f.add(sink_frame(f, "udp", length, words, ipv6=ipv6, bitmap=f.rng.getrandbits(16)),
              **meta)
    f.add(sink_frame(f, "udp", 200, 10), strip=40)


SINK_MIXED_DESTINATIONS = ("10.9.0.1", "10.9.0.2", "10.9.0.3")
SINK_MIXED_PORTS = (2, 5)


def sink_mixed(f):
    """Telemetry frames to three destinations on a port in SINK_PORTS and
    one outside it. A stage sets the sink bit for the first destination,
    clears it for the second and leaves it for the third."""
    report_templates(f)
    f.settings.update(sink_ports=SINK_PORTS_SOME)
    for index in range(48):
        destination = SINK_MIXED_DESTINATIONS[index % 3]
        port = SINK_MIXED_PORTS[(index // 3) % 2]
        words = f.rng.choice((3, 3, 15, 27))
        bitmap = f.rng.choice((0xF000, 0xFFFF, 0x8000))
        packet = (f.ether() / IP(src="10.0.0.1", dst=destination) /
                  UDP(sport=SOURCE_PORT, dport=SHIM_PORT) /
                  Raw(f.tel(bitmap, rhc=8, stack=(words - 3) // bitmap_words(bitmap) *
                            bitmap_words(bitmap))))
        f.add(Frames.fill(packet, f.rng.randint(100, 700), f.rng), eg_port=port)


def sink_reset(f):
    """Long sink frames, whose outputs and exports take several beats."""
    report_templates(f)
    f.settings.update(sink_ports=SINK_PORT_ALL)
    for index in range(40):
        ipv6 = index % 2 == 1
        words = f.rng.choice((60, 150, 255))
        f.add(sink_frame(f, "udp", f.rng.randint(1200, 3000), words, ipv6=ipv6,
                         bitmap=0xFFFF), strip=4 * words)


TESTS.update({"sink_round_trip": sink_round_trip, "sink_blocks": sink_blocks,
              "sink_errors": sink_errors, "sink_late": sink_late, "sink_mixed": sink_mixed,
              "sink_reset": sink_reset})


def main():
    global FW_RECORDS
    parser_args = argparse.ArgumentParser(description=__doc__)
    parser_args.add_argument("--test", required=True, choices=sorted(TESTS))
    parser_args.add_argument("--seed", type=int, default=1)
    parser_args.add_argument("--out", required=True)
    parser_args.add_argument("--records", type=int, default=FW_RECORDS,
                             help="flow records of the build, a power of two")
    args = parser_args.parse_args()
    if args.records < 256 or args.records & (args.records - 1):
        parser_args.error("--records must be a power of two of at least 256")
    FW_RECORDS = args.records
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    frames = Frames(args.seed)
    TESTS[args.test](frames)
    frames.write(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
