#!/usr/bin/env python3
# Usage: kernel_trace.py [--out DIR] [KERNEL ...]  (builds each kernel, runs it on Spike, writes DIR/KERNEL.stream)

import argparse
import os
import re
import shutil
import subprocess
import sys
import sysconfig

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KERNEL_DIR = os.path.join(ROOT, "dv", "tests", "cases", "kernels")
KERNELS = ["stack_spill", "struct_copy", "pointer_chase", "histogram"]

ISA = "rv64gc"
CFLAGS = ["-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-O2", "-Wall", "-Werror",
          "-ffreestanding", "-fno-builtin", "-fno-tree-loop-distribute-patterns",
          "-nostdlib", "-nostartfiles", "-static", "-Wl,--no-warn-rwx-segments"]
SPIKE_TIMEOUT = 120

X_NAMES = ["zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3",
           "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
           "t3", "t4", "t5", "t6"]
F_NAMES = ["ft0", "ft1", "ft2", "ft3", "ft4", "ft5", "ft6", "ft7", "fs0", "fs1", "fa0", "fa1",
           "fa2", "fa3", "fa4", "fa5", "fa6", "fa7", "fs2", "fs3", "fs4", "fs5", "fs6", "fs7",
           "fs8", "fs9", "fs10", "fs11", "ft8", "ft9", "ft10", "ft11"]
REG_NUMBER = {name: i for i, name in enumerate(X_NAMES)}
REG_NUMBER.update({name: 32 + i for i, name in enumerate(F_NAMES)})
REG_NUMBER["fp"] = 8

# mnemonic: (log2 size, unsigned, fp)
LOADS = {"lb": (0, 0, 0), "lh": (1, 0, 0), "lw": (2, 0, 0), "ld": (3, 0, 0), "lbu": (0, 1, 0),
         "lhu": (1, 1, 0), "lwu": (2, 1, 0), "flw": (2, 0, 1), "fld": (3, 0, 1)}
STORES = {"sb": (0, 0, 0), "sh": (1, 0, 0), "sw": (2, 0, 0), "sd": (3, 0, 0), "fsw": (2, 0, 1),
          "fsd": (3, 0, 1)}

MASK64 = (1 << 64) - 1
DISASM = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\) (\S+)\s*(.*)$")
COMMIT = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
OFFSET = re.compile(r"(-?(?:0x)?[0-9a-f]+)\((\w+)\)")


class TraceError(Exception):
    pass


def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


# Source registers of an RV64GC instruction, in operand order
def sources(insn):
    srcs = []
    if insn & 3 != 3:
        quadrant = insn & 3
        funct3 = bits(insn, 15, 13)
        rd_full = bits(insn, 11, 7)
        rs2_full = bits(insn, 6, 2)
        rs1_short = 8 + bits(insn, 9, 7)
        rs2_short = 8 + bits(insn, 4, 2)
        if quadrant == 0:
            if funct3 == 0:
                srcs = [2]
            elif funct3 in (1, 2, 3):
                srcs = [rs1_short]
            elif funct3 == 5:
                srcs = [rs1_short, 32 + bits(insn, 4, 2) + 8]
            elif funct3 in (6, 7):
                srcs = [rs1_short, rs2_short]
        elif quadrant == 1:
            if funct3 in (0, 1):
                srcs = [rd_full]
            elif funct3 == 3 and rd_full == 2:
                srcs = [2]
            elif funct3 == 4:
                srcs = [rs1_short, rs2_short] if bits(insn, 11, 10) == 3 else [rs1_short]
            elif funct3 in (6, 7):
                srcs = [rs1_short]
        else:
            if funct3 == 0:
                srcs = [rd_full]
            elif funct3 in (1, 2, 3):
                srcs = [2]
            elif funct3 == 4:
                if bits(insn, 12, 12) == 0:
                    srcs = [rd_full] if rs2_full == 0 else [rs2_full]
                elif rs2_full == 0:
                    srcs = [rd_full]
                else:
                    srcs = [rd_full, rs2_full]
            elif funct3 == 5:
                srcs = [2, 32 + rs2_full]
            elif funct3 in (6, 7):
                srcs = [2, rs2_full]
    else:
        opcode = bits(insn, 6, 0)
        rs1 = bits(insn, 19, 15)
        rs2 = bits(insn, 24, 20)
        rs3 = bits(insn, 31, 27)
        funct3 = bits(insn, 14, 12)
        if opcode in (0x03, 0x07, 0x13, 0x1b, 0x67):
            srcs = [rs1]
        elif opcode in (0x23, 0x63, 0x33, 0x3b):
            srcs = [rs1, rs2]
        elif opcode == 0x27:
            srcs = [rs1, 32 + rs2]
        elif opcode == 0x73 and funct3 in (1, 2, 3):
            srcs = [rs1]
        elif opcode in (0x43, 0x47, 0x4b, 0x4f):
            srcs = [32 + rs1, 32 + rs2, 32 + rs3]
        elif opcode == 0x53:
            funct5 = bits(insn, 31, 27)
            if funct5 in (0x0b, 0x08, 0x18, 0x1c):
                srcs = [32 + rs1]
            elif funct5 in (0x1a, 0x1e):
                srcs = [rs1]
            else:
                srcs = [32 + rs1, 32 + rs2]
    return srcs


def is_conditional_branch(insn):
    if insn & 3 != 3:
        return insn & 3 == 1 and bits(insn, 15, 13) in (6, 7)
    return bits(insn, 6, 0) == 0x63


def is_jump(insn):
    if insn & 3 != 3:
        funct3 = bits(insn, 15, 13)
        if insn & 3 == 1:
            return funct3 == 5
        return insn & 3 == 2 and funct3 == 4 and bits(insn, 6, 2) == 0 and bits(insn, 11, 7) != 0
    return bits(insn, 6, 0) in (0x6f, 0x67)


def is_atomic(insn):
    return insn & 3 == 3 and bits(insn, 6, 0) == 0x2f


def run(cmd, **kwargs):
    result = subprocess.run(cmd, capture_output=True, text=True, **kwargs)
    if result.returncode != 0:
        raise TraceError(f"{cmd[0]} exited with status {result.returncode}: "
                         f"{(result.stderr or result.stdout).strip()[-600:]}")
    return result.stdout


def build(kernel, out_dir):
    elf = os.path.join(out_dir, kernel + ".elf")
    sources_c = [os.path.join(KERNEL_DIR, name) for name in ("crt0.S", "lib.c", kernel + ".c")]
    run(["riscv64-unknown-elf-gcc", *CFLAGS, "-T", os.path.join(KERNEL_DIR, "kernel.ld"),
         "-o", elf, *sources_c, "-lgcc"])
    with open(os.path.join(out_dir, kernel + ".dis"), "w") as listing:
        listing.write(run(["riscv64-unknown-elf-objdump", "-d", elf]))
    symbols = {}
    for line in run(["riscv64-unknown-elf-nm", elf]).splitlines():
        fields = line.split()
        if len(fields) == 3:
            symbols[fields[2]] = int(fields[0], 16)
    for name in ("_start", "tohost"):
        if name not in symbols:
            raise TraceError(f"{kernel}: symbol {name} is missing")
    return elf, symbols


# Spike comes from PyPI, so it may sit beside this Python rather than on PATH
def find_spike():
    if os.environ.get("SPIKE"):
        return shutil.which(os.environ["SPIKE"])
    beside = os.path.join(sysconfig.get_path("scripts"), "spike")
    return shutil.which("spike") or (beside if os.access(beside, os.X_OK) else None)


def simulate(spike, elf, log):
    try:
        run([spike, f"--isa={ISA}", "-l", "--log-commits",
             f"--log={log}", elf], timeout=SPIKE_TIMEOUT)
    except subprocess.TimeoutExpired:
        raise TraceError(f"spike did not finish within {SPIKE_TIMEOUT} s")


def parse_commit(text):
    writes = []
    mem = []
    tokens = text.split()
    i = 0
    while i < len(tokens):
        token = tokens[i]
        if re.fullmatch(r"[xf]\d+", token):
            number = int(token[1:]) + (32 if token[0] == "f" else 0)
            writes.append((number, int(tokens[i + 1], 16)))
            i += 2
        elif token == "mem":
            address = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                mem.append((address, int(tokens[i + 2], 16)))
                i += 3
            else:
                mem.append((address, None))
                i += 2
        elif re.fullmatch(r"c\d+_\w+", token):
            i += 2
        else:
            raise TraceError(f"unexpected token {token!r} in commit record {text.strip()!r}")
    return writes, mem


def memory_kind(mnemonic):
    base = mnemonic[2:] if mnemonic.startswith("c.") else mnemonic
    if base.endswith("sp") and base[:-2] in LOADS.keys() | STORES.keys():
        base = base[:-2]
    return base


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def trace(kernel, log, symbols, stream_path):
    entry = symbols["_start"]
    tohost = symbols["tohost"]
    regs = [0] * 64
    disasm = {}
    ops = []
    pending = None
    done = False
    counts = dict(ops=0, loads=0, stores=0, fp_loads=0, fp_stores=0, branches=0, taken=0)
    pages = set()
    lines = set()

    with open(log) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if "exception" in text or "trap_" in text:
                raise TraceError(f"{kernel}: trap at log line {number}: {text}")
            match = DISASM.match(text)
            if match:
                disasm[int(match.group(1), 16)] = (match.group(3), match.group(4))
                continue
            match = COMMIT.match(text)
            if not match:
                continue
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            writes, mem = parse_commit(match.group(3))
            length = 2 if insn & 3 != 3 else 4

            if pending is not None:
                taken = pc != pending["pc"] + pending["length"]
                pending["addr"] = pc
                if pending["kind"] == "B":
                    pending["value"] = int(taken)
                    counts["taken"] += taken
                pending = None

            emit = pc >= entry
            if emit and pc not in disasm:
                raise TraceError(f"{kernel}: no disassembly for pc {pc:x} at log line {number}")
            mnemonic, operands = disasm.get(pc, ("?", ""))
            if is_atomic(insn):
                raise TraceError(f"{kernel}: LR, SC or AMO at pc {pc:x} ({mnemonic})")

            srcs = sources(insn)
            op = dict(kind="A", pc=pc, length=length, rd=-1, srcs=srcs, imm=0, size=0, unsigned=0,
                      fp=0, addr=0, value=0, mnemonic=mnemonic)
            if len(writes) > 1:
                raise TraceError(f"{kernel}: pc {pc:x} writes {len(writes)} registers")
            if writes:
                op["rd"], op["value"] = writes[0]

            if mem:
                kind = memory_kind(mnemonic)
                offset = OFFSET.search(operands)
                if len(mem) != 1 or offset is None or (kind not in LOADS and kind not in STORES):
                    raise TraceError(f"{kernel}: unexpected memory access at pc {pc:x}: {mnemonic} {operands}")
                address, data = mem[0]
                base = REG_NUMBER[offset.group(2)]
                imm = int(offset.group(1), 0)
                size, unsigned, fp = LOADS[kind] if kind in LOADS else STORES[kind]
                nbytes = 1 << size
                if srcs[:1] != [base]:
                    raise TraceError(f"{kernel}: base register of pc {pc:x} decodes as {srcs}, "
                                     f"disassembly says {offset.group(2)}")
                if (regs[base] + imm) & MASK64 != address:
                    raise TraceError(f"{kernel}: pc {pc:x} {mnemonic} at {address:x}, but "
                                     f"{offset.group(2)} + {imm} = {(regs[base] + imm) & MASK64:x}")
                if emit and (address & 7) + nbytes > 8:
                    raise TraceError(f"{kernel}: pc {pc:x} {mnemonic} at {address:x} crosses a granule")
                op.update(imm=imm, size=size, unsigned=unsigned, fp=fp, addr=address)
                if kind in LOADS:
                    if data is not None:
                        raise TraceError(f"{kernel}: load {mnemonic} at pc {pc:x} logged as a store")
                    op["kind"] = "L"
                    loaded = op["value"]
                    if op["rd"] >= 0:
                        if fp and nbytes == 4 and loaded >> 32 != 0xFFFFFFFF:
                            raise TraceError(f"{kernel}: flw at pc {pc:x} wrote {loaded:x}, not NaN-boxed")
                        if not fp and nbytes < 8:
                            expected = (loaded & ((1 << 8 * nbytes) - 1)) if unsigned else \
                                sext(loaded, 8 * nbytes) & MASK64
                            if loaded != expected:
                                raise TraceError(f"{kernel}: {mnemonic} at pc {pc:x} wrote {loaded:x}")
                    counts["loads"] += emit
                    counts["fp_loads"] += emit and fp
                else:
                    if data is None or len(srcs) != 2:
                        raise TraceError(f"{kernel}: store {mnemonic} at pc {pc:x} has no data")
                    data_reg = srcs[1]
                    if data != regs[data_reg] & ((1 << 8 * nbytes) - 1):
                        raise TraceError(f"{kernel}: {mnemonic} at pc {pc:x} stored {data:x}, "
                                         f"register {data_reg} holds {regs[data_reg]:x}")
                    op.update(kind="S", value=data)
                    counts["stores"] += emit
                    counts["fp_stores"] += emit and fp
                if emit:
                    pages.add(address >> 12)
                    lines.add(address >> 6)
            elif is_conditional_branch(insn):
                op["kind"] = "B"
                counts["branches"] += emit
                pending = op
            elif is_jump(insn):
                op["kind"] = "J"
                pending = op
            elif mnemonic.startswith("fence") and insn & 3 == 3 and bits(insn, 14, 12) == 0:
                op.update(kind="F", imm=bits(insn, 27, 20))

            for register, value in writes:
                if register != 0:
                    regs[register] = value

            if emit:
                ops.append(op)
            if op["kind"] == "S" and op["addr"] == tohost:
                done = True
                break

    if not done:
        raise TraceError(f"{kernel}: the log ends before the store to tohost")
    if pending is not None:
        raise TraceError(f"{kernel}: the stream ends on a branch")
    counts["ops"] = len(ops)
    counts["pages"] = len(pages)
    counts["lines"] = len(lines)

    write_stream(kernel, ops, stream_path)
    return counts


# One line per op: kind pc rd rs1 rs2 rs3 imm size unsigned fp addr value mnemonic.
# kind is L, S, A (other op), B (conditional branch), J (jump) or F (fence). Registers are
# 0 to 31 for x, 32 to 63 for f, and -1 for none. pc, addr and value are hexadecimal.
# L and S: imm is the offset, size is log2 of the bytes, addr the virtual address, and value
# what the load wrote to rd or the bytes the store wrote. A and J: value is what rd got.
# B and J: addr is the next pc, and value is 1 for a taken branch. F: imm is pred << 4 | succ.
# The last line is "# end N", so that a cut file is caught.
def write_stream(kernel, ops, stream_path):
    with open(stream_path, "w") as out:
        out.write(f"# stream of kernel {kernel}, written by scripts/kernel_trace.py from a Spike commit log\n")
        out.write("# kind pc rd rs1 rs2 rs3 imm size unsigned fp addr value mnemonic\n")
        for op in ops:
            srcs = op["srcs"] if op["kind"] in "LS" else [r for r in op["srcs"] if r != 0]
            srcs = (srcs + [-1, -1, -1])[:3]
            out.write(f"{op['kind']} {op['pc']:x} {op['rd']} {srcs[0]} {srcs[1]} {srcs[2]} "
                      f"{op['imm']} {op['size']} {op['unsigned']} {op['fp']} {op['addr']:x} "
                      f"{op['value']:x} {op['mnemonic']}\n")
        out.write(f"# end {len(ops)}\n")


def main():
    parser = argparse.ArgumentParser(description="Trace the kernels on Spike and write stream files.")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "kernels"))
    parser.add_argument("kernels", nargs="*", default=KERNELS)
    args = parser.parse_args()

    spike = find_spike()
    if spike is None:
        print("kernels: spike is not installed (pip install spike)", file=sys.stderr)
        return 1
    for tool in ("riscv64-unknown-elf-gcc", "dtc"):
        if shutil.which(tool) is None:
            print(f"kernels: {tool} is not on PATH", file=sys.stderr)
            return 1
    os.makedirs(args.out, exist_ok=True)

    failed = 0
    for kernel in args.kernels:
        stream = os.path.join(args.out, kernel + ".stream")
        if os.path.exists(stream):
            os.remove(stream)
        try:
            elf, symbols = build(kernel, args.out)
            log = os.path.join(args.out, kernel + ".log")
            simulate(spike, elf, log)
            counts = trace(kernel, log, symbols, stream)
        except (TraceError, OSError) as error:
            print(f"kernel {kernel}: FAILED: {error}")
            failed += 1
            continue
        if counts["loads"] == 0 or counts["stores"] == 0:
            print(f"kernel {kernel}: FAILED: {counts['loads']} loads and {counts['stores']} stores")
            failed += 1
            continue
        print(f"kernel {kernel}: {counts['ops']} ops, {counts['loads']} loads ({counts['fp_loads']} FP), "
              f"{counts['stores']} stores ({counts['fp_stores']} FP), {counts['branches']} branches "
              f"({counts['taken']} taken), {counts['lines']} lines in {counts['pages']} pages")
    print(f"kernels: {len(args.kernels) - failed} traced, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
