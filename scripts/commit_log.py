#!/usr/bin/env python3
# ============================================================================
# commit_log.py : emulator instruction log to commit log
# ============================================================================
"""Convert the emulator's per-instruction log into the testbench commit log.

The input is the log of the RISC-V user-mode emulator run with one
instruction per translation block and the flags in_asm, cpu, fpu and nochain.
Every executed instruction then prints the register state before it runs, so
the value an instruction writes is read from the state before the next one.
Load and store addresses, sizes and store data are decoded from the
instruction word and the state before it.

Each output line holds ten hexadecimal fields:

    pc insn next_pc rd_file rd_index rd_value mem addr size data

rd_file is 0 (no write), 1 (x) or 2 (f). mem is 0 (none), 1 (load), 2 (store)
or 3 (load into x0, data unknown). For a load, data is the raw memory value
(size bytes, zero-extended); for a store it is the stored value.
"""

import argparse
import re
import sys

MASK64 = (1 << 64) - 1

RD_NONE, RD_X, RD_F = 0, 1, 2
MEM_NONE, MEM_LOAD, MEM_STORE, MEM_LOAD_BLIND = 0, 1, 2, 3

EXIT_SYSCALL = 93
ECALL = 0x00000073

# ============================================================================
# Log parsing
# ============================================================================

TRANSLATED = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{8})\s")
STATE_PC = re.compile(r"^\s*pc\s+([0-9a-f]+)\s*$")
REGISTER = re.compile(r"\b([xf])(\d+)/\w+\s+([0-9a-f]+)")


class State:
    __slots__ = ("pc", "x", "f")

    def __init__(self, pc):
        self.pc = pc
        self.x = [0] * 32
        self.f = [0] * 32


def read_log(path):
    words = {}
    states = []
    current = None
    with open(path, "r", encoding="ascii", errors="replace") as log:
        for line in log:
            match = TRANSLATED.match(line)
            if match:
                words[int(match.group(1), 16)] = int(match.group(2), 16)
                continue
            match = STATE_PC.match(line)
            if match:
                current = State(int(match.group(1), 16))
                states.append(current)
                continue
            if current is None:
                continue
            for file_name, index, value in REGISTER.findall(line):
                registers = current.x if file_name == "x" else current.f
                registers[int(index)] = int(value, 16)
    return words, states


# ============================================================================
# Decoding
# ============================================================================

def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def immediate_i(insn):
    return sign_extend(insn >> 20, 12)


def immediate_s(insn):
    return sign_extend(((insn >> 25) << 5) | ((insn >> 7) & 0x1F), 12)


LOAD_SIZES = {0: 1, 1: 2, 2: 4, 3: 8, 4: 1, 5: 2, 6: 4}
STORE_SIZES = {0: 1, 1: 2, 2: 4, 3: 8}
FP_SIZES = {2: 4, 3: 8}

X_WRITERS = {0x37, 0x17, 0x6F, 0x67, 0x03, 0x13, 0x1B, 0x33, 0x3B}
F_WRITERS = {0x07, 0x43, 0x47, 0x4B, 0x4F}
# OP-FP groups (funct5) whose result goes to an x register
FP_TO_X = {0x14, 0x18, 0x1C}


def destination(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    if opcode in X_WRITERS:
        return RD_X
    if opcode == 0x73:
        return RD_X if funct3 != 0 else RD_NONE
    if opcode in F_WRITERS:
        return RD_F
    if opcode == 0x53:
        return RD_X if (insn >> 27) in FP_TO_X else RD_F
    return RD_NONE


class ConversionError(Exception):
    pass


def convert(words, states):
    lines = []
    for number, before in enumerate(states):
        pc = before.pc
        if pc not in words:
            raise ConversionError(f"no instruction word for pc {pc:#x}")
        insn = words[pc]
        if insn & 3 != 3:
            raise ConversionError(f"compressed instruction at pc {pc:#x}")
        after = states[number + 1] if number + 1 < len(states) else None

        opcode = insn & 0x7F
        rd = (insn >> 7) & 0x1F
        funct3 = (insn >> 12) & 7
        rs1 = (insn >> 15) & 0x1F
        rs2 = (insn >> 20) & 0x1F

        if opcode == 0x2F:
            raise ConversionError(f"atomic memory operation at pc {pc:#x}")

        # Last instruction must be the exit call
        if after is None:
            if insn != ECALL or before.x[17] != EXIT_SYSCALL:
                raise ConversionError(f"log ends at pc {pc:#x} without the exit call")
            next_pc = (pc + 4) & MASK64
        else:
            next_pc = after.pc

        # Register write
        rd_file = destination(insn)
        rd_value = 0
        if rd_file == RD_X and rd == 0:
            rd_file = RD_NONE
        if rd_file != RD_NONE:
            if after is None:
                raise ConversionError(f"register write of the last instruction at pc {pc:#x}")
            rd_value = (after.x if rd_file == RD_X else after.f)[rd]
        rd_index = rd if rd_file != RD_NONE else 0

        # Memory access
        mem, address, size, data = MEM_NONE, 0, 0, 0
        if opcode in (0x03, 0x07):
            sizes = LOAD_SIZES if opcode == 0x03 else FP_SIZES
            if funct3 not in sizes:
                raise ConversionError(f"unknown load at pc {pc:#x}")
            size = sizes[funct3]
            address = (before.x[rs1] + immediate_i(insn)) & MASK64
            if rd_file == RD_NONE:
                mem = MEM_LOAD_BLIND
            else:
                mem = MEM_LOAD
                data = rd_value & ((1 << (8 * size)) - 1)
        elif opcode in (0x23, 0x27):
            sizes = STORE_SIZES if opcode == 0x23 else FP_SIZES
            if funct3 not in sizes:
                raise ConversionError(f"unknown store at pc {pc:#x}")
            size = sizes[funct3]
            address = (before.x[rs1] + immediate_s(insn)) & MASK64
            source = before.x if opcode == 0x23 else before.f
            mem = MEM_STORE
            data = source[rs2] & ((1 << (8 * size)) - 1)
        if mem != MEM_NONE:
            if address % size:
                raise ConversionError(f"misaligned access to {address:#x} at pc {pc:#x}")
            if address >> 40:
                raise ConversionError(f"access to {address:#x} above 40 bits at pc {pc:#x}")

        lines.append(
            f"{pc:016x} {insn:08x} {next_pc:016x} {rd_file:x} {rd_index:02x} "
            f"{rd_value:016x} {mem:x} {address:010x} {size:x} {data:016x}\n"
        )
    return lines


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", help="emulator log")
    parser.add_argument("-o", "--output", required=True, help="commit log to write")
    parser.add_argument("-n", "--name", default="", help="program name for the header")
    arguments = parser.parse_args()

    words, states = read_log(arguments.log)
    if not states:
        print(f"{arguments.log}: no register state found", file=sys.stderr)
        return 1
    try:
        lines = convert(words, states)
    except ConversionError as error:
        print(f"{arguments.log}: {error}", file=sys.stderr)
        return 1

    with open(arguments.output, "w", encoding="ascii") as output:
        output.write(f"# commit log {arguments.name}: {len(lines)} instructions\n")
        output.write("# pc insn next_pc rd_file rd_index rd_value mem addr size data\n")
        output.writelines(lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
