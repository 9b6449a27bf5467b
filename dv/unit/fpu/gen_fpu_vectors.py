#!/usr/bin/env python3
"""Write FP test vectors for every FPU operation from SoftFloat (softfloatpy)."""

import argparse
import pathlib
import random
import re
import struct

import softfloatpy as sf

ROOT = pathlib.Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "enc_pkg.sv"
OUTPUT = ROOT / "dv" / "tests" / "cases" / "fpu"

MASK64 = (1 << 64) - 1
BOX = 0xFFFF_FFFF_0000_0000
QNAN_S = 0x7FC0_0000
QNAN_D = 0x7FF8_0000_0000_0000
FLAG_NV = 0x10
RM_DYN = 7
ROUNDING = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
            sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]


def fp_op_codes():
    """Read the encoding of fp_op_e from the shared package."""
    text = PACKAGE.read_text()
    body = re.search(r"typedef enum logic \[OP_W-1:0\] \{([^}]*)\} fp_op_e;", text).group(1)
    body = re.sub(r"//[^\n]*", "", body)
    names = [n.strip() for n in body.split(",") if n.strip()]
    return {name: code for code, name in enumerate(names)}


# ============================================================================
# FORMATS
# ============================================================================
class Format:
    def __init__(self, double):
        self.double = double
        self.width = 64 if double else 32
        self.exp_bits = 11 if double else 8
        self.man_bits = 52 if double else 23
        self.qnan = QNAN_D if double else QNAN_S
        self.size = 3 if double else 2

    def soft(self, bits):
        if self.double:
            return sf.Float64.from_bytes(bits.to_bytes(8, "big"))
        return sf.Float32.from_bytes(bits.to_bytes(4, "big"))

    def unbox(self, reg):
        """Value seen by an operation, from the 64-bit register contents."""
        if self.double:
            return reg
        return reg & 0xFFFF_FFFF if (reg >> 32) == 0xFFFF_FFFF else QNAN_S

    def box(self, bits):
        return bits if self.double else BOX | bits

    def sign(self, bits):
        return (bits >> (self.width - 1)) & 1

    def specials(self):
        e, m, w = self.exp_bits, self.man_bits, self.width
        top = 1 << (w - 1)
        exp_ones = ((1 << e) - 1) << m
        values = [0, top, exp_ones, top | exp_ones,                      # zeros, infinities
                  exp_ones | (1 << (m - 1)), exp_ones | 1,               # qNaN, sNaN
                  top | exp_ones | (1 << (m - 1)) | 5, top | exp_ones | 3,
                  1, top | 1, (1 << m) - 1, top | ((1 << m) - 1),        # subnormals
                  1 << m, top | (1 << m),                                # smallest normals
                  exp_ones - 1, top | (exp_ones - 1),                    # largest normals
                  ((1 << (e - 1)) - 1) << m, top | (((1 << (e - 1)) - 1) << m)]  # +1, -1
        return values

    def bias(self):
        return (1 << (self.exp_bits - 1)) - 1

    def make(self, sign, exp, mant):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | (mant & ((1 << self.man_bits) - 1))

    def near(self, rng, exp):
        """A value with a random mantissa and an exponent field near exp."""
        exp = min(max(exp + rng.randrange(-2, 3), 0), (1 << self.exp_bits) - 2)
        return self.make(rng.randrange(2), exp, rng.getrandbits(self.man_bits))

    def few_bits(self, rng, exp):
        """An odd mantissa of about half the width, so products can land on a tie."""
        half = self.man_bits // 2 + 1
        mant = (rng.getrandbits(half) | 1) << (self.man_bits - half)
        return self.make(rng.randrange(2), exp, mant)

    def random_value(self, rng):
        choice = rng.randrange(4)
        if choice == 0:
            return rng.choice(self.specials())
        if choice == 1:
            exp = rng.randrange(1 << self.exp_bits)
            return (rng.randrange(2) << (self.width - 1)) | (exp << self.man_bits) | rng.randrange(4)
        return rng.getrandbits(self.width)


# ============================================================================
# REFERENCE OPERATIONS
# ============================================================================
def softfloat_call(fn, *args):
    sf.set_exception_flags(0)
    result = fn(*args)
    return result, int(sf.get_exception_flags())


def compare(fmt, name, a, b):
    fa, fb = fmt.soft(a), fmt.soft(b)
    prefix = "f64_" if fmt.double else "f32_"
    fn = {"FP_FEQ": "eq", "FP_FLT": "lt", "FP_FLE": "le"}[name]
    result, flags = softfloat_call(getattr(sf, prefix + fn), fa, fb)
    return int(bool(result)), flags


def min_max(fmt, name, a, b):
    fa, fb = fmt.soft(a), fmt.soft(b)
    flags = FLAG_NV if (fa.is_signaling_nan() or fb.is_signaling_nan()) else 0
    if fa.is_nan() and fb.is_nan():
        return fmt.qnan, flags
    if fa.is_nan():
        return b, flags
    if fb.is_nan():
        return a, flags
    prefix = "f64_" if fmt.double else "f32_"
    sf.set_exception_flags(0)
    a_less = getattr(sf, prefix + "lt_quiet")(fa, fb)
    b_less = getattr(sf, prefix + "lt_quiet")(fb, fa)
    if not a_less and not b_less:
        # Equal values: only the zeros differ, and -0 orders below +0
        a_less = fmt.sign(a) > fmt.sign(b)
    if name == "FP_FMIN":
        return (a if a_less else b), flags
    return (b if a_less else a), flags


def classify(fmt, a):
    fa = fmt.soft(a)
    negative = fmt.sign(a) == 1
    exp = (a >> fmt.man_bits) & ((1 << fmt.exp_bits) - 1)
    if fa.is_signaling_nan():
        return 1 << 8
    if fa.is_nan():
        return 1 << 9
    if fa.is_inf():
        return 1 << (0 if negative else 7)
    if (a & ((1 << (fmt.width - 1)) - 1)) == 0:
        return 1 << (3 if negative else 4)
    if exp == 0:
        return 1 << (2 if negative else 5)
    return 1 << (1 if negative else 6)


def sign_inject(fmt, name, a, b):
    magnitude = a & ((1 << (fmt.width - 1)) - 1)
    sa, sb = fmt.sign(a), fmt.sign(b)
    sign = {"FP_FSGNJ": sb, "FP_FSGNJN": 1 - sb, "FP_FSGNJX": sa ^ sb}[name]
    return (sign << (fmt.width - 1)) | magnitude


def reference(fmt, name, reg_a, reg_b, integer):
    """Return (result, flags, illegal) for one op on register values."""
    a, b = fmt.unbox(reg_a), fmt.unbox(reg_b)
    if name in ("FP_FSGNJ", "FP_FSGNJN", "FP_FSGNJX"):
        return fmt.box(sign_inject(fmt, name, a, b)), 0, 0
    if name in ("FP_FMIN", "FP_FMAX"):
        value, flags = min_max(fmt, name, a, b)
        return fmt.box(value), flags, 0
    if name in ("FP_FEQ", "FP_FLT", "FP_FLE"):
        value, flags = compare(fmt, name, a, b)
        return value, flags, 0
    if name == "FP_FCLASS":
        return classify(fmt, a), 0, 0
    if name == "FP_FMV_X_F":
        if fmt.double:
            return reg_a, 0, 0
        low = reg_a & 0xFFFF_FFFF
        return (low | BOX) if low >> 31 else low, 0, 0
    if name == "FP_FMV_F_X":
        return (integer if fmt.double else BOX | (integer & 0xFFFF_FFFF)), 0, 0
    return 0, 0, 1


# ============================================================================
# ARITHMETIC AND CONVERSIONS
# ============================================================================
FMA_OPS = ["FP_FADD", "FP_FSUB", "FP_FMUL", "FP_FMADD", "FP_FMSUB", "FP_FNMSUB", "FP_FNMADD"]
TO_INT = {"FP_FCVT_W_F": ("i32", 32, True), "FP_FCVT_WU_F": ("ui32", 32, False),
          "FP_FCVT_L_F": ("i64", 64, True), "FP_FCVT_LU_F": ("ui64", 64, False)}
FROM_INT = {"FP_FCVT_F_W": ("i32", sf.Int32, 32, True), "FP_FCVT_F_WU": ("ui32", sf.UInt32, 32, False),
            "FP_FCVT_F_L": ("i64", sf.Int64, 64, True), "FP_FCVT_F_LU": ("ui64", sf.UInt64, 64, False)}


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def negate(fmt, bits):
    return bits ^ (1 << (fmt.width - 1))


def arithmetic(fmt, name, a, b, c, integer, rm):
    """Result bits (unboxed for FP results) and flags of one rounding op."""
    prefix = "f64_" if fmt.double else "f32_"
    other = Format(not fmt.double)
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    if name in ("FP_FADD", "FP_FSUB", "FP_FMUL", "FP_FDIV"):
        fn = {"FP_FADD": "add", "FP_FSUB": "sub", "FP_FMUL": "mul", "FP_FDIV": "div"}[name]
        result = getattr(sf, prefix + fn)(fmt.soft(a), fmt.soft(b))
    elif name == "FP_FSQRT":
        result = getattr(sf, prefix + "sqrt")(fmt.soft(a))
    elif name in FMA_OPS:
        neg_product = name in ("FP_FNMSUB", "FP_FNMADD")
        neg_addend = name in ("FP_FMSUB", "FP_FNMADD")
        x = negate(fmt, a) if neg_product else a
        z = negate(fmt, c) if neg_addend else c
        result = getattr(sf, prefix + "mul_add")(fmt.soft(x), fmt.soft(b), fmt.soft(z))
    elif name == "FP_FCVT_F_F":
        fn = "f32_to_f64" if fmt.double else "f64_to_f32"
        result = getattr(sf, fn)(other.soft(a))
    elif name in TO_INT:
        kind, width, signed = TO_INT[name]
        value = getattr(sf, prefix + "to_" + kind)(fmt.soft(a), ROUNDING[rm], True).to_int()
        value &= (1 << width) - 1
        if width == 32 and value >> 31:
            value |= BOX
        return value, int(sf.get_exception_flags()), False
    else:
        kind, cls, width, signed = FROM_INT[name]
        value = integer & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        result = getattr(sf, kind + "_to_" + ("f64" if fmt.double else "f32"))(cls.from_int(value))
    return bits_of(result), int(sf.get_exception_flags()), True


def arithmetic_operands(fmt, name, rng, index):
    """Operands a, b, c for one vector: special pairs first, then crafted classes."""
    specials = fmt.specials()
    bias = fmt.bias()
    emax = (1 << fmt.exp_bits) - 2
    if name == "FP_FCVT_F_F":
        fmt = Format(not fmt.double)     # operands in the source format
        specials = fmt.specials()
        bias = fmt.bias()
        emax = (1 << fmt.exp_bits) - 2
    if index < len(specials) ** 2:
        a, b = specials[index // len(specials)], specials[index % len(specials)]
        return a, b, rng.choice(specials + [fmt.random_value(rng)])
    kind = rng.randrange(9 if name in TO_INT else 8)
    if kind == 8:                                   # integer range limits
        edge = rng.choice([1 << 31, (1 << 31) - 1, 1 << 32, (1 << 32) - 1, 1 << 63, 1 << 64, 0, 1])
        value = rng.choice([1, -1]) * (edge + rng.choice([-1, -0.75, -0.5, -0.25, 0, 0.25, 0.5, 0.75]))
        packed = struct.pack(">d", value) if fmt.double else struct.pack(">f", value)
        return int.from_bytes(packed, "big"), 0, 0
    if kind == 0:                                   # random bits and specials
        return fmt.random_value(rng), fmt.random_value(rng), fmt.random_value(rng)
    if kind == 1:                                   # near cancellation
        a = fmt.near(rng, rng.randrange(1, emax))
        b = fmt.make(rng.randrange(2), bias, rng.getrandbits(fmt.man_bits))
        ea = (a >> fmt.man_bits) & ((1 << fmt.exp_bits) - 1)
        c = negate(fmt, a) ^ rng.getrandbits(4)
        if name in ("FP_FADD", "FP_FSUB"):
            b = fmt.near(rng, ea) if rng.randrange(2) else (negate(fmt, a) ^ rng.getrandbits(3))
        return a, b, c
    if kind == 2:                                   # overflow boundary
        a = fmt.near(rng, emax - rng.randrange(3))
        b = fmt.near(rng, bias + rng.randrange(3))
        return a, b, fmt.near(rng, emax)
    if kind == 3:                                   # underflow boundary
        a = fmt.near(rng, rng.randrange(1, 6))
        b = fmt.make(rng.randrange(2), bias - rng.randrange(0, 3), ((1 << fmt.man_bits) - 1) ^ rng.getrandbits(3))
        c = fmt.near(rng, 1) if rng.randrange(2) else rng.getrandbits(fmt.man_bits)
        return a, b, c
    if kind == 4:                                   # products on a tie
        a = fmt.few_bits(rng, bias + rng.randrange(-3, 4))
        b = fmt.few_bits(rng, bias + rng.randrange(-3, 4))
        return a, b, (0 if rng.randrange(2) else fmt.near(rng, bias - fmt.man_bits - 1))
    if kind == 5:                                   # sums on a tie
        ea = rng.randrange(fmt.man_bits + 2, emax)
        a = fmt.make(rng.randrange(2), ea, rng.getrandbits(fmt.man_bits))
        half = fmt.make(rng.randrange(2), ea - fmt.man_bits - 1, 0)
        one = fmt.make(0, bias, 0)
        if name in ("FP_FADD", "FP_FSUB"):
            return a, half, a
        return a, one, half
    if kind == 6:                                   # subnormals
        sub = rng.getrandbits(fmt.man_bits) | (rng.randrange(2) << (fmt.width - 1))
        return sub, fmt.random_value(rng), (rng.getrandbits(fmt.man_bits) if rng.randrange(2) else fmt.random_value(rng))
    # near one and integer-valued
    return (fmt.near(rng, bias + rng.randrange(0, 70)), fmt.near(rng, bias),
            fmt.near(rng, bias + rng.randrange(-60, 60)))


def arithmetic_vectors(name, fmt, rng, count):
    """Rounding ops: every rounding mode, dynamic rounding and reserved frm values."""
    out = []
    for i in range(count):
        a, b, c = arithmetic_operands(fmt, name, rng, i)
        integer = rng.getrandbits(64)
        if rng.randrange(4) == 0:
            integer = rng.choice([0, 1, MASK64, 1 << 63, (1 << 63) - 1, 1 << 31, (1 << 31) - 1,
                                  0xFFFF_FFFF, rng.getrandbits(24), rng.getrandbits(54)])
        rm = i % 6
        frm = rng.randrange(5)
        if rm == 5:
            rm = RM_DYN
        if i % 97 == 96:
            rm, frm = RM_DYN, rng.randrange(5, 8)
        source_fmt = Format(not fmt.double) if name == "FP_FCVT_F_F" else fmt
        reg_a = register_value(source_fmt, rng, a)
        reg_b = register_value(fmt, rng, b)
        reg_c = register_value(fmt, rng, c)
        if rm == RM_DYN and frm > 4:
            out.append((rm, frm, reg_a, reg_b, reg_c, integer, 0, 0, 1))
            continue
        op_fmt = source_fmt if name in ("FP_FCVT_F_F",) else fmt
        value, flags, is_float = arithmetic(
            fmt, name, op_fmt.unbox(reg_a), fmt.unbox(reg_b), fmt.unbox(reg_c), integer,
            frm if rm == RM_DYN else rm)
        if is_float:
            value = fmt.box(value)
        out.append((rm, frm, reg_a, reg_b, reg_c, integer, value, flags, 0))
    return out


# ============================================================================
# VECTOR FILES
# ============================================================================
GROUPS = {
    "fsgnj": ["FP_FSGNJ", "FP_FSGNJN", "FP_FSGNJX"],
    "fminmax": ["FP_FMIN", "FP_FMAX"],
    "fcmp": ["FP_FEQ", "FP_FLT", "FP_FLE"],
    "fclass": ["FP_FCLASS"],
    "fmv": ["FP_FMV_X_F", "FP_FMV_F_X"],
    "fadd": ["FP_FADD", "FP_FSUB", "FP_FMUL"],
    "fma": ["FP_FMADD", "FP_FMSUB", "FP_FNMSUB", "FP_FNMADD"],
    "fdiv": ["FP_FDIV", "FP_FSQRT"],
    "fcvt": ["FP_FCVT_F_F", "FP_FCVT_W_F", "FP_FCVT_WU_F", "FP_FCVT_L_F", "FP_FCVT_LU_F",
             "FP_FCVT_F_W", "FP_FCVT_F_WU", "FP_FCVT_F_L", "FP_FCVT_F_LU"],
}
ARITHMETIC = {"fadd", "fma", "fdiv", "fcvt"}


def register_value(fmt, rng, bits):
    if fmt.double:
        return bits
    if rng.randrange(12) == 0:
        return rng.getrandbits(32) << 32 | bits   # not NaN-boxed
    return BOX | bits


def vectors(name, fmt, rng, count):
    specials = fmt.specials()
    out = []
    for i in range(count):
        if i < len(specials) ** 2 and name not in ("FP_FCLASS", "FP_FMV_X_F", "FP_FMV_F_X"):
            a_bits, b_bits = specials[i // len(specials)], specials[i % len(specials)]
        elif i < len(specials):
            a_bits, b_bits = specials[i], fmt.random_value(rng)
        else:
            a_bits, b_bits = fmt.random_value(rng), fmt.random_value(rng)
            if rng.randrange(8) == 0:
                b_bits = a_bits
        reg_a = register_value(fmt, rng, a_bits)
        reg_b = register_value(fmt, rng, b_bits)
        integer = rng.getrandbits(64)
        result, flags, illegal = reference(fmt, name, reg_a, reg_b, integer)
        out.append((0, 0, reg_a, reg_b, 0, integer, result, flags, illegal))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=400, help="short-pipe vectors per op and precision")
    parser.add_argument("--arith-count", type=int, default=1200,
                        help="rounding-op vectors per op and precision")
    args = parser.parse_args()

    codes = fp_op_codes()
    rng = random.Random(args.seed)
    OUTPUT.mkdir(parents=True, exist_ok=True)
    for group, names in GROUPS.items():
        lines = []
        for name in names:
            for double in (False, True):
                fmt = Format(double)
                if group in ARITHMETIC:
                    rows = arithmetic_vectors(name, fmt, rng, args.arith_count)
                else:
                    rows = vectors(name, fmt, rng, args.count)
                for rm, frm, reg_a, reg_b, reg_c, integer, result, flags, illegal in rows:
                    lines.append(f"a5{codes[name]:02x}{fmt.size:02x}{rm:02x}{frm:02x}"
                                 f"{reg_a:016x}{reg_b:016x}{reg_c:016x}"
                                 f"{integer:016x}{result & MASK64:016x}{flags:02x}{illegal:02x}")
        header = "// Written by dv/unit/fpu/gen_fpu_vectors.py from SoftFloat; regenerate, do not edit\n"
        (OUTPUT / f"{group}.hex").write_text(header + "\n".join(lines) + "\n")
        print(f"{group}.hex: {len(lines)} vectors")


if __name__ == "__main__":
    main()
