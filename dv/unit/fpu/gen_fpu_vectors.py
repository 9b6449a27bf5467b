#!/usr/bin/env python3
"""Write FP test vectors for the short FP pipe from SoftFloat (softfloatpy)."""

import argparse
import pathlib
import random
import re

import softfloatpy as sf

ROOT = pathlib.Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "enc_pkg.sv"
OUTPUT = ROOT / "dv" / "tests" / "cases" / "fpu"

MASK64 = (1 << 64) - 1
BOX = 0xFFFF_FFFF_0000_0000
QNAN_S = 0x7FC0_0000
QNAN_D = 0x7FF8_0000_0000_0000
FLAG_NV = 0x10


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
# VECTOR FILES
# ============================================================================
GROUPS = {
    "fsgnj": ["FP_FSGNJ", "FP_FSGNJN", "FP_FSGNJX"],
    "fminmax": ["FP_FMIN", "FP_FMAX"],
    "fcmp": ["FP_FEQ", "FP_FLT", "FP_FLE"],
    "fclass": ["FP_FCLASS"],
    "fmv": ["FP_FMV_X_F", "FP_FMV_F_X"],
    "unsupported": ["FP_FADD", "FP_FMUL", "FP_FMADD", "FP_FDIV", "FP_FSQRT", "FP_FCVT_F_F",
                    "FP_FCVT_W_F", "FP_FCVT_F_L"],
}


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
        out.append((reg_a, reg_b, integer) + reference(fmt, name, reg_a, reg_b, integer))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=400, help="vectors per op and precision")
    args = parser.parse_args()

    codes = fp_op_codes()
    rng = random.Random(args.seed)
    OUTPUT.mkdir(parents=True, exist_ok=True)
    for group, names in GROUPS.items():
        lines = []
        for name in names:
            for double in (False, True):
                fmt = Format(double)
                count = 40 if group == "unsupported" else args.count
                for reg_a, reg_b, integer, result, flags, illegal in vectors(name, fmt, rng, count):
                    lines.append(f"a5{codes[name]:02x}{fmt.size:02x}{reg_a:016x}{reg_b:016x}"
                                 f"{integer:016x}{result & MASK64:016x}{flags:02x}{illegal:02x}")
        (OUTPUT / f"{group}.hex").write_text("\n".join(lines) + "\n")
        print(f"{group}.hex: {len(lines)} vectors")


if __name__ == "__main__":
    main()
