#!/usr/bin/env python3
"""Fault-free final state of a test program, taken from QEMU.

QEMU stands in for Spike, which no package registry here serves. The program runs on
qemu-system-riscv32 (virt machine, no firmware) under gdb until it reaches its halt symbol;
the registers and the words from _golden_start to _golden_end are then written out.

Usage: golden.py PROGRAM.elf OUTPUT.golden
"""

import os
import re
import struct
import subprocess
import sys
import tempfile

TIMEOUT_SECONDS = 120
QEMU_SECONDS = 110

ABI_NAMES = [
    "zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "fp", "s1", "a0", "a1", "a2", "a3",
    "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
    "t3", "t4", "t5", "t6",
]


def read_symbols(elf):
    output = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True,
                            text=True).stdout
    symbols = {}
    for line in output.splitlines():
        fields = line.split()
        if len(fields) == 3:
            symbols[fields[2]] = int(fields[0], 16)
    return symbols


def run_qemu(elf, entry, halt, start, end, dump):
    # gdb starts QEMU in a group of its own, so QEMU carries its own time limit
    qemu = (f"timeout {QEMU_SECONDS} qemu-system-riscv32 -M virt -bios none -nodefaults "
            f"-display none -serial none -monitor none -S -gdb stdio -kernel {elf}")
    commands = [
        "set pagination off",
        "set confirm off",
        "set architecture riscv:rv32",
        # Allow a slow QEMU start on a loaded machine; at gdb's default of 2 s the replies fall
        # out of step with the requests and the connection fails
        "set remotetimeout 60",
        f"target remote | exec {qemu}",
        # The reset ROM jumps to the start of RAM, which is not the entry of a window-1 program
        f"set $pc = {entry:#x}",
        f"break *{halt:#x}",
        "continue",
        "info registers",
        f"dump binary memory {dump} {start:#x} {end:#x}",
        "kill",
    ]
    arguments = ["gdb-multiarch", "-nx", "-batch"]
    for command in commands:
        arguments += ["-ex", command]
    environment = dict(os.environ, HOME=tempfile.gettempdir())

    process = subprocess.Popen(arguments, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=environment)
    try:
        output, _ = process.communicate(timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        process.kill()
        output, _ = process.communicate()
        output += f"\ngolden: timed out after {TIMEOUT_SECONDS} s"
    return output


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    elf, output_file = sys.argv[1], sys.argv[2]
    symbols = read_symbols(elf)
    for name in ("_start", "halt", "_golden_start", "_golden_end"):
        if name not in symbols:
            sys.exit(f"golden: {elf} has no symbol {name}")
    entry, halt = symbols["_start"], symbols["halt"]
    start, end = symbols["_golden_start"], symbols["_golden_end"]
    print(f"golden: running {os.path.basename(elf)} on QEMU to halt at {halt:#010x}")

    with tempfile.TemporaryDirectory() as directory:
        dump = os.path.join(directory, "region.bin")
        log = run_qemu(elf, entry, halt, start, end, dump)

        # Check that the breakpoint was hit at the halt symbol
        registers = {}
        for line in log.splitlines():
            match = re.match(r"^(\w+)\s+(0x[0-9a-f]+)\s", line)
            if match:
                registers[match.group(1)] = int(match.group(2), 16)
        if registers.get("pc") != halt or not os.path.exists(dump):
            sys.exit(f"golden: {elf} did not reach halt\n{log}")
        with open(dump, "rb") as handle:
            region = handle.read()

    if len(region) != end - start:
        sys.exit(f"golden: short memory dump for {elf}")
    with open(output_file, "w") as handle:
        handle.write(f"# golden state of {os.path.basename(elf)} from QEMU\n")
        handle.write(f"pc {registers['pc']:08x}\n")
        for index in range(1, 32):
            name = ABI_NAMES[index]
            value = registers.get(name, registers.get("s0") if name == "fp" else None)
            if value is None:
                sys.exit(f"golden: register {name} missing in the gdb output")
            handle.write(f"x{index} {value:08x}\n")
        for offset in range(0, len(region), 4):
            (word,) = struct.unpack_from("<I", region, offset)
            handle.write(f"mem {start + offset:08x} {word:08x}\n")
    print(f"golden: wrote {output_file}, {len(region) // 4} words")


if __name__ == "__main__":
    main()
