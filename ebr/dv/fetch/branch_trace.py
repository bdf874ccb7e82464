#!/usr/bin/env python3
# ==========================================================================
# branch_trace.py : expected committed branch trace from a commit log
# ==========================================================================
"""Write one line per committed branch: PC, taken and next PC.

The commit log is the reference simulator's per-instruction log, one line
per committed instruction with the PC as the first hex number after the
privilege level. The disassembly gives the program's own instructions, so
boot and host code in the log are skipped. Each line of the result holds
the PC (16 hex digits), 1 or 0, and the next PC (16 hex digits).
"""

import re
import sys

COMMIT_LINE = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)")
DUMP_LINE = re.compile(r"^\s*([0-9a-fA-F]+):\s+([0-9a-fA-F]{4,8})\s")
SECTION_LINE = re.compile(r"^Disassembly of section (\S+):")

# --------------------------------------------------------------------------
# Decode
# --------------------------------------------------------------------------
# Branch classes are decoded from the encoding, not the mnemonic, so pseudo
# instructions and compressed forms need no table of names.


def sign_extend(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def classify(word, length):
    """Return (kind, static target or None) for a branch, or None."""
    if length == 4:
        opcode = word & 0x7F
        if opcode == 0x63:
            offset = (((word >> 31) & 1) << 12) | (((word >> 7) & 1) << 11) \
                | (((word >> 25) & 0x3F) << 5) | (((word >> 8) & 0xF) << 1)
            return "conditional", sign_extend(offset, 13)
        if opcode == 0x6F:
            offset = (((word >> 31) & 1) << 20) | (((word >> 12) & 0xFF) << 12) \
                | (((word >> 20) & 1) << 11) | (((word >> 21) & 0x3FF) << 1)
            return "jump", sign_extend(offset, 21)
        if opcode == 0x67:
            return "indirect", None
        return None
    quadrant = word & 3
    funct3 = (word >> 13) & 7
    if quadrant == 1 and funct3 == 5:
        return "jump", None
    if quadrant == 1 and funct3 in (6, 7):
        offset = (((word >> 12) & 1) << 8) | (((word >> 5) & 3) << 6) \
            | (((word >> 2) & 1) << 5) | (((word >> 10) & 3) << 3) | (((word >> 3) & 3) << 1)
        return "conditional", sign_extend(offset, 9)
    if quadrant == 2 and funct3 == 4 and ((word >> 7) & 0x1F) != 0 and ((word >> 2) & 0x1F) == 0:
        return "indirect", None
    return None


# --------------------------------------------------------------------------
# Inputs
# --------------------------------------------------------------------------
def read_program(dump_path):
    program = {}
    section = None
    with open(dump_path) as dump:
        for line in dump:
            header = SECTION_LINE.match(line)
            if header:
                section = header.group(1)
                continue
            fields = DUMP_LINE.match(line)
            if fields and section == ".text":
                encoding = fields.group(2)
                program[int(fields.group(1), 16)] = (int(encoding, 16), len(encoding) // 2)
    return program


def read_commits(log_path, program):
    pcs = []
    with open(log_path) as log:
        for line in log:
            fields = COMMIT_LINE.match(line)
            if not fields:
                continue
            pc = int(fields.group(1), 16)
            if pc in program:
                pcs.append(pc)
            elif pcs:
                break
    return pcs


# --------------------------------------------------------------------------
# Trace
# --------------------------------------------------------------------------
def main():
    if len(sys.argv) != 4:
        sys.exit("usage: branch_trace.py COMMIT_LOG DISASSEMBLY OUTPUT")
    program = read_program(sys.argv[2])
    pcs = read_commits(sys.argv[1], program)
    if not program or not pcs:
        sys.exit("branch_trace.py: no program instructions found in the log")

    # The log must end at the exit call, or the run did not finish.
    last_word, last_length = program[pcs[-1]]
    exit_pc = pcs[-1] + last_length
    if program.get(exit_pc, (None, 0))[0] != 0x00000073:
        sys.exit("branch_trace.py: log does not end at the exit ecall")

    lines = []
    for position, pc in enumerate(pcs[:-1]):
        word, length = program[pc]
        branch = classify(word, length)
        if branch is None:
            continue
        kind, offset = branch
        next_pc = pcs[position + 1]
        if kind == "conditional":
            if (pc + offset) & (2**64 - 1) == pc + length:
                sys.exit("branch_trace.py: branch at %x targets its own fall-through" % pc)
            taken = next_pc != pc + length
        else:
            taken = True
        lines.append("%016x %d %016x\n" % (pc, taken, next_pc))

    with open(sys.argv[3], "w") as output:
        output.writelines(lines)


if __name__ == "__main__":
    main()
