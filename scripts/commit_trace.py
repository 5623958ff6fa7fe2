#!/usr/bin/env python3
# Committed path from a QEMU execution log

import argparse
import re
import struct
import sys

TRACE_LINE = re.compile(r"^Trace \d+: 0x[0-9a-f]+ \[[0-9a-f]+/([0-9a-f]+)/[0-9a-f]+/[0-9a-f]+\](?: \S+)?\s*$")
STOPPED_LINE = re.compile(r"^Stopped execution of TB chain before 0x[0-9a-f]+ \[([0-9a-f]+)\](?: \S+)?\s*$")
STORE_OPCODES = (0x23, 0x27)


def read_entry(elf_path):
    with open(elf_path, "rb") as handle:
        header = handle.read(64)
    if header[:4] != b"\x7fELF" or header[4] != 2:
        sys.exit(f"commit_trace: {elf_path} is not a 64-bit ELF file")
    return struct.unpack_from("<Q", header, 24)[0]


def read_hex(hex_path):
    memory = {}
    address = None
    with open(hex_path) as handle:
        for number, line in enumerate(handle, 1):
            for word in line.split():
                if word.startswith("@"):
                    address = int(word[1:], 16)
                elif address is None or len(word) != 2:
                    sys.exit(f"commit_trace: {hex_path}:{number}: unexpected '{word}'")
                else:
                    memory[address] = int(word, 16)
                    address += 1
    return memory


def write_image(memory, image_path):
    with open(image_path, "w") as handle:
        previous = None
        for address in sorted(memory):
            if address != previous:
                handle.write(f"@{address:x}\n")
            handle.write(f"{memory[address]:02x}\n")
            previous = address + 1


def parcel(memory, address):
    if address not in memory or address + 1 not in memory:
        return None
    return memory[address] | memory[address + 1] << 8


def instruction(memory, pc):
    low = parcel(memory, pc)
    if low is None:
        return None
    if low & 3 != 3:
        return f"{low:04x}", low
    high = parcel(memory, pc + 2)
    if high is None:
        return None
    raw = low | high << 16
    return f"{raw:08x}", raw


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--elf", required=True)
    parser.add_argument("--hex", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--image", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--finish", required=True, help="address of the store that ends the program")
    args = parser.parse_args()

    entry = read_entry(args.elf)
    finish = int(args.finish, 16)
    memory = read_hex(args.hex)
    write_image(memory, args.image)
    print(f"commit_trace: image of {len(memory)} bytes, entry {entry:#x}")

    # Walk the log from the entry point to the finishing store
    path = []
    started = False
    finished = False
    with open(args.log) as log:
        for number, line in enumerate(log, 1):
            if not line.strip():
                continue

            # Drop a block that QEMU logged and then left unrun on an exit request.
            # It is logged again if it runs later.
            stopped = STOPPED_LINE.match(line)
            if stopped:
                pc = int(stopped.group(1), 16)
                if started and (not path or path[-1][0] != pc):
                    sys.exit(f"commit_trace: {args.log}:{number}: stop before {pc:#x}, which was not logged last")
                if path:
                    path.pop()
                continue

            match = TRACE_LINE.match(line)
            if not match:
                sys.exit(f"commit_trace: {args.log}:{number}: unparsed line: {line.strip()}")
            pc = int(match.group(1), 16)
            if not started:
                if pc != entry:
                    continue
                started = True
            decoded = instruction(memory, pc)
            if decoded is None:
                sys.exit(f"commit_trace: {args.log}:{number}: pc {pc:#x} lies outside the image")
            text, raw = decoded

            # QEMU executes a store to a device again after recompiling its block,
            # and a store can never follow itself on the committed path.
            if path and pc == path[-1][0] and len(text) == 8 and raw & 0x7F in STORE_OPCODES:
                continue
            path.append((pc, text))

            # End the path at the store to the test device. QEMU may stop the
            # hart at any point after it, so nothing later is read.
            if pc == finish:
                finished = True
                break

    if not path:
        sys.exit(f"commit_trace: the log never reaches the entry point {entry:#x}")
    if not finished:
        sys.exit(f"commit_trace: the log never reaches the finishing store at {finish:#x}")
    with open(args.trace, "w") as trace:
        for pc, text in path:
            trace.write(f"{pc:x} {text}\n")
    print(f"commit_trace: {len(path)} committed instructions")


if __name__ == "__main__":
    main()
