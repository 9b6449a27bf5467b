#!/usr/bin/env python3
"""Bypass-matrix programs: producer and consumer pairs at set distances, and write-port collisions."""

import argparse
import os
import random
import re
import struct
import subprocess
import sys

MASK = (1 << 64) - 1

# Data at a fixed physical address, so the generator knows every address it
# builds: the constant table, a store window that stores and forwarded loads
# share, and an arena of lines that are each loaded once and so miss.
DATA_BASE = 0x80C0_0000
TABLE_BASE = DATA_BASE
STORE_WINDOW = DATA_BASE + 0x2000
STORE_BYTES = 256
MISS_ARENA = DATA_BASE + 0x4000
MISS_LINES = 256
LINE_BYTES = 64

# Fixed registers: s0 points into the table, s10 at the store window, s9 into
# the miss arena and s11 holds a constant for the filler ops. t5 and t6
# belong to the trap handler.
TABLE_REG = "x8"
STORE_REG = "x26"
MISS_REG = "x25"
CONST_REG = "x27"
FILLER_REGS = ["x28", "x29"]
INT_POOL = ["x1", "x5", "x6", "x7"] + [f"x{n}" for n in range(9, 25)]
FP_CONST = "f29"
FP_FILLER_REGS = ["f30", "f31"]
FP_POOL = [f"f{n}" for n in range(29)]

INT_PRODUCERS = ["alu", "shift", "compare", "lui", "auipc", "mul", "div", "load_cache",
                 "load_sq", "fp_to_int", "csr"]
FP_PRODUCERS = ["fma", "fadd", "fdiv", "fsqrt", "int_to_fp", "fload_cache", "fload_sq"]
# Consumer and the operand positions it can read the producer in
INT_CONSUMERS = {"alu": ["rs1", "rs2"], "branch": ["rs1", "rs2"], "mul": ["rs1", "rs2"],
                 "div": ["rs1", "rs2"], "store_data": ["rs2"], "store_address": ["rs1"],
                 "load_address": ["rs1"], "int_to_fp": ["rs1"]}
FP_CONSUMERS = {"fp_op": ["rs1", "rs2", "rs3"], "fp_store_data": ["rs2"],
                "fp_to_int": ["rs1"]}
# A 0 or 1 result and a sign-extended upper immediate cannot form an address
# in the data region
NO_ADDRESS = {"compare", "lui"}
# Targets these producers cannot be steered to
UNTARGETED = {"compare", "lui", "auipc"}
ADDRESS_CONSUMERS = {"store_address", "load_address"}


def sext(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & MASK


def signed(value):
    return value - (1 << 64) if value >> 63 else value


def div_ops(op, a, b, word):
    """RISC-V divide and remainder, with the ISA's divide-by-zero and overflow results."""
    bits = 32 if word else 64
    if word:
        a, b = a & 0xFFFF_FFFF, b & 0xFFFF_FFFF
    unsigned = op.startswith(("divu", "remu"))
    if not unsigned:
        a_s = a - (1 << bits) if a >> (bits - 1) else a
        b_s = b - (1 << bits) if b >> (bits - 1) else b
    else:
        a_s, b_s = a, b
    if b_s == 0:
        result = ((1 << bits) - 1) if op.startswith("div") else a_s
    else:
        quotient = abs(a_s) // abs(b_s)
        if (a_s < 0) != (b_s < 0):
            quotient = -quotient
        result = quotient if op.startswith("div") else a_s - quotient * b_s
    return sext(result, bits)


def alu_value(op, a, b):
    word = op.endswith("w")
    base = op[:-1] if word else op
    if base in ("add", "addi"):
        result = a + b
    elif base == "sub":
        result = a - b
    elif base in ("xor", "xori"):
        result = a ^ b
    elif base in ("or", "ori"):
        result = a | b
    elif base in ("and", "andi"):
        result = a & b
    elif base in ("slt", "slti"):
        result = int(signed(a) < signed(b))
    elif base in ("sltu", "sltiu"):
        result = int(a < b)
    elif base in ("sll", "slli"):
        result = a << (b & (31 if word else 63))
    elif base in ("srl", "srli"):
        result = (a & (0xFFFF_FFFF if word else MASK)) >> (b & (31 if word else 63))
    elif base in ("sra", "srai"):
        source = sext(a, 32) if word else a
        result = signed(source) >> (b & (31 if word else 63))
    elif base == "mul":
        result = a * b
    elif base == "mulh":
        result = (signed(a) * signed(b)) >> 64
    elif base == "mulhu":
        result = (a * b) >> 64
    elif base == "mulhsu":
        result = (signed(a) * b) >> 64
    else:
        raise ValueError(op)
    return sext(result, 32) if word else result & MASK


def double_bits(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def single_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class Operand:
    """A producer's result: its register, type, precision and value when known."""

    def __init__(self, register, value=None, precision=None, symbol=None):
        self.register = register
        self.fp = register.startswith("f")
        self.value = value
        self.precision = precision
        self.symbol = symbol


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.table = []
        self.table_offset = 2048      # s0 - TABLE_BASE
        self.miss_next = 0
        self.miss_offset = 2048       # s9 - MISS_ARENA
        self.miss_used = 0
        self.int_next = 0
        self.fp_next = 0
        self.labels = 0
        self.store_data = [rng.getrandbits(64) for _ in range(STORE_BYTES // 8)]
        self.values = set()
        self.stubs = []

    def place_stubs(self):
        """Jumps to the failure exit for branches that must not be taken, placed
        within reach of their branches and jumped over."""
        if not self.stubs:
            return
        past = self.new_label("past")
        self.emit(f"j {past}")
        for stub in self.stubs:
            self.label(stub)
            self.emit("j enc_pipe_fail")
        self.label(past)
        self.stubs = []

    # LINES AND LABELS
    def emit(self, text):
        self.lines.append(f"  {text}")

    def new_label(self, stem):
        self.labels += 1
        return f".L{stem}_{self.labels}"

    def label(self, name):
        self.lines.append(f"{name}:")

    # REGISTERS
    def int_register(self):
        register = INT_POOL[self.int_next % len(INT_POOL)]
        self.int_next += 1
        return register

    def fp_register(self):
        register = FP_POOL[self.fp_next % len(FP_POOL)]
        self.fp_next += 1
        return register

    # VALUES
    def fresh(self, bits=64):
        """A random value that is nonzero and not used before."""
        while True:
            value = self.rng.getrandbits(bits)
            if value > 0xFFFF and value not in self.values:
                self.values.add(value)
                return value

    def fp_value(self, precision, integral=False):
        """Bits of a random normal value, an integer below 2^40 when integral."""
        if integral:
            number = float(self.rng.randrange(1 << 16, 1 << (20 if precision == "s" else 40)))
            number = -number if self.rng.random() < 0.3 else number
        else:
            number = self.rng.uniform(1.0, 2.0) * 2.0 ** self.rng.randint(-20, 20)
            number = -number if self.rng.random() < 0.5 else number
        if precision == "s":
            return single_bits(number), struct.unpack("<f", struct.pack("<f", number))[0]
        return double_bits(number), number

    # CONSTANT TABLE
    def table_entry(self, text):
        """Append a table dword and return its offset from s0, moving s0 on when out of reach."""
        address = len(self.table) * 8
        self.table.append(text)
        if address - self.table_offset > 2047:
            self.emit(f"addi {TABLE_REG}, {TABLE_REG}, 2040")
            self.table_offset += 2040
        return address - self.table_offset

    def resolve(self, line):
        """Offsets of table entries and arena bytes named in an op, against the base
        registers as they stand where the op is emitted, since setups can move them."""
        line = re.sub(r"\{table:(\d+)\}", lambda m: str(int(m.group(1)) - self.table_offset), line)
        return re.sub(r"\{miss:(\d+)\}", lambda m: str(int(m.group(1)) - self.miss_offset), line)

    def constant(self, value, register=None):
        register = register or self.int_register()
        text = value if isinstance(value, str) else f"{value & MASK:#x}"
        offset = self.table_entry(text)
        self.emit(f"ld {register}, {offset}({TABLE_REG})")
        return Operand(register, None if isinstance(value, str) else value & MASK)

    def fp_constant(self, bits, precision, register=None):
        register = register or self.fp_register()
        if precision == "s":
            offset = self.table_entry(f"{bits | (self.rng.getrandbits(32) << 32):#x}")
            self.emit(f"flw {register}, {offset}({TABLE_REG})")
        else:
            offset = self.table_entry(f"{bits:#x}")
            self.emit(f"fld {register}, {offset}({TABLE_REG})")
        return Operand(register, bits, precision)

    def miss_line(self):
        """A place in a line of the arena that nothing has loaded yet, for resolve()."""
        if self.miss_next >= MISS_LINES:
            self.miss_next = 0
        address = self.miss_next * LINE_BYTES + 8 * self.rng.randrange(LINE_BYTES // 8)
        self.miss_next += 1
        self.miss_used = max(self.miss_used, self.miss_next)
        while address - self.miss_offset > 2047 or address - self.miss_offset < -2048:
            step = 2040 if address > self.miss_offset else -2040
            self.emit(f"addi {MISS_REG}, {MISS_REG}, {step}")
            self.miss_offset += step
        return f"{{miss:{address}}}"

    def store_slot(self, size):
        return self.rng.randrange(0, STORE_BYTES, size)

    # FILLERS
    def filler(self, count, fp=False):
        """Independent ops between a producer and its consumer."""
        for _ in range(count):
            target = self.rng.choice(FILLER_REGS)
            kind = self.rng.random()
            if fp and kind < 0.4:
                op = self.rng.choice(["fsgnjn.d", "fsgnjx.d", "fadd.d", "fmul.d"])
                self.emit(f"{op} {self.rng.choice(FP_FILLER_REGS)}, {FP_CONST}, {FP_CONST}")
            elif kind < 0.8:
                op = self.rng.choice(["addi", "xori", "ori"])
                self.emit(f"{op} {target}, {CONST_REG}, {self.rng.randint(-2048, 2047)}")
            elif kind < 0.9:
                self.emit(f"{self.rng.choice(['add', 'xor', 'sub'])} {target}, {CONST_REG}, "
                          f"{STORE_REG}")
            else:
                self.emit("nop")


# ============================================================================
# PRODUCERS
# ============================================================================
class Producer:
    """Sets up the sources of one producer op, then issues it.

    setup() emits the source loads and returns the result operand; issue()
    emits the producer op itself, so a consumer can prepare in between.
    """

    def __init__(self, program, kind, target=None, fp_precision=None):
        self.p = program
        self.rng = program.rng
        self.kind = kind
        self.target = target
        self.precision = fp_precision or self.rng.choice(["s", "d"])
        self.text = []

    def setup(self):
        return getattr(self, f"setup_{self.kind}")()

    def issue(self):
        for line in self.text:
            if line.endswith(":"):
                self.p.label(line[:-1])
            else:
                self.p.emit(self.p.resolve(line))

    # INTEGER RESULTS
    def setup_alu(self):
        p, rng, target = self.p, self.rng, self.target
        rd = p.int_register()
        if target is not None:
            op = rng.choice(["add", "sub", "xor", "addi", "xori"])
            if op in ("addi", "xori"):
                imm = rng.randint(-2048, 2047)
                source = target - sext(imm, 12) if op == "addi" else target ^ sext(imm, 12)
                a = p.constant(source & MASK)
                self.text = [f"{op} {rd}, {a.register}, {imm}"]
                return Operand(rd, target)
            first = p.fresh()
            second = {"add": target - first, "sub": first - target,
                      "xor": target ^ first}[op] & MASK
            a, b = p.constant(first), p.constant(second)
            self.text = [f"{op} {rd}, {a.register}, {b.register}"]
            return Operand(rd, target)
        while True:
            op = rng.choice(["add", "sub", "xor", "or", "and", "addw", "subw", "addi", "xori",
                             "ori", "andi", "addiw"])
            first = p.fresh()
            if op.endswith(("i", "iw")):
                imm = rng.randint(-2048, 2047)
                value = alu_value(op, first, sext(imm, 12))
                second_text = str(imm)
                second = None
            else:
                second = p.fresh()
                value = alu_value(op, first, second)
            if value > 0xFFFF:
                break
        a = p.constant(first)
        if second is not None:
            second_text = p.constant(second).register
        self.text = [f"{op} {rd}, {a.register}, {second_text}"]
        return Operand(rd, value)

    def setup_shift(self):
        p, rng, target = self.p, self.rng, self.target
        rd = p.int_register()
        if target is not None:
            room = 64 - target.bit_length()
            if room > 1 and rng.random() < 0.6:
                amount = rng.randint(1, room - 1)
                source = target << amount
                op = rng.choice(["srli", "srl"])
            else:
                zeros = (target & -target).bit_length() - 1 if target else 63
                amount = rng.randint(0, min(zeros, 63))
                source = target >> amount
                op = rng.choice(["slli", "sll"])
            a = p.constant(source)
            if op.endswith("i"):
                self.text = [f"{op} {rd}, {a.register}, {amount}"]
            else:
                # Only the low six bits of the amount count
                b = p.constant(amount | (rng.getrandbits(20) << 6))
                self.text = [f"{op} {rd}, {a.register}, {b.register}"]
            return Operand(rd, target)
        while True:
            op = rng.choice(["sll", "srl", "sra", "slli", "srli", "srai", "sllw", "srlw",
                             "sraw", "slliw", "srliw", "sraiw"])
            first = p.fresh()
            amount = rng.randint(1, 31 if "w" in op else 63)
            value = alu_value(op, first, amount)
            if value > 0xFFFF:
                break
        a = p.constant(first)
        if op.endswith(("i", "iw")):
            self.text = [f"{op} {rd}, {a.register}, {amount}"]
        else:
            b = p.constant(amount | (rng.getrandbits(20) << 6))
            self.text = [f"{op} {rd}, {a.register}, {b.register}"]
        return Operand(rd, value)

    def setup_compare(self):
        """A compare that comes out 1, so a stale 0 or a stale wide value shows."""
        p, rng = self.p, self.rng
        rd = p.int_register()
        op = rng.choice(["slt", "sltu", "slti", "sltiu"])
        if op in ("slti", "sltiu"):
            imm = rng.randint(1, 2047)
            first = rng.randrange(0, imm)
            if op == "slti" and rng.random() < 0.5:
                first = -rng.randrange(1, 1 << 40) & MASK
            a = p.constant(first)
            self.text = [f"{op} {rd}, {a.register}, {imm}"]
        else:
            second = p.fresh(62)
            first = rng.randrange(0, second)
            if op == "slt" and rng.random() < 0.5:
                first = -rng.randrange(1, 1 << 62) & MASK
            a, b = p.constant(first), p.constant(second)
            self.text = [f"{op} {rd}, {a.register}, {b.register}"]
        return Operand(rd, 1)

    def setup_lui(self):
        rd = self.p.int_register()
        imm = self.rng.randrange(0x10, 1 << 20)
        self.text = [f"lui {rd}, {imm:#x}"]
        return Operand(rd, sext(imm << 12, 32))

    def setup_auipc(self):
        """AUIPC at a label, so the table can hold its value as a relocated symbol."""
        p = self.p
        rd = p.int_register()
        label = p.new_label("auipc")
        if self.target is not None:
            # Steered by %pcrel_hi to a data address; the consumer adds %pcrel_lo
            self.text = [f"{label}:", f"auipc {rd}, %pcrel_hi({self.target})"]
            return Operand(rd, None, symbol=label)
        imm = self.rng.randrange(0, 1 << 8)
        self.text = [f"{label}:", f"auipc {rd}, {imm}"]
        return Operand(rd, None, symbol=f"{label} + {imm << 12}")

    def setup_mul(self):
        p, rng, target = self.p, self.rng, self.target
        rd = p.int_register()
        if target is not None:
            room = 64 - target.bit_length()
            if room >= 2 and rng.random() < 0.4:
                # High product of target << (64 - k) and 2^k
                shift = rng.randint(target.bit_length() + 1, 63)
                a, b = p.constant((target << (64 - shift)) & MASK), p.constant(1 << shift)
                op = "mulhu"
            else:
                multiplier = rng.getrandbits(63) | 1
                inverse = pow(multiplier, -1, 1 << 64)
                a, b = p.constant((target * inverse) & MASK), p.constant(multiplier)
                op = "mul"
            self.text = [f"{op} {rd}, {a.register}, {b.register}"]
            return Operand(rd, target)
        while True:
            op = rng.choice(["mul", "mulh", "mulhu", "mulhsu", "mulw"])
            first, second = p.fresh(), p.fresh()
            value = alu_value(op, first, second)
            if value > 0xFFFF:
                break
        a, b = p.constant(first), p.constant(second)
        self.text = [f"{op} {rd}, {a.register}, {b.register}"]
        return Operand(rd, value)

    def setup_div(self):
        """Dividends of every size, so the early out gives many latencies."""
        p, rng, target = self.p, self.rng, self.target
        rd = p.int_register()
        if target is not None and target < (1 << 47):
            if rng.random() < 0.5:
                op = rng.choice(["div", "divu"])
                divisor = rng.randint(2, 1 << 15)
                dividend = target * divisor + rng.randrange(divisor)
            else:
                op = rng.choice(["rem", "remu"])
                divisor = rng.randrange(target + 1, 1 << 60)
                dividend = rng.randrange(0, 1 << 2) * divisor + target
            a, b = p.constant(dividend), p.constant(divisor)
            self.text = [f"{op} {rd}, {a.register}, {b.register}"]
            return Operand(rd, target)
        if target is not None:
            # A wide target through the remainder of a larger unsigned divisor
            divisor = rng.randrange(target + 1, 1 << 64) if target < MASK else MASK
            a, b = p.constant(target), p.constant(divisor)
            self.text = [f"remu {rd}, {a.register}, {b.register}"]
            return Operand(rd, target)
        while True:
            op = rng.choice(["div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"])
            size = rng.choice([8, 16, 32, 48, 63, 64])
            dividend = rng.getrandbits(size) | (1 << (size - 1))
            if op.startswith("rem"):
                divisor = rng.getrandbits(max(size - 4, 4)) | 1
            else:
                divisor = rng.randint(2, 1 << max(size // 4, 2))
            if rng.random() < 0.3:
                dividend = -dividend & MASK
            value = div_ops(op, dividend, divisor, op.endswith("w"))
            if value > 0xFF:
                break
        a, b = p.constant(dividend), p.constant(divisor)
        self.text = [f"{op} {rd}, {a.register}, {b.register}"]
        return Operand(rd, value)

    def setup_load_cache(self):
        """A load from the table, next to the sources just loaded, so it hits."""
        p, rng = self.p, self.rng
        rd = p.int_register()
        value = self.target if self.target is not None else p.fresh()
        name = "ld"
        if self.target is None:
            name = rng.choice(["ld", "ld", "lw", "lwu", "lh", "lhu", "lb", "lbu"])
        offset = p.table_entry(f"{value:#x}")
        entry = len(p.table) * 8 - 8
        size = {"ld": 8, "lw": 4, "lwu": 4, "lh": 2, "lhu": 2, "lb": 1, "lbu": 1}[name]
        # Touch the line first, so the producer hits
        p.emit(f"ld {p.int_register()}, {offset}({TABLE_REG})")
        loaded = value & ((1 << (8 * size)) - 1)
        if not name.endswith("u") and name != "ld":
            loaded = sext(loaded, 8 * size)
        self.text = [f"{name} {rd}, {{table:{entry}}}({TABLE_REG})"]
        return Operand(rd, loaded)

    def setup_load_sq(self):
        """A store whose data the load takes from the SQ."""
        p, rng = self.p, self.rng
        rd = p.int_register()
        value = self.target if self.target is not None else p.fresh()
        # Store, load and the load's byte offset in the stored dword
        pairs = [("sd", "ld", 0)]
        if self.target is None:
            pairs += [("sd", "lw", 4), ("sd", "lwu", 0), ("sw", "lw", 0), ("sh", "lhu", 0),
                      ("sb", "lb", 0), ("sd", "lh", 6)]
        store, load, shift = rng.choice(pairs)
        slot = p.store_slot(8)
        source = p.constant(value)
        load_size = {"ld": 8, "lw": 4, "lwu": 4, "lh": 2, "lhu": 2, "lb": 1}[load]
        loaded = (value >> (8 * shift)) & ((1 << (8 * load_size)) - 1)
        if not load.endswith("u") and load != "ld":
            loaded = sext(loaded, 8 * load_size)
        self.text = [f"{store} {source.register}, {slot}({STORE_REG})",
                     f"{load} {rd}, {slot + shift}({STORE_REG})"]
        return Operand(rd, loaded)

    def setup_load_miss(self):
        """A load from a line of the arena that nothing loaded before."""
        rd = self.p.int_register()
        name = self.rng.choice(["ld", "ld", "lw", "lhu"])
        self.text = [f"{name} {rd}, {self.p.miss_line()}({MISS_REG})"]
        return Operand(rd, None)

    def setup_fp_to_int(self):
        p, rng, target = self.p, self.rng, self.target
        rd = p.int_register()
        if target is not None:
            if target < (1 << 53) and rng.random() < 0.5:
                op = rng.choice(["fcvt.l.d", "fcvt.lu.d"])
                source = p.fp_constant(double_bits(float(target)), "d")
                rounding = rng.choice(["", ", rtz", ", rdn"])
                self.text = [f"{op} {rd}, {source.register}{rounding}"]
            else:
                source = p.fp_constant(target, "d")
                self.text = [f"fmv.x.d {rd}, {source.register}"]
            return Operand(rd, target)
        op = rng.choice(["fmv.x.d", "fmv.x.w", "fcvt.l.d", "fcvt.w.s", "fcvt.lu.d",
                         "feq", "flt", "fle", "fclass"])
        precision = op[-1] if op.startswith(("fcvt", "fmv")) else rng.choice(["s", "d"])
        if op in ("fmv.x.d", "fmv.x.w"):
            bits = p.fresh(64 if op.endswith("d") else 32)
            source = p.fp_constant(bits, precision)
            self.text = [f"{op} {rd}, {source.register}"]
            return Operand(rd, bits if op.endswith("d") else sext(bits, 32))
        if op.startswith("fcvt"):
            bits, number = p.fp_value(precision, integral=True)
            if op == "fcvt.lu.d":
                number = abs(number)
                bits = double_bits(number)
            source = p.fp_constant(bits, precision)
            self.text = [f"{op} {rd}, {source.register}"]
            return Operand(rd, sext(int(number), 32) if ".w." in op else int(number) & MASK)
        bits, number = p.fp_value(precision)
        first = p.fp_constant(bits, precision)
        if op == "fclass":
            self.text = [f"fclass.{precision} {rd}, {first.register}"]
            return Operand(rd, 1 << (1 if number < 0 else 6))
        if op == "feq":
            second = p.fp_constant(bits, precision)
        else:
            larger = abs(number) * 2.0 + 1.0
            second = p.fp_constant(single_bits(larger) if precision == "s"
                                   else double_bits(larger), precision)
        self.text = [f"{op}.{precision} {rd}, {first.register}, {second.register}"]
        return Operand(rd, 1)

    def setup_csr(self):
        """A read of a scratch CSR that a write set up earlier."""
        p, rng = self.p, self.rng
        rd = p.int_register()
        value = self.target if self.target is not None else p.fresh()
        csr = rng.choice(["mscratch", "sscratch"])
        source = p.constant(value)
        p.emit(f"csrw {csr}, {source.register}")
        form = rng.choice(["csrr", "csrrs", "csrrw"])
        if form == "csrr":
            self.text = [f"csrr {rd}, {csr}"]
        elif form == "csrrs":
            self.text = [f"csrrs {rd}, {csr}, x0"]
        else:
            self.text = [f"csrrw {rd}, {csr}, {CONST_REG}"]
        return Operand(rd, value)

    # FP RESULTS
    def fp_sources(self, count):
        return [self.p.fp_constant(self.p.fp_value(self.precision)[0], self.precision)
                for _ in range(count)]

    def rounding(self):
        return self.rng.choice(["", "", ", rne", ", rtz", ", rdn", ", rup", ", rmm"])

    def setup_fma(self):
        rd = self.p.fp_register()
        op = self.rng.choice(["fmadd", "fmsub", "fnmadd", "fnmsub"])
        a, b, c = self.fp_sources(3)
        self.text = [f"{op}.{self.precision} {rd}, {a.register}, {b.register}, {c.register}"
                     f"{self.rounding()}"]
        return Operand(rd, None, self.precision)

    def setup_fadd(self):
        rd = self.p.fp_register()
        op = self.rng.choice(["fadd", "fsub", "fmul"])
        a, b = self.fp_sources(2)
        self.text = [f"{op}.{self.precision} {rd}, {a.register}, {b.register}{self.rounding()}"]
        return Operand(rd, None, self.precision)

    def setup_fdiv(self):
        rd = self.p.fp_register()
        a, b = self.fp_sources(2)
        self.text = [f"fdiv.{self.precision} {rd}, {a.register}, {b.register}{self.rounding()}"]
        return Operand(rd, None, self.precision)

    def setup_fsqrt(self):
        rd = self.p.fp_register()
        bits, number = self.p.fp_value(self.precision)
        number = abs(number)
        bits = single_bits(number) if self.precision == "s" else double_bits(number)
        a = self.p.fp_constant(bits, self.precision)
        self.text = [f"fsqrt.{self.precision} {rd}, {a.register}{self.rounding()}"]
        return Operand(rd, None, self.precision)

    def setup_int_to_fp(self):
        p, rng = self.p, self.rng
        rd = p.fp_register()
        op = rng.choice(["fcvt.l", "fcvt.lu", "fcvt.w", "fmv.x"])
        if op == "fmv.x":
            # A normal value in the bits, so the FP consumer sees a number
            bits = p.fp_value(self.precision)[0]
            a = p.constant(bits | (p.rng.getrandbits(32) << 32 if self.precision == "s" else 0))
            self.text = [f"fmv.{'w' if self.precision == 's' else 'd'}.x {rd}, {a.register}"]
        else:
            a = p.constant(p.fresh())
            kind = op.split(".")[1]
            self.text = [f"fcvt.{self.precision}.{kind} {rd}, {a.register}"
                         f"{'' if (kind == 'w' and self.precision == 'd') else self.rounding()}"]
        return Operand(rd, None, self.precision)

    def setup_fload_cache(self):
        p = self.p
        rd = p.fp_register()
        bits = p.fp_value(self.precision)[0]
        if self.precision == "s":
            bits |= p.rng.getrandbits(32) << 32
        offset = p.table_entry(f"{bits:#x}")
        entry = len(p.table) * 8 - 8
        p.emit(f"ld {p.int_register()}, {offset}({TABLE_REG})")
        self.text = [f"{'flw' if self.precision == 's' else 'fld'} {rd}, "
                     f"{{table:{entry}}}({TABLE_REG})"]
        return Operand(rd, None, self.precision)

    def setup_fload_miss(self):
        """Random bits from a line that misses, moved whole by its consumers."""
        rd = self.p.fp_register()
        name = "flw" if self.precision == "s" else "fld"
        self.text = [f"{name} {rd}, {self.p.miss_line()}({MISS_REG})"]
        return Operand(rd, None, self.precision)

    def setup_fdiv_special(self):
        """A zero dividend, which takes the divider's short path."""
        rd = self.p.fp_register()
        (b,) = self.fp_sources(1)
        zero = self.p.fp_constant(0, self.precision)
        self.text = [f"fdiv.{self.precision} {rd}, {zero.register}, {b.register}"]
        return Operand(rd, None, self.precision)

    def setup_fload_sq(self):
        p = self.p
        rd = p.fp_register()
        slot = p.store_slot(8)
        source = p.fp_constant(p.fp_value(self.precision)[0], self.precision)
        if self.precision == "s":
            self.text = [f"fsw {source.register}, {slot}({STORE_REG})",
                         f"flw {rd}, {slot}({STORE_REG})"]
        else:
            self.text = [f"fsd {source.register}, {slot}({STORE_REG})",
                         f"fld {rd}, {slot}({STORE_REG})"]
        return Operand(rd, None, self.precision)


# ============================================================================
# CONSUMERS
# ============================================================================
class Consumer:
    """Prepares the other operands before the producers issue, then reads them."""

    def __init__(self, program, kind):
        self.p = program
        self.rng = program.rng
        self.kind = kind
        self.text = []
        self.result = None

    def prepare(self, operands, position):
        getattr(self, f"prepare_{self.kind}")(operands, position)

    def issue(self):
        for line in self.text:
            if line.endswith(":"):
                self.p.label(line[:-1])
            else:
                self.p.emit(line)

    def other(self):
        """The consumer's other operand, at times held back by a short chain, so the
        consumer issues a few cycles after the result and reads it from a later stage."""
        register = self.p.constant(self.p.fresh()).register
        for _ in range(self.rng.choice([0, 0, 1, 2, 3])):
            self.p.emit(f"addi {register}, {register}, {self.rng.randint(-2048, 2047)}")
        return register

    def place(self, operands, position, count):
        """Source registers with the producers at the position, or both positions for two."""
        if len(operands) == 2:
            return [operands[0].register, operands[1].register]
        sources = [None] * count
        index = {"rs1": 0, "rs2": 1, "rs3": 2}[position]
        sources[index] = operands[0].register
        return [source or self.other() for source in sources]

    # INTEGER
    def prepare_alu(self, operands, position):
        rd = self.p.int_register()
        self.result = Operand(rd)
        if len(operands) == 1 and position == "rs1" and self.rng.random() < 0.4:
            op = self.rng.choice(["addi", "xori"])
            self.text = [f"{op} {rd}, {operands[0].register}, {self.rng.randint(-2048, 2047)}"]
            return
        first, second = self.place(operands, position, 2)
        self.text = [f"{self.rng.choice(['add', 'sub', 'xor'])} {rd}, {first}, {second}"]

    def prepare_branch(self, operands, position):
        """An equality test against the value, so a stale operand takes the other path."""
        p = self.p
        skip = p.new_label("skip")
        marker = p.int_register()
        if len(operands) == 2:
            first, second = operands[0].register, operands[1].register
        else:
            operand = operands[0]
            reference = p.constant(operand.symbol if operand.value is None else operand.value)
            first, second = operand.register, reference.register
            if position == "rs2":
                first, second = second, first
        # The way the generator expects is the one the reference must take, and the
        # other way ends the program with a failure, so a wrong expectation fails
        # the trace instead of weakening the test
        branch = self.rng.choice(["beq", "bne", "bge", "bgeu"])
        if branch == "bne":
            stub = p.new_label("wrong")
            p.stubs.append(stub)
            self.text = [f"bne {first}, {second}, {stub}",
                         f"addi {marker}, {CONST_REG}, {self.rng.randint(-2048, 2047)}"]
        else:
            self.text = [f"{branch} {first}, {second}, {skip}", "j enc_pipe_fail", f"{skip}:"]

    def prepare_mul(self, operands, position):
        rd = self.p.int_register()
        self.result = Operand(rd)
        first, second = self.place(operands, position, 2)
        self.text = [f"{self.rng.choice(['mul', 'mul', 'mulhu', 'mulh'])} {rd}, {first}, {second}"]

    def prepare_div(self, operands, position):
        """The producer as dividend, or as divisor of a wide dividend through a remainder."""
        p = self.p
        rd = p.int_register()
        self.result = Operand(rd)
        if len(operands) == 2:
            op = self.rng.choice(["remu", "rem", "divu"])
            self.text = [f"{op} {rd}, {operands[0].register}, {operands[1].register}"]
        elif position == "rs1":
            divisor = p.constant(self.rng.randint(3, 1 << 12)).register
            op = self.rng.choice(["div", "divu", "rem", "remu"])
            self.text = [f"{op} {rd}, {operands[0].register}, {divisor}"]
        else:
            dividend = p.constant(MASK ^ self.rng.getrandbits(8)).register
            self.text = [f"remu {rd}, {dividend}, {operands[0].register}"]

    def prepare_store_data(self, operands, position):
        name, size = self.rng.choice([("sd", 8), ("sd", 8), ("sw", 4), ("sh", 2), ("sb", 1)])
        if len(operands) == 2:
            self.text = [f"sd {operands[0].register}, 0({operands[1].register})"]
            return
        self.text = [f"{name} {operands[0].register}, {self.p.store_slot(size)}({STORE_REG})"]

    def prepare_store_address(self, operands, position):
        operand = operands[-1]
        offset = self.address_offset(operand)
        if self.rng.random() < 0.3:
            source = self.p.fp_constant(self.p.fp_value("d")[0], "d").register
            self.text = [f"fsd {source}, {offset}({operand.register})"]
        else:
            self.text = [f"sd {self.other()}, {offset}({operand.register})"]

    def prepare_load_address(self, operands, position):
        operand = operands[0]
        rd = self.p.int_register()
        name = self.rng.choice(["ld", "ld", "lw", "lbu"])
        self.text = [f"{name} {rd}, {self.address_offset(operand)}({operand.register})"]

    @staticmethod
    def address_offset(operand):
        """The producer holds the address itself, or the %pcrel_hi part of it after an AUIPC."""
        if operand.symbol is not None:
            return f"%pcrel_lo({operand.symbol})"
        return "0"

    def prepare_int_to_fp(self, operands, position, chain=False):
        rd = self.p.fp_register()
        # A chain goes on with a number, where raw bits could make a NaN that hides the rest
        op = self.rng.choice(["fcvt.d.l", "fcvt.s.l"] if chain else
                             ["fmv.d.x", "fmv.d.x", "fcvt.d.l", "fcvt.s.l", "fcvt.d.lu"])
        self.result = Operand(rd, precision="s" if ".s." in op else "d")
        self.text = [f"{op} {rd}, {operands[0].register}"]

    # FP
    def fp_other(self, precision):
        register = self.p.fp_constant(self.p.fp_value(precision)[0], precision).register
        for _ in range(self.rng.choice([0, 0, 1, 2])):
            self.p.emit(f"fsgnjn.{precision} {register}, {register}, {register}")
        return register

    def prepare_fp_op(self, operands, position):
        precision = operands[0].precision
        rd = self.p.fp_register()
        self.result = Operand(rd, precision=precision)
        if len(operands) == 2:
            op = self.rng.choice(["fadd", "fmul", "fmadd", "fdiv"])
            first, second = operands[0].register, operands[1].register
        elif position == "rs3":
            op = self.rng.choice(["fmadd", "fmsub", "fnmadd", "fnmsub"])
            first, second = self.fp_other(precision), self.fp_other(precision)
            self.text = [f"{op}.{precision} {rd}, {first}, {second}, {operands[0].register}"]
            return
        else:
            # Sign injection takes only the sign of rs2
            ops = ["fadd", "fsub", "fmul", "fmadd", "fdiv"]
            op = self.rng.choice(ops + ["fsgnjx"] if position == "rs1" else ops)
            other = self.fp_other(precision)
            first, second = ((operands[0].register, other) if position == "rs1"
                             else (other, operands[0].register))
        third = f", {self.fp_other(precision)}" if op == "fmadd" else ""
        self.text = [f"{op}.{precision} {rd}, {first}, {second}{third}"]

    def prepare_fp_store_data(self, operands, position):
        operand = operands[0]
        name = "fsw" if operand.precision == "s" else "fsd"
        self.text = [f"{name} {operand.register}, {self.p.store_slot(8)}({STORE_REG})"]

    def prepare_fp_to_int(self, operands, position):
        """The bits moved whole, since a conversion of a small value gives 0 either way."""
        operand = operands[0]
        rd = self.p.int_register()
        self.result = Operand(rd)
        self.text = [f"fmv.x.{'w' if operand.precision == 's' else 'd'} {rd}, {operand.register}"]


# ============================================================================
# CASES
# ============================================================================
# Latency groups, so that the two producers of a two-operand case differ
LATENCY = {"alu": 1, "shift": 1, "compare": 1, "lui": 1, "auipc": 1, "mul": 3, "div": 9,
           "load_cache": 4, "load_sq": 4, "load_miss": 8, "fp_to_int": 2, "csr": 7,
           "fma": 4, "fadd": 4, "fdiv": 9, "fsqrt": 9, "int_to_fp": 2, "fload_cache": 4,
           "fload_sq": 4, "fload_miss": 8}


def matrix():
    """Every producer, consumer and operand position, in a fixed order."""
    triples = []
    for producer in INT_PRODUCERS:
        for consumer, positions in INT_CONSUMERS.items():
            if consumer in ADDRESS_CONSUMERS and producer in NO_ADDRESS:
                continue
            triples += [(producer, consumer, position) for position in positions]
    for producer in FP_PRODUCERS:
        for consumer, positions in FP_CONSUMERS.items():
            triples += [(producer, consumer, position) for position in positions]
    return triples


def address_target(p, size=8):
    return STORE_WINDOW + p.store_slot(size)


def symbolic(address):
    return f"pipe_store + {address - STORE_WINDOW}"


def pair_case(p, producer_kind, consumer_kind, position, distance):
    """One producer, distance independent ops, one consumer."""
    rng = p.rng
    target = None
    if consumer_kind in ADDRESS_CONSUMERS:
        target = address_target(p)
    elif consumer_kind == "branch" and producer_kind not in UNTARGETED and rng.random() < 0.5:
        target = p.fresh(48) & ~7
    producer = Producer(p, producer_kind, target)
    if producer_kind == "auipc" and target is not None:
        producer.target = symbolic(target)
    operand = producer.setup()
    consumer = Consumer(p, consumer_kind)
    consumer.prepare([operand], position)
    p.lines.append(f"  # {producer_kind} -> {consumer_kind} {position}, {distance} between")
    producer.issue()
    p.filler(distance, fp=operand.fp)
    consumer.issue()


def two_producer_case(p, fp):
    """A consumer whose two operands come from producers of different latency."""
    rng = p.rng
    kinds = [kind for kind in (FP_PRODUCERS if fp else INT_PRODUCERS + ["load_miss"])]
    while True:
        first, second = rng.sample(kinds, 2)
        if LATENCY[first] != LATENCY[second]:
            break
    if fp:
        consumer_kind = "fp_op"
        precision = rng.choice(["s", "d"])
        producers = [Producer(p, first, fp_precision=precision),
                     Producer(p, second, fp_precision=precision)]
        operands = [producer.setup() for producer in producers]
    else:
        consumer_kind = rng.choice(["alu", "branch", "mul", "div", "store_data"])
        if consumer_kind == "branch" and (first in ("auipc", "load_miss")
                                          or second in UNTARGETED | {"load_miss"}):
            consumer_kind = "alu"
        if consumer_kind == "store_data" and second in NO_ADDRESS | {"load_miss"}:
            consumer_kind = "mul"
        producers = [Producer(p, first)]
        operands = [producers[0].setup()]
        target = None
        if consumer_kind == "branch":
            target = operands[0].value
        elif consumer_kind == "store_data":
            target = address_target(p)
        producers.append(Producer(p, second, target))
        if second == "auipc" and target is not None:
            producers[1].target = symbolic(target)
        operands.append(producers[1].setup())
        if consumer_kind == "store_data" and second == "auipc":
            consumer_kind = "store_address"
    consumer = Consumer(p, consumer_kind)
    consumer.prepare(operands, "rs1")
    if consumer_kind == "store_address":
        consumer.text = [f"sd {operands[0].register}, "
                         f"%pcrel_lo({operands[1].symbol})({operands[1].register})"]
    p.lines.append(f"  # {first} and {second} -> {consumer_kind}")
    order = [0, 1] if rng.random() < 0.5 else [1, 0]
    for index in order:
        producers[index].issue()
        p.filler(rng.randint(0, 3), fp=fp)
    consumer.issue()


def chain_case(p):
    """A producer and three or four consumers each reading the one before, back to
    back, so results pass through several bypass levels and load shadows."""
    rng = p.rng
    producer = Producer(p, rng.choice(["load_cache", "load_miss", "load_sq", "mul", "div",
                                       "fp_to_int", "alu"]))
    operand = producer.setup()
    steps, consumers = [producer.kind], []
    for _ in range(rng.randint(3, 4)):
        if operand.fp:
            kind = rng.choice(["fp_op", "fp_op", "fp_to_int"])
        else:
            kind = rng.choice(["alu", "alu", "mul", "div", "int_to_fp"])
        consumer = Consumer(p, kind)
        position = rng.choice(["rs1", "rs2"]) if kind in ("alu", "mul", "fp_op") else "rs1"
        if kind == "int_to_fp":
            consumer.prepare_int_to_fp([operand], position, chain=True)
        else:
            consumer.prepare([operand], position)
        consumers.append(consumer)
        steps.append(kind)
        operand = consumer.result
    store = Consumer(p, "fp_store_data" if operand.fp else "store_data")
    store.prepare([operand], "rs2")
    p.lines.append(f"  # chain: {' '.join(steps)}")
    producer.issue()
    for consumer in consumers + [store]:
        consumer.issue()


def collision_case(p, kind):
    """Long and short results of one write port landing together, then read back."""
    rng = p.rng
    if kind == "fx":
        pool = ["mul", "mul", "alu", "alu", "alu", "shift", "compare", "lui", "load_miss"]
        heads = ["div"] * rng.randint(1, 2)
    elif kind == "fp":
        pool = ["fma", "fadd", "fadd", "fp_to_int", "int_to_fp", "fload_miss", "fdiv_special"]
        heads = [rng.choice(["fdiv", "fsqrt", "fdiv_special"])]
    else:
        pool = ["mul", "alu", "alu", "fma", "fp_to_int", "int_to_fp", "load_miss",
                "fload_miss"]
        heads = ["div", rng.choice(["fdiv", "fsqrt"]), "mul"]
    precision = rng.choice(["s", "d"])
    # Stop adding producers before the register pools wrap within the block
    kinds, producers, operands = [], [], []
    int_start, fp_start = p.int_next, p.fp_next
    for name in heads + [rng.choice(pool) for _ in range(rng.randint(5, 9))]:
        if p.int_next - int_start > 11 or p.fp_next - fp_start > 16:
            break
        producer = Producer(p, name, fp_precision=precision)
        kinds.append(name)
        producers.append(producer)
        operands.append(producer.setup())
    p.lines.append(f"  # collision {kind}: {' '.join(kinds)}")
    for index, producer in enumerate(producers):
        producer.issue()
        if index < len(heads) and rng.random() < 0.5:
            p.filler(rng.randint(0, 2))
    p.filler(rng.randint(0, 2))
    integers = [operand for operand in operands if not operand.fp]
    floats = [operand for operand in operands if operand.fp]
    rng.shuffle(integers)
    rng.shuffle(floats)
    # Pair the results up, so each consumer reads two of them
    for index in range(0, len(integers), 2):
        chunk = integers[index:index + 2]
        rd = p.int_register()
        second = chunk[1].register if len(chunk) == 2 else CONST_REG
        p.emit(f"{rng.choice(['add', 'xor', 'sub'])} {rd}, {chunk[0].register}, {second}")
    for operand in floats:
        rd = p.fp_register()
        p.emit(f"fsgnj.{operand.precision} {rd}, {operand.register}, {operand.register}")


def generate(seed, parts, length_cases):
    rng = random.Random(seed)
    p = Program(rng)
    p.lines += ['#include "enc_test.h"', "  .text", "  .globl main", "main:"]
    p.emit("addi sp, sp, -16")
    p.emit("sd ra, 8(sp)")
    p.emit(f"li {TABLE_REG}, {TABLE_BASE + 2048:#x}")
    p.emit(f"li {STORE_REG}, {STORE_WINDOW:#x}")
    p.emit(f"li {MISS_REG}, {MISS_ARENA + 2048:#x}")
    p.constant(p.fresh(), CONST_REG)
    p.fp_constant(p.fp_value("d")[0], "d", FP_CONST)

    # Seed s takes part (s - 1) mod parts of the matrix, each pair at a random distance
    part = (seed - 1) % parts
    cases = [("pair", triple) for index, triple in enumerate(matrix()) if index % parts == part]
    cases += [("two", fp) for fp in [False] * length_cases["two_int"]
              + [True] * length_cases["two_fp"]]
    cases += [("chain", None)] * length_cases["chain"]
    cases += [("collision", kind) for kind in ["fx"] * length_cases["collision_fx"]
              + ["fp"] * length_cases["collision_fp"] + ["mixed"] * length_cases["collision_mixed"]]
    rng.shuffle(cases)
    for kind, detail in cases:
        if kind == "pair":
            pair_case(p, *detail, rng.randint(0, 6))
        elif kind == "two":
            two_producer_case(p, detail)
        elif kind == "chain":
            chain_case(p)
        else:
            collision_case(p, detail)
        p.place_stubs()

    p.emit("ld ra, 8(sp)")
    p.emit("addi sp, sp, 16")
    p.emit("li a0, 0")
    p.emit("ret")
    p.label("enc_pipe_fail")
    p.emit("li a0, 1")
    p.emit("j enc_exit")

    # DATA
    assert len(p.table) * 8 <= STORE_WINDOW - TABLE_BASE, "constant table overflows"
    p.lines += ['  .section .enc_pipe_data, "aw", @progbits', "pipe_table:"]
    p.lines += [f"  .dword {entry}" for entry in p.table]
    p.lines += [f"  .org {STORE_WINDOW - DATA_BASE:#x}", "pipe_store:"]
    p.lines += [f"  .dword {value:#x}" for value in p.store_data]
    p.lines += [f"  .org {MISS_ARENA - DATA_BASE:#x}", "pipe_miss:"]
    for _ in range(p.miss_used * LINE_BYTES // 8):
        p.lines.append(f"  .dword {rng.getrandbits(64):#x}")
    return "\n".join(p.lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--parts", type=int, default=2,
                        help="the matrix is split into this many parts, one per seed in turn")
    parser.add_argument("--two-int", type=int, default=16)
    parser.add_argument("--two-fp", type=int, default=8)
    parser.add_argument("--chain", type=int, default=8)
    parser.add_argument("--collision-fx", type=int, default=4)
    parser.add_argument("--collision-fp", type=int, default=4)
    parser.add_argument("--collision-mixed", type=int, default=3)
    parser.add_argument("--out", required=True, help="ELF image to write")
    parser.add_argument("--cases", required=True, help="folder with crt0.S and link.ld")
    parser.add_argument("--cc", default="riscv64-unknown-elf-gcc")
    args = parser.parse_args()

    counts = {"two_int": args.two_int, "two_fp": args.two_fp, "chain": args.chain,
              "collision_fx": args.collision_fx, "collision_fp": args.collision_fp,
              "collision_mixed": args.collision_mixed}
    source = os.path.splitext(args.out)[0] + ".S"
    with open(source, "w") as handle:
        handle.write(generate(args.seed, args.parts, counts))
    command = [args.cc, "-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-nostdlib",
               "-nostartfiles", f"-I{args.cases}", "-T", os.path.join(args.cases, "link.ld"),
               "-Wl,--no-warn-rwx-segments", f"-Wl,--section-start=.enc_pipe_data={DATA_BASE:#x}",
               os.path.join(args.cases, "crt0.S"), source, "-o", args.out]
    sys.exit(subprocess.run(command).returncode)


if __name__ == "__main__":
    main()
