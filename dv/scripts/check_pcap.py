#!/usr/bin/env python3
# =============================================================================
# check_pcap.py : tshark dissection and checksum check of captures
# =============================================================================
"""Dissects every frame of a capture with tshark, checksum validation on, and
fails on a malformed frame, a bad IPv4, UDP or TCP checksum, or any expert
error. Frames listed in the skip file (frame numbers from 1) are not checked.
Frames listed in the expect file ("N tcp", for example) must be flagged with a
bad checksum of that protocol and nothing else: tshark takes a TCP checksum of
0xFFFF for wrong where the sum gives 0x0000, though both forms are zero.
VXLAN and GENEVE are dissected on their destination ports whatever the source
port, so the inner IPv4, UDP and TCP headers are checked as well."""

import argparse
import shutil
import struct
import subprocess
import sys

FIELDS = ["frame.number", "frame.protocols", "udp.dstport", "ip.checksum.status",
          "udp.checksum.status", "tcp.checksum.status", "_ws.malformed", "_ws.expert.severity",
          "_ws.expert.message"]
CHECKSUM_BAD = "0"
SEVERITY_ERROR = 0x800000
PORTS_AS_DATA = (5555, 49998)
TUNNEL_PORTS = {4789: "vxlan", 6081: "geneve"}


def count_records(path):
    """Counts the records of a classic pcap file."""
    with open(path, "rb") as capture:
        header = capture.read(24)
        if len(header) != 24:
            raise ValueError("%s: short pcap header" % path)
        magic = struct.unpack("<I", header[:4])[0]
        if magic in (0xA1B2C3D4, 0xA1B23C4D):
            order = "<"
        elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
            order = ">"
        else:
            raise ValueError("%s: not a pcap file" % path)
        records = 0
        while True:
            record = capture.read(16)
            if not record:
                return records
            if len(record) != 16:
                raise ValueError("%s: truncated record header" % path)
            length = struct.unpack(order + "I", record[8:12])[0]
            if len(capture.read(length)) != length:
                raise ValueError("%s: truncated record" % path)
            records += 1


def main():
    args = argparse.ArgumentParser(description=__doc__)
    args.add_argument("pcap")
    args.add_argument("--skip", help="file of frame numbers to leave out")
    args.add_argument("--count", type=int, required=True, help="frames the capture must hold")
    args.add_argument("--expect-bad", help="file of frame numbers and the checksum tshark flags")
    args.add_argument("--data-port", type=int, action="append", default=[],
                      help="UDP or TCP port whose payload is dissected as data")
    options = args.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        print("FAIL check_pcap: tshark not found")
        return 2

    records = count_records(options.pcap)
    if records != options.count:
        print("FAIL check_pcap: %s holds %d frames, %d expected" % (options.pcap, records,
                                                                    options.count))
        return 1

    skipped = set()
    if options.skip:
        with open(options.skip, encoding="ascii") as skip:
            skipped = {int(line) for line in skip if line.strip()}
    expect_bad = {}
    if options.expect_bad:
        with open(options.expect_bad, encoding="ascii") as expect:
            for line in expect:
                if line.strip():
                    number, protocol = line.split()
                    expect_bad[int(number)] = "bad %s checksum" % protocol

    command = [tshark, "-n", "-r", options.pcap,
               "-o", "ip.check_checksum:TRUE",
               "-o", "udp.check_checksum:TRUE",
               "-o", "tcp.check_checksum:TRUE",
               "-T", "fields", "-E", "separator=/t", "-E", "occurrence=a",
               "-E", "aggregator=|"]
    # A Decode As rule on either port of a UDP header takes precedence over the
    # standard port of the other, so no port that the frames use as a tunnel
    # source port may be listed as data.
    for port in list(PORTS_AS_DATA) + options.data_port:
        command += ["-d", "udp.port==%d,data" % port, "-d", "tcp.port==%d,data" % port]
    for port, protocol in TUNNEL_PORTS.items():
        command += ["-d", "udp.port==%d,%s" % (port, protocol)]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        print("FAIL check_pcap: tshark exited with %d: %s" % (result.returncode,
                                                              result.stderr.strip()))
        return 1

    lines = result.stdout.splitlines()
    if len(lines) != records:
        print("FAIL check_pcap: tshark gave %d lines for %d frames" % (len(lines), records))
        return 1

    failures = 0
    for expected, line in enumerate(lines, start=1):
        columns = line.split("\t")
        if len(columns) != len(FIELDS) or columns[0] != str(expected):
            print("FAIL check_pcap: cannot parse line %d: %r" % (expected, line))
            return 1
        if expected in skipped:
            continue
        record = dict(zip(FIELDS, columns))
        problems = []
        for field in ("ip.checksum.status", "udp.checksum.status", "tcp.checksum.status"):
            if CHECKSUM_BAD in record[field].split("|"):
                problems.append("bad " + field.split(".")[0] + " checksum")
        outer_port = record["udp.dstport"].split("|")[0]
        tunnel = TUNNEL_PORTS.get(int(outer_port)) if outer_port else None
        if tunnel and ":%s:eth:" % tunnel not in record["frame.protocols"] + ":":
            problems.append("inner frame of %s not dissected" % tunnel)
        if record["_ws.malformed"]:
            problems.append("malformed")
        severities = [int(value, 0) for value in record["_ws.expert.severity"].split("|") if value]
        if any(value >= SEVERITY_ERROR for value in severities):
            problems.append("expert error: " + record["_ws.expert.message"])
        if expected in expect_bad:
            if problems == [expect_bad[expected]]:
                continue
            problems.append("expected only: " + expect_bad[expected])
        if problems:
            failures += 1
            print("FAIL check_pcap: frame %d (%s): %s" % (expected, record["frame.protocols"],
                                                          "; ".join(problems)))

    checked = records - len(skipped & set(range(1, records + 1)))
    print("check_pcap: %s: %d frames, %d checked, %d failed" % (options.pcap, records, checked,
                                                                failures))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print("FAIL check_pcap: %s" % error)
        sys.exit(1)
