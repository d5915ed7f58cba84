#!/usr/bin/env python3
"""Seeded random RV32I/RV64I program generator: writes random_SEED.S into the folder given.
Each program runs random base-integer code (loads and stores into a data area, forward and
bounded backward branches, calls) and then checks its registers and data area against values
this script gets by executing the program itself at XLEN 32 and 64; a0 = 0 on pass."""

import argparse
import os
import random
import sys

DATA_BYTES = 256
POOL = [2, 3, 4, 5, 6, 7, 11, 12, 13, 14, 15]   # x1..x15 only, so NREGS = 16 decodes every one
LINK = 1          # x1 holds return addresses
BASE = 8          # x8 points at the data area and is never written by the body
COUNTER = 9       # x9 counts loop iterations and is never written by the body
SCRATCH = 10      # x10 (a0) is the checks' scratch and the result
STEP_LIMIT = 100000

R_OPS = ["add", "sub", "sll", "srl", "sra", "slt", "sltu", "xor", "or", "and"]
I_OPS = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_OPS = ["slli", "srli", "srai"]
BRANCH_OPS = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
LOADS = {"lb": (1, True), "lh": (2, True), "lw": (4, True), "lbu": (1, False), "lhu": (2, False)}
STORES = {"sb": 1, "sh": 2, "sw": 4}
LOADS_64 = {"ld": (8, True), "lwu": (4, False)}
STORES_64 = {"sd": 8}
R_OPS_64 = ["addw", "subw", "sllw", "srlw", "sraw"]
SHIFT_OPS_64 = ["slliw", "srliw", "sraiw"]


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Generator:
    """Builds one program as a list of items: ('label', name) or (mnemonic, operands, rv64_only)."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.items = []
        self.functions = []
        self.label_count = 0
        self.recent = []
        self.rv64_only = False

    def label(self):
        self.label_count += 1
        return "rnd_l%d" % self.label_count

    def emit(self, mnemonic, *operands):
        self.items.append((mnemonic, operands, self.rv64_only))

    def place(self, name):
        self.items.append(("label", (name,), self.rv64_only))

    def dest(self):
        if self.rng.random() < 0.05:
            return 0
        reg = self.rng.choice(POOL)
        self.recent = ([reg] + self.recent)[:3]
        return reg

    def source(self):
        """Prefers recently written registers so that hazards are common."""
        roll = self.rng.random()
        if roll < 0.05:
            return 0
        if roll < 0.5 and self.recent:
            return self.rng.choice(self.recent)
        return self.rng.choice(POOL)

    def offset(self, size):
        return self.rng.randrange(0, DATA_BYTES - size + 1, size)

    def straight_instruction(self):
        rng = self.rng
        roll = rng.random()
        if self.rv64_only:
            pick = rng.random()
            if pick < 0.3:
                self.emit(rng.choice(R_OPS_64), self.dest(), self.source(), self.source())
            elif pick < 0.45:
                self.emit("addiw", self.dest(), self.source(), rng.randint(-2048, 2047))
            elif pick < 0.6:
                self.emit(rng.choice(SHIFT_OPS_64), self.dest(), self.source(), rng.randint(0, 31))
            elif pick < 0.7:
                self.emit(rng.choice(SHIFT_OPS), self.dest(), self.source(), rng.randint(32, 63))
            elif pick < 0.85:
                name = rng.choice(sorted(LOADS_64))
                self.emit(name, self.dest(), self.offset(LOADS_64[name][0]), BASE)
            else:
                self.emit("sd", self.source(), self.offset(8), BASE)
            return
        if roll < 0.35:
            self.emit(rng.choice(R_OPS), self.dest(), self.source(), self.source())
        elif roll < 0.55:
            self.emit(rng.choice(I_OPS), self.dest(), self.source(), rng.randint(-2048, 2047))
        elif roll < 0.65:
            self.emit(rng.choice(SHIFT_OPS), self.dest(), self.source(), rng.randint(0, 31))
        elif roll < 0.7:
            self.emit("lui", self.dest(), rng.randint(0, 0xFFFFF))
        elif roll < 0.85:
            name = rng.choice(sorted(LOADS))
            self.emit(name, self.dest(), self.offset(LOADS[name][0]), BASE)
        else:
            name = rng.choice(sorted(STORES))
            self.emit(name, self.source(), self.offset(STORES[name]), BASE)

    def straight(self, low, high):
        for _ in range(self.rng.randint(low, high)):
            self.straight_instruction()

    def forward_branch(self):
        skip = self.label()
        self.emit(self.rng.choice(BRANCH_OPS), self.source(), self.source(), skip)
        self.straight(1, 4)
        self.place(skip)

    def forward_jump(self):
        skip = self.label()
        self.emit("jal", 0, skip)
        self.straight(1, 3)
        self.place(skip)

    def call(self):
        if not self.functions:
            return
        self.emit("jal", LINK, self.rng.choice(self.functions))

    def rv64_block(self):
        self.items.append(("#if", (), False))
        self.rv64_only = True
        self.straight(2, 5)
        self.rv64_only = False
        self.items.append(("#endif", (), False))

    def loop(self):
        top = self.label()
        self.emit("addi", COUNTER, 0, self.rng.randint(1, 5))
        self.place(top)
        for _ in range(self.rng.randint(1, 3)):
            kind = self.rng.random()
            if kind < 0.5:
                self.straight(1, 5)
            elif kind < 0.8:
                self.forward_branch()
            else:
                self.call()
        self.emit("addi", COUNTER, COUNTER, -1)
        self.emit("bne", COUNTER, 0, top)

    def body(self):
        for _ in range(self.rng.randint(12, 20)):
            kind = self.rng.random()
            if kind < 0.3:
                self.straight(2, 6)
            elif kind < 0.55:
                self.forward_branch()
            elif kind < 0.7:
                self.loop()
            elif kind < 0.8:
                self.call()
            elif kind < 0.88:
                self.forward_jump()
            else:
                self.rv64_block()

    def function_bodies(self, names):
        """Leaf functions: no calls, no loops, so x1 and x9 survive them."""
        bodies = []
        for name in names:
            saved = self.items
            self.items = []
            self.place(name)
            self.straight(2, 6)
            if self.rng.random() < 0.5:
                self.forward_branch()
            self.emit("jalr", 0, 0, LINK)
            bodies.append(self.items)
            self.items = saved
        return bodies


def simulate(items, data, xlen):
    """Executes the body at one XLEN; returns the registers and the data area at its end."""
    program = [item for item in items if item[0] not in ("#if", "#endif") and (xlen == 64 or not item[2])]
    labels = {item[1][0]: index for index, item in enumerate(program) if item[0] == "label"}
    regs = [0] * 32
    memory = bytearray(data)
    pc = 0
    steps = 0

    def norm(value):
        return to_signed(value, xlen)

    def unsigned(value):
        return value & ((1 << xlen) - 1)

    def write(reg, value):
        if reg != 0:
            regs[reg] = value

    while pc < len(program):
        steps += 1
        if steps > STEP_LIMIT:
            raise RuntimeError("generated program does not end")
        name, ops, _ = program[pc]
        pc += 1
        if name == "label":
            continue
        if name == "li":
            write(ops[0], to_signed(ops[1], 32) if xlen == 32 else ops[1])
        elif name in R_OPS:
            lhs, rhs = regs[ops[1]], regs[ops[2]]
            shamt = rhs & (xlen - 1)
            result = {
                "add": lambda: lhs + rhs, "sub": lambda: lhs - rhs,
                "sll": lambda: unsigned(lhs) << shamt, "srl": lambda: unsigned(lhs) >> shamt,
                "sra": lambda: lhs >> shamt, "slt": lambda: int(lhs < rhs),
                "sltu": lambda: int(unsigned(lhs) < unsigned(rhs)), "xor": lambda: lhs ^ rhs,
                "or": lambda: lhs | rhs, "and": lambda: lhs & rhs,
            }[name]()
            write(ops[0], norm(result))
        elif name in I_OPS:
            lhs, imm = regs[ops[1]], ops[2]
            result = {
                "addi": lambda: lhs + imm, "slti": lambda: int(lhs < imm),
                "sltiu": lambda: int(unsigned(lhs) < unsigned(imm)), "xori": lambda: lhs ^ imm,
                "ori": lambda: lhs | imm, "andi": lambda: lhs & imm,
            }[name]()
            write(ops[0], norm(result))
        elif name in SHIFT_OPS:
            lhs, shamt = regs[ops[1]], ops[2]
            result = {"slli": unsigned(lhs) << shamt, "srli": unsigned(lhs) >> shamt, "srai": lhs >> shamt}[name]
            write(ops[0], norm(result))
        elif name == "lui":
            write(ops[0], norm(to_signed(ops[1] << 12, 32)))
        elif name in LOADS or name in LOADS_64:
            size, signed = LOADS.get(name) or LOADS_64[name]
            address = ops[1]
            value = int.from_bytes(memory[address:address + size], "little")
            write(ops[0], norm(to_signed(value, 8 * size) if signed else value))
        elif name in STORES or name in STORES_64:
            size = STORES.get(name) or STORES_64[name]
            address = ops[1]
            memory[address:address + size] = (regs[ops[0]] & ((1 << (8 * size)) - 1)).to_bytes(size, "little")
        elif name in R_OPS_64:
            lhs, rhs = regs[ops[1]] & 0xFFFFFFFF, regs[ops[2]] & 0xFFFFFFFF
            shamt = rhs & 31
            result = {
                "addw": lhs + rhs, "subw": lhs - rhs, "sllw": lhs << shamt, "srlw": lhs >> shamt,
                "sraw": to_signed(lhs, 32) >> shamt,
            }[name]
            write(ops[0], to_signed(result, 32))
        elif name == "addiw":
            write(ops[0], to_signed(regs[ops[1]] + ops[2], 32))
        elif name in SHIFT_OPS_64:
            lhs, shamt = regs[ops[1]] & 0xFFFFFFFF, ops[2]
            result = {"slliw": lhs << shamt, "srliw": lhs >> shamt, "sraiw": to_signed(lhs, 32) >> shamt}[name]
            write(ops[0], to_signed(result, 32))
        elif name in BRANCH_OPS:
            lhs, rhs = regs[ops[0]], regs[ops[1]]
            taken = {
                "beq": lhs == rhs, "bne": lhs != rhs, "blt": lhs < rhs, "bge": lhs >= rhs,
                "bltu": unsigned(lhs) < unsigned(rhs), "bgeu": unsigned(lhs) >= unsigned(rhs),
            }[name]
            if taken:
                pc = labels[ops[2]]
        elif name == "jal":
            if ops[0] != 0:
                regs[ops[0]] = pc        # lhs return index: x1 is never data, so any token works
            pc = labels[ops[1]]
        elif name == "jalr":
            pc = regs[ops[2]]
        elif name == "ret_marker":
            break
        else:
            raise RuntimeError("no semantics for " + name)
    return regs, memory


def checksum(memory, xlen):
    """The data-area checksum as the emitted check code computes it."""
    total = 0
    for offset in range(0, DATA_BYTES, 4):
        word = to_signed(int.from_bytes(memory[offset:offset + 4], "little"), 32)
        total = to_signed(total + word, xlen)
        total = to_signed(total ^ to_signed(total << 5, xlen), xlen)
    return total


def operand_text(name, ops):
    if name == "label":
        return ""
    if name in LOADS or name in LOADS_64:
        return "x%d, %d(x%d)" % ops
    if name in STORES or name in STORES_64:
        return "x%d, %d(x%d)" % ops
    if name in BRANCH_OPS:
        return "x%d, x%d, %s" % ops
    if name == "jal":
        return "x%d, %s" % ops
    if name == "jalr":
        return "x%d, %d(x%d)" % ops
    if name == "lui":
        return "x%d, 0x%x" % ops
    if name == "li":
        return "x%d, %d" % ops
    return ", ".join(("x%d" % op) if i < (3 if name in R_OPS or name in R_OPS_64 else 2) else str(op)
                     for i, op in enumerate(ops))


def render(items):
    lines = []
    for name, ops, _ in items:
        if name == "label":
            lines.append("%s:" % ops[0])
        elif name == "#if":
            lines.append("#if __riscv_xlen == 64")
        elif name == "#endif":
            lines.append("#endif")
        else:
            lines.append("    %-8s%s" % (name, operand_text(name, ops)))
    return lines


def generate(seed):
    gen = Generator(seed)
    rng = gen.rng
    data = bytes(rng.randrange(256) for _ in range(DATA_BYTES))
    gen.functions = ["rnd_fn%d" % i for i in range(rng.randint(1, 3))]
    for reg in POOL:
        gen.emit("li", reg, rng.randint(-(1 << 31), (1 << 31) - 1))
    gen.body()
    body = gen.items
    functions = gen.function_bodies(gen.functions)
    executable = body + [("ret_marker", (), False)] + [item for function in functions for item in function]
    expected = {}
    for xlen in (32, 64):
        regs, memory = simulate(executable, data, xlen)
        expected[xlen] = ([regs[r] for r in POOL], checksum(memory, xlen))

    out = [
        "/* Random program for seed %d, written by gen_random.py: random base-integer code over a" % seed,
        "   data area, then a check of its registers and of a data-area checksum (a0 = 0 on pass). */",
        "#if __riscv_xlen == 64",
        "#define PICK(v32, v64) v64",
        "#else",
        "#define PICK(v32, v64) v32",
        "#endif",
        "",
        "    .section .text.init, \"ax\"",
        "    .globl  _start",
        "_start:",
        "    la      x%d, rnd_data" % BASE,
    ]
    out += render(body)
    out.append("    /* checks: every register of the pool, then the data area */")
    for index, reg in enumerate(POOL):
        out.append("    li      x%d, PICK(%d, %d)" % (SCRATCH, expected[32][0][index], expected[64][0][index]))
        out.append("    bne     x%d, x%d, rnd_fail_%d" % (reg, SCRATCH, index + 1))
    out.append("    li      x5, 0")
    for offset in range(0, DATA_BYTES, 4):
        out.append("    lw      x6, %d(x%d)" % (offset, BASE))
        out.append("    add     x5, x5, x6")
        out.append("    slli    x7, x5, 5")
        out.append("    xor     x5, x5, x7")
    fail_sum = len(POOL) + 1
    out.append("    li      x%d, PICK(%d, %d)" % (SCRATCH, expected[32][1], expected[64][1]))
    out.append("    bne     x5, x%d, rnd_fail_%d" % (SCRATCH, fail_sum))
    out.append("    li      x%d, 0" % SCRATCH)
    out.append("    j       rnd_end")
    for code in range(1, fail_sum + 1):
        out.append("rnd_fail_%d:" % code)
        out.append("    li      x%d, %d" % (SCRATCH, code))
        out.append("    j       rnd_end")
    out.append("rnd_end:")
    out.append("    ecall")
    for function in functions:
        out += render(function)
    out += ["", "    .data", "    .balign 8", "rnd_data:"]
    for start in range(0, DATA_BYTES, 16):
        out.append("    .byte   " + ", ".join("0x%02x" % byte for byte in data[start:start + 16]))
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out_dir", help="folder for the generated .S files")
    parser.add_argument("seeds", nargs="+", type=int, help="one program per seed")
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    for seed in args.seeds:
        path = os.path.join(args.out_dir, "random_%d.S" % seed)
        text = generate(seed)
        with open(path + ".tmp", "w") as handle:
            handle.write(text)
        os.replace(path + ".tmp", path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
