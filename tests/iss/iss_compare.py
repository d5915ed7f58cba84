#!/usr/bin/env python3
"""Compares the RETIRE records of a clean XLEN = 64 run with the commit sequence of an ISS.

The ISS is QEMU's user-mode qemu-riscv64 on a bare RV64I CPU, run with one instruction per
translation block, no block chaining and the in_asm and cpu logs: before every instruction
it executes the log holds a CPU-state block (pc and x0..x31), and the first translation of
each pc holds its instruction word. Rules, each a failure when broken:

1. Commit k of the ISS is the instruction at pc_k (the pc of state block k) with the word
   the in_asm log gives for that pc; its register write flag is 1 when the instruction is
   of a class that writes rd (LUI, AUIPC, JAL, JALR, LOAD, OP-IMM, OP, OP-IMM-32, OP-32)
   and rd (bits 11:7) is not x0; its write data is rd in state block k + 1, else zero (as
   WB DATA is zero without a write). Any other major opcode than those, BRANCH, STORE,
   MISC-MEM and SYSTEM is outside RV64I and fails.
2. Between state blocks k and k + 1 no register but that rd may change.
3. Start: the entry stub of the ISS link runs before the program's entry point (e_entry of
   the core model's ELF); commits before the first one at that pc are the stub's and are
   left out (their count is printed). The log must reach the entry point.
4. End: both sequences end at the first ECALL (0x00000073), which is compared like any
   other record; a RETIRE record after it, or an ISS state block after it, fails. The ISS
   must exit with status 0, the program's own checks having passed.
5. The two sequences must have the same length and be equal record by record in pc, instr,
   write flag, rd and write data. A missing file, an unparsable line or an empty sequence
   fails.
"""

import argparse
import re
import struct
import sys

ECALL = 0x00000073
WRITES_RD = {0x37, 0x17, 0x6F, 0x67, 0x03, 0x13, 0x33, 0x1B, 0x3B}
NO_RD = {0x63, 0x23, 0x0F, 0x73}

DUT_LINE = re.compile(
    r"^RETIRE pc=([0-9a-f]{16}) instr=([0-9a-f]{8}) wb=([01]) rd=(\d+) data=([0-9a-f]{16})$")
ASM_LINE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s+\S")
PC_LINE = re.compile(r"^ pc\s+([0-9a-f]{16})$")
REG_PAIR = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{16})")
REG_LINE = re.compile(r"^( x\d+/\w+\s+[0-9a-f]{16})+$")


class CompareError(Exception):
    pass


def elf_entry(path):
    with open(path, "rb") as handle:
        header = handle.read(64)
    if len(header) < 32 or header[:4] != b"\x7fELF" or header[4] != 2 or header[5] != 1:
        raise CompareError("%s is not a little-endian ELF64 file" % path)
    return struct.unpack_from("<Q", header, 24)[0]


def read_iss_log(path):
    """Returns the list of (pc, registers) state blocks and the pc -> instruction word map."""
    words = {}
    states = []
    current = None
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines, 1):
        if line in ("", "----------------") or line.startswith("IN:"):
            continue
        match = ASM_LINE.match(line)
        if match:
            pc, word = int(match.group(1), 16), match.group(2)
            if len(word) != 8:
                raise CompareError("log line %d: a %d-bit instruction at %x is not RV64I" %
                                   (number, 4 * len(word), pc))
            if words.setdefault(pc, int(word, 16)) != int(word, 16):
                raise CompareError("log line %d: two instruction words at pc %x" % (number, pc))
            continue
        match = PC_LINE.match(line)
        if match:
            current = (int(match.group(1), 16), {})
            states.append(current)
            continue
        if REG_LINE.match(line) and current is not None:
            for reg, value in REG_PAIR.findall(line):
                if int(reg) in current[1]:
                    raise CompareError("log line %d: x%s twice in one state block" % (number, reg))
                current[1][int(reg)] = int(value, 16)
            continue
        raise CompareError("log line %d is not understood: %r" % (number, line))
    for pc, regs in states:
        if sorted(regs) != list(range(32)):
            raise CompareError("the state block at pc %x does not hold x0..x31" % pc)
    return states, words


def iss_commits(states, words, entry):
    """Applies rules 1 to 4 to the state blocks; returns the commits and the stub's count."""
    start = next((k for k, (pc, _) in enumerate(states) if pc == entry), None)
    if start is None:
        raise CompareError("the ISS never reached the entry point %x" % entry)
    commits = []
    for k in range(start, len(states)):
        pc, regs = states[k]
        if pc not in words:
            raise CompareError("no instruction word in the log for pc %x" % pc)
        instr = words[pc]
        opcode, rd = instr & 0x7F, (instr >> 7) & 0x1F
        if opcode not in WRITES_RD and opcode not in NO_RD:
            raise CompareError("instruction %08x at pc %x is outside RV64I" % (instr, pc))
        if instr == ECALL:
            if k + 1 != len(states):
                raise CompareError("the ISS ran on after the ECALL at pc %x" % pc)
            commits.append((pc, instr, 0, rd, 0))
            return commits, start
        if k + 1 == len(states):
            raise CompareError("the ISS log ends at pc %x before an ECALL" % pc)
        after = states[k + 1][1]
        write = opcode in WRITES_RD and rd != 0
        changed = [reg for reg in range(32) if after[reg] != regs[reg] and not (write and reg == rd)]
        if changed:
            raise CompareError("instruction %08x at pc %x changed x%s, not its rd" %
                               (instr, pc, ", x".join(str(reg) for reg in changed)))
        commits.append((pc, instr, int(write), rd, after[rd] if write else 0))
    raise CompareError("the ISS log holds no ECALL")


def read_dut_log(path):
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle.read().splitlines(), 1):
            match = DUT_LINE.match(line)
            if not match:
                raise CompareError("retire log line %d is not understood: %r" % (number, line))
            records.append((int(match.group(1), 16), int(match.group(2), 16), int(match.group(3)),
                            int(match.group(4)), int(match.group(5), 16)))
    ends = [k for k, record in enumerate(records) if record[1] == ECALL]
    if ends and ends[0] + 1 != len(records):
        raise CompareError("%d RETIRE records after the ECALL" % (len(records) - ends[0] - 1))
    return records


def show(record):
    return "pc %016x instr %08x wb %d rd %2d data %016x" % record


def compare(args):
    status = open(args.iss_status).read().split()
    if len(status) != 2 or status[0] != "exit" or not status[1].isdigit():
        raise CompareError("ISS status %r: the ISS did not run" % " ".join(status))
    if int(status[1]) != 0:
        raise CompareError("the ISS exited with status %s (a program check failed, a trap or "
                           "a time-out)" % status[1])
    states, words = read_iss_log(args.iss_log)
    iss, stub = iss_commits(states, words, elf_entry(args.elf))
    dut = read_dut_log(args.dut_log)
    print("ISS: %d commits (%d entry-stub instructions left out); DUT: %d RETIRE records" %
          (len(iss), stub, len(dut)))
    if not dut:
        raise CompareError("the DUT wrote no RETIRE record")
    for k, (want, got) in enumerate(zip(iss, dut)):
        if want != got:
            for back in range(max(0, k - 3), k):
                print("  same   %5d %s" % (back, show(iss[back])))
            print("  ISS    %5d %s" % (k, show(want)))
            print("  DUT    %5d %s" % (k, show(got)))
            raise CompareError("record %d differs" % k)
    if len(iss) != len(dut):
        raise CompareError("the ISS has %d commits, the DUT %d RETIRE records" % (len(iss), len(dut)))
    print("equal: %d records" % len(dut))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--elf", required=True, help="the core model's ELF (its entry point)")
    parser.add_argument("--iss-log", required=True, help="QEMU's in_asm,cpu log")
    parser.add_argument("--iss-status", required=True, help="file holding 'exit N' of the ISS run")
    parser.add_argument("--dut-log", required=True, help="the testbench's +retire_log file")
    args = parser.parse_args()
    try:
        compare(args)
    except (CompareError, OSError, ValueError) as error:
        print("ISS COMPARE FAIL: %s" % error)
        return 1
    print("ISS COMPARE PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
