#!/usr/bin/env python3
"""Constrained-random program generator: writes an assembly test and builds its ELF image."""

import argparse
import os
import random
import subprocess
import sys

# Registers the streams may write. t5 and t6 belong to the trap handler, and
# s0 holds the base of the 256-byte alias window.
FREE_REGISTERS = [f"x{n}" for n in (1, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19,
                                    20, 21, 22, 23, 24, 25, 26, 27, 28, 29)]
FP_REGISTERS = [f"f{n}" for n in range(32)]
WINDOW_BYTES = 256
ALU_OPS = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt", "sltu",
           "addw", "subw", "sllw", "srlw", "sraw", "mul", "mulh", "mulhu", "mulw",
           "div", "divu", "rem", "remu", "divw", "remw"]
IMM_OPS = ["addi", "xori", "ori", "andi", "slti", "sltiu", "addiw"]
SHIFT_OPS = ["slli", "srli", "srai"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]


class Program:
    """Collects lines and hands out labels."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.label_count = 0

    def emit(self, text):
        self.lines.append(f"  {text}")

    def label(self, name):
        self.lines.append(f"{name}:")

    def new_label(self, stem):
        self.label_count += 1
        return f".L{stem}_{self.label_count}"


class Stream:
    """One kind of traffic. Subclasses write a short burst each time they are called."""

    weight = 1

    def __init__(self, program):
        self.program = program
        self.rng = program.rng

    def register(self):
        return self.rng.choice(FREE_REGISTERS)

    def generate(self):
        raise NotImplementedError

    def prologue(self):
        """Lines run once at the start of main, before the registers are set."""
        return []

    def data(self):
        """Lines for the data section."""
        return []

    def text(self):
        """Lines for the text section after main, such as handlers."""
        return []


class DependencyChain(Stream):
    """Each op reads the result of the one before it."""

    weight = 4

    def generate(self):
        p = self.program
        current = self.register()
        p.emit(f"li {current}, {self.rng.randint(-2**40, 2**40)}")
        for _ in range(self.rng.randint(3, 10)):
            target = self.register()
            kind = self.rng.random()
            if kind < 0.55:
                p.emit(f"{self.rng.choice(ALU_OPS)} {target}, {current}, {self.register()}")
            elif kind < 0.8:
                p.emit(f"{self.rng.choice(IMM_OPS)} {target}, {current}, "
                       f"{self.rng.randint(-2048, 2047)}")
            else:
                p.emit(f"{self.rng.choice(SHIFT_OPS)} {target}, {current}, "
                       f"{self.rng.randint(0, 63)}")
            current = target


class AliasStream(Stream):
    """Stores and loads that overlap inside one 256-byte window."""

    weight = 4

    def generate(self):
        p = self.program
        for _ in range(self.rng.randint(3, 8)):
            if self.rng.random() < 0.5:
                name, size = self.rng.choice(STORES)
                offset = self.rng.randrange(0, WINDOW_BYTES, size)
                p.emit(f"{name} {self.register()}, {offset}(s0)")
            else:
                name, size = self.rng.choice(LOADS)
                offset = self.rng.randrange(0, WINDOW_BYTES, size)
                p.emit(f"{name} {self.register()}, {offset}(s0)")


class BranchStream(Stream):
    """Forward branches on data, some placed in the last slot of a group."""

    weight = 3

    def generate(self):
        p = self.program
        skip = p.new_label("skip")
        if self.rng.random() < 0.5:
            # A taken jump ends a group, so the branch two ops later is in slot 2
            start = p.new_label("group")
            p.emit(f"j {start}")
            p.label(start)
            p.emit(f"addi {self.register()}, {self.register()}, {self.rng.randint(-64, 64)}")
            p.emit(f"xor {self.register()}, {self.register()}, {self.register()}")
        p.emit(f"{self.rng.choice(BRANCHES)} {self.register()}, {self.register()}, {skip}")
        for _ in range(self.rng.randint(1, 4)):
            p.emit(f"addi {self.register()}, {self.register()}, {self.rng.randint(-100, 100)}")
        p.label(skip)


class LoopStream(Stream):
    """A short counted loop, so the predictor trains and then mispredicts the exit."""

    weight = 1

    def generate(self):
        p = self.program
        counter = self.register()
        top = p.new_label("loop")
        p.emit(f"li {counter}, {self.rng.randint(2, 12)}")
        p.label(top)
        work = self.register()
        while work == counter:
            work = self.register()
        p.emit(f"add {work}, {work}, {counter}")
        p.emit(f"addi {counter}, {counter}, -1")
        p.emit(f"bnez {counter}, {top}")


class CsrStream(Stream):
    """CSR writes and reads with architectural side effects only."""

    weight = 1

    def generate(self):
        p = self.program
        choice = self.rng.randrange(4)
        value = self.register()
        if choice == 0:
            p.emit(f"csrw mscratch, {value}")
            p.emit(f"csrr {self.register()}, mscratch")
        elif choice == 1:
            p.emit(f"csrrwi {self.register()}, frm, {self.rng.randint(0, 4)}")
        elif choice == 2:
            p.emit(f"csrrs {self.register()}, fflags, {value}")
        else:
            p.emit(f"csrrc {self.register()}, mscratch, {value}")


class FpStream(Stream):
    """Dependent chains of FP arithmetic, conversions, divides and square roots in both
    precisions, with static and dynamic rounding."""

    weight = 2
    ROUNDING = ["rne", "rtz", "rdn", "rup", "rmm", None]
    TO_INT = ["w", "wu", "l", "lu"]

    def fp_register(self):
        return self.rng.choice(FP_REGISTERS)

    def rounding(self):
        mode = self.rng.choice(self.ROUNDING)
        return f", {mode}" if mode else ""

    def from_integer(self, target, suffix, source):
        """Integer to FP; a word into double is exact and takes no rounding mode."""
        kind = self.rng.choice(self.TO_INT)
        exact = suffix == "d" and kind in ("w", "wu")
        self.program.emit(f"fcvt.{suffix}.{kind} {target}, {source}"
                          f"{'' if exact else self.rounding()}")

    def seed_value(self, target, suffix):
        """A start value: an integer converted, or raw bits that may be NaN or subnormal."""
        p = self.program
        if self.rng.random() < 0.6:
            self.from_integer(target, suffix, self.register())
        else:
            move = "fmv.d.x" if suffix == "d" else "fmv.w.x"
            p.emit(f"{move} {target}, {self.register()}")

    def generate(self):
        p = self.program
        suffix = self.rng.choice(["s", "d"])
        if self.rng.random() < 0.3:
            p.emit(f"csrwi frm, {self.rng.randint(0, 4)}")
        current = self.fp_register()
        other = self.fp_register()
        self.seed_value(current, suffix)
        self.seed_value(other, suffix)
        for _ in range(self.rng.randint(3, 8)):
            target = self.fp_register()
            kind = self.rng.random()
            if kind < 0.25:
                op = self.rng.choice(["fadd", "fsub", "fmul", "fdiv"])
                p.emit(f"{op}.{suffix} {target}, {current}, {other}{self.rounding()}")
            elif kind < 0.5:
                op = self.rng.choice(["fmadd", "fmsub", "fnmsub", "fnmadd"])
                p.emit(f"{op}.{suffix} {target}, {current}, {other}, "
                       f"{self.rng.choice([current, other, self.fp_register()])}{self.rounding()}")
            elif kind < 0.6:
                p.emit(f"fsqrt.{suffix} {target}, {current}{self.rounding()}")
            elif kind < 0.7:
                # Change precision; widening is exact and takes no rounding mode
                if suffix == "d":
                    p.emit(f"fcvt.s.d {target}, {current}{self.rounding()}")
                    suffix = "s"
                else:
                    p.emit(f"fcvt.d.s {target}, {current}")
                    suffix = "d"
                other = target
            elif kind < 0.85:
                # Through an integer register and back
                middle = self.register()
                kind_int = self.rng.choice(self.TO_INT)
                p.emit(f"fcvt.{kind_int}.{suffix} {middle}, {current}{self.rounding()}")
                self.from_integer(target, suffix, middle)
            else:
                op = self.rng.choice(["fmin", "fmax", "fsgnj", "fsgnjn", "fsgnjx"])
                p.emit(f"{op}.{suffix} {target}, {current}, {other}")
            current = target
        move = "fmv.x.d" if suffix == "d" else "fmv.x.w"
        p.emit(f"{move} {self.register()}, {current}")
        p.emit(f"frflags {self.register()}")
        if self.rng.random() < 0.1:
            # A reserved frm makes a dynamic-rounding op illegal, and the handler steps over it
            p.emit(f"csrwi frm, {self.rng.randint(5, 7)}")
            p.emit(f"fadd.{suffix} {self.fp_register()}, {current}, {current}")
            p.emit(f"csrwi frm, {self.rng.randint(0, 4)}")


class TrapStream(Stream):
    """Synchronous exceptions that the default handler steps over."""

    weight = 1

    def generate(self):
        p = self.program
        choice = self.rng.randrange(4)
        if choice == 0:
            p.emit("ecall")
        elif choice == 1:
            p.emit("ebreak")
        elif choice == 2:
            p.emit(".word 0")
        else:
            p.emit(f"ld {self.register()}, {self.rng.choice([1, 3, 5, 7])}(s0)")
        p.emit(f"mv {self.register()}, t6")


AMO_OPS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu",
           "amomaxu"]
ORDERINGS = ["", ".aq", ".rl", ".aqrl"]
FENCES = ["fence", "fence rw, rw", "fence r, rw", "fence rw, w", "fence w, r", "fence.tso",
          "fence iorw, iorw", "fence o, i"]
IO_BASE = 0x4000_0000
IO_BYTES = 256


class AmoStream(Stream):
    """AMOs of every kind, width and ordering on the alias window."""

    weight = 2

    def generate(self):
        p = self.program
        for _ in range(self.rng.randint(1, 4)):
            width, size = self.rng.choice([(".w", 4), (".d", 8)])
            offset = self.rng.randrange(0, WINDOW_BYTES, size)
            address = self.register()
            p.emit(f"addi {address}, s0, {offset}")
            p.emit(f"{self.rng.choice(AMO_OPS)}{width}{self.rng.choice(ORDERINGS)} "
                   f"{self.register()}, {self.register()}, ({address})")


class LrScStream(Stream):
    """An LR/SC increment whose retry count is left out of the comparison, and
    an SC to another address after an LR, which fails on both sides."""

    weight = 2

    def generate(self):
        p = self.program
        width, size = self.rng.choice([(".w", 4), (".d", 8)])
        offset = self.rng.randrange(0, WINDOW_BYTES, size)
        address, value, status = self.register(), self.register(), self.register()
        while len({address, value, status}) < 3:
            value, status = self.register(), self.register()
        if self.rng.random() < 0.7:
            region = p.new_label("lrsc").lstrip(".L")
            retry = p.new_label("retry")
            p.emit(f"addi {address}, s0, {offset}")
            p.lines.append(f"  .globl enc_free_{region}_begin")
            p.label(f"enc_free_{region}_begin")
            p.label(retry)
            p.emit(f"lr{width}{self.rng.choice(ORDERINGS)} {value}, ({address})")
            p.emit(f"addi {value}, {value}, {self.rng.randint(-64, 64)}")
            p.emit(f"sc{width}{self.rng.choice(ORDERINGS)} {status}, {value}, ({address})")
            p.emit(f"bnez {status}, {retry}")
            p.lines.append(f"  .globl enc_free_{region}_end")
            p.label(f"enc_free_{region}_end")
            p.emit(f"li {value}, 0")
            p.emit(f"li {status}, 0")
        else:
            other = (offset + 64) % WINDOW_BYTES
            p.emit(f"addi {address}, s0, {offset}")
            p.emit(f"lr{width} {value}, ({address})")
            p.emit(f"addi {address}, s0, {other}")
            p.emit(f"sc{width} {status}, {value}, ({address})")


class FenceStream(Stream):
    """Fences with every predecessor and successor set between window accesses."""

    weight = 1

    def generate(self):
        p = self.program
        for _ in range(self.rng.randint(1, 3)):
            name, size = self.rng.choice(STORES)
            p.emit(f"{name} {self.register()}, {self.rng.randrange(0, WINDOW_BYTES, size)}(s0)")
            p.emit(self.rng.choice(FENCES))
            name, size = self.rng.choice(LOADS)
            p.emit(f"{name} {self.register()}, {self.rng.randrange(0, WINDOW_BYTES, size)}(s0)")


class IoStream(Stream):
    """Uncached stores and loads of every size in the I/O region."""

    weight = 1

    def generate(self):
        p = self.program
        base = self.register()
        p.emit(f"li {base}, {IO_BASE:#x}")
        for _ in range(self.rng.randint(2, 6)):
            if self.rng.random() < 0.5:
                name, size = self.rng.choice(STORES)
            else:
                name, size = self.rng.choice(LOADS)
            target = self.register()
            while target == base and name in dict(LOADS):
                target = self.register()
            p.emit(f"{name} {target}, {self.rng.randrange(0, IO_BYTES, size)}({base})")
            if name in dict(LOADS) and target == base:
                break
# Windows of the page-table stream: virtual base, size and the physical base
# they map, also read by the trace converter to turn store addresses
# physical. The 4 KiB window maps the arena page by page, the others map the
# image region at 0x8000_0000, and the 512 GiB window (Sv48 only) maps
# physical address zero.
VM_ARENA_PAGES = 16
VM_ARENA_BYTES = 256       # bytes used at the start of each arena page
VM_WINDOW_4K = 0x1_0000_0000
VM_WINDOW_2M = 0x1_0020_0000
VM_WINDOW_1G = 0x1_4000_0000
VM_WINDOW_512G = 0x100_0000_0000
VM_IMAGE = 0x8000_0000
PTE_ALL = 0xCF             # V, R, W, X, A and D
SPARE_PAGE = 4096


class PageTableStream(Stream):
    """Loads and stores through random 4 KiB, 2 MiB, 1 GiB and 512 GiB leaves.

    Runs in S mode with Sv39 or Sv48. Leaves lose A, D, W, R or V or gain U,
    each change followed by a fence that covers it, in every form. The trap
    handler walks the tables of satp to the faulting leaf, gives it every
    permission, fences its address and retries. satp switches between two
    address spaces (ASIDs 1 and 2) that share the 4 KiB and 2 MiB tables and
    have their own 1 GiB and 512 GiB leaves. tp holds the handler's save
    area and gp is 1 in Sv48 runs.
    """

    weight = 8

    def __init__(self, program):
        super().__init__(program)
        # Global bits of the shared leaves: arena pages and the 2 MiB leaf
        self.global_leaf = {}

    def prologue(self):
        return [line.strip() for line in """
la tp, vm_save
la t0, vm_trap
csrw stvec, t0
la t0, enc_run_mode
ld t0, 0(t0)
srli t0, t0, 60
addi gp, t0, -8
la t0, enc_pt_spare + 4096
la t1, vm_arena
srli t1, t1, 2
ori t1, t1, 0xcf
li t2, 16
li t3, 1024
101:
sd t1, 0(t0)
add t1, t1, t3
addi t0, t0, 8
addi t2, t2, -1
bnez t2, 101b
la t0, enc_pt_spare
la t1, enc_pt_spare + 4096
srli t1, t1, 2
ori t1, t1, 1
sd t1, 0(t0)
li t1, (0x80000000 >> 2) | 0xcf
sd t1, 8(t0)
la t0, enc_pt_giga
la t1, enc_pt_spare + 2 * 4096
li t2, 512
102:
ld t3, 0(t0)
sd t3, 0(t1)
addi t0, t0, 8
addi t1, t1, 8
addi t2, t2, -1
bnez t2, 102b
la t1, enc_pt_spare
srli t1, t1, 2
ori t1, t1, 1
la t0, enc_pt_giga
sd t1, 32(t0)
la t0, enc_pt_spare + 2 * 4096
sd t1, 32(t0)
li t1, (0x80000000 >> 2) | 0xcf
la t0, enc_pt_giga
sd t1, 40(t0)
la t0, enc_pt_spare + 2 * 4096
sd t1, 40(t0)
csrr t0, satp
la t1, vm_satp
sd t0, 0(t1)
srli t2, t0, 60
slli t2, t2, 60
li t3, 2
slli t3, t3, 44
or t2, t2, t3
la t3, enc_pt_spare + 2 * 4096
beqz gp, 104f
la t0, enc_pt_root
la t1, enc_pt_spare + 3 * 4096
li t3, 512
103:
ld a0, 0(t0)
sd a0, 0(t1)
addi t0, t0, 8
addi t1, t1, 8
addi t3, t3, -1
bnez t3, 103b
la t1, enc_pt_spare + 3 * 4096
la t3, enc_pt_spare + 2 * 4096
srli t3, t3, 2
ori t3, t3, 1
sd t3, 0(t1)
li t3, 0xcf
sd t3, 16(t1)
la t0, enc_pt_root
sd t3, 16(t0)
la t3, enc_pt_spare + 3 * 4096
104:
srli t3, t3, 12
or t2, t2, t3
la t1, vm_satp
sd t2, 8(t1)
sfence.vma
""".strip().splitlines()]

    def data(self):
        lines = ["  .align 12", "vm_arena:"]
        for _ in range(VM_ARENA_PAGES):
            for _ in range(VM_ARENA_BYTES // 8):
                lines.append(f"  .dword {self.rng.getrandbits(64):#x}")
            lines.append("  .align 12")
        lines += ["  .align 3", "vm_save:", "  .dword 0, 0, 0, 0", "vm_satp:", "  .dword 0, 0",
                  "  .globl enc_va_windows", "enc_va_windows:",
                  f"  .dword {VM_WINDOW_4K:#x}, {VM_ARENA_PAGES * 4096:#x}, vm_arena",
                  f"  .dword {VM_WINDOW_2M:#x}, 0x200000, {VM_IMAGE:#x}",
                  f"  .dword {VM_WINDOW_1G:#x}, 0x40000000, {VM_IMAGE:#x}",
                  f"  .dword {VM_WINDOW_512G:#x}, 0x8000000000, 0",
                  "  .dword 0, 0, 0"]
        return lines

    @staticmethod
    def handler():
        return [line.strip() for line in """
.align 2
vm_trap:
sd t0, 0(tp)
sd t1, 8(tp)
sd t2, 16(tp)
sd t3, 24(tp)
csrr t6, scause
addi t0, t6, -12
beqz t0, 2f
addi t0, t6, -13
beqz t0, 2f
addi t0, t6, -15
beqz t0, 2f
1:
csrr t5, sepc
lhu t0, 0(t5)
andi t0, t0, 3
addi t0, t0, -3
bnez t0, 5f
addi t5, t5, 2
5:
addi t5, t5, 2
csrw sepc, t5
addi t0, t6, -8
sltiu t0, t0, 2
beqz t0, 6f
li t6, 11
j 6f
2:
csrr t5, stval
csrr t0, satp
srli t1, t0, 60
addi t1, t1, -6
slli t0, t0, 20
srli t0, t0, 8
3:
slli t2, t1, 3
add t2, t2, t1
addi t2, t2, 12
srl t2, t5, t2
andi t2, t2, 511
slli t2, t2, 3
add t3, t0, t2
ld t2, 0(t3)
beqz t2, 1b
andi t0, t2, 15
addi t0, t0, -1
bnez t0, 4f
beqz t1, 1b
addi t1, t1, -1
srli t0, t2, 10
slli t0, t0, 12
j 3b
4:
ori t2, t2, 0xcf
andi t2, t2, -17
sd t2, 0(t3)
sfence.vma t5
6:
ld t0, 0(tp)
ld t1, 8(tp)
ld t2, 16(tp)
ld t3, 24(tp)
sret
""".strip().splitlines()]

    def pair(self):
        first = self.register()
        second = self.register()
        while second == first:
            second = self.register()
        return first, second

    def access(self, window=None, page=None):
        p = self.program
        base, scratch = self.pair()
        value = self.register()
        window = window or self.rng.choice(["4k", "2m", "1g", "512g"])
        store = self.rng.random() < 0.5
        name, size = self.rng.choice(STORES if store else LOADS)
        if page is None:
            page = self.rng.randrange(VM_ARENA_PAGES)
        offset = self.rng.randrange(0, VM_ARENA_BYTES, size)
        skip = None
        if window == "512g":
            skip = p.new_label("sv39")
            p.emit(f"beqz gp, {skip}")
        if window == "4k":
            p.emit(f"li {base}, {VM_WINDOW_4K + page * 4096 + offset:#x}")
        else:
            delta = {"2m": VM_WINDOW_2M - VM_IMAGE, "1g": VM_WINDOW_1G - VM_IMAGE,
                     "512g": VM_WINDOW_512G}[window]
            if self.rng.random() < 0.3:
                # Through the alias window of AliasStream, at s0
                offset = self.rng.randrange(0, WINDOW_BYTES, size)
                p.emit(f"li {scratch}, {delta + offset:#x}")
                p.emit(f"add {base}, {scratch}, s0")
            else:
                p.emit(f"la {base}, vm_arena + {page * 4096 + offset}")
                p.emit(f"li {scratch}, {delta:#x}")
                p.emit(f"add {base}, {base}, {scratch}")
        p.emit(f"{name} {value}, 0({base})")
        if skip:
            p.label(skip)

    def fence(self, vaddr, asids):
        """A random fence form that covers vaddr in the given ASIDs (None: global)."""
        p = self.program
        address, asid = self.pair()
        form = self.rng.choice(["all", "address", "asid", "both"])
        if asids is None and form in ("asid", "both"):
            form = "all" if form == "asid" else "address"
        if form == "all":
            p.emit("sfence.vma")
            return
        p.emit(f"li {address}, {vaddr:#x}")
        if form == "address":
            p.emit(f"sfence.vma {address}")
            return
        for number in asids:
            p.emit(f"li {asid}, {number}")
            p.emit(f"sfence.vma {'zero' if form == 'asid' else address}, {asid}")

    def change(self):
        p = self.program
        entry, value = self.pair()
        leaf = self.rng.choice(["4k", "2m", "1g", "512g"])
        space = self.rng.choice([1, 2])
        skip = None
        page = self.rng.randrange(VM_ARENA_PAGES)
        if leaf == "4k":
            address = f"enc_pt_spare + {SPARE_PAGE + 8 * page}"
            vaddr = VM_WINDOW_4K + page * 4096 + self.rng.randrange(4096)
        elif leaf == "2m":
            address = "enc_pt_spare + 8"
            vaddr = VM_WINDOW_2M + self.rng.randrange(1 << 21)
        elif leaf == "1g":
            address = "enc_pt_giga + 40" if space == 1 else f"enc_pt_spare + {2 * SPARE_PAGE + 40}"
            vaddr = VM_WINDOW_1G + self.rng.randrange(1 << 30)
        else:
            skip = p.new_label("sv39")
            p.emit(f"beqz gp, {skip}")
            address = "enc_pt_root + 16" if space == 1 else f"enc_pt_spare + {3 * SPARE_PAGE + 16}"
            # Any piece of the 512 GiB page
            vaddr = VM_WINDOW_512G + self.rng.randrange(1 << 39)
        shared = leaf in ("4k", "2m")
        edits = ["andi {0}, {0}, -65", "andi {0}, {0}, -129", "andi {0}, {0}, -5",
                 "andi {0}, {0}, -2", "andi {0}, {0}, -7", "ori {0}, {0}, 16"]
        if shared:
            edits.append("xori {0}, {0}, 32")
        edit = self.rng.choice(edits)
        p.emit(f"la {entry}, {address}")
        p.emit(f"ld {value}, 0({entry})")
        p.emit(edit.format(value))
        p.emit(f"sd {value}, 0({entry})")
        key = address
        was_global = self.global_leaf.get(key, False)
        if edit.startswith("xori"):
            self.global_leaf[key] = not was_global
        # A leaf that was or is global is fenced without an ASID
        if was_global or self.global_leaf.get(key, False):
            asids = None
        else:
            asids = [1, 2] if shared else [space]
        self.fence(vaddr, asids)
        if skip:
            p.label(skip)

        # Most changes are tried at once, so the fault comes while the
        # fence's effects are fresh
        if self.rng.random() < 0.7:
            self.access(leaf, page)

    def generate(self):
        p = self.program
        kind = self.rng.random()
        if kind < 0.4:
            self.access()
        elif kind < 0.75:
            self.change()
        elif kind < 0.85:
            offset = self.rng.choice([0, 8])
            pointer, value = self.pair()
            p.emit(f"la {pointer}, vm_satp")
            p.emit(f"ld {value}, {offset}({pointer})")
            p.emit(f"csrw satp, {value}")
        elif kind < 0.95:
            bit = self.rng.choice(["0x40000", "0x80000"])
            value = self.register()
            p.emit(f"li {value}, {bit}")
            p.emit(f"{self.rng.choice(['csrs', 'csrc'])} sstatus, {value}")
        else:
            vaddr = self.rng.choice([VM_WINDOW_4K, VM_WINDOW_2M, VM_WINDOW_1G]) \
                + self.rng.randrange(1 << 20)
            self.fence(vaddr, [self.rng.choice([1, 2, 3])])


# Hypervisor CSRs the CSR stream writes, with the mask of bits it changes.
# vsatp, hgatp, henvcfg, htinst, mtinst, htval and mtval2 are only read,
# because a write would change the translation of HLV or is WARL where the
# reference keeps more than the core. hstatus changes only in the bits that
# act in V=1 or on HLV (GVA, SPVP, HU, VTVM, VTW, VTSR).
HYP_WRITTEN = {
    "hedeleg": None, "hideleg": None, "hvip": None, "hcounteren": None,
    "htimedelta": None, "hgeie": None, "hstatus": 0x700340,
    "vsstatus": ~0x2, "vsie": None, "vstvec": None, "vsscratch": None, "vsepc": None,
    "vscause": None, "vstval": None, "vsip": None,
}
HYP_READ = ["vsatp", "hgatp", "henvcfg", "htinst", "htval", "mtinst", "mtval2", "hgeip",
            "hie", "hip"]
HLV_LOADS = [("hlv.b", 1), ("hlv.bu", 1), ("hlv.h", 2), ("hlv.hu", 2), ("hlv.w", 4),
             ("hlv.wu", 4), ("hlv.d", 8)]
HLVX_LOADS = [("hlvx.hu", 2), ("hlvx.wu", 4)]
HSV_STORES = [("hsv.b", 1), ("hsv.h", 2), ("hsv.w", 4), ("hsv.d", 8)]

# PMP entry 15 as in the lower-mode runs, so that HLV and HSV of M-mode runs
# pass the PMP check of their V=1 privilege
HYP_MACHINE_INIT = """  .globl enc_machine_init
enc_machine_init:
  li t0, -1
  csrw pmpaddr15, t0
  li t0, 0x1f << 56
  csrw pmpcfg2, t0
  ret"""


class HypervisorCsrStream(Stream):
    """Writes and reads of the hypervisor and VS CSRs.

    The program runs unchanged in every mode: M and HS reach these CSRs, a
    guest raises a virtual-instruction exception and U an illegal
    instruction, which the handlers step over. No write changes what HS or
    M code does, and no VS interrupt can be taken, because hie stays zero.
    """

    weight = 2

    def generate(self):
        p = self.program
        if self.rng.random() < 0.25:
            name = self.rng.choice(HYP_READ)
            p.emit(f"csrr {self.register()}, {name}")
            return
        name = self.rng.choice(sorted(HYP_WRITTEN))
        mask = HYP_WRITTEN[name]
        value = self.register()
        if mask is not None:
            masked = self.register()
            while masked == value:
                masked = self.register()
            p.emit(f"li {masked}, {mask:#x}")
            p.emit(f"and {masked}, {masked}, {value}")
            value = masked
        operation = self.rng.choice(["csrw", "csrs", "csrc"] if mask is None else ["csrs", "csrc"])
        p.emit(f"{operation} {name}, {value}")
        p.emit(f"csrr {self.register()}, {name}")
        p.emit(f"mv {self.register()}, t6")


class HypervisorTrapStream(Stream):
    """HLV, HLVX and HSV on the alias window, misaligned ones among them, and
    hypervisor fences. They run in M, in HS and, with hstatus.HU, in U. A
    guest gets a virtual-instruction exception and U without HU an illegal
    instruction. The handler's cause in t6 is copied after each."""

    weight = 2

    def generate(self):
        p = self.program
        address = self.register()
        choice = self.rng.randrange(6)
        if choice < 4:
            table = [HLV_LOADS, HLV_LOADS, HLVX_LOADS, HSV_STORES][choice]
            name, size = self.rng.choice(table)
            offset = self.rng.randrange(0, WINDOW_BYTES, size)
            if size > 1 and self.rng.random() < 0.15:
                offset = min(offset + self.rng.randrange(1, size), WINDOW_BYTES - size)
            p.emit(f"addi {address}, s0, {offset}")
            target = self.register()
            p.emit(f"{name} {target}, ({address})")
        elif choice == 4:
            p.emit(f"hfence.vvma {self.register()}, {self.register()}")
        else:
            p.emit(f"hfence.gvma {self.rng.choice(['zero', self.register()])}, "
                   f"{self.rng.choice(['zero', self.register()])}")
        p.emit(f"mv {self.register()}, t6")


# Two-stage windows of the guest page-table stream. The G stage maps guest
# physical 0x1_0000_0000 in 4 KiB pages (arena pages 0 to 15, then the two
# VS tables of the fault window) and 0x1_0020_0000 with one 2 MiB leaf on
# the image region. Guest virtual windows, each onto the arena:
#   0x1_0000_0000  VS 4 KiB pages over G 4 KiB pages, the VS tables included
#   0x1_0020_0000  one VS 2 MiB page over G 4 KiB pages
#   0x1_0040_0000  VS 4 KiB pages over the G 2 MiB leaf
#   0x1_4000_0000  one VS 1 GiB page over a G 1 GiB leaf on the image region
#   0x1_8000_0000  VS tables in G pages 16 and 17, which the stream can take away
HVM_GPA = 0x1_0000_0000
HVM_GPA_SUPER = 0x1_0020_0000
HVM_WINDOW_4K = 0x1_0000_0000
HVM_WINDOW_OVER_4K = 0x1_0020_0000
HVM_WINDOW_OVER_2M = 0x1_0040_0000
HVM_WINDOW_1G = 0x1_4000_0000
HVM_WINDOW_TABLES = 0x1_8000_0000
HVM_TABLE_PAGES = (16, 17)
HVM_ASID = 1               # the ASID of the start-up code's vsatp
G_LEAF_ALL = 0xDF          # V, R, W, X, U, A and D
HVM_WINDOWS = ["4k", "over_4k", "over_2m", "1g", "tables"]

HVM_MACHINE_INIT = """  .globl enc_machine_init
enc_machine_init:
  # G stage: slot 4 of the 1 GiB table of either root, slot 5 a 1 GiB leaf
  la t0, hvm_gmega
  srli t0, t0, 2
  ori t0, t0, 1
  li t1, (0x80000000 >> 2) | 0xdf
  la t2, enc_gt_root
  sd t0, 32(t2)
  sd t1, 40(t2)
  la t2, enc_gt_giga
  sd t0, 32(t2)
  sd t1, 40(t2)
  la t2, hvm_gmega
  la t0, hvm_gpage
  srli t0, t0, 2
  ori t0, t0, 1
  sd t0, 0(t2)
  li t1, (0x80000000 >> 2) | 0xdf
  sd t1, 8(t2)
  la t0, hvm_gpage
  la t1, hvm_arena
  srli t1, t1, 2
  ori t1, t1, 0xdf
  li t2, 18
  li t3, 1024
1:
  sd t1, 0(t0)
  add t1, t1, t3
  addi t0, t0, 8
  addi t2, t2, -1
  bnez t2, 1b

  # VS stage: slot 4 a 2 MiB table, slot 5 a 1 GiB leaf, slot 6 the tables
  # in G pages 16 and 17
  la t2, enc_pt_giga
  la t0, hvm_vmega
  srli t0, t0, 2
  ori t0, t0, 1
  sd t0, 32(t2)
  li t0, (0x140000000 >> 2) | 0xcf
  sd t0, 40(t2)
  li t0, ((0x100000000 + 16 * 4096) >> 2) | 1
  sd t0, 48(t2)
  la t2, hvm_vmega
  la t0, hvm_vpage
  srli t0, t0, 2
  ori t0, t0, 1
  sd t0, 0(t2)
  li t0, (0x100000000 >> 2) | 0xcf
  sd t0, 8(t2)
  la t0, hvm_vpage + 4096
  srli t0, t0, 2
  ori t0, t0, 1
  sd t0, 16(t2)
  li t0, ((0x100000000 + 17 * 4096) >> 2) | 1
  la t2, hvm_table
  sd t0, 0(t2)

  # 4 KiB VS leaves: over G 4 KiB pages (18, the tables included), over the
  # G 2 MiB leaf (16), and in the fault window's own table (16)
  la t0, hvm_vpage
  la t2, hvm_table + 4096
  li t1, (0x100000000 >> 2) | 0xcf
  li t3, 1024
  li t4, 18
2:
  sd t1, 0(t0)
  sd t1, 0(t2)
  add t1, t1, t3
  addi t0, t0, 8
  addi t2, t2, 8
  addi t4, t4, -1
  bnez t4, 2b
  la t0, hvm_vpage + 4096
  la t1, hvm_arena
  li t2, 0x80000000
  sub t1, t1, t2
  li t2, 0x100200000
  add t1, t1, t2
  srli t1, t1, 2
  ori t1, t1, 0xcf
  li t4, 16
3:
  sd t1, 0(t0)
  add t1, t1, t3
  addi t0, t0, 8
  addi t4, t4, -1
  bnez t4, 3b
  ret"""


class GuestPageTableStream(PageTableStream):
    """Loads and stores through two-stage windows, run in VS mode with vsatp
    Sv39 or Sv48 under hgatp Sv39x4 or Sv48x4.

    VS leaves lose A, D, W, R or V or gain U, each change followed by a
    guest fence that covers it, and the guest handler of the page-table
    stream repairs them. G leaves lose W, R, X, U, A, D or V, or become
    read-only or execute-only, and HFENCE.GVMA follows. From VS the fence is
    a virtual-instruction exception, and the HS handler fences every VMID
    for the guest. A guest-page fault, also one met on a VS table of the
    fault window, is repaired by the HS handler, which gives the G leaf at
    htval every permission, fences and returns to the access.
    """

    weight = 8

    def prologue(self):
        return ["la tp, vm_save", "la t0, vm_trap", "csrw stvec, t0"]

    def data(self):
        lines = ["  .align 12", "hvm_arena:"]
        for _ in range(VM_ARENA_PAGES):
            for _ in range(VM_ARENA_BYTES // 8):
                lines.append(f"  .dword {self.rng.getrandbits(64):#x}")
            lines.append("  .align 12")
        lines += ["hvm_table:", "  .skip 2 * 4096", "hvm_gmega:", "  .skip 4096",
                  "hvm_gpage:", "  .skip 4096", "hvm_vmega:", "  .skip 4096",
                  "hvm_vpage:", "  .skip 2 * 4096",
                  "  .align 3", "vm_save:", "  .dword 0, 0, 0, 0", "hvm_hs_save:",
                  "  .dword 0",
                  "  .globl enc_va_windows", "enc_va_windows:",
                  f"  .dword {HVM_WINDOW_4K:#x}, {18 * 4096:#x}, hvm_arena",
                  f"  .dword {HVM_WINDOW_OVER_4K:#x}, {18 * 4096:#x}, hvm_arena",
                  f"  .dword {HVM_WINDOW_OVER_2M:#x}, {VM_ARENA_PAGES * 4096:#x}, hvm_arena",
                  f"  .dword {HVM_WINDOW_1G:#x}, 0x40000000, {VM_IMAGE:#x}",
                  f"  .dword {HVM_WINDOW_TABLES:#x}, {VM_ARENA_PAGES * 4096:#x}, hvm_arena",
                  "  .dword 0, 0, 0"]
        return lines

    def text(self):
        handler = """  .globl enc_supervisor_vector
enc_supervisor_vector:
  la t0, hvm_hs_trap
  ret

  # HS handler
  .align 2
hvm_hs_trap:
  csrw sscratch, t0
  la t5, hvm_hs_save
  sd t1, 0(t5)
  csrr t6, scause
  addi t0, t6, -22
  beqz t0, 4f
  addi t0, t6, -20
  bltz t0, 5f
  addi t0, t6, -23
  bgtz t0, 5f

  # Guest-page fault: repair the G leaf of the guest physical page. htinst
  # is read only for the commit comparison.
  csrr t0, htinst
  csrr t5, htval
  srli t5, t5, 10
  li t0, 0x100000
  sub t5, t5, t0
  sltiu t0, t5, 18
  beqz t0, 1f
  slli t5, t5, 3
  la t0, hvm_gpage
  add t5, t5, t0
  j 2f
1:
  addi t5, t5, -512
  sltiu t0, t5, 512
  beqz t0, 5f
  la t5, hvm_gmega + 8
2:
  ld t0, 0(t5)
  ori t0, t0, 0xdf
  sd t0, 0(t5)
  hfence.gvma
  j 7f

  # Virtual instruction: fence for the guest and step over it
4:
  hfence.gvma
5:
  csrr t5, sepc
  lhu t0, 0(t5)
  andi t0, t0, 3
  addi t0, t0, -3
  bnez t0, 6f
  addi t5, t5, 2
6:
  addi t5, t5, 2
  csrw sepc, t5
  addi t0, t6, -8
  sltiu t0, t0, 3
  beqz t0, 7f
  li t6, 11
7:
  la t5, hvm_hs_save
  ld t1, 0(t5)
  csrr t0, sscratch
  sret"""
        return [HVM_MACHINE_INIT, handler]

    def access(self, window=None, page=None):
        p = self.program
        base, scratch = self.pair()
        value = self.register()
        window = window or self.rng.choice(HVM_WINDOWS)
        store = self.rng.random() < 0.5
        name, size = self.rng.choice(STORES if store else LOADS)
        if page is None:
            page = self.rng.randrange(VM_ARENA_PAGES)
        offset = self.rng.randrange(0, VM_ARENA_BYTES, size)
        if window == "1g":
            p.emit(f"la {base}, hvm_arena + {page * 4096 + offset}")
            p.emit(f"li {scratch}, {HVM_WINDOW_1G - VM_IMAGE:#x}")
            p.emit(f"add {base}, {base}, {scratch}")
        else:
            start = {"4k": HVM_WINDOW_4K, "over_4k": HVM_WINDOW_OVER_4K,
                     "over_2m": HVM_WINDOW_OVER_2M, "tables": HVM_WINDOW_TABLES}[window]
            p.emit(f"li {base}, {start + page * 4096 + offset:#x}")
        p.emit(f"{name} {value}, 0({base})")

    def change_gstage(self):
        """A G leaf loses permissions, then the guest's HFENCE.GVMA."""
        p = self.program
        entry, value = self.pair()
        choice = self.rng.random()
        if choice < 0.3:
            page = self.rng.choice(HVM_TABLE_PAGES)
            window = "tables"
        elif choice < 0.8:
            page = self.rng.randrange(VM_ARENA_PAGES)
            window = self.rng.choice(["4k", "over_4k"])
        else:
            page = None
            window = "over_2m"
        edits = ["andi {0}, {0}, -5", "andi {0}, {0}, -3", "andi {0}, {0}, -9",
                 "andi {0}, {0}, -17", "andi {0}, {0}, -65", "andi {0}, {0}, -129",
                 "andi {0}, {0}, -2", "andi {0}, {0}, -133", "andi {0}, {0}, -7"]
        address = "hvm_gmega + 8" if page is None else f"hvm_gpage + {8 * page}"
        p.emit(f"la {entry}, {address}")
        p.emit(f"ld {value}, 0({entry})")
        p.emit(self.rng.choice(edits).format(value))
        p.emit(f"sd {value}, 0({entry})")
        rs1 = self.rng.choice(["zero", entry])
        p.emit(f"hfence.gvma {rs1}, {self.rng.choice(['zero', value])}")
        if self.rng.random() < 0.7:
            access_page = self.rng.randrange(VM_ARENA_PAGES) if page is None or page >= 16 \
                else page
            self.access(window, access_page)

    def change_vs(self):
        """A VS leaf changes as in the one-stage stream, then a guest fence."""
        p = self.program
        entry, value = self.pair()
        leaf = self.rng.choice(["4k", "over_4k", "over_2m", "1g", "tables"])
        page = self.rng.randrange(VM_ARENA_PAGES)
        address = {"4k": f"hvm_vpage + {8 * page}", "over_4k": "hvm_vmega + 8",
                   "over_2m": f"hvm_vpage + {4096 + 8 * page}", "1g": "enc_pt_giga + 40",
                   "tables": f"hvm_table + {4096 + 8 * page}"}[leaf]
        start = {"4k": HVM_WINDOW_4K, "over_4k": HVM_WINDOW_OVER_4K,
                 "over_2m": HVM_WINDOW_OVER_2M, "1g": HVM_WINDOW_1G,
                 "tables": HVM_WINDOW_TABLES}[leaf]
        if leaf in ("over_4k", "1g"):
            vaddr = start + self.rng.randrange(1 << (21 if leaf == "over_4k" else 30))
        else:
            vaddr = start + page * 4096 + self.rng.randrange(4096)
        edits = ["andi {0}, {0}, -65", "andi {0}, {0}, -129", "andi {0}, {0}, -5",
                 "andi {0}, {0}, -2", "andi {0}, {0}, -7", "ori {0}, {0}, 16"]
        p.emit(f"la {entry}, {address}")
        p.emit(f"ld {value}, 0({entry})")
        p.emit(self.rng.choice(edits).format(value))
        p.emit(f"sd {value}, 0({entry})")
        self.fence(vaddr, [HVM_ASID])
        if self.rng.random() < 0.7:
            self.access(leaf, page)

    def generate(self):
        p = self.program
        kind = self.rng.random()
        if kind < 0.4:
            self.access()
        elif kind < 0.65:
            self.change_gstage()
        elif kind < 0.9:
            self.change_vs()
        else:
            bit = self.rng.choice(["0x40000", "0x80000"])
            value = self.register()
            p.emit(f"li {value}, {bit}")
            p.emit(f"{self.rng.choice(['csrs', 'csrc'])} sstatus, {value}")


STREAMS = [DependencyChain, AliasStream, BranchStream, LoopStream, CsrStream, FpStream,
           TrapStream]

# The integer profile leaves out every stream that touches the FPU or its CSRs
PROFILES = {
    "full": STREAMS,
    "int": [DependencyChain, AliasStream, BranchStream, LoopStream, TrapStream],
    "atomic": [DependencyChain, AliasStream, BranchStream, LoopStream, TrapStream, AmoStream,
               LrScStream, FenceStream, IoStream],
    "vm": [DependencyChain, AliasStream, BranchStream, LoopStream, TrapStream, PageTableStream],
    "hyp": [DependencyChain, AliasStream, BranchStream, LoopStream, TrapStream,
            HypervisorCsrStream, HypervisorTrapStream],
    "hvm": [DependencyChain, AliasStream, BranchStream, LoopStream, TrapStream,
            HypervisorTrapStream, GuestPageTableStream],
}


# Interrupt vectors, used with --irq. Slot 0 takes exceptions to the default
# handler of its mode; every interrupt slot enters a handler that restores the
# one register it writes, so the program sees nothing of it. The testbench
# checks the handler's reads of xepc and xcause and lowers the line on the
# xcause read. The start-up code moves the reference's timer compare register
# out of reach, so all six enables are set. The enables, the delegation and
# both vectors are written in M mode before enc_sync, so that the program runs
# unchanged in every privilege mode. The supervisor vector lies among the
# start-up code's supervisor pages, which user runs leave without U.
IRQ_ENABLES = 0xAAA
IRQ_DELEGATED = 0x222   # SSI, STI and SEI to S mode, never taken while the program runs in M
IRQ_STATUS = 0x8A       # MIE, MPIE and SIE
IRQ_VECTOR = """  .text
  .option push
  .option norvc
  .globl enc_machine_init
enc_machine_init:
  li t0, {enables:#x}
  csrs mie, t0
  li t0, {delegated:#x}
  csrs mideleg, t0
  li t0, {status:#x}
  csrs mstatus, t0
  ret

  .globl enc_machine_vector
enc_machine_vector:
  la t0, enc_irq_vector
  ori t0, t0, 1
  ret

  .globl enc_supervisor_vector
enc_supervisor_vector:
  la t0, enc_irq_svector
  ori t0, t0, 1
  ret

  .align 8
  .globl enc_irq_vector
enc_irq_vector:
  j enc_trap_entry
  .rept 16
  j enc_irq_entry
  .endr
enc_irq_entry:
  csrw mscratch, t6
  .globl enc_irq_epc
enc_irq_epc:
  csrr t6, mepc
  .globl enc_irq_cause
enc_irq_cause:
  csrr t6, mcause
  csrr t6, mscratch
  mret
  .globl enc_irq_end
enc_irq_end:

  .section .enc_boot, "ax", @progbits
  .align 8
  .globl enc_irq_svector
enc_irq_svector:
  j enc_supervisor_trap
  .rept 16
  j enc_irq_sentry
  .endr
enc_irq_sentry:
  csrw sscratch, t6
  .globl enc_irq_sepc
enc_irq_sepc:
  csrr t6, sepc
  .globl enc_irq_scause
enc_irq_scause:
  csrr t6, scause
  csrr t6, sscratch
  sret
  .globl enc_irq_send
enc_irq_send:
  .option pop
  .text
"""


def generate(seed, length, profile="full", irq=False, delegate=False):
    rng = random.Random(seed)
    program = Program(rng)
    streams = [kind(program) for kind in PROFILES[profile]]
    weights = [kind.weight for kind in PROFILES[profile]]
    p = program
    p.lines.append('#include "enc_test.h"')
    if profile in ("hyp", "hvm"):
        p.lines.append("  .option arch, +h")
    p.lines.append("  .text")
    p.lines.append("  .globl main")
    p.label("main")
    p.emit("addi sp, sp, -16")
    p.emit("sd ra, 8(sp)")
    p.emit("la s0, alias_window")
    if irq:
        p.lines.append("  .globl enc_irq_on")
        p.label("enc_irq_on")
    for stream in streams:
        for line in stream.prologue():
            p.lines.append(line if line.endswith(":") else f"  {line}")
    for register in FREE_REGISTERS:
        if register != "x1":
            p.emit(f"li {register}, {rng.randint(-2**63, 2**63 - 1)}")
    while len(p.lines) < length:
        rng.choices(streams, weights)[0].generate()
    p.emit("ld ra, 8(sp)")
    p.emit("addi sp, sp, 16")
    p.emit("li a0, 0")
    p.emit("ret")
    if irq:
        p.lines.append(IRQ_VECTOR.format(enables=IRQ_ENABLES,
                                         delegated=IRQ_DELEGATED if delegate else 0,
                                         status=IRQ_STATUS))
    if profile == "vm":
        for line in PageTableStream.handler():
            p.lines.append(line if line.endswith(":") else f"  {line}")
    extra = [HYP_MACHINE_INIT] if profile == "hyp" else []
    if profile == "hvm":
        extra.append("\n".join(line if line.endswith(":") else f"  {line}"
                                for line in PageTableStream.handler()))
    for stream in streams:
        for block in stream.text():
            if block not in extra:
                extra.append(block)
    if extra:
        # The handlers sit in a section of their own without relaxation,
        # because relaxing main moves the code after it off the alignment
        # that a trap vector needs.
        p.lines.append('  .section .text.enc_handlers, "ax", @progbits')
        p.lines.append("  .option push")
        p.lines.append("  .option norvc")
        p.lines.append("  .option norelax")
        p.lines.extend(extra)
        p.lines.append("  .option pop")
    p.lines.append("  .data")
    p.lines.append("  .align 8")
    p.label("alias_window")
    for _ in range(WINDOW_BYTES // 8):
        p.lines.append(f"  .dword {rng.getrandbits(64):#x}")
    for stream in streams:
        p.lines.extend(stream.data())
    return "\n".join(p.lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=600)
    parser.add_argument("--profile", choices=sorted(PROFILES), default="full")
    parser.add_argument("--irq", action="store_true", help="enable interrupts through a vector")
    parser.add_argument("--delegate", action="store_true",
                        help="with --irq, delegate the supervisor interrupts to S mode")
    parser.add_argument("--out", required=True, help="ELF image to write")
    parser.add_argument("--cases", required=True, help="folder with crt0.S and link.ld")
    parser.add_argument("--cc", default="riscv64-unknown-elf-gcc")
    args = parser.parse_args()

    source = os.path.splitext(args.out)[0] + ".S"
    with open(source, "w") as handle:
        handle.write(generate(args.seed, args.length, args.profile, args.irq, args.delegate))
    command = [args.cc, "-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-nostdlib",
               "-nostartfiles", f"-I{args.cases}", "-T", os.path.join(args.cases, "link.ld"),
               "-Wl,--no-warn-rwx-segments", os.path.join(args.cases, "crt0.S"), source,
               "-o", args.out]
    result = subprocess.run(command)
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
