#!/usr/bin/env python3
"""Write port-only module declarations of memory macros from their Liberty files."""
import re
import sys


def stub(path):
    text = open(path).read()
    cell = re.search(r'^\s*cell\s*\(\s*"?(\w+)"?\s*\)', text, re.M).group(1)
    widths = {}
    for match in re.finditer(r'type\s*\(\s*"?(\w+)"?\s*\)\s*\{(.*?)\}', text, re.S):
        width = re.search(r'bit_width\s*:\s*(\d+)', match.group(2))
        if width:
            widths[match.group(1)] = int(width.group(1))
    ports = []
    for match in re.finditer(r'^\s*(pin|bus)\s*\(\s*"?(\w+)"?\s*\)\s*\{', text, re.M):
        kind, name = match.groups()
        body = text[match.end():match.end() + 400]
        direction = re.search(r'direction\s*:\s*"?(\w+)"?', body).group(1)
        width = 1
        if kind == 'bus':
            width = widths[re.search(r'bus_type\s*:\s*"?(\w+)"?', body).group(1)]
        rng = f'[{width - 1}:0] ' if kind == 'bus' else ''
        ports.append(f'  {direction} logic {rng}{name}')
    return f'module {cell} (\n' + ',\n'.join(ports) + '\n);\nendmodule\n'


if __name__ == '__main__':
    out = open(sys.argv[1], 'w')
    for lib in sys.argv[2:]:
        out.write(stub(lib) + '\n')
