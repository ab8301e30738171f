#!/usr/bin/env python3
# =============================================================================
# gen_sink_frames.py : input frames of the sink export and target tests
# =============================================================================
"""Writes the input frames of one sink export or sink target test as a pcap
file with its side file, in the format of gen_frames.py, whose headers and
flow watch script it uses."""

import argparse
import os
import struct
import sys

from scapy.all import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, PadN, Raw, TCP, UDP

import gen_frames as gen
from gen_frames import Frames

# -----------------------------------------------------------------------------
# Sink frames
# -----------------------------------------------------------------------------

# Egress port 1 is the sink port of these tests, port 0 a transit port
SINK_PORT = 1
TRANSIT_PORT = 0
SINK_PORTS = 1 << SINK_PORT
REPORT_HEADER = 58
BEAT = 128
CLONE_MAX = 1264
BLOCK_MAX_WORDS = 255

# Shim offset of each carrier
SHIM_OFFSET = {"udp4": 42, "udp6": 62, "tcp4": 54, "tcp6": 74, "udp6x": 174}


def beats_of(length):
    return (length + BEAT - 1) // BEAT


def sink_tel(f, block_words, bitmap=0xF000, carrier="udp4", **tel_args):
    """Shim, telemetry header and stack of block_words words in all. The
    next field is the carrier value the sink restores: a port that tshark
    takes as data, or DSCP 0."""
    next_field = 0 if carrier.startswith("tcp") else gen.OTHER_PORT
    return f.tel(bitmap, stack=block_words - 3, next_field=next_field,
                 rhc=f.rng.randrange(0, 256), **tel_args)


def carrier_frame(f, carrier, length, tel):
    if carrier == "udp4":
        return f.udp(length, tel=tel)
    if carrier == "udp6":
        return f.udp(length, ipv6=True, tel=tel)
    if carrier == "tcp4":
        return f.tcp(length, tel=tel)
    if carrier == "tcp6":
        return f.tcp(length, ipv6=True, tel=tel)
    # IPv6 with a 64-byte hop-by-hop and a 48-byte destination options header
    # puts the shim at byte 174, so a block of 255 words ends at byte 1,194
    ip = (IPv6(src="2001:db8::1", dst="2001:db8::%x" % f.rng.randrange(1, 65535), hlim=64) /
          IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * 60)]) /
          IPv6ExtHdrDestOpt(options=[PadN(optdata=b"\x00" * 44)]))
    packet = f.ether() / ip / UDP(sport=gen.SOURCE_PORT, dport=gen.SHIM_PORT) / Raw(tel)
    return Frames.fill(packet, length, f.rng)


def export_length(carrier, block_words, words):
    return REPORT_HEADER + 4 * words + SHIM_OFFSET[carrier] + 4 * block_words


def sink_frame(f, carrier, block_words, bitmap, length):
    end = SHIM_OFFSET[carrier] + 4 * block_words
    if end > length or end > CLONE_MAX or not 3 <= block_words <= BLOCK_MAX_WORDS:
        raise ValueError("block of %d words behind %s does not fit %d bytes" %
                         (block_words, carrier, length))
    return carrier_frame(f, carrier, length, sink_tel(f, block_words, bitmap, carrier))


def export_of_beats(f, beats, carrier, bitmap):
    """Block depth whose export takes the given beats, or None. The ends of
    the beat's range are taken first, then a point inside it."""
    words = gen.bitmap_words(bitmap)
    fixed = export_length(carrier, 0, words)
    low = max(3, -(-(BEAT * (beats - 1) + 1 - fixed) // 4))
    high = min(BLOCK_MAX_WORDS, (BEAT * beats - fixed) // 4,
               (CLONE_MAX - SHIM_OFFSET[carrier]) // 4)
    if low > high:
        return None
    return f.rng.choice((low, high, f.rng.randint(low, high)))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


def sink_exports(f):
    """Exports of one to eleven beats, each length with several carriers and
    word counts, a transit frame between them and two sink errors; then the
    scripted flow watch reasons on sink frames."""
    gen.report_templates(f)
    f.settings.update(sink_ports=SINK_PORTS)
    bitmaps = (0x0000, 0x8000, 0xF000, 0xFF00, 0xFFFF)
    for beats in range(1, 12):
        shapes = [(carrier, bitmap) for carrier in SHIM_OFFSET for bitmap in bitmaps
                  if export_of_beats(f, beats, carrier, bitmap) is not None]
        f.rng.shuffle(shapes)
        for number in range(5):
            carrier, bitmap = shapes[number % len(shapes)]
            block = export_of_beats(f, beats, carrier, bitmap)
            end = SHIM_OFFSET[carrier] + 4 * block
            length = max(60, end + f.rng.randrange(0, 200))
            f.add(sink_frame(f, carrier, block, bitmap, length), eg_port=SINK_PORT,
                  ig_port=gen.FW_DISABLE_PORT,
                  export_beats=beats_of(export_length(carrier, block, gen.bitmap_words(bitmap))))
        f.add(f.udp(f.rng.randint(100, 600), tel=f.tel(0xF000)), eg_port=TRANSIT_PORT,
              ig_port=gen.FW_DISABLE_PORT)

    # Sink errors: a shim length of 2, and a block past the IP length
    f.add(f.udp(200, tel=f.tel(0xF000, stack=-1)), eg_port=SINK_PORT,
          ig_port=gen.FW_DISABLE_PORT, sink_error=1)
    f.add(f.udp(200, tel=f.tel(0xF000, stack=60)[:150]), eg_port=SINK_PORT,
          ig_port=gen.FW_DISABLE_PORT, sink_error=1)
    f.settings["scripted_first"] = len(f.frames)
    sink_reasons(f)


def sink_reasons(f):
    """Every flow watch reason on a sink frame, alone and several together,
    on frozen time."""
    watch = gen.Watch(f)
    watch.setting(fw_lat_shift=4, fw_depth_shift=6, fw_lat_delta=3, fw_depth_delta=2,
                  fw_refresh=0, fw_time_shift=4)
    watch.queue(1, 1000, 500, depth_metric=False)
    watch.queue(2, 5000, 100, depth_metric=True)
    at = 1 << 40

    def send(destination, at, stack=4, **args):
        end = SHIM_OFFSET["udp4"] + 4 * (stack + 3)
        packet = gen.fw_packet(f, destination, length=end + f.rng.randint(0, 200),
                               bitmap=0xF000, stack=stack, next_field=gen.OTHER_PORT)
        index = watch.send(packet, at, eg_port=SINK_PORT, **args)
        f.meta[index]["expect"] |= 0x80
        return index

    # New flows, one per collector
    for collector in range(4):
        send("10.22.0.%d" % collector, at, latency=170, depth=640, collector=collector)

    # Latency, depth, and both
    at += 10000
    send("10.22.0.0", at, latency=170 + 16 * 4, depth=640, collector=0)
    send("10.22.0.1", at, latency=170, depth=640 + 64 * 3, collector=1, stack=40)
    send("10.22.0.2", at, latency=170 + 16 * 5, depth=640 + 64 * 4, collector=2)

    # Eviction
    first, second = gen.colliding_destinations(2)
    send(first, at, latency=100, collector=3)
    send(second, at, latency=100, collector=3)

    # Refresh, then refresh with latency, depth and an upward crossing
    at += 10000
    send("10.22.0.3", at, latency=170, depth=640, collector=3, fw_refresh=1)
    at += 10000
    send("10.22.0.0", at, latency=2000, depth=640 + 64 * 6, qid=1, collector=0)

    # Downward crossing of the latency entry, and both crossings of the depth
    # entry with a new flow
    at += 10000
    send("10.22.0.0", at, latency=300, depth=640 + 64 * 6, qid=1, collector=0, fw_refresh=0)
    send("10.22.0.5", at, latency=170, depth=6000, qid=2, collector=1)
    send("10.22.0.6", at, latency=170, depth=50, qid=2, collector=2, stack=100)


def sink_report_rate(f):
    """Sixteen flows of sink frames whose exports take one, two, three and
    six beats. Every frame is a sink frame."""
    gen.report_templates(f)
    f.settings.update(sink_ports=0xFF, fw_refresh=0, repeat=100000)
    shapes = (("udp4", 3, 0x8000, 0), ("udp4", 20, 0xF000, 60), ("udp6", 60, 0x8000, 20),
              ("tcp4", 140, 0xF000, 40))
    for index in range(16):
        carrier, block, bitmap, extra = shapes[index % 4]
        end = SHIM_OFFSET[carrier] + 4 * block
        packet = sink_frame(f, carrier, block, bitmap, max(64, end + f.rng.randint(0, extra)))
        f.add(packet, qid=2 * (index % 2),
              export_beats=beats_of(export_length(carrier, block, gen.bitmap_words(bitmap))))


def sink_report_stall(f):
    """Sink frames of two to five beats, each raising a refresh as well, over
    the four collectors. Every frame is at least a beat longer than its
    export, so with the report port ready no export waits for the port."""
    gen.report_templates(f)
    f.settings.update(fw_refresh=1, fw_time_shift=0, sink_ports=SINK_PORTS)
    for index in range(3000):
        block = f.rng.randint(3, 40)
        end = SHIM_OFFSET["udp4"] + 4 * block
        length = export_length("udp4", block, 12) + BEAT + f.rng.randint(0, 150)
        destination = "10.23.0.%d" % (index % 24)
        packet = gen.fw_packet(f, destination, length=length, bitmap=0xFFFF,
                               stack=block - 3, next_field=gen.OTHER_PORT)
        assert end <= length
        f.add(packet, ig_port=index % 4, eg_port=SINK_PORT, qid=0,
              deq_depth=f.rng.getrandbits(20))


def sink_sweep(f):
    """60 to 300 bytes, byte by byte, each with the deepest block that fits
    the received frame."""
    gen.report_templates(f)
    f.settings.update(sink_ports=0xFF)
    for length in range(60, 301):
        carrier = "udp6" if length >= 74 and length % 2 == 0 else "udp4"
        block = min(BLOCK_MAX_WORDS, (length - SHIM_OFFSET[carrier]) // 4)
        f.add(sink_frame(f, carrier, block, 0xFFFF, length))


def sink_latency(f):
    """Frames of 64 to 1,500 bytes with blocks ending in the first beat, at,
    before and past byte 256, and in the tenth beat."""
    gen.report_templates(f)
    f.settings.update(sink_ports=SINK_PORTS)
    shapes = [("udp4", 64, 3), ("udp4", 100, 10), ("udp4", 128, 21), ("udp4", 129, 21),
              ("udp4", 200, 30), ("udp4", 256, 53), ("udp4", 600, 53), ("udp4", 600, 54),
              ("udp6", 600, 48), ("udp4", 1500, 200), ("tcp4", 1500, 255), ("tcp6", 300, 40),
              ("udp6x", 1300, 255), ("udp6x", 1194, 255), ("udp4", 1500, 3)]
    for carrier, length, block in shapes:
        f.add(sink_frame(f, carrier, block, 0xFFFF, length), eg_port=SINK_PORT)


TESTS = {"sink_exports": sink_exports, "sink_report_rate": sink_report_rate,
         "sink_report_stall": sink_report_stall, "sink_sweep": sink_sweep,
         "sink_latency": sink_latency}


def main():
    parser_args = argparse.ArgumentParser(description=__doc__)
    parser_args.add_argument("--test", required=True, choices=sorted(TESTS))
    parser_args.add_argument("--seed", type=int, default=1)
    parser_args.add_argument("--out", required=True)
    parser_args.add_argument("--records", type=int, default=gen.FW_RECORDS,
                             help="flow records of the build, a power of two")
    args = parser_args.parse_args()
    if args.records < 256 or args.records & (args.records - 1):
        parser_args.error("--records must be a power of two of at least 256")
    gen.FW_RECORDS = args.records
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    frames = Frames(args.seed)
    TESTS[args.test](frames)
    frames.write(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
