#!/usr/bin/env python3
"""Decode pcap files with tshark, checksum and FCS checking on, and fail on any malformed frame,
bad checksum, bad FCS or expert error. Frames are taken to end with their FCS unless --no-fcs."""
import argparse
import subprocess
import sys

BAD = ('_ws.malformed or _ws.expert.severity == "Error" or eth.fcs.status == "Bad" '
       'or ip.checksum.status == "Bad" or udp.checksum.status == "Bad"')


def check(path, with_fcs, expect_bad):
    options = ['-o', 'ip.check_checksum:TRUE', '-o', 'udp.check_checksum:TRUE']
    if with_fcs:
        options += ['-o', 'eth.check_fcs:TRUE', '-o', 'eth.fcs:Always']
    base = ['tshark', '-n', '-r', path] + options
    count = subprocess.run(base + ['-T', 'fields', '-e', 'frame.number'], capture_output=True, text=True)
    if count.returncode != 0:
        print(f'{path}: tshark failed: {count.stderr.strip()}')
        return False
    frames = len(count.stdout.split())
    bad = subprocess.run(base + ['-Y', BAD, '-T', 'fields', '-e', 'frame.number', '-e', '_ws.expert.message'],
                         capture_output=True, text=True)
    if bad.returncode != 0:
        print(f'{path}: tshark failed: {bad.stderr.strip()}')
        return False
    lines = [line for line in bad.stdout.splitlines() if line.strip()]
    for line in lines[:20]:
        print(f'{path}: frame {line}')
    if expect_bad:
        ok = len(lines) == frames and frames > 0
    else:
        ok = frames > 0 and not lines
    print(f'{path}: {frames} frames, {len(lines)} flagged, {"ok" if ok else "FAILED"}')
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('pcap', nargs='+')
    parser.add_argument('--no-fcs', action='store_true', help='frames carry no FCS')
    parser.add_argument('--expect-bad', action='store_true', help='every frame must be flagged')
    args = parser.parse_args()
    results = [check(path, not args.no_fcs, args.expect_bad) for path in args.pcap]
    return 0 if all(results) else 1


if __name__ == '__main__':
    sys.exit(main())
