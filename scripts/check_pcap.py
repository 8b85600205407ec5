#!/usr/bin/env python3
"""Decode pcap files with tshark, checksum and FCS checking on, and fail on any fault.

usage: check_pcap.py [--nonempty] [--fcs | --no-fcs] FILE.pcap [[--fcs | --no-fcs] FILE.pcap ...]

--fcs (the default) says the frames of the files that follow end with their FCS.
--nonempty fails a file that holds no frame, as make pcap-check asks.
A file FILE.pcap.bad may list frame numbers (one per line, then a reason) that
the testbench itself made faulty. Those frames are left out of the check, and
each listed frame must exist. Every other frame must decode with no malformed
report, no expert error and no bad IPv4, UDP or FCS status.
"""

import shutil
import struct
import subprocess
import sys

FIELDS = [
    "frame.number",
    "_ws.malformed",
    "_ws.expert.severity",
    "eth.fcs.status",
    "ip.checksum.status",
    "udp.checksum.status",
    "_ws.col.Protocol",
    "_ws.expert.message",
]

SEVERITY_ERROR = 0x00800000
STATUS_BAD = "0"


def count_records(path):
    with open(path, "rb") as handle:
        header = handle.read(24)
        if len(header) != 24:
            raise ValueError("short pcap header")
        magic = struct.unpack("<I", header[:4])[0]
        if magic in (0xA1B2C3D4, 0xA1B23C4D):
            order = "<"
        elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
            order = ">"
        else:
            raise ValueError("not a pcap file (magic %08x)" % magic)
        count = 0
        while True:
            record = handle.read(16)
            if not record:
                return count
            if len(record) != 16:
                raise ValueError("truncated record header after %d records" % count)
            caplen = struct.unpack(order + "IIII", record)[2]
            body = handle.read(caplen)
            if len(body) != caplen:
                raise ValueError("truncated record %d" % (count + 1))
            count += 1


def read_bad_list(path):
    listed = {}
    try:
        with open(path + ".bad") as handle:
            for line in handle:
                text = line.strip()
                if not text:
                    continue
                number, _, reason = text.partition(" ")
                listed[int(number)] = reason.strip()
    except FileNotFoundError:
        pass
    return listed


def check_file(tshark, path, with_fcs):
    problems = []
    try:
        expected = count_records(path)
    except (OSError, ValueError) as error:
        return ["%s: %s" % (path, error)], 0
    listed = read_bad_list(path)
    for number in listed:
        if number < 1 or number > expected:
            problems.append("%s: listed frame %d is not in the file" % (path, number))

    command = [
        tshark, "-n", "-r", path,
        "-o", "eth.fcs:%s" % ("Always" if with_fcs else "Never"),
        "-o", "eth.check_fcs:TRUE",
        "-o", "ip.check_checksum:TRUE",
        "-o", "udp.check_checksum:TRUE",
        "-T", "fields", "-E", "separator=\t", "-E", "occurrence=a", "-E", "aggregator=|",
    ]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        problems.append("%s: tshark exited %d: %s" % (path, result.returncode,
                                                       result.stderr.strip()))
        return problems, expected
    stderr = "\n".join(line for line in result.stderr.splitlines()
                       if line.strip() and "Running as user" not in line)
    if stderr:
        problems.append("%s: tshark reported: %s" % (path, stderr))

    seen = 0
    for line in result.stdout.splitlines():
        columns = line.split("\t")
        if len(columns) < len(FIELDS) or not columns[0].isdigit():
            problems.append("%s: unparsed tshark line: %r" % (path, line))
            continue
        seen += 1
        number = int(columns[0])
        if number in listed:
            continue
        faults = []
        if columns[1]:
            faults.append("malformed")
        for severity in filter(None, columns[2].split("|")):
            if int(severity, 0) >= SEVERITY_ERROR:
                faults.append("expert error")
                break
        for name, column in (("FCS", 3), ("IPv4 checksum", 4), ("UDP checksum", 5)):
            if STATUS_BAD in columns[column].split("|"):
                faults.append("bad " + name)
        if with_fcs and columns[3] == "":
            faults.append("FCS not checked")
        if faults:
            problems.append("%s: frame %d (%s): %s [%s]" % (
                path, number, columns[6], ", ".join(faults), columns[7]))
    if seen != expected:
        problems.append("%s: tshark decoded %d frames of %d" % (path, seen, expected))
    return problems, expected


def main(argv):
    if len(argv) < 2 or argv[1] in ("-h", "--help"):
        print(__doc__.strip())
        return 2
    tshark = shutil.which("tshark")
    if tshark is None:
        print("check_pcap: tshark not found")
        return 1
    with_fcs = True
    nonempty = False
    files = 0
    failed = False
    for argument in argv[1:]:
        if argument == "--fcs":
            with_fcs = True
            continue
        if argument == "--no-fcs":
            with_fcs = False
            continue
        if argument == "--nonempty":
            nonempty = True
            continue
        files += 1
        problems, frames = check_file(tshark, argument, with_fcs)
        if nonempty and frames == 0 and not problems:
            problems.append("%s: no frames" % argument)
        for problem in problems:
            print("check_pcap: " + problem)
        excluded = len(read_bad_list(argument))
        status = "FAIL" if problems else "ok"
        print("check_pcap: %s: %d frames, %d listed faulty, %s" % (argument, frames,
                                                                    excluded, status))
        failed = failed or bool(problems)
    if files == 0:
        print("check_pcap: no files given")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
