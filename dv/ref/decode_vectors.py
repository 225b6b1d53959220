#!/usr/bin/env python3
# =============================================================================
# decode_vectors.py: decoder check vectors from a disassembly
# =============================================================================
"""Turns the disassembly of an assembled file into expected micro-op fields.

The expected operation, operands and immediate come from the disassembler's
text (no aliases, numeric register names), never from the encoding bits, so
the decoder under check is compared against an independent reading.
"""

import argparse
import re
import subprocess
import sys

MASK64 = (1 << 64) - 1

ROUNDING = {"rne": 0, "rtz": 1, "rdn": 2, "rup": 3, "rmm": 4, "dyn": 7}

# rm of the operations whose bits 14:12 select a function
FUNCTION_RM = {
    "fsgnj": 0, "fsgnjn": 1, "fsgnjx": 2, "fmin": 0, "fmax": 1,
    "feq": 2, "flt": 1, "fle": 0, "fclass": 1,
    "fmv.x.w": 0, "fmv.x.d": 0, "fmv.w.x": 0, "fmv.d.x": 0,
}

# conversions whose rounding mode the disassembler never prints
SILENT_RM = {"fcvt.d.s", "fcvt.d.w", "fcvt.d.wu"}

CSR_NAMES = {
    "fflags": 0x001, "frm": 0x002, "fcsr": 0x003, "cycle": 0xC00,
    "satp": 0x180, "mstatus": 0x300, "mepc": 0x341,
}

FENCE_BITS = {"i": 8, "o": 4, "r": 2, "w": 1}

# -----------------------------------------------------------------------------
# Operand roles
# -----------------------------------------------------------------------------

R_TYPE = ("rd", "rs1", "rs2")
I_TYPE = ("rd", "rs1", "imm")
LOADS = {"lb", "lh", "lw", "ld", "lbu", "lhu", "lwu", "flw", "fld"}
STORES = {"sb", "sh", "sw", "sd", "fsw", "fsd"}
BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu"}
SHIFTS = {"slli", "srli", "srai", "slliw", "srliw", "sraiw"}
NO_OPERANDS = {"ecall", "ebreak", "mret", "sret", "wfi", "fence.i"}


def roles(base):
    """Operand roles of a base mnemonic, in the disassembler's order."""
    stem = base.split(".")[0]
    if base in LOADS:
        return ("rd", "mem")
    if base in STORES:
        return ("rs2", "mem")
    if base in BRANCHES:
        return ("rs1", "rs2", "target")
    if base == "jal":
        return ("rd", "target")
    if base == "jalr":
        return ("rd", "mem")
    if base in ("lui", "auipc"):
        return ("rd", "upper")
    if base in ("csrrw", "csrrs", "csrrc"):
        return ("rd", "csr", "rs1")
    if base in ("csrrwi", "csrrsi", "csrrci"):
        return ("rd", "csr", "uimm")
    if base == "fence":
        return ("pred", "succ")
    if base == "sfence.vma":
        return ("rs1", "rs2")
    if base in NO_OPERANDS or base == "fence.tso":
        return ()
    if stem == "lr":
        return ("rd", "amem")
    if stem == "sc" or stem.startswith("amo"):
        return ("rd", "rs2", "amem")
    if stem in ("fmadd", "fmsub", "fnmsub", "fnmadd"):
        return ("rd", "rs1", "rs2", "rs3", "rm")
    if stem in ("fadd", "fsub", "fmul", "fdiv"):
        return ("rd", "rs1", "rs2", "rm")
    if stem in ("fsqrt", "fcvt"):
        return ("rd", "rs1", "rm")
    if stem in ("fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax", "feq", "flt", "fle"):
        return R_TYPE
    if stem in ("fclass", "fmv"):
        return ("rd", "rs1")
    if base in SHIFTS:
        return ("rd", "rs1", "shamt")
    if base in ("addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"):
        return I_TYPE
    return R_TYPE


# Compressed mnemonics: base mnemonic and how the printed operands map onto
# the expanded roles. "same" copies rd into rs1, a register name is fixed.
COMPRESSED = {
    "c.addi4spn": ("addi", ("rd", "rs1", "imm"), {}),
    "c.fld": ("fld", ("rd", "mem"), {}),
    "c.lw": ("lw", ("rd", "mem"), {}),
    "c.ld": ("ld", ("rd", "mem"), {}),
    "c.fsd": ("fsd", ("rs2", "mem"), {}),
    "c.sw": ("sw", ("rs2", "mem"), {}),
    "c.sd": ("sd", ("rs2", "mem"), {}),
    "c.fldsp": ("fld", ("rd", "mem"), {}),
    "c.lwsp": ("lw", ("rd", "mem"), {}),
    "c.ldsp": ("ld", ("rd", "mem"), {}),
    "c.fsdsp": ("fsd", ("rs2", "mem"), {}),
    "c.swsp": ("sw", ("rs2", "mem"), {}),
    "c.sdsp": ("sd", ("rs2", "mem"), {}),
    "c.nop": ("addi", (), {"rd": "x0", "rs1": "x0", "imm": "0"}),
    "c.addi": ("addi", ("rd", "imm"), {"rs1": "same"}),
    "c.addiw": ("addiw", ("rd", "imm"), {"rs1": "same"}),
    "c.andi": ("andi", ("rd", "imm"), {"rs1": "same"}),
    "c.li": ("addi", ("rd", "imm"), {"rs1": "x0"}),
    "c.addi16sp": ("addi", ("rd", "imm"), {"rs1": "same"}),
    "c.lui": ("lui", ("rd", "upper"), {}),
    "c.slli": ("slli", ("rd", "shamt"), {"rs1": "same"}),
    "c.srli": ("srli", ("rd", "shamt"), {"rs1": "same"}),
    "c.srai": ("srai", ("rd", "shamt"), {"rs1": "same"}),
    "c.slli64": ("slli", ("rd",), {"rs1": "same", "shamt": "0"}),
    "c.srli64": ("srli", ("rd",), {"rs1": "same", "shamt": "0"}),
    "c.srai64": ("srai", ("rd",), {"rs1": "same", "shamt": "0"}),
    "c.sub": ("sub", ("rd", "rs2"), {"rs1": "same"}),
    "c.xor": ("xor", ("rd", "rs2"), {"rs1": "same"}),
    "c.or": ("or", ("rd", "rs2"), {"rs1": "same"}),
    "c.and": ("and", ("rd", "rs2"), {"rs1": "same"}),
    "c.subw": ("subw", ("rd", "rs2"), {"rs1": "same"}),
    "c.addw": ("addw", ("rd", "rs2"), {"rs1": "same"}),
    "c.add": ("add", ("rd", "rs2"), {"rs1": "same"}),
    "c.mv": ("add", ("rd", "rs2"), {"rs1": "x0"}),
    "c.j": ("jal", ("target",), {"rd": "x0"}),
    "c.beqz": ("beq", ("rs1", "target"), {"rs2": "x0"}),
    "c.bnez": ("bne", ("rs1", "target"), {"rs2": "x0"}),
    "c.jr": ("jalr", ("rs1",), {"rd": "x0", "imm": "0"}),
    "c.jalr": ("jalr", ("rs1",), {"rd": "x1", "imm": "0"}),
    "c.ebreak": ("ebreak", (), {}),
}

# -----------------------------------------------------------------------------
# Field helpers
# -----------------------------------------------------------------------------


def op_name(base):
    return "Op" + "".join(part.capitalize() for part in base.split("."))


def register(name):
    """Packed {valid, fp, idx} of a register name such as x5 or f31."""
    match = re.fullmatch(r"([xf])(\d+)", name)
    if not match:
        raise ValueError(f"not a register: {name}")
    return 0x40 | (0x20 if match.group(1) == "f" else 0) | int(match.group(2))


def sext(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & MASK64


def fence_set(text):
    if text == "unknown":
        return 0
    return sum(FENCE_BITS[letter] for letter in text)


class Uop:
    def __init__(self, pc, raw, length, text):
        self.pc = pc
        self.raw = raw
        self.length = length
        self.text = text
        self.op = "OpException"
        self.regs = {"rd": 0, "rs1": 0, "rs2": 0, "rs3": 0}
        self.imm = 0
        self.rm = 0
        self.aq = 0
        self.rl = 0
        self.exc = 0

    def line(self):
        regs = " ".join(f"{self.regs[key]:02x}" for key in ("rd", "rs1", "rs2", "rs3"))
        return (f"D {self.raw:08x} {self.pc:016x} {self.op} {regs} {self.imm & MASK64:016x} "
                f"{self.rm} {self.aq} {self.rl} {self.exc} {self.length}")


# -----------------------------------------------------------------------------
# One disassembled instruction
# -----------------------------------------------------------------------------


def expect(pc, raw, length, mnemonic, operand_text):
    uop = Uop(pc, raw, length, f"{mnemonic} {operand_text}".strip())
    operands = [item.strip() for item in operand_text.split(",")] if operand_text else []
    fixed = {}

    if mnemonic.startswith("c."):
        if mnemonic not in COMPRESSED:
            raise ValueError(f"unknown compressed mnemonic {mnemonic}")
        base, order, fixed = COMPRESSED[mnemonic]
        fixed = dict(fixed)
    else:
        base = mnemonic
        for suffix, aq, rl in ((".aqrl", 1, 1), (".aq", 1, 0), (".rl", 0, 1)):
            if base.startswith(("lr.", "sc.", "amo")) and base.endswith(suffix):
                base = base[: -len(suffix)]
                uop.aq, uop.rl = aq, rl
                break
        order = roles(base)

    # optional trailing rounding mode
    if order and order[-1] == "rm":
        if len(operands) == len(order):
            fixed["rm"] = operands.pop()
        order = order[:-1]
    if len(operands) != len(order):
        raise ValueError(f"operand count of '{uop.text}'")
    fields = dict(zip(order, operands))
    for key, value in fixed.items():
        fields[key] = fields["rd"] if value == "same" else value

    # operation
    uop.op = "OpFence" if base == "fence.tso" else op_name(base)

    # registers
    for key in ("rd", "rs1", "rs2", "rs3"):
        if key in fields:
            uop.regs[key] = register(fields[key])
    for key, pattern in (("mem", r"(-?\w+)\((\w+)\)"), ("amem", r"()\((\w+)\)")):
        if key in fields:
            match = re.fullmatch(pattern, fields[key])
            uop.regs["rs1"] = register(match.group(2))
            if match.group(1):
                uop.imm = sext(int(match.group(1), 0), 12)

    # immediates
    if "imm" in fields:
        uop.imm = sext(int(fields["imm"], 0), 12)
    if "shamt" in fields:
        uop.imm = int(fields["shamt"], 0)
    if "target" in fields:
        uop.imm = (int(fields["target"], 16) - pc) & MASK64
    if "upper" in fields:
        uop.imm = sext(int(fields["upper"], 0) << 12, 32)
    if "csr" in fields:
        csr = fields["csr"]
        uop.imm = CSR_NAMES[csr] if csr in CSR_NAMES else int(csr, 0)
    if "uimm" in fields:
        uop.imm |= int(fields["uimm"], 0) << 12
    if base == "fence":
        uop.imm = (fence_set(fields["pred"]) << 4) | fence_set(fields["succ"])
    if base == "fence.tso":
        uop.imm = 0x833

    # landing pad
    if base == "auipc" and uop.regs["rd"] == register("x0"):
        uop.op = "OpLpad"
        uop.regs["rd"] = 0
        uop.imm = int(fields["upper"], 0)

    # operations without operands per the interface rules
    if base in ("fence", "fence.tso") or base in NO_OPERANDS:
        uop.regs = {key: 0 for key in uop.regs}

    # rm
    stem = base.split(".")[0]
    if stem in FUNCTION_RM:
        uop.rm = FUNCTION_RM[stem]
    elif base in FUNCTION_RM:
        uop.rm = FUNCTION_RM[base]
    elif "rm" in fields:
        uop.rm = ROUNDING[fields["rm"]]
    elif base in SILENT_RM:
        uop.rm = (raw >> 12) & 7
    elif stem in ("fmadd", "fmsub", "fnmsub", "fnmadd", "fadd", "fsub", "fmul", "fdiv",
                  "fsqrt", "fcvt"):
        uop.rm = ROUNDING["dyn"]
    return uop


def illegal(pc, raw, length):
    uop = Uop(pc, raw, length, "illegal")
    uop.exc = 1
    return uop


# -----------------------------------------------------------------------------
# Fusion, from the pair rules
# -----------------------------------------------------------------------------

PAIRS = {("OpLui", "OpAddi"): "OpLuiAddi", ("OpAuipc", "OpJalr"): "OpAuipcJalr",
         ("OpSlli", "OpSrli"): "OpSlliSrli"}


def fuse_line(first, second):
    kind = PAIRS.get((first.op, second.op))
    rd = first.regs["rd"]
    chained = (kind is not None and rd & 0x20 == 0 and rd & 0x1F != 0
               and second.regs["rd"] == rd and second.regs["rs1"] == rd)
    head = f"F {first.raw:08x} {second.raw:08x} {first.pc:016x}"
    if not chained:
        return f"{head} 0 OpException 00 00 {0:016x} 0"
    if kind == "OpSlliSrli":
        imm = (second.imm & 0x3F) << 6 | (first.imm & 0x3F)
        rs1 = first.regs["rs1"]
    else:
        imm = (first.imm + second.imm) & MASK64
        rs1 = 0
    return f"{head} 1 {kind} {rd:02x} {rs1:02x} {imm:016x} {first.length + second.length}"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

LINE = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})\s+(\S+)\s*(.*)$")


def disassemble(objdump, elf, section):
    text = subprocess.run([objdump, "-d", "-M", "no-aliases,numeric", "-j", section, elf],
                          check=True, capture_output=True, text=True).stdout
    uops = []
    for line in text.splitlines():
        match = LINE.match(line)
        if not match:
            continue
        pc = int(match.group(1), 16)
        raw = int(match.group(2), 16)
        length = len(match.group(2)) // 2
        operand_text = re.sub(r"\s*(#.*|<.*>)$", "", match.group(4)).strip()
        operand_text = re.sub(r"\s*<[^>]*>", "", operand_text)
        uops.append(expect(pc, raw, length, match.group(3), operand_text))
    return uops


def raw_section(objcopy, elf, section, width):
    out = subprocess.run([objcopy, "-O", "binary", "-j", section, elf, "/dev/stdout"],
                         check=True, capture_output=True).stdout
    if not out or len(out) % width:
        raise ValueError(f"section {section} is empty or not whole")
    return [int.from_bytes(out[i:i + width], "little") for i in range(0, len(out), width)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("output")
    parser.add_argument("--prefix", default="riscv64-unknown-elf-")
    args = parser.parse_args()
    objdump = args.prefix + "objdump"
    objcopy = args.prefix + "objcopy"

    lines = []
    try:
        for uop in disassemble(objdump, args.elf, ".text"):
            lines.append(uop.line())
        fuse = disassemble(objdump, args.elf, ".fuse")
        for first, second in zip(fuse, fuse[1:]):
            lines.append(fuse_line(first, second))
        for width in (4, 2):
            for index, raw in enumerate(raw_section(objcopy, args.elf, f".illegal{width * 8}", width)):
                lines.append(illegal(0x1000 + index * width, raw, width).line())
    except (ValueError, KeyError, AttributeError, subprocess.CalledProcessError) as error:
        print(f"decode_vectors: {error}", file=sys.stderr)
        return 1

    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"decode_vectors: {len(lines)} vectors")
    return 0


if __name__ == "__main__":
    sys.exit(main())
