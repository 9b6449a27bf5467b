#!/usr/bin/env python3
"""Run Spike on an ELF image and write the bytes its stores leave in memory."""

import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import spike_trace  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("stores", help="output, one line per byte: address and value in hex")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    parser.add_argument("--max-instructions", type=int, default=20_000_000)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    symbols = spike_trace.elf_symbols(args.elf, args.nm)
    if "tohost" not in symbols:
        sys.exit(f"spike_stores: {args.elf} has no symbol tohost")
    tohost = symbols["tohost"]
    windows = spike_trace.va_windows(args.elf, symbols)

    command = [
        spike_trace.spike_binary(),
        "--isa=rv64gch_zicntr",
        f"-m{spike_trace.MEMORY_MAP}",
        f"--instructions={args.max_instructions}",
        "--log-commits",
        args.elf,
    ]
    process = subprocess.Popen(
        command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True, bufsize=1 << 20
    )

    # Every store from the first instruction to the tohost write, the last
    # value of each byte winning
    memory = {}
    commits = 0
    exit_value = None
    for line in process.stderr:
        match = spike_trace.COMMIT_LINE.match(line)
        if not match:
            continue
        commits += 1
        insn = int(match.group(3), 16)
        _, _, _, address, data, count = spike_trace.parse_effects(match.group(4))
        if address is None:
            continue
        address = spike_trace.physical(address, windows)
        size = spike_trace.store_size(insn) or count
        for offset in range(size):
            memory[address + offset] = (data >> (8 * offset)) & 0xFF
        if address & ~7 == tohost & ~7:
            exit_value = data
            break

    # Spike polls tohost only now and then, so it runs on after the write
    for _ in process.stderr:
        pass
    try:
        status = process.wait(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        process.kill()
        sys.exit(f"spike_stores: {args.elf} timed out")
    if exit_value is None:
        sys.exit(f"spike_stores: {args.elf} never wrote tohost ({commits} commits)")
    if exit_value != 1 or status != 0:
        sys.exit(f"spike_stores: {args.elf} failed on the reference (tohost {exit_value:#x})")

    with open(args.stores, "w") as out:
        for address in sorted(memory):
            out.write(f"{address:x} {memory[address]:02x}\n")
    print(f"spike_stores: {commits} commits, {len(memory)} bytes stored up to the tohost write")


if __name__ == "__main__":
    main()
