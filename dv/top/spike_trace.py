#!/usr/bin/env python3
"""Run Spike on an ELF image and write the expected commit trace."""

import argparse
import os
import re
import shutil
import struct
import subprocess
import sys

MEMORY_MAP = "0x40000000:0x100000,0x80000000:0x10000000"
IO_LIMIT = 0x8000_0000

DST_NONE, DST_INT, DST_FP = 0, 1, 2
STORE_NONE, STORE_DRAIN, STORE_IO, STORE_ATOMIC = 0, 1, 2, 3
FLAG_SKIP_VALUE = 1

# CSRs whose value depends on timing or on the implementation
VOLATILE_CSRS = {0x344, 0x144, 0xF11, 0xF12, 0xF13, 0xC01}
VOLATILE_CSRS.update(range(0xB00, 0xB20))
VOLATILE_CSRS.update(range(0xC00, 0xC20))

# Run modes: the value start-up code reads from enc_run_mode (drop bit,
# guest bit, target privilege, satp or vsatp MODE, hgatp MODE), one image
# and trace per mode
RUN_DROP, RUN_VIRT = 0x100, 0x200
PRIV_U, PRIV_S = 0, 1
SATP_BARE, SATP_SV39, SATP_SV48 = 0, 8, 9
HGATP_BARE, HGATP_SV39X4, HGATP_SV48X4 = 0, 8, 9
RUN_MODES = {
    "m": 0,
    "s_bare": RUN_DROP | PRIV_S,
    "s_sv39": RUN_DROP | PRIV_S | (SATP_SV39 << 60),
    "s_sv48": RUN_DROP | PRIV_S | (SATP_SV48 << 60),
    "u_bare": RUN_DROP | PRIV_U,
    "u_sv39": RUN_DROP | PRIV_U | (SATP_SV39 << 60),
    "u_sv48": RUN_DROP | PRIV_U | (SATP_SV48 << 60),
}

# Guest modes, named guest_vsatp_hgatp (vs_sv39_sv48x4)
for guest, privilege in (("vs", PRIV_S), ("vu", PRIV_U)):
    for vs_name, vs_mode in (("bare", SATP_BARE), ("sv39", SATP_SV39), ("sv48", SATP_SV48)):
        for g_name, g_mode in (("bare", HGATP_BARE), ("sv39x4", HGATP_SV39X4),
                               ("sv48x4", HGATP_SV48X4)):
            RUN_MODES[f"{guest}_{vs_name}_{g_name}"] = (RUN_DROP | RUN_VIRT | privilege
                                                        | (vs_mode << 60) | (g_mode << 56))

COMMIT_LINE = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")


def spike_binary():
    explicit = os.environ.get("SPIKE")
    if explicit:
        return explicit
    import riscv  # the PyPI package "spike" installs this module

    return os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike")


def elf_symbols(elf, nm):
    out = subprocess.run([nm, elf], check=True, capture_output=True, text=True).stdout
    symbols = {}
    for line in out.splitlines():
        fields = line.split()
        if len(fields) == 3:
            symbols[fields[2]] = int(fields[0], 16)
    return symbols


def write_run_mode(source, image, address, value):
    """Copy an ELF image with the doubleword at a virtual address set to value."""
    with open(source, "rb") as handle:
        data = bytearray(handle.read())
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        sys.exit(f"spike_trace: {source} is not a little-endian ELF64 image")
    shoff, = struct.unpack_from("<Q", data, 0x28)
    shentsize, shnum = struct.unpack_from("<HH", data, 0x3A)
    for index in range(shnum):
        header = shoff + index * shentsize
        kind, = struct.unpack_from("<I", data, header + 4)
        base, offset, size = struct.unpack_from("<QQQ", data, header + 0x10)
        # SHT_NOBITS sections have no bytes in the file
        if kind != 8 and base <= address and address + 8 <= base + size:
            struct.pack_into("<Q", data, offset + address - base, value)
            break
    else:
        sys.exit(f"spike_trace: {source} holds no bytes at {address:#x}")
    with open(image, "wb") as handle:
        handle.write(data)
    shutil.copymode(source, image)


def read_image(elf, address, length):
    """Bytes of an ELF image at a virtual address, from its sections."""
    with open(elf, "rb") as handle:
        data = handle.read()
    shoff, = struct.unpack_from("<Q", data, 0x28)
    shentsize, shnum = struct.unpack_from("<HH", data, 0x3A)
    for index in range(shnum):
        header = shoff + index * shentsize
        kind, = struct.unpack_from("<I", data, header + 4)
        base, offset, size = struct.unpack_from("<QQQ", data, header + 0x10)
        if kind != 8 and base <= address and address + length <= base + size:
            return data[offset + address - base:offset + address - base + length]
    sys.exit(f"spike_trace: {elf} holds no bytes at {address:#x}")


def va_windows(elf, symbols):
    """Windows (virtual base, size, physical base) that a program maps away
    from its own addresses, listed at enc_va_windows and ended by size 0."""
    windows = []
    if "enc_va_windows" not in symbols:
        return windows
    address = symbols["enc_va_windows"]
    while True:
        base, size, physical = struct.unpack("<QQQ", read_image(elf, address, 24))
        if size == 0:
            return windows
        windows.append((base, size, physical))
        address += 24


def physical(address, windows):
    """The reference logs virtual store addresses and the core drains
    physical ones, so stores through a window are compared at the address
    they reach."""
    for base, size, target in windows:
        if base <= address < base + size:
            return target + address - base
    return address


def store_size(insn):
    """Bytes written by a plain store, or 0 when the instruction is none."""
    if insn & 3 != 3:
        quadrant = insn & 3
        funct3 = (insn >> 13) & 7
        if quadrant in (0, 2):
            return {5: 8, 6: 4, 7: 8}.get(funct3, 0)
        return 0
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    if opcode == 0x23:
        return 1 << funct3
    if opcode == 0x27:
        return {2: 4, 3: 8}.get(funct3, 0)
    return 0


def is_atomic(insn):
    return insn & 0x7F == 0x2F and (insn >> 27) != 0x02


def reads_volatile_csr(insn):
    return insn & 0x7F == 0x73 and (insn >> 12) & 7 != 0 and (insn >> 20) in VOLATILE_CSRS


def parse_effects(text):
    """Destination register and written memory from the tail of a log line."""
    tokens = text.split()
    dst_kind, dst_idx, value = DST_NONE, 0, 0
    write_addr, write_data, write_bytes = None, 0, 0
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "mem":
            address = int(tokens[index + 1], 16)
            if index + 2 < len(tokens) and tokens[index + 2].startswith("0x"):
                digits = tokens[index + 2][2:]
                write_addr, write_data = address, int(digits, 16)
                write_bytes = len(digits) // 2
                index += 3
                continue
            index += 2
            continue
        match = re.fullmatch(r"([xf])(\d+)", token)
        if match and dst_kind == DST_NONE and index + 1 < len(tokens):
            register = int(match.group(2))
            if not (match.group(1) == "x" and register == 0):
                dst_kind = DST_INT if match.group(1) == "x" else DST_FP
                dst_idx = register
                value = int(tokens[index + 1], 16)
            index += 2
            continue
        index += 1
    return dst_kind, dst_idx, value, write_addr, write_data, write_bytes


def convert(log_lines, sync_pc, tohost, out, windows=()):
    started = False
    count = 0
    for line in log_lines:
        match = COMMIT_LINE.match(line)
        if not match:
            continue
        pc = int(match.group(2), 16)
        insn = int(match.group(3), 16)
        if not started:
            if pc != sync_pc:
                continue
            started = True
        dst_kind, dst_idx, value, addr, data, nbytes = parse_effects(match.group(4))
        if addr is not None:
            addr = physical(addr, windows)
        kind = STORE_NONE
        size = 0
        if addr is not None:
            if is_atomic(insn):
                kind = STORE_ATOMIC
            else:
                kind = STORE_IO if addr < IO_LIMIT else STORE_DRAIN
            size = store_size(insn) or nbytes
        flags = FLAG_SKIP_VALUE if reads_volatile_csr(insn) else 0
        out.write(
            f"{pc:x} {insn:x} {dst_kind} {dst_idx} {value:x} {kind} "
            f"{addr or 0:x} {data:x} {size} {flags}\n"
        )
        count += 1
        if addr is not None and addr & ~7 == tohost & ~7:
            return count, data
    return count, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("trace")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    parser.add_argument("--max-instructions", type=int, default=20_000_000)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--mode", choices=list(RUN_MODES), default="m",
                        help="privilege and translation mode of the run")
    parser.add_argument("--image", help="ELF image to write for the mode, run in place of elf")
    args = parser.parse_args()

    symbols = elf_symbols(args.elf, args.nm)
    # Guest runs are compared from the guest entry, which shows V set
    sync = "enc_guest_sync" if RUN_MODES[args.mode] & RUN_VIRT else "enc_sync"
    for name in (sync, "tohost"):
        if name not in symbols:
            sys.exit(f"spike_trace: {args.elf} has no symbol {name}")
    if args.mode != "m" or args.image:
        if not args.image or "enc_run_mode" not in symbols:
            sys.exit(f"spike_trace: mode {args.mode} needs --image and enc_run_mode in {args.elf}")
        write_run_mode(args.elf, args.image, symbols["enc_run_mode"], RUN_MODES[args.mode])
        args.elf = args.image

    command = [
        spike_binary(),
        "--isa=rv64gch_zicntr",
        f"-m{MEMORY_MAP}",
        f"--instructions={args.max_instructions}",
        "--log-commits",
        args.elf,
    ]
    process = subprocess.Popen(
        command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True, bufsize=1 << 20
    )
    with open(args.trace, "w") as out:
        count, exit_value = convert(process.stderr, symbols[sync], symbols["tohost"], out,
                                    va_windows(args.elf, symbols))

    # Spike polls tohost only now and then, so it runs on after the write
    for _ in process.stderr:
        pass
    try:
        status = process.wait(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        process.kill()
        sys.exit(f"spike_trace: {args.elf} timed out")
    if exit_value is None:
        sys.exit(f"spike_trace: {args.elf} never wrote tohost ({count} commits after {sync})")
    if exit_value != 1 or status != 0:
        sys.exit(f"spike_trace: {args.elf} failed on the reference (tohost {exit_value:#x}, status {status})")
    print(f"spike_trace: {count} commits from {sync} to the tohost write")


if __name__ == "__main__":
    main()
