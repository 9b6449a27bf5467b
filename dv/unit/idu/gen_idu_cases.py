#!/usr/bin/env python3
import argparse
import pathlib
import random
import shutil
import subprocess
import tempfile

# Enumerations of enc_pkg
FU = dict(NONE=0, ALU=1, BR=2, MUL=3, DIV=4, SYS=5, LD=6, STA=7, STD=8,
          FMA=9, FMISC=10, FDIV=11)
ALU = {n: i for i, n in enumerate(
    "ADD SUB SLL SLT SLTU XOR SRL SRA OR AND LUI AUIPC ADDW SUBW SLLW SRLW SRAW".split())}
BR = {n: i for i, n in enumerate("BEQ BNE BLT BGE BLTU BGEU JAL JALR".split())}
MUL = {n: i for i, n in enumerate("MUL MULH MULHSU MULHU MULW".split())}
DIV = {n: i for i, n in enumerate("DIV DIVU REM REMU DIVW DIVUW REMW REMUW".split())}
MEM = {n: i for i, n in enumerate(
    "LOAD STORE LR SC AMOSWAP AMOADD AMOXOR AMOAND AMOOR AMOMIN AMOMAX AMOMINU AMOMAXU".split())}
SYS = {n: i for i, n in enumerate(
    ("CSRRW CSRRS CSRRC CSRRWI CSRRSI CSRRCI ECALL EBREAK MRET SRET WFI FENCE FENCE_I SFENCE_VMA "
     "HFENCE_VVMA HFENCE_GVMA").split())}
FP = {n: i for i, n in enumerate(
    ("FADD FSUB FMUL FMADD FMSUB FNMSUB FNMADD FDIV FSQRT FSGNJ FSGNJN FSGNJX FMIN FMAX "
     "FEQ FLT FLE FCLASS FMV_X_F FMV_F_X FCVT_F_F FCVT_W_F FCVT_WU_F FCVT_L_F FCVT_LU_F "
     "FCVT_F_W FCVT_F_WU FCVT_F_L FCVT_F_LU").split())}
BRK = dict(NONE=0, COND=1, JAL=2, CALL=3, RET=4, JALR=5)
EXC_ILLEGAL = 2
EXC_VIRTUAL_INSTR = 22
RM_HYP = 1
RM_HLVX = 2
SIZE = dict(B=0, H=1, W=2, D=3)
RM = dict(rne=0, rtz=1, rdn=2, rup=3, rmm=4, dyn=7)
CSRS = [0x001, 0x002, 0x003, 0x100, 0x105, 0x140, 0x180, 0x300, 0x305, 0x341,
        0x342, 0x7C0, 0xB00, 0xC00, 0xF14]

# Machine state of each run
FIELDS = "priv fs tvm tw tsr virt vs_fs hu vtvm vtw vtsr".split()


def state(priv, fs=1, tvm=0, tw=0, tsr=0, virt=0, vs_fs=0, hu=0, vtvm=0, vtw=0, vtsr=0):
    return dict(priv=priv, fs=fs, tvm=tvm, tw=tw, tsr=tsr, virt=virt, vs_fs=vs_fs, hu=hu,
                vtvm=vtvm, vtw=vtw, vtsr=vtsr)


RUNS = {
    0: state(3),                                    # machine mode, FP on
    1: state(3, fs=0),                              # FP off
    2: state(1, tvm=1, tw=1, tsr=1),                # HS with TVM, TW, TSR
    3: state(1),                                    # HS
    4: state(0),                                    # U
    5: state(0, hu=1),                              # U with hstatus.HU
    6: state(1, tvm=1, tsr=1, virt=1, vs_fs=1),     # VS: mstatus TVM and TSR do not apply
    7: state(1, virt=1, vs_fs=1, vtvm=1, vtw=1, vtsr=1),  # VS with VTVM, VTW, VTSR
    8: state(0, virt=1, vs_fs=1, hu=1),             # VU
    9: state(0, tw=1, virt=1, vs_fs=1),             # VU with TW
    10: state(1, tw=1, virt=1, vs_fs=1, vtw=1),     # VS with TW and VTW
    11: state(1, virt=1, vs_fs=0),                  # VS, vsstatus.FS off
    12: state(1, fs=0, virt=1, vs_fs=1),            # VS, mstatus.FS off
}
RUN_BASE = 0x8000_0000
RUN_STRIDE = 0x0010_0000


def x(i):
    return (0, i)


def f(i):
    return (1, i)


def uop(fu, op, size=0, sign=0, rm=0, s1=None, s2=None, s3=None, d=None,
        imm=0, at_head=0, exc=0):
    return dict(fu=FU[fu], op=op, size=size, sign=sign, rm=rm, s1=s1, s2=s2,
                s3=s3, d=d, imm=imm & 0xFFFF_FFFF, at_head=at_head, exc=exc)


class Case:
    def __init__(self, text, uops, kind="NONE", serial=0, alone=0, fp=False,
                 word=None, length=None, trap=0):
        self.text = text
        self.trap = trap
        self.uops = uops
        self.kind = BRK[kind]
        self.serial = serial
        self.alone = alone or serial
        self.fp = fp
        self.word = word
        self.length = length


def illegal(text, word, length=4, cause=EXC_ILLEGAL):
    return Case(text, [uop("NONE", 0, imm=word, exc=cause)], alone=1, word=word, length=length)


def virtual(text, word):
    return illegal(text, word, cause=EXC_VIRTUAL_INSTR)


def trapped(cause, text, word, case):
    """The case itself, or its exception carrier when cause is not zero."""
    return case if cause == 0 else illegal(text, word, cause=cause)


def sx(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def link(reg):
    return reg in (1, 5)


def jalr_kind(rd, rs1):
    if link(rd):
        return "CALL"
    if rd == 0 and link(rs1):
        return "RET"
    return "JALR"


# ============================================================================
# FORMS
# ============================================================================
def base_forms(rng):
    r = lambda: rng.randrange(32)
    cases = []
    imm12 = lambda: rng.choice([0, 1, -1, 2047, -2048, rng.randrange(-2048, 2048)])

    for name, op in [("addi", "ADD"), ("slti", "SLT"), ("sltiu", "SLTU"), ("xori", "XOR"),
                     ("ori", "OR"), ("andi", "AND")]:
        rd, rs1, imm = r(), r(), imm12()
        cases.append(Case(f"{name} x{rd}, x{rs1}, {imm}",
                          [uop("ALU", ALU[op], s1=x(rs1), d=x(rd), imm=imm)]))
    for name, op, top in [("slli", "SLL", 64), ("srli", "SRL", 64), ("srai", "SRA", 64),
                          ("slliw", "SLLW", 32), ("srliw", "SRLW", 32), ("sraiw", "SRAW", 32)]:
        rd, rs1, sh = r(), r(), rng.randrange(top)
        cases.append(Case(f"{name} x{rd}, x{rs1}, {sh}",
                          [uop("ALU", ALU[op], s1=x(rs1), d=x(rd), imm=sh)]))
    rd, rs1, imm = r(), r(), imm12()
    cases.append(Case(f"addiw x{rd}, x{rs1}, {imm}",
                      [uop("ALU", ALU["ADDW"], s1=x(rs1), d=x(rd), imm=imm)]))
    for name, fu, op in ([(n.lower(), "ALU", ALU[n]) for n in
                          "ADD SUB SLL SLT SLTU XOR SRL SRA OR AND ADDW SUBW SLLW SRLW SRAW".split()]
                         + [(n.lower(), "MUL", MUL[n]) for n in "MUL MULH MULHSU MULHU MULW".split()]
                         + [(n.lower(), "DIV", DIV[n]) for n in
                            "DIV DIVU REM REMU DIVW DIVUW REMW REMUW".split()]):
        rd, rs1, rs2 = r(), r(), r()
        cases.append(Case(f"{name} x{rd}, x{rs1}, x{rs2}",
                          [uop(fu, op, s1=x(rs1), s2=x(rs2), d=x(rd))]))
    for name, op in [("lui", "LUI"), ("auipc", "AUIPC")]:
        rd, imm = r(), rng.choice([0, 0xFFFFF, 0x80000, rng.randrange(1 << 20)])
        cases.append(Case(f"{name} x{rd}, {imm:#x}", [uop("ALU", ALU[op], d=x(rd), imm=imm << 12)]))
    for name, size, sign in [("lb", "B", 1), ("lh", "H", 1), ("lw", "W", 1), ("ld", "D", 1),
                             ("lbu", "B", 0), ("lhu", "H", 0), ("lwu", "W", 0)]:
        rd, rs1, imm = r(), r(), imm12()
        cases.append(Case(f"{name} x{rd}, {imm}(x{rs1})",
                          [uop("LD", MEM["LOAD"], size=SIZE[size], sign=sign, s1=x(rs1),
                               d=x(rd), imm=imm)]))
    for name, size in [("sb", "B"), ("sh", "H"), ("sw", "W"), ("sd", "D")]:
        rs2, rs1, imm = r(), r(), imm12()
        cases.append(Case(f"{name} x{rs2}, {imm}(x{rs1})",
                          [uop("STA", MEM["STORE"], size=SIZE[size], s1=x(rs1), imm=imm),
                           uop("STD", MEM["STORE"], size=SIZE[size], s2=x(rs2))]))
    for name, op in [("beq", "BEQ"), ("bne", "BNE"), ("blt", "BLT"), ("bge", "BGE"),
                     ("bltu", "BLTU"), ("bgeu", "BGEU")]:
        rs1, rs2 = r(), r()
        off = rng.choice([4, -4096, 4094, 2 * rng.randrange(-2048, 2048)])
        cases.append(Case(f"{name} x{rs1}, x{rs2}, .{off:+d}",
                          [uop("BR", BR[op], s1=x(rs1), s2=x(rs2), imm=off)], kind="COND"))
    rd = rng.choice([0, 1, 5, r()])
    off = rng.choice([4, -(1 << 20), (1 << 20) - 2, 2 * rng.randrange(-(1 << 19), 1 << 19)])
    cases.append(Case(f"jal x{rd}, .{off:+d}", [uop("BR", BR["JAL"], d=x(rd), imm=off)],
                      kind="CALL" if link(rd) else "JAL"))
    rd, rs1, imm = rng.choice([0, 1, 5, r()]), rng.choice([1, 5, r()]), imm12()
    cases.append(Case(f"jalr x{rd}, {imm}(x{rs1})",
                      [uop("BR", BR["JALR"], s1=x(rs1), d=x(rd), imm=imm)], kind=jalr_kind(rd, rs1)))
    return cases


def system_forms(rng):
    r = lambda: rng.randrange(32)
    cases = []
    fence_sets = ["i", "o", "r", "w", "iorw", "rw", "ow"]
    bits = lambda s: sum({"i": 8, "o": 4, "r": 2, "w": 1}[c] for c in s)
    pred, succ = rng.choice(fence_sets), rng.choice(fence_sets)
    cases.append(Case(f"fence {pred}, {succ}",
                      [uop("SYS", SYS["FENCE"], imm=(bits(pred) << 4) | bits(succ), at_head=1)],
                      serial=1))
    cases.append(Case("fence.tso", [uop("SYS", SYS["FENCE"], imm=sx(0x833, 12), at_head=1)],
                      serial=1))
    cases.append(Case("fence.i", [uop("SYS", SYS["FENCE_I"], at_head=1)], serial=1))
    for name in ["ecall", "ebreak"]:
        cases.append(Case(name, [uop("SYS", SYS[name.upper()], at_head=1)], serial=1))
    for name, op in [("csrrw", "CSRRW"), ("csrrs", "CSRRS"), ("csrrc", "CSRRC")]:
        rd, rs1, csr = r(), r(), rng.choice(CSRS)
        cases.append(Case(f"{name} x{rd}, {csr:#x}, x{rs1}",
                          [uop("SYS", SYS[op], s1=x(rs1), d=x(rd), imm=(rs1 << 12) | csr,
                               at_head=1)], serial=1, fp=csr <= 3))
    for name, op in [("csrrwi", "CSRRWI"), ("csrrsi", "CSRRSI"), ("csrrci", "CSRRCI")]:
        rd, zimm, csr = r(), r(), rng.choice(CSRS)
        cases.append(Case(f"{name} x{rd}, {csr:#x}, {zimm}",
                          [uop("SYS", SYS[op], d=x(rd), imm=(zimm << 12) | csr, at_head=1)],
                          serial=1, fp=csr <= 3))
    for sfx, size in [("w", "W"), ("d", "D")]:
        for name, op in [("amoswap", "AMOSWAP"), ("amoadd", "AMOADD"), ("amoxor", "AMOXOR"),
                         ("amoand", "AMOAND"), ("amoor", "AMOOR"), ("amomin", "AMOMIN"),
                         ("amomax", "AMOMAX"), ("amominu", "AMOMINU"), ("amomaxu", "AMOMAXU"),
                         ("sc", "SC")]:
            rd, rs1, rs2 = r(), r(), r()
            order = rng.choice(["", ".aq", ".rl", ".aqrl"])
            cases.append(Case(f"{name}.{sfx}{order} x{rd}, x{rs2}, (x{rs1})",
                              [uop("STA", MEM[op], size=SIZE[size], s1=x(rs1), d=x(rd), at_head=1),
                               uop("STD", MEM[op], size=SIZE[size], s2=x(rs2), at_head=1)],
                              serial=1))
        rd, rs1 = r(), r()
        cases.append(Case(f"lr.{sfx} x{rd}, (x{rs1})",
                          [uop("LD", MEM["LR"], size=SIZE[size], sign=1, s1=x(rs1), d=x(rd),
                               at_head=1)], serial=1))
    return cases


def privileged_forms(rng, st):
    """Instructions whose legality depends on the privilege state."""
    priv, virt = st["priv"], st["virt"]
    ill, vi = EXC_ILLEGAL, EXC_VIRTUAL_INSTR
    mret = ill if priv != 3 else 0
    if virt:
        sret = vi if priv == 0 or st["vtsr"] else 0
        sfence = vi if priv == 0 or st["vtvm"] else 0
    else:
        sret = ill if priv == 0 or (st["tsr"] and priv == 1) else 0
        sfence = ill if priv == 0 or (st["tvm"] and priv == 1) else 0
    if st["tw"]:
        wfi = ill if priv != 3 else 0
    elif virt:
        wfi = vi if priv == 0 or st["vtw"] else 0
    else:
        wfi = ill if priv == 0 else 0
    cases = []
    for name, op, cause in [("mret", "MRET", mret), ("sret", "SRET", sret), ("wfi", "WFI", wfi)]:
        word = {"mret": 0x30200073, "sret": 0x10200073, "wfi": 0x10500073}[name]
        cases.append(trapped(cause, name, word,
                             Case(name, [uop("SYS", SYS[op], at_head=1)], serial=1)))
    rs1, rs2 = rng.randrange(32), rng.randrange(32)
    word = (0b0001001 << 25) | (rs2 << 20) | (rs1 << 15) | 0x73
    text = f"sfence.vma x{rs1}, x{rs2}"
    cases.append(trapped(sfence, text, word,
                         Case(text, [uop("SYS", SYS["SFENCE_VMA"], s1=x(rs1), s2=x(rs2), at_head=1)],
                              serial=1)))
    return cases


def hypervisor_forms(rng, st):
    """HLV, HLVX, HSV and HFENCE, with the trap each mode gives them."""
    r = lambda: rng.randrange(32)
    priv, virt = st["priv"], st["virt"]
    if virt:
        mem = EXC_VIRTUAL_INSTR
    else:
        mem = EXC_ILLEGAL if priv == 0 and not st["hu"] else 0
    cases = []
    loads = [("hlv.b", "B", 1, 0), ("hlv.bu", "B", 0, 0), ("hlv.h", "H", 1, 0),
             ("hlv.hu", "H", 0, 0), ("hlv.w", "W", 1, 0), ("hlv.wu", "W", 0, 0),
             ("hlv.d", "D", 1, 0), ("hlvx.hu", "H", 0, 1), ("hlvx.wu", "W", 0, 1)]
    for name, size, sign, hlvx in loads:
        rd, rs1 = r(), r()
        rm = RM_HYP | (RM_HLVX if hlvx else 0)
        text = f"{name} x{rd}, (x{rs1})"
        cases.append(Case(text, [uop("LD", MEM["LOAD"], size=SIZE[size], sign=sign, rm=rm,
                                     s1=x(rs1), d=x(rd))], trap=mem))
    for name, size in [("hsv.b", "B"), ("hsv.h", "H"), ("hsv.w", "W"), ("hsv.d", "D")]:
        rs2, rs1 = r(), r()
        text = f"{name} x{rs2}, (x{rs1})"
        cases.append(Case(text, [uop("STA", MEM["STORE"], size=SIZE[size], rm=RM_HYP, s1=x(rs1)),
                                 uop("STD", MEM["STORE"], size=SIZE[size], s2=x(rs2))], trap=mem))
    for name, op in [("hfence.vvma", "HFENCE_VVMA"), ("hfence.gvma", "HFENCE_GVMA")]:
        if virt:
            cause = EXC_VIRTUAL_INSTR
        elif priv == 0 or (op == "HFENCE_GVMA" and priv == 1 and st["tvm"]):
            cause = EXC_ILLEGAL
        else:
            cause = 0
        rs1, rs2 = r(), r()
        text = f"{name} x{rs1}, x{rs2}"
        cases.append(Case(text, [uop("SYS", SYS[op], s1=x(rs1), s2=x(rs2), at_head=1)],
                          serial=1, trap=cause))
    return cases


def hypervisor_reserved():
    """Encodings next to the hypervisor forms that no instruction uses."""
    rows = [
        ("hlv.d with rs2 00001", 0x6C1140F3), ("hlvx.bu (rs2 00011)", 0x603140F3),
        ("hlvx.du (rs2 00011)", 0x6C3140F3), ("hlv.w with rs2 00010", 0x682140F3),
        ("hsv.b with rd", 0x622340F3), ("system funct3 100 funct7 0111000", 0x700140F3),
        ("hfence.vvma with rd", 0x228380F3), ("hfence.gvma with rd", 0x62A480F3),
    ]
    return [illegal(text, word) for text, word in rows]


def fp_forms(rng):
    r = lambda: rng.randrange(32)
    cases = []
    rms = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
    for p, size in [("s", SIZE["W"]), ("d", SIZE["D"])]:
        width = "w" if p == "s" else "d"
        rd, rs1, imm = r(), r(), rng.randrange(-2048, 2048)
        cases.append(Case(f"fl{width} f{rd}, {imm}(x{rs1})",
                          [uop("LD", MEM["LOAD"], size=size, s1=x(rs1), d=f(rd), imm=imm)], fp=True))
        rs2, rs1, imm = r(), r(), rng.randrange(-2048, 2048)
        cases.append(Case(f"fs{width} f{rs2}, {imm}(x{rs1})",
                          [uop("STA", MEM["STORE"], size=size, s1=x(rs1), imm=imm),
                           uop("STD", MEM["STORE"], size=size, s2=f(rs2))], fp=True))
        for name, op in [("fmadd", "FMADD"), ("fmsub", "FMSUB"), ("fnmsub", "FNMSUB"),
                         ("fnmadd", "FNMADD")]:
            rd, a, b, c, rm = r(), r(), r(), r(), rng.choice(rms)
            cases.append(Case(f"{name}.{p} f{rd}, f{a}, f{b}, f{c}, {rm}",
                              [uop("FMA", FP[op], size=size, rm=RM[rm], s1=f(a), s2=f(b), s3=f(c),
                                   d=f(rd))], fp=True))
        for name, fu, op in [("fadd", "FMA", "FADD"), ("fsub", "FMA", "FSUB"),
                             ("fmul", "FMA", "FMUL"), ("fdiv", "FDIV", "FDIV")]:
            rd, a, b, rm = r(), r(), r(), rng.choice(rms)
            cases.append(Case(f"{name}.{p} f{rd}, f{a}, f{b}, {rm}",
                              [uop(fu, FP[op], size=size, rm=RM[rm], s1=f(a), s2=f(b), d=f(rd))],
                              fp=True))
        rd, a, rm = r(), r(), rng.choice(rms)
        cases.append(Case(f"fsqrt.{p} f{rd}, f{a}, {rm}",
                          [uop("FDIV", FP["FSQRT"], size=size, rm=RM[rm], s1=f(a), d=f(rd))],
                          fp=True))
        for name, op, f3 in [("fsgnj", "FSGNJ", 0), ("fsgnjn", "FSGNJN", 1), ("fsgnjx", "FSGNJX", 2),
                             ("fmin", "FMIN", 0), ("fmax", "FMAX", 1)]:
            rd, a, b = r(), r(), r()
            cases.append(Case(f"{name}.{p} f{rd}, f{a}, f{b}",
                              [uop("FMISC", FP[op], size=size, rm=f3, s1=f(a), s2=f(b), d=f(rd))],
                              fp=True))
        for name, op, f3 in [("feq", "FEQ", 2), ("flt", "FLT", 1), ("fle", "FLE", 0)]:
            rd, a, b = r(), r(), r()
            cases.append(Case(f"{name}.{p} x{rd}, f{a}, f{b}",
                              [uop("FMISC", FP[op], size=size, rm=f3, s1=f(a), s2=f(b), d=x(rd))],
                              fp=True))
        for it, op_to, op_from in [("w", "FCVT_W_F", "FCVT_F_W"), ("wu", "FCVT_WU_F", "FCVT_F_WU"),
                                   ("l", "FCVT_L_F", "FCVT_F_L"), ("lu", "FCVT_LU_F", "FCVT_F_LU")]:
            rd, a, rm = r(), r(), rng.choice(rms)
            cases.append(Case(f"fcvt.{it}.{p} x{rd}, f{a}, {rm}",
                              [uop("FMISC", FP[op_to], size=size, rm=RM[rm], s1=f(a), d=x(rd))],
                              fp=True))
            rd, a = r(), r()
            if p == "d" and it in ("w", "wu"):
                # Exact conversion: the assembler writes rne
                text, rm = f"fcvt.{p}.{it} f{rd}, x{a}", "rne"
            else:
                rm = rng.choice(rms)
                text = f"fcvt.{p}.{it} f{rd}, x{a}, {rm}"
            cases.append(Case(text, [uop("FMISC", FP[op_from], size=size, rm=RM[rm], s1=x(a),
                                         d=f(rd))], fp=True))
        rd, a = r(), r()
        cases.append(Case(f"fmv.x.{width} x{rd}, f{a}",
                          [uop("FMISC", FP["FMV_X_F"], size=size, rm=0, s1=f(a), d=x(rd))], fp=True))
        rd, a = r(), r()
        cases.append(Case(f"fclass.{p} x{rd}, f{a}",
                          [uop("FMISC", FP["FCLASS"], size=size, rm=1, s1=f(a), d=x(rd))], fp=True))
        rd, a = r(), r()
        cases.append(Case(f"fmv.{width}.x f{rd}, x{a}",
                          [uop("FMISC", FP["FMV_F_X"], size=size, rm=0, s1=x(a), d=f(rd))], fp=True))
    rd, a, rm = r(), r(), rng.choice(rms)
    cases.append(Case(f"fcvt.s.d f{rd}, f{a}, {rm}",
                      [uop("FMISC", FP["FCVT_F_F"], size=SIZE["W"], rm=RM[rm], s1=f(a), d=f(rd))],
                      fp=True))
    rd, a = r(), r()
    cases.append(Case(f"fcvt.d.s f{rd}, f{a}",
                      [uop("FMISC", FP["FCVT_F_F"], size=SIZE["D"], rm=0, s1=f(a), d=f(rd))],
                      fp=True))
    return cases


def compressed_forms(rng):
    cases = []
    rp = lambda: rng.randrange(8, 16)
    rn = lambda: rng.randrange(1, 32)
    r = lambda: rng.randrange(32)
    imm6 = lambda: rng.choice([-32, 31, -1, 1, rng.randrange(-32, 32)])

    def c(text, uops, **kw):
        for u in uops:
            u["rvc"] = 1
        cases.append(Case(text, uops, **kw))

    rd, imm = rp(), 4 * rng.randrange(1, 256)
    c(f"c.addi4spn x{rd}, sp, {imm}", [uop("ALU", ALU["ADD"], s1=x(2), d=x(rd), imm=imm)])
    rd, rs1, imm = rp(), rp(), 8 * rng.randrange(32)
    c(f"c.fld f{rd}, {imm}(x{rs1})",
      [uop("LD", MEM["LOAD"], size=SIZE["D"], s1=x(rs1), d=f(rd), imm=imm)], fp=True)
    rd, rs1, imm = rp(), rp(), 4 * rng.randrange(32)
    c(f"c.lw x{rd}, {imm}(x{rs1})",
      [uop("LD", MEM["LOAD"], size=SIZE["W"], sign=1, s1=x(rs1), d=x(rd), imm=imm)])
    rd, rs1, imm = rp(), rp(), 8 * rng.randrange(32)
    c(f"c.ld x{rd}, {imm}(x{rs1})",
      [uop("LD", MEM["LOAD"], size=SIZE["D"], sign=1, s1=x(rs1), d=x(rd), imm=imm)])
    rs2, rs1, imm = rp(), rp(), 8 * rng.randrange(32)
    c(f"c.fsd f{rs2}, {imm}(x{rs1})",
      [uop("STA", MEM["STORE"], size=SIZE["D"], s1=x(rs1), imm=imm),
       uop("STD", MEM["STORE"], size=SIZE["D"], s2=f(rs2))], fp=True)
    rs2, rs1, imm = rp(), rp(), 4 * rng.randrange(32)
    c(f"c.sw x{rs2}, {imm}(x{rs1})",
      [uop("STA", MEM["STORE"], size=SIZE["W"], s1=x(rs1), imm=imm),
       uop("STD", MEM["STORE"], size=SIZE["W"], s2=x(rs2))])
    rs2, rs1, imm = rp(), rp(), 8 * rng.randrange(32)
    c(f"c.sd x{rs2}, {imm}(x{rs1})",
      [uop("STA", MEM["STORE"], size=SIZE["D"], s1=x(rs1), imm=imm),
       uop("STD", MEM["STORE"], size=SIZE["D"], s2=x(rs2))])
    c("c.nop", [uop("ALU", ALU["ADD"], s1=x(0), d=x(0), imm=0)])
    rd, imm = rn(), rng.choice([i for i in range(-32, 32) if i != 0])
    c(f"c.addi x{rd}, {imm}", [uop("ALU", ALU["ADD"], s1=x(rd), d=x(rd), imm=imm)])
    rd, imm = rn(), imm6()
    c(f"c.addiw x{rd}, {imm}", [uop("ALU", ALU["ADDW"], s1=x(rd), d=x(rd), imm=imm)])
    rd, imm = rn(), imm6()
    c(f"c.li x{rd}, {imm}", [uop("ALU", ALU["ADD"], s1=x(0), d=x(rd), imm=imm)])
    imm = 16 * rng.choice([i for i in range(-32, 32) if i != 0])
    c(f"c.addi16sp sp, {imm}", [uop("ALU", ALU["ADD"], s1=x(2), d=x(2), imm=imm)])
    rd = rng.choice([i for i in range(1, 32) if i != 2])
    nz = rng.choice([i for i in range(-32, 32) if i != 0])
    c(f"c.lui x{rd}, {nz & 0xFFFFF:#x}", [uop("ALU", ALU["LUI"], d=x(rd), imm=nz << 12)])
    for name, op in [("c.srli", "SRL"), ("c.srai", "SRA")]:
        rd, sh = rp(), rng.randrange(1, 64)
        c(f"{name} x{rd}, {sh}", [uop("ALU", ALU[op], s1=x(rd), d=x(rd), imm=sh)])
    rd, imm = rp(), imm6()
    c(f"c.andi x{rd}, {imm}", [uop("ALU", ALU["AND"], s1=x(rd), d=x(rd), imm=imm)])
    for name, op in [("c.sub", "SUB"), ("c.xor", "XOR"), ("c.or", "OR"), ("c.and", "AND"),
                     ("c.subw", "SUBW"), ("c.addw", "ADDW")]:
        rd, rs2 = rp(), rp()
        c(f"{name} x{rd}, x{rs2}", [uop("ALU", ALU[op], s1=x(rd), s2=x(rs2), d=x(rd))])
    off = 2 * rng.randrange(-1024, 1024)
    c(f"c.j .{off:+d}", [uop("BR", BR["JAL"], d=x(0), imm=off)], kind="JAL")
    for name, op in [("c.beqz", "BEQ"), ("c.bnez", "BNE")]:
        rs1, off = rp(), 2 * rng.randrange(-128, 128)
        c(f"{name} x{rs1}, .{off:+d}", [uop("BR", BR[op], s1=x(rs1), s2=x(0), imm=off)], kind="COND")
    rd, sh = rn(), rng.randrange(1, 64)
    c(f"c.slli x{rd}, {sh}", [uop("ALU", ALU["SLL"], s1=x(rd), d=x(rd), imm=sh)])
    rd, imm = r(), 8 * rng.randrange(64)
    c(f"c.fldsp f{rd}, {imm}(sp)",
      [uop("LD", MEM["LOAD"], size=SIZE["D"], s1=x(2), d=f(rd), imm=imm)], fp=True)
    rd, imm = rn(), 4 * rng.randrange(64)
    c(f"c.lwsp x{rd}, {imm}(sp)",
      [uop("LD", MEM["LOAD"], size=SIZE["W"], sign=1, s1=x(2), d=x(rd), imm=imm)])
    rd, imm = rn(), 8 * rng.randrange(64)
    c(f"c.ldsp x{rd}, {imm}(sp)",
      [uop("LD", MEM["LOAD"], size=SIZE["D"], sign=1, s1=x(2), d=x(rd), imm=imm)])
    rs1 = rng.choice([1, 5, rn()])
    c(f"c.jr x{rs1}", [uop("BR", BR["JALR"], s1=x(rs1), d=x(0), imm=0)], kind=jalr_kind(0, rs1))
    rd, rs2 = rn(), rn()
    c(f"c.mv x{rd}, x{rs2}", [uop("ALU", ALU["ADD"], s1=x(0), s2=x(rs2), d=x(rd))])
    c("c.ebreak", [uop("SYS", SYS["EBREAK"], at_head=1)], serial=1)
    rs1 = rn()
    c(f"c.jalr x{rs1}", [uop("BR", BR["JALR"], s1=x(rs1), d=x(1), imm=0)], kind="CALL")
    rd, rs2 = rn(), rn()
    c(f"c.add x{rd}, x{rs2}", [uop("ALU", ALU["ADD"], s1=x(rd), s2=x(rs2), d=x(rd))])
    rs2, imm = r(), 8 * rng.randrange(64)
    c(f"c.fsdsp f{rs2}, {imm}(sp)",
      [uop("STA", MEM["STORE"], size=SIZE["D"], s1=x(2), imm=imm),
       uop("STD", MEM["STORE"], size=SIZE["D"], s2=f(rs2))], fp=True)
    rs2, imm = r(), 4 * rng.randrange(64)
    c(f"c.swsp x{rs2}, {imm}(sp)",
      [uop("STA", MEM["STORE"], size=SIZE["W"], s1=x(2), imm=imm),
       uop("STD", MEM["STORE"], size=SIZE["W"], s2=x(rs2))])
    rs2, imm = r(), 8 * rng.randrange(64)
    c(f"c.sdsp x{rs2}, {imm}(sp)",
      [uop("STA", MEM["STORE"], size=SIZE["D"], s1=x(2), imm=imm),
       uop("STD", MEM["STORE"], size=SIZE["D"], s2=x(rs2))])
    return cases


def reserved_encodings():
    """Encodings the specification reserves, written as words."""
    rows = [
        ("c.unimp (all zero)", 0x0000, 2), ("c.addi4spn zero immediate", 0x0004, 2),
        ("quadrant 0 funct3 100", 0x8000, 2), ("c.addiw x0", 0x2005, 2),
        ("c.lui zero immediate", 0x6281, 2), ("c.lwsp x0", 0x4002, 2),
        ("c.ldsp x0", 0x6002, 2), ("c.jr x0", 0x8002, 2),
        ("quadrant 1 reserved arithmetic", 0x9C41, 2), ("c.addi16sp zero", 0x6101, 2),
        ("all ones", 0xFFFFFFFF, 4), ("branch funct3 010", 0x00002063, 4),
        ("load funct3 111", 0x00007003, 4), ("sll with funct7 0100000", 0x40001033, 4),
        ("slli funct6 000001", 0x04001013, 4), ("op-imm-32 funct3 010", 0x0000201B, 4),
        ("sraiw funct7 0100001", 0x4200501B, 4), ("jalr funct3 001", 0x00001067, 4),
        ("misc-mem funct3 010", 0x0000200F, 4), ("system funct3 100", 0x00004073, 4),
        ("ecall with rd", 0x000000F3, 4), ("amo funct5 00110", 0x3000202F, 4),
        ("lr.w with rs2", 0x1010202F, 4), ("amo funct3 000", 0x0000002F, 4),
        ("fadd.s rm 101", 0x0031D0D3, 4), ("fadd.s rm 110", 0x0031E0D3, 4),
        ("fmadd.d rm 101", 0x2231D0C3, 4), ("fadd.h (no Zfh)", 0x043100D3, 4),
        ("fsqrt.s rs2 set", 0x581110D3, 4), ("fcvt.w.s rs2 4", 0xC04100D3, 4),
        ("flq width 100", 0x00004087, 4), ("fsgnj.s funct3 011", 0x203130D3, 4),
        ("op-fp funct5 11111", 0xF80000D3, 4), ("op-32 funct7 0000010", 0x0400003B, 4),
        ("fmin.s funct3 010", 0x280020D3, 4), ("feq.d funct3 011", 0xA20030D3, 4),
    ]
    return [illegal(text, word, length) for text, word, length in rows]


# ============================================================================
# ASSEMBLY
# ============================================================================
def assemble(cases, assembler, objcopy):
    lines = [".text"]
    for case in cases:
        if case.word is not None:
            lines.append(f".half {case.word & 0xFFFF:#x}" if case.length == 2
                         else f".word {case.word:#x}")
        else:
            lines.append(".option rvc" if case.text.startswith("c.") else ".option norvc")
            lines.append(case.text)
    with tempfile.TemporaryDirectory() as tmp:
        src = pathlib.Path(tmp, "cases.s")
        obj = pathlib.Path(tmp, "cases.o")
        binary = pathlib.Path(tmp, "cases.bin")
        src.write_text("\n".join(lines) + "\n")
        subprocess.run([assembler, "-march=rv64gc_h", "-mno-relax", "-o", str(obj), str(src)],
                       check=True)
        subprocess.run([objcopy, "-O", "binary", "-j", ".text", str(obj), str(binary)], check=True)
        data = binary.read_bytes()
    position = 0
    for case in cases:
        low = int.from_bytes(data[position:position + 2], "little")
        length = 4 if (low & 3) == 3 else 2
        word = int.from_bytes(data[position:position + length], "little")
        if case.word is not None:
            assert word == case.word & ((1 << (8 * length)) - 1), case.text
        if case.text.startswith("c.") and case.word is None:
            assert length == 2, case.text
        case.word, case.length = word, length
        position += length
    assert position == len(data), "assembler output does not match the case list"


# ============================================================================
# OUTPUT
# ============================================================================
def reg_field(reg):
    if reg is None:
        return "0 00"
    return f"1 {(reg[0] << 5) | reg[1]:02x}"


def uop_fields(u, first):
    if u is None:
        return " ".join(["0"] * 19)
    dst = u["d"]
    dst_valid = dst is not None and not (dst[0] == 0 and dst[1] == 0)
    return " ".join([
        "1", f"{u['fu']:x}", f"{u['op']:02x}", f"{u['size']:x}", f"{u['sign']:x}", f"{u['rm']:x}",
        reg_field(u["s1"]), reg_field(u["s2"]), reg_field(u["s3"]),
        reg_field(dst) if dst_valid else "0 00", f"{u['imm']:08x}", f"{u['at_head']:x}",
        f"{int(u['exc'] != 0):x}", f"{u['exc']:x}", f"{first:x}"])


def case_line(run, case):
    first, second = case.uops[0], case.uops[1] if len(case.uops) > 1 else None
    return (f"C {run:x} {case.word:08x} {case.length:x} {case.kind:x} {case.serial:x} "
            f"{case.alone:x} {uop_fields(first, 1)} {uop_fields(second, 0)} # {case.text}")


def main():
    # Encodings come from the assembler, expected micro-ops from the mnemonic
    # and its operands, so nothing here is taken from the RTL.
    parser = argparse.ArgumentParser(description="Write the IDU decode case file.")
    parser.add_argument("--out", default="dv/tests/cases/idu/idu_decode_cases.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=4, help="operand draws per form")
    args = parser.parse_args()

    assembler = shutil.which("riscv64-unknown-elf-as")
    objcopy = shutil.which("riscv64-unknown-elf-objcopy")
    if not assembler or not objcopy:
        raise SystemExit("riscv64-unknown-elf binutils not found")

    rng = random.Random(args.seed)
    runs = {}
    full = []
    for _ in range(args.repeat):
        full += base_forms(rng) + system_forms(rng) + fp_forms(rng) + compressed_forms(rng)
    full += reserved_encodings() + hypervisor_reserved()
    full += privileged_forms(rng, RUNS[0]) + hypervisor_forms(rng, RUNS[0])
    runs[0] = full

    # FP state off: every FP form and FP CSR access is illegal
    runs[1] = fp_forms(rng) + compressed_forms(rng) + system_forms(rng) + base_forms(rng)
    for run in (2, 3, 4, 5, 7, 9, 10):
        runs[run] = (privileged_forms(rng, RUNS[run]) + hypervisor_forms(rng, RUNS[run])
                     + base_forms(rng)[:6])
    for run in (6, 8):
        runs[run] = (privileged_forms(rng, RUNS[run]) + hypervisor_forms(rng, RUNS[run])
                     + system_forms(rng) + fp_forms(rng) + compressed_forms(rng))
    for run in (11, 12):
        runs[run] = fp_forms(rng) + compressed_forms(rng) + system_forms(rng) + base_forms(rng)[:6]

    lines = []
    for run, cases in sorted(runs.items()):
        assemble(cases, assembler, objcopy)
        st = RUNS[run]
        fp_on = st["fs"] and (st["vs_fs"] or not st["virt"])
        cases[:] = [illegal(c.text, c.word, c.length) if c.fp and not fp_on
                    else illegal(c.text, c.word, c.length, c.trap) if c.trap else c
                    for c in cases]
        base = RUN_BASE + run * RUN_STRIDE
        fields = " ".join(f"{st[name]:x}" for name in FIELDS)
        lines.append(f"R {run:x} {fields} {base:016x} {len(cases):x}")
        lines += [case_line(run, case) for case in cases]
    # Memory outside the images reads as c.nop at every halfword
    nop = uop("ALU", ALU["ADD"], s1=x(0), d=x(0))
    lines.append(f"F 0 00000001 2 0 0 0 {uop_fields(nop, 1)} {uop_fields(None, 0)} # c.nop")
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"{sum(len(c) for c in runs.values())} cases in {len(runs)} runs written to {args.out}")


if __name__ == "__main__":
    main()
