#!/usr/bin/env python3
# ==========================================================================
# commit_trace.py : committed-instruction trace from a commit log
# ==========================================================================
"""Write the committed instructions of one reference run as plain traces.

The commit log is the reference simulator's per-instruction log. The run
is cut from the first instruction at the image's entry to the store that
writes the exit status to tohost, both included, which leaves out the
simulator's boot code and the spin after the exit.

TRACE gets one line per committed instruction: the PC (16 hex digits) and
the instruction bits (8 hex digits, a 16-bit instruction zero-extended).
REGISTERS gets the matching line of integer and FP register writes
(x5=VALUE f10=VALUE, hex), or - when the instruction wrote none.
"""

import argparse
import re
import sys

COMMIT_LINE = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)(.*)$")
WRITE = re.compile(r"^([xf])(\d+)$")


def image_symbols(path):
    symbols = {}
    with open(path) as image:
        for line in image:
            if not line.startswith("//"):
                continue
            fields = line[2:].split()
            if len(fields) == 2:
                symbols[fields[0]] = int(fields[1], 16)
    for name in ("entry", "tohost"):
        if name not in symbols:
            sys.exit(f"commit_trace: image {path} names no {name}")
    return symbols


def register_writes(effects):
    tokens = effects.split()
    writes = []
    position = 0
    while position < len(tokens):
        token = tokens[position]
        if token == "mem":
            position += 2
            if position < len(tokens) and tokens[position].startswith("0x"):
                position += 1
            continue
        match = WRITE.match(token)
        if match and position + 1 < len(tokens):
            writes.append(f"{match.group(1)}{match.group(2)}={int(tokens[position + 1], 16):x}")
        position += 2
    return writes


def stores_to(effects, address):
    tokens = effects.split()
    for position in range(len(tokens) - 2):
        if (tokens[position] == "mem" and int(tokens[position + 1], 16) == address
                and tokens[position + 2].startswith("0x")):
            return True
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("commits")
    parser.add_argument("image")
    parser.add_argument("trace")
    parser.add_argument("registers")
    arguments = parser.parse_args()

    symbols = image_symbols(arguments.image)
    started = False
    ended = False
    unparsed = 0
    count = 0
    with open(arguments.commits) as log, open(arguments.trace, "w") as trace, \
            open(arguments.registers, "w") as registers:
        for line in log:
            match = COMMIT_LINE.match(line)
            if not match:
                if line.startswith("core") and started:
                    unparsed += 1
                continue
            pc = int(match.group(1), 16)
            bits = int(match.group(2), 16)
            effects = match.group(3)
            if not started:
                if pc != symbols["entry"]:
                    continue
                started = True
            trace.write(f"{pc:016x} {bits:08x}\n")
            writes = register_writes(effects)
            registers.write((" ".join(writes) if writes else "-") + "\n")
            count += 1
            if stores_to(effects, symbols["tohost"]):
                ended = True
                break

    if not started:
        sys.exit("commit_trace: the log never reaches the entry")
    if not ended:
        sys.exit("commit_trace: the log never writes tohost")
    if unparsed:
        sys.exit(f"commit_trace: {unparsed} commit lines not parsed")
    print(f"commit_trace: {count} instructions")


if __name__ == "__main__":
    main()
