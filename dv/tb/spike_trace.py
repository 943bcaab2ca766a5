#!/usr/bin/env python3
"""Turn an ELF and the ISA simulator's commit log into the testbench's trace and memory image."""

import argparse
import re
import struct
import sys

LINE = re.compile(r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")


def read_elf(path):
    """Return (entry, {address: byte}, {symbol: value}) of a little-endian ELF64 file."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        sys.exit(f"{path}: not a little-endian ELF64 file")
    entry, phoff, shoff = struct.unpack_from("<QQQ", data, 0x18)
    phentsize, phnum, shentsize, shnum = struct.unpack_from("<HHHH", data, 0x36)
    memory = {}
    for i in range(phnum):
        p_type, _, p_offset, _, p_paddr, p_filesz, _, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + i * phentsize)
        if p_type != 1:
            continue
        for j in range(p_filesz):
            memory[p_paddr + j] = data[p_offset + j]
    symbols = {}
    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + i * shentsize)
                for i in range(shnum)]
    for section in sections:
        if section[1] != 2:
            continue
        strtab = sections[section[6]]
        for k in range(section[5] // 24):
            name, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", data, section[4] + k * 24)
            end = data.index(b"\0", strtab[4] + name)
            symbols[data[strtab[4] + name:end].decode()] = value
    return entry, memory, symbols


def write_image(memory, path):
    words = {}
    for address, value in memory.items():
        words.setdefault(address & ~7, [0] * 8)[address & 7] = value
    with open(path, "w") as out:
        for address in sorted(words):
            out.write(f"{address:x} {int.from_bytes(bytes(words[address]), 'little'):016x}\n")


def convert_log(log_path, out_path, entry, end):
    started = False
    count = 0
    with open(log_path) as log, open(out_path, "w") as out:
        out.write(f"E {entry:x}\nX {end:x}\n")
        for line in log:
            match = LINE.match(line)
            if not match:
                continue
            pc = int(match.group(1), 16)
            if not started:
                if pc != entry:
                    continue
                started = True
            if pc == end:
                return count
            out.write(f"I {pc:x} {match.group(2)}\n")
            count += 1
            tokens = match.group(3).split()
            for i, token in enumerate(tokens):
                # a store logs "mem ADDRESS DATA", a load "mem ADDRESS"
                if token != "mem" or i + 2 >= len(tokens):
                    continue
                data = tokens[i + 2]
                if not data.startswith("0x"):
                    continue
                size = (len(data) - 2) // 2
                out.write(f"S {int(tokens[i + 1], 16):x} {size} {int(data, 16):x}\n")
    sys.exit(f"{log_path}: the log never reaches the end symbol at {end:#x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("log")
    parser.add_argument("trace")
    parser.add_argument("image")
    parser.add_argument("--end-symbol", default="_sq_end")
    args = parser.parse_args()
    entry, memory, symbols = read_elf(args.elf)
    if args.end_symbol not in symbols:
        sys.exit(f"{args.elf}: no symbol {args.end_symbol}")
    write_image(memory, args.image)
    count = convert_log(args.log, args.trace, entry, symbols[args.end_symbol])
    print(f"{args.trace}: {count} instructions")


if __name__ == "__main__":
    main()
