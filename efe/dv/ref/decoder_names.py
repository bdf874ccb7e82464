#!/usr/bin/env python3
# ==========================================================================
# decoder_names.py : decoder fields against disassembled mnemonics
# ==========================================================================
"""Check the reference decoder's unit, op and modifier fields by mnemonic.

FIELDS holds one line per legal encoding from decoder_check --dump: bits,
unit, op, word, size, unsigned_op, double_op, rounding, ordering and branch
kind. The encodings are disassembled by the GNU disassembler, which names
each one independently of the decoder, and every name is mapped to the
fields that the micro-op format gives it. An encoding whose name is not in
the table counts as a failure.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

# Unit codes
ALU, BRANCH, MULTIPLY, DIVIDE, LOAD, STORE, ATOMIC, FLOAT, CSR, SYSTEM, FENCE = range(11)

# Kinds
CONDITIONAL, JUMP, INDIRECT, CALL, RETURN, NONE = 0, 1, 2, 3, 4, 7

# --------------------------------------------------------------------------
# Expected fields by mnemonic: unit, op, word, size, unsigned
# --------------------------------------------------------------------------
NAMES = {
    "lui": (ALU, 10, 0, 0, 0), "auipc": (ALU, 11, 0, 0, 0),
    "addi": (ALU, 0, 0, 0, 0), "slti": (ALU, 3, 0, 0, 0), "sltiu": (ALU, 4, 0, 0, 0),
    "xori": (ALU, 5, 0, 0, 0), "ori": (ALU, 8, 0, 0, 0), "andi": (ALU, 9, 0, 0, 0),
    "slli": (ALU, 2, 0, 0, 0), "srli": (ALU, 6, 0, 0, 0), "srai": (ALU, 7, 0, 0, 0),
    "add": (ALU, 0, 0, 0, 0), "sub": (ALU, 1, 0, 0, 0), "sll": (ALU, 2, 0, 0, 0),
    "slt": (ALU, 3, 0, 0, 0), "sltu": (ALU, 4, 0, 0, 0), "xor": (ALU, 5, 0, 0, 0),
    "srl": (ALU, 6, 0, 0, 0), "sra": (ALU, 7, 0, 0, 0), "or": (ALU, 8, 0, 0, 0),
    "and": (ALU, 9, 0, 0, 0),
    "addiw": (ALU, 0, 1, 0, 0), "slliw": (ALU, 2, 1, 0, 0), "srliw": (ALU, 6, 1, 0, 0),
    "sraiw": (ALU, 7, 1, 0, 0), "addw": (ALU, 0, 1, 0, 0), "subw": (ALU, 1, 1, 0, 0),
    "sllw": (ALU, 2, 1, 0, 0), "srlw": (ALU, 6, 1, 0, 0), "sraw": (ALU, 7, 1, 0, 0),
    "beq": (BRANCH, 0, 0, 0, 0), "bne": (BRANCH, 1, 0, 0, 0), "blt": (BRANCH, 4, 0, 0, 0),
    "bge": (BRANCH, 5, 0, 0, 0), "bltu": (BRANCH, 6, 0, 0, 0), "bgeu": (BRANCH, 7, 0, 0, 0),
    "jal": (BRANCH, 8, 0, 0, 0), "jalr": (BRANCH, 9, 0, 0, 0),
    "mul": (MULTIPLY, 0, 0, 0, 0), "mulh": (MULTIPLY, 1, 0, 0, 0),
    "mulhsu": (MULTIPLY, 2, 0, 0, 0), "mulhu": (MULTIPLY, 3, 0, 0, 0),
    "mulw": (MULTIPLY, 0, 1, 0, 0),
    "div": (DIVIDE, 4, 0, 0, 0), "divu": (DIVIDE, 5, 0, 0, 0), "rem": (DIVIDE, 6, 0, 0, 0),
    "remu": (DIVIDE, 7, 0, 0, 0), "divw": (DIVIDE, 4, 1, 0, 0), "divuw": (DIVIDE, 5, 1, 0, 0),
    "remw": (DIVIDE, 6, 1, 0, 0), "remuw": (DIVIDE, 7, 1, 0, 0),
    "lb": (LOAD, 0, 0, 0, 0), "lh": (LOAD, 0, 0, 1, 0), "lw": (LOAD, 0, 0, 2, 0),
    "ld": (LOAD, 0, 0, 3, 0), "lbu": (LOAD, 0, 0, 0, 1), "lhu": (LOAD, 0, 0, 1, 1),
    "lwu": (LOAD, 0, 0, 2, 1), "flw": (LOAD, 0, 0, 2, 0), "fld": (LOAD, 0, 0, 3, 0),
    "sb": (STORE, 0, 0, 0, 0), "sh": (STORE, 0, 0, 1, 0), "sw": (STORE, 0, 0, 2, 0),
    "sd": (STORE, 0, 0, 3, 0), "fsw": (STORE, 0, 0, 2, 0), "fsd": (STORE, 0, 0, 3, 0),
    "csrrw": (CSR, 1, 0, 0, 0), "csrrs": (CSR, 2, 0, 0, 0), "csrrc": (CSR, 3, 0, 0, 0),
    "csrrwi": (CSR, 5, 0, 0, 0), "csrrsi": (CSR, 6, 0, 0, 0), "csrrci": (CSR, 7, 0, 0, 0),
    "ecall": (SYSTEM, 0, 0, 0, 0), "ebreak": (SYSTEM, 1, 0, 0, 0),
    "mret": (SYSTEM, 2, 0, 0, 0), "sret": (SYSTEM, 3, 0, 0, 0), "wfi": (SYSTEM, 4, 0, 0, 0),
    "sfence.vma": (SYSTEM, 5, 0, 0, 0),
    "fence": (FENCE, 0, 0, 0, 0), "fence.tso": (FENCE, 0, 0, 0, 0),
    "pause": (FENCE, 0, 0, 0, 0), "fence.i": (FENCE, 1, 0, 0, 0),
}

ATOMIC_OPS = {"lr": 0, "sc": 1, "amoswap": 2, "amoadd": 3, "amoxor": 4, "amoand": 5,
              "amoor": 6, "amomin": 7, "amomax": 8, "amominu": 9, "amomaxu": 10}

FLOAT_OPS = {"fadd": 0, "fsub": 1, "fmul": 2, "fdiv": 3, "fsqrt": 4, "fsgnj": 5, "fsgnjn": 6,
             "fsgnjx": 7, "fmin": 8, "fmax": 9, "feq": 15, "flt": 16, "fle": 17, "fclass": 18,
             "fmadd": 19, "fmsub": 20, "fnmsub": 21, "fnmadd": 22}
FLOAT_ROUNDING = {"fadd", "fsub", "fmul", "fdiv", "fsqrt", "fmadd", "fmsub", "fnmsub", "fnmadd"}

# Compressed names and the 32-bit instruction that each expands to
COMPRESSED = {
    "addi4spn": "addi", "addi16sp": "addi", "li": "addi", "nop": "addi", "j": "jal",
    "beqz": "beq", "bnez": "bne", "jr": "jalr", "mv": "add", "lwsp": "lw", "ldsp": "ld",
    "fldsp": "fld", "swsp": "sw", "sdsp": "sd", "fsdsp": "fsd", "slli64": "slli",
    "srli64": "srli", "srai64": "srai",
}

LINE = re.compile(r"^\s*[0-9a-f]+:\s+([0-9a-f]+)\s+(\S+)\s*(.*)$")


# The disassembler names FENCE and FENCE.I only with their ignored fields
# zero, and the exact conversions to double only with rm 000, so it prints
# the other legal forms as .insn. It calls CSRRW x0, cycle, x0 unimp, which
# decodes as any CSR write because decoding leaves CSR checks to the core.
def unnamed_form(bits, mnemonic):
    if mnemonic == "unimp" and bits == 0xC0001073:
        return "csrrw"
    if mnemonic != ".insn":
        return mnemonic
    if bits & 0x707F == 0x000F:
        return "fence"
    if bits & 0x707F == 0x100F:
        return "fence.i"
    if bits & 0xFFF0007F == 0x42000053:
        return "fcvt.d.s"
    if bits & 0xFFF0007F == 0xD2000053:
        return "fcvt.d.w"
    if bits & 0xFFF0007F == 0xD2100053:
        return "fcvt.d.wu"
    return mnemonic


def link(number):
    return number in (1, 5)


# --------------------------------------------------------------------------
# Expected fields of one disassembled instruction
# --------------------------------------------------------------------------
def expected(bits, mnemonic, operands):
    """Returns (unit, op, word, size, unsigned, double, rounding, ordering, kind)"""
    mnemonic = unnamed_form(bits, mnemonic)
    compressed = mnemonic.startswith("c.")
    name = mnemonic[2:] if compressed else mnemonic
    name = COMPRESSED.get(name, name) if compressed else name
    registers = [int(number) for number in re.findall(r"\bx(\d+)\b", operands)]
    rm = (bits >> 12) & 7
    double = 0
    rounding = 0
    ordering = 0
    kind = NONE

    parts = name.split(".")
    if parts[0] in ATOMIC_OPS and len(parts) >= 2 and parts[1] in ("w", "d"):
        ordering = {"aq": 2, "rl": 1, "aqrl": 3}.get(parts[2] if len(parts) > 2 else "", 0)
        size = 2 if parts[1] == "w" else 3
        return (ATOMIC, ATOMIC_OPS[parts[0]], 0, size, 0, 0, 0, ordering, NONE)

    if parts[0] in FLOAT_OPS and len(parts) == 2 and parts[1] in ("s", "d"):
        double = int(parts[1] == "d")
        rounding = rm if parts[0] in FLOAT_ROUNDING else 0
        return (FLOAT, FLOAT_OPS[parts[0]], 0, 0, 0, double, rounding, 0, NONE)

    if parts[0] == "fcvt" and len(parts) == 3:
        result, source = parts[1], parts[2]
        integers = {"w": (2, 0), "wu": (2, 1), "l": (3, 0), "lu": (3, 1)}
        if result in ("s", "d") and source in ("s", "d"):
            return (FLOAT, 10, 0, 0, 0, int(result == "d"), rm, 0, NONE)
        if result in integers and source in ("s", "d"):
            size, unsigned = integers[result]
            return (FLOAT, 11, 0, size, unsigned, int(source == "d"), rm, 0, NONE)
        if result in ("s", "d") and source in integers:
            size, unsigned = integers[source]
            return (FLOAT, 12, 0, size, unsigned, int(result == "d"), rm, 0, NONE)

    if name in ("fmv.x.w", "fmv.x.d"):
        return (FLOAT, 13, 0, 0, 0, int(name.endswith("d")), 0, 0, NONE)
    if name in ("fmv.w.x", "fmv.d.x"):
        return (FLOAT, 14, 0, 0, 0, int(name[4] == "d"), 0, 0, NONE)

    if name not in NAMES:
        return None
    unit, op, word, size, unsigned = NAMES[name]

    if unit == BRANCH and op < 8:
        kind = CONDITIONAL
    elif name == "jal":
        destination = 0 if compressed else registers[0]
        kind = CALL if link(destination) else JUMP
    elif name == "jalr":
        if compressed:
            destination = 1 if mnemonic == "c.jalr" else 0
            source = registers[0]
        else:
            destination, source = registers[0], registers[1]
        kind = CALL if link(destination) else RETURN if link(source) else INDIRECT
    return (unit, op, word, size, unsigned, 0, 0, 0, kind)


# --------------------------------------------------------------------------
# Main
# --------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("fields")
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    arguments = parser.parse_args()

    decoded = []
    with open(arguments.fields) as fields:
        for line in fields:
            values = line.split()
            decoded.append((int(values[0], 16), tuple(int(value) for value in values[1:])))

    with tempfile.TemporaryDirectory() as folder:
        binary = os.path.join(folder, "encodings.bin")
        with open(binary, "wb") as stream:
            for bits, _ in decoded:
                length = 4 if bits & 3 == 3 else 2
                stream.write(bits.to_bytes(4, "little")[:length])
        listing = subprocess.run(
            [arguments.objdump, "-D", "-b", "binary", "-m", "riscv:rv64",
             "-M", "no-aliases,numeric", binary],
            check=True, capture_output=True, text=True).stdout

    lines = [LINE.match(line) for line in listing.splitlines()]
    lines = [match for match in lines if match]
    if len(lines) != len(decoded):
        sys.exit(f"decoder_names: {len(decoded)} encodings but {len(lines)} disassembled lines")

    mismatches = 0
    unnamed = 0
    names = set()
    for (bits, fields), match in zip(decoded, lines):
        if int(match.group(1), 16) != bits:
            sys.exit(f"decoder_names: listing out of step at {bits:08x}")
        mnemonic = match.group(2)
        names.add(mnemonic)
        expect = expected(bits, mnemonic, match.group(3))
        if expect is None:
            unnamed += 1
            if unnamed <= 10:
                print(f"  {bits:08x}: {mnemonic} {match.group(3)} has no expected fields")
            continue
        if fields != expect:
            mismatches += 1
            if mismatches <= 10:
                print(f"  {bits:08x} {mnemonic} {match.group(3)}: decoder {fields}, expected {expect}")

    status = "PASS" if mismatches == 0 and unnamed == 0 else "FAIL"
    print(f"{status} {len(decoded)} legal encodings, {len(names)} mnemonics: "
          f"{mismatches} field mismatches, {unnamed} names without expected fields")
    print(f"{int(status == 'PASS')} passed, {int(status != 'PASS')} failed")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
