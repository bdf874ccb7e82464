#!/usr/bin/env python3
# ==========================================================================
# memory_trace.py : committed memory operations from a commit log
# ==========================================================================
"""Write the memory trace of one program run on the reference simulator.

The commit log is the reference simulator's per-instruction log. Each line
names the PC and the encoding, then the registers written (x5 0x..., f12
0x..., CSRs) and the memory accesses (mem ADDRESS for a read, mem ADDRESS
DATA for a write). Only instructions inside the program's text range are
kept, and the log must leave that range through the exit ecall.

The trace opens with one image line (image ADDRESS DATA, hex) for every
aligned doubleword the program touches, holding its content before the run,
taken from the ELF file's loaded segments and zero elsewhere. It closes with
one final line of the same form per doubleword, holding its content at the
exit. Between them stands one line per committed memory instruction in
program order, with these fields separated by spaces:

  kind       load, store, fence, amo, lr or sc
  size       bytes accessed
  signed     1 when the loaded value is sign-extended
  fp         1 for an FP word load (flw), whose value is NaN-boxed
  address    virtual address, hex
  value      value written to the destination register, hex
  data       store data, AMO or SC operand, hex
  base       base register value, hex
  immediate  offset of the instruction, decimal
  register   destination, 0 to 31 integer and 32 to 63 FP, 0 if none
  pc         hex
  fence      predecessor and successor sets, one hex digit each (i o r w)
  amo        AMO function, or - for any other kind
  aq rl      ordering bits of an AMO, LR or SC
  producers  of the address and of the store data: the older trace lines
             whose loaded values reach the base and the data register,
             through any instructions between, each given as its distance
             back in trace lines, comma-separated, or - for none

Producers are followed through the source registers of every committed
instruction, and a register keeps only its youngest PRODUCERS_KEPT.
"""

import argparse
import re
import sys

COMMIT_LINE = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)(.*)$")
MASK64 = (1 << 64) - 1
ECALL = 0x00000073

AMO_FUNCTIONS = {
    0b00000: "add", 0b00001: "swap", 0b00100: "xor", 0b01100: "and", 0b01000: "or",
    0b10000: "min", 0b10100: "max", 0b11000: "minu", 0b11100: "maxu",
}
FENCE_ALL = 0xF
FENCE_READ_WRITE = 0x3
PRODUCERS_KEPT = 8
FP = 32


# --------------------------------------------------------------------------
# Decode
# --------------------------------------------------------------------------
def sign_extend(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


class Access:
    def __init__(self, kind, size, base_register=0, immediate=0, register=0,
                 data_register=None, is_signed=False, fp_word=False):
        self.kind = kind
        self.size = size
        self.base_register = base_register
        self.immediate = immediate
        self.register = register
        self.data_register = data_register
        self.is_signed = is_signed
        self.fp_word = fp_word
        self.predecessor = 0
        self.successor = 0
        self.amo = "-"
        self.aq = 0
        self.rl = 0


LOAD_SIZES = {0: (1, True), 1: (2, True), 2: (4, True), 3: (8, False),
              4: (1, False), 5: (2, False), 6: (4, False)}


def decode_full(word):
    opcode = word & 0x7F
    rd = (word >> 7) & 0x1F
    funct3 = (word >> 12) & 7
    rs1 = (word >> 15) & 0x1F
    rs2 = (word >> 20) & 0x1F
    load_offset = sign_extend(word >> 20, 12)
    store_offset = sign_extend(((word >> 25) << 5) | ((word >> 7) & 0x1F), 12)

    if opcode == 0x03 and funct3 in LOAD_SIZES:
        size, is_signed = LOAD_SIZES[funct3]
        return Access("load", size, rs1, load_offset, rd, is_signed=is_signed)
    if opcode == 0x07 and funct3 in (2, 3):
        return Access("load", 4 if funct3 == 2 else 8, rs1, load_offset, 32 + rd,
                      fp_word=funct3 == 2)
    if opcode == 0x23 and funct3 <= 3:
        return Access("store", 1 << funct3, rs1, store_offset, data_register=rs2)
    if opcode == 0x27 and funct3 in (2, 3):
        return Access("store", 4 if funct3 == 2 else 8, rs1, store_offset,
                      data_register=32 + rs2)
    if opcode == 0x0F and funct3 == 0:
        access = Access("fence", 8)
        if (word >> 28) == 0b1000:
            access.predecessor = access.successor = FENCE_READ_WRITE
        else:
            access.predecessor = (word >> 24) & 0xF
            access.successor = (word >> 20) & 0xF
        return access
    if opcode == 0x0F and funct3 == 1:
        access = Access("fence", 8)
        access.predecessor = access.successor = FENCE_ALL
        return access
    if opcode == 0x2F and funct3 in (2, 3):
        size = 4 if funct3 == 2 else 8
        function = word >> 27
        if function == 0b00010:
            access = Access("lr", size, rs1, 0, rd, is_signed=size == 4)
        elif function == 0b00011:
            access = Access("sc", size, rs1, 0, rd, data_register=rs2)
        elif function in AMO_FUNCTIONS:
            access = Access("amo", size, rs1, 0, rd, data_register=rs2, is_signed=size == 4)
            access.amo = AMO_FUNCTIONS[function]
        else:
            return None
        access.aq = (word >> 26) & 1
        access.rl = (word >> 25) & 1
        return access
    return None


def decode_compressed(word):
    quadrant = word & 3
    funct3 = (word >> 13) & 7
    if quadrant == 0:
        rs1 = 8 + ((word >> 7) & 7)
        rd = 8 + ((word >> 2) & 7)
        word_offset = (((word >> 10) & 7) << 3) | (((word >> 6) & 1) << 2) | (((word >> 5) & 1) << 6)
        double_offset = (((word >> 10) & 7) << 3) | (((word >> 5) & 3) << 6)
        table = {
            1: ("load", 8, double_offset, 32 + rd, None, False),
            2: ("load", 4, word_offset, rd, None, True),
            3: ("load", 8, double_offset, rd, None, False),
            5: ("store", 8, double_offset, 0, 32 + rd, False),
            6: ("store", 4, word_offset, 0, rd, False),
            7: ("store", 8, double_offset, 0, rd, False),
        }
        if funct3 not in table:
            return None
        kind, size, offset, register, data_register, is_signed = table[funct3]
        return Access(kind, size, rs1, offset, register, data_register, is_signed)
    if quadrant == 2:
        rd = (word >> 7) & 0x1F
        rs2 = (word >> 2) & 0x1F
        high = ((word >> 12) & 1) << 5
        load_word = high | (((word >> 4) & 7) << 2) | (((word >> 2) & 3) << 6)
        load_double = high | (((word >> 5) & 3) << 3) | (((word >> 2) & 7) << 6)
        store_word = (((word >> 9) & 0xF) << 2) | (((word >> 7) & 3) << 6)
        store_double = (((word >> 10) & 7) << 3) | (((word >> 7) & 7) << 6)
        table = {
            1: ("load", 8, load_double, 32 + rd, None, False),
            2: ("load", 4, load_word, rd, None, True),
            3: ("load", 8, load_double, rd, None, False),
            5: ("store", 8, store_double, 0, 32 + rs2, False),
            6: ("store", 4, store_word, 0, rs2, False),
            7: ("store", 8, store_double, 0, rs2, False),
        }
        if funct3 not in table:
            return None
        kind, size, offset, register, data_register, is_signed = table[funct3]
        if kind == "load" and funct3 != 1 and rd == 0:
            return None
        return Access(kind, size, 2, offset, register, data_register, is_signed)
    return None


def decode(word, length):
    return decode_full(word) if length == 4 else decode_compressed(word)


# --------------------------------------------------------------------------
# Source registers
# --------------------------------------------------------------------------
# Integer registers are 1 to 31 and FP registers 32 to 63, as in the trace
FP_FROM_INTEGER = (0x68, 0x69, 0x78, 0x79)
FP_ONE_SOURCE = (0x20, 0x21, 0x2C, 0x2D, 0x60, 0x61, 0x70, 0x71)


def sources_full(word):
    opcode = word & 0x7F
    funct3 = (word >> 12) & 7
    rs1 = (word >> 15) & 0x1F
    rs2 = (word >> 20) & 0x1F
    if opcode in (0x03, 0x07, 0x13, 0x1B, 0x67):
        return [rs1]
    if opcode in (0x23, 0x2F, 0x33, 0x3B, 0x63):
        return [rs1, rs2]
    if opcode == 0x27:
        return [rs1, FP + rs2]
    if opcode == 0x73:
        return [rs1] if funct3 in (1, 2, 3) else []
    if opcode in (0x43, 0x47, 0x4B, 0x4F):
        return [FP + rs1, FP + rs2, FP + (word >> 27)]
    if opcode == 0x53:
        funct7 = word >> 25
        if funct7 in FP_FROM_INTEGER:
            return [rs1]
        if funct7 in FP_ONE_SOURCE:
            return [FP + rs1]
        return [FP + rs1, FP + rs2]
    return []


def sources_compressed(word):
    quadrant = word & 3
    funct3 = (word >> 13) & 7
    full = (word >> 7) & 0x1F
    low = 8 + ((word >> 7) & 7)
    second = 8 + ((word >> 2) & 7)
    if quadrant == 0:
        if funct3 == 0:
            return [2]
        if funct3 in (1, 2, 3):
            return [low]
        if funct3 == 5:
            return [low, FP + second]
        return [low, second]
    if quadrant == 1:
        if funct3 in (0, 1):
            return [full]
        if funct3 == 3:
            return [2] if full == 2 else []
        if funct3 == 4:
            if (word >> 10) & 3 == 3:
                return [low, second]
            return [low]
        if funct3 in (6, 7):
            return [low]
        return []
    rs2 = (word >> 2) & 0x1F
    if funct3 == 0:
        return [full]
    if funct3 in (1, 2, 3):
        return [2]
    if funct3 == 4:
        if rs2 == 0:
            return [full]
        return [full, rs2] if (word >> 12) & 1 else [rs2]
    if funct3 == 5:
        return [2, FP + rs2]
    return [2, rs2]


def sources(word, length):
    found = sources_full(word) if length == 4 else sources_compressed(word)
    return [register for register in found if register != 0]


def youngest(indices):
    return frozenset(sorted(indices)[-PRODUCERS_KEPT:])


def producer_field(indices, index):
    if not indices:
        return "-"
    return ",".join(str(index - producer) for producer in sorted(indices, reverse=True))


# --------------------------------------------------------------------------
# Log fields
# --------------------------------------------------------------------------
def parse_effects(text):
    """Register writes and memory accesses named after the encoding."""
    writes = {}
    reads = []
    stores = []
    tokens = text.split()
    position = 0
    while position < len(tokens):
        token = tokens[position]
        if token == "mem":
            address = int(tokens[position + 1], 16)
            if position + 2 < len(tokens) and tokens[position + 2].startswith("0x"):
                stores.append((address, int(tokens[position + 2], 16)))
                position += 3
            else:
                reads.append(address)
                position += 2
            continue
        if re.fullmatch(r"[xf]\d+", token) and position + 1 < len(tokens):
            number = int(token[1:]) + (32 if token[0] == "f" else 0)
            writes[number] = int(tokens[position + 1], 16)
        position += 2
    return writes, reads, stores


# --------------------------------------------------------------------------
# Trace
# --------------------------------------------------------------------------
def trace_line(access, pc, address, value, data, base, producers=("-", "-")):
    return "%-5s %d %d %d %016x %016x %016x %016x %5d %2d %016x %x %x %-4s %d %d %s %s\n" % (
        access.kind, access.size, access.is_signed, access.fp_word, address, value & MASK64,
        data & MASK64, base & MASK64, access.immediate, access.register, pc,
        access.predecessor, access.successor, access.amo, access.aq, access.rl,
        producers[0], producers[1])


def convert(log_path, program, replay):
    text_start, text_end, words = program.text_start, program.text_end, program.words
    registers = [0] * 64
    producers = [frozenset()] * 64
    lines = []
    inside = False
    left = False
    last_pc = None
    last_word = None
    last_length = 0

    with open(log_path) as log:
        for text in log:
            fields = COMMIT_LINE.match(text)
            if not fields:
                continue
            pc = int(fields.group(1), 16)
            encoding = fields.group(2)
            word = int(encoding, 16)
            length = len(encoding) // 2
            writes, reads, stores = parse_effects(fields.group(3))
            in_program = text_start <= pc < text_end

            if in_program and left:
                sys.exit("memory_trace.py: program code ran again after the exit at %x" % pc)
            if not in_program and inside:
                left = True
            if in_program:
                inside = True
                last_pc, last_word, last_length = pc, word, length

            # Operands are read before this instruction's own writes
            access = decode(word, length) if in_program else None
            index = len(lines)
            if access is not None:
                base = registers[access.base_register]
                data = registers[access.data_register] if access.data_register is not None else 0
                fields = (producer_field(producers[access.base_register], index),
                          producer_field(producers[access.data_register], index)
                          if access.data_register is not None else "-")
                if access.kind == "fence":
                    lines.append(trace_line(access, pc, 0, 0, 0, 0))
                else:
                    addresses = reads + [address for address, _ in stores]
                    if not addresses and access.kind == "sc":
                        addresses = [base]
                    if not addresses:
                        sys.exit("memory_trace.py: no access logged at %x" % pc)
                    address = addresses[0]
                    if (base + access.immediate) & MASK64 != address:
                        sys.exit("memory_trace.py: address %x at %x is not base %x + %d"
                                 % (address, pc, base, access.immediate))
                    if access.kind == "store":
                        data = stores[0][1]
                    if access.register != 0 and access.register not in writes:
                        sys.exit("memory_trace.py: no destination write logged at %x" % pc)
                    value = writes.get(access.register, 0) if access.register != 0 else 0
                    lines.append(trace_line(access, pc, address, value, data, base, fields))
                    replay_access(replay, access, pc, address, value, stores)

            # A loaded value starts a chain, any other result carries those of its sources
            if in_program:
                carried = youngest(set().union(*(producers[source]
                                                 for source in sources(word, length))))
                for number in writes:
                    if number == 0:
                        continue
                    if (access is not None and access.kind != "fence" and
                            number == access.register):
                        producers[number] = frozenset([index])
                    else:
                        producers[number] = carried

            for number, value in writes.items():
                if number != 0:
                    registers[number] = value

    if not inside:
        sys.exit("memory_trace.py: no program instructions found in the log")
    if not left:
        sys.exit("memory_trace.py: log ends inside the program, the exit was never reached")

    # The ecall traps, so the log shows the instruction before it last
    if words.get(last_pc + last_length) != ECALL:
        sys.exit("memory_trace.py: program left at %x, not through the exit ecall" % last_pc)
    return lines


class Program:
    """Instruction words of .text and the initial memory of an ELF file."""

    def __init__(self, elf_path):
        with open(elf_path, "rb") as elf:
            self.image = elf.read()
        if self.image[:4] != b"\x7fELF" or self.image[4] != 2:
            sys.exit("memory_trace.py: %s is not a 64-bit ELF file" % elf_path)
        self.words = {}
        self.segments = []
        self.text_start = self.text_end = None
        self.read_segments()
        self.read_text()
        if self.text_start is None:
            sys.exit("memory_trace.py: %s has no .text section" % elf_path)

    def field(self, offset, size):
        return int.from_bytes(self.image[offset:offset + size], "little")

    def read_segments(self):
        header_offset = self.field(0x20, 8)
        header_size = self.field(0x36, 2)
        for index in range(self.field(0x38, 2)):
            start = header_offset + index * header_size
            if self.field(start, 4) != 1:
                continue
            offset = self.field(start + 0x08, 8)
            address = self.field(start + 0x10, 8)
            file_size = self.field(start + 0x20, 8)
            memory_size = self.field(start + 0x28, 8)
            self.segments.append((address, memory_size,
                                  self.image[offset:offset + file_size]))

    def read_text(self):
        section_offset = self.field(0x28, 8)
        section_size = self.field(0x3A, 2)
        names = self.field(section_offset + self.field(0x3E, 2) * section_size + 0x18, 8)
        for index in range(self.field(0x3C, 2)):
            start = section_offset + index * section_size
            name = names + self.field(start, 4)
            if self.image[name:self.image.index(b"\0", name)] != b".text":
                continue
            address = self.field(start + 0x10, 8)
            offset = self.field(start + 0x18, 8)
            size = self.field(start + 0x20, 8)
            for byte in range(0, size - 3, 2):
                self.words[address + byte] = self.field(offset + byte, 4)
            self.text_start, self.text_end = address, address + size

    # Memory outside the loaded file contents reads as zero
    def initial_byte(self, address):
        for start, size, contents in self.segments:
            if start <= address < start + size:
                return contents[address - start] if address - start < len(contents) else 0
        return 0


# --------------------------------------------------------------------------
# Replay
# --------------------------------------------------------------------------
# The trace is replayed on its own memory image, so a wrongly decoded size,
# extension or address fails here rather than in the testbench.
class Replay:
    def __init__(self, program):
        self.program = program
        self.memory = {}
        self.touched = set()

    def read(self, address, size):
        value = 0
        for offset in range(size):
            byte = address + offset
            self.touched.add(byte & ~7)
            if byte not in self.memory:
                self.memory[byte] = self.program.initial_byte(byte)
            value |= self.memory[byte] << (8 * offset)
        return value

    def write(self, address, size, data):
        self.read(address, size)
        for offset in range(size):
            self.memory[address + offset] = (data >> (8 * offset)) & 0xFF

    def word(self, address, initial):
        value = 0
        for offset in range(8):
            byte = address + offset
            if initial or byte not in self.memory:
                value |= self.program.initial_byte(byte) << (8 * offset)
            else:
                value |= self.memory[byte] << (8 * offset)
        return value


def extend(raw, size, is_signed, fp_word):
    if size == 8:
        return raw
    if fp_word:
        return raw | (MASK64 ^ 0xFFFFFFFF)
    if is_signed and raw >> (8 * size - 1):
        return raw | (MASK64 ^ ((1 << (8 * size)) - 1))
    return raw


def replay_access(replay, access, pc, address, value, stores):
    if access.kind in ("load", "lr", "amo"):
        raw = replay.read(address, access.size)
        if access.register != 0 and extend(raw, access.size, access.is_signed,
                                           access.fp_word) != value:
            sys.exit("memory_trace.py: %s at %x read %x, the replay holds %x"
                     % (access.kind, pc, value, raw))
    for store_address, data in stores:
        replay.write(store_address, access.size, data)


def main():
    parser = argparse.ArgumentParser(description="committed memory operations from a commit log")
    parser.add_argument("log")
    parser.add_argument("elf")
    parser.add_argument("output")
    arguments = parser.parse_args()

    program = Program(arguments.elf)
    replay = Replay(program)
    lines = convert(arguments.log, program, replay)
    words = sorted(replay.touched)
    with open(arguments.output, "w") as output:
        output.write("# image address data\n")
        output.writelines("image %016x %016x\n" % (word, replay.word(word, True)) for word in words)
        output.write("# kind size signed fp address value data base immediate register pc "
                     "fence amo aq rl producers\n")
        output.writelines(lines)
        output.write("# final address data\n")
        output.writelines("final %016x %016x\n" % (word, replay.word(word, False)) for word in words)


if __name__ == "__main__":
    main()
