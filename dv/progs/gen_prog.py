#!/usr/bin/env python3
# =============================================================================
# gen_prog.py: random test program generator
# =============================================================================
"""Writes one random assembly program for a profile and a seed.

Every program ends: branches skip forward, loops count down a register that
nothing else writes, calls go to leaf functions, and traps return through
the common handler. The output is a build product and is never committed.
"""

import argparse
import random
import sys

DESTS = ["a0", "a1", "a2", "a3", "a4", "a5", "a6", "s2", "s3", "s4", "s5", "s6", "s7"]
SHORT = ["a0", "a1", "a2", "a3", "a4", "a5"]
SOURCES = DESTS + ["x0"]
COUNTERS = ["s8", "s9"]

R_OPS = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt", "sltu", "addw", "subw",
         "mul", "mulw", "sllw"]
I_OPS = ["addi", "xori", "ori", "andi", "slti", "sltiu", "addiw"]
SHIFT_OPS = ["slli", "srli", "srai"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]

ILLEGAL_32 = [0x0000007B, 0x00200073, 0x7B200073, 0x0000002F, 0x00001007, 0x0000200F,
              0x003150D3, 0x0000201B, 0x40001033]
ILLEGAL_16 = [0x0000, 0x8000, 0x6001, 0x2001, 0x4002, 0x8002, 0x9C41]

# segment weights of each profile
PROFILES = {
    "branch":  {"alu": 2, "rvc": 1, "branch": 6, "loop": 3, "call": 2, "jump": 2, "pair": 1},
    "mixed":   {"alu": 4, "rvc": 4, "branch": 2, "loop": 1, "call": 1, "mem": 2, "fp": 1,
                "pair": 1, "cross_line": 1},
    "fusion":  {"alu": 2, "rvc": 2, "pair": 6, "branch": 1, "loop": 1, "call": 1},
    "cross":   {"alu": 2, "rvc": 3, "branch": 1, "cross_line": 4, "cross_page": 1, "pair": 1},
    "trap":    {"alu": 3, "rvc": 2, "branch": 2, "ecall": 2, "ebreak": 1, "policy": 1,
                "loop": 1},
    "illegal": {"alu": 3, "rvc": 2, "branch": 1, "illegal": 3, "ecall": 1},
}


class Generator:
    def __init__(self, profile, seed):
        self.rng = random.Random(f"{profile}:{seed}")
        self.profile = profile
        self.weights = PROFILES[profile]
        self.lines = []
        self.labels = 0
        self.leaves = 4
        self.page_crossings = 0

    def label(self):
        self.labels += 1
        return f".Lg{self.labels}"

    def emit(self, text):
        self.lines.append(f"        {text}")

    def place(self, name):
        self.lines.append(f"{name}:")

    # -------------------------------------------------------------------------
    # Single instructions
    # -------------------------------------------------------------------------

    def alu(self):
        rng = self.rng
        dest = rng.choice(DESTS)
        kind = rng.randrange(5)
        if kind == 0:
            self.emit(f"{rng.choice(R_OPS)} {dest}, {rng.choice(SOURCES)}, {rng.choice(SOURCES)}")
        elif kind == 1:
            self.emit(f"{rng.choice(I_OPS)} {dest}, {rng.choice(SOURCES)}, {rng.randint(-2048, 2047)}")
        elif kind == 2:
            self.emit(f"{rng.choice(SHIFT_OPS)} {dest}, {rng.choice(SOURCES)}, {rng.randint(0, 63)}")
        elif kind == 3:
            self.emit(f"lui {dest}, {rng.randint(0, 0xFFFFF):#x}")
            self.emit(f"xori {dest}, {dest}, {rng.randint(-2048, 2047)}")
        else:
            self.emit(f".option push")
            self.emit(f".option norvc")
            self.emit(f"addi {dest}, {rng.choice(SOURCES)}, {rng.randint(-2048, 2047)}")
            self.emit(f".option pop")

    def rvc(self):
        rng = self.rng
        dest = rng.choice(DESTS)
        short = rng.choice(SHORT)
        kind = rng.randrange(8)
        if kind == 0:
            self.emit(f"c.addi {dest}, {rng.choice([i for i in range(-32, 32) if i])}")
        elif kind == 1:
            self.emit(f"c.li {dest}, {rng.randint(-32, 31)}")
        elif kind == 2:
            self.emit(f"c.mv {dest}, {rng.choice(DESTS)}")
        elif kind == 3:
            self.emit(f"c.add {dest}, {rng.choice(DESTS)}")
        elif kind == 4:
            self.emit(f"c.slli {dest}, {rng.randint(1, 63)}")
        elif kind == 5:
            self.emit(f"{rng.choice(['c.and', 'c.or', 'c.xor', 'c.sub', 'c.addw', 'c.subw'])} "
                      f"{short}, {rng.choice(SHORT)}")
        elif kind == 6:
            self.emit(f"{rng.choice(['c.srli', 'c.srai'])} {short}, {rng.randint(1, 63)}")
        else:
            self.emit(f"c.andi {short}, {rng.randint(-32, 31)}")

    def simple(self):
        self.rng.choice([self.alu, self.rvc])()

    # -------------------------------------------------------------------------
    # Segments
    # -------------------------------------------------------------------------

    def seg_alu(self):
        for _ in range(self.rng.randint(2, 8)):
            self.alu()

    def seg_rvc(self):
        for _ in range(self.rng.randint(2, 10)):
            self.rvc()

    def seg_pair(self):
        rng = self.rng
        dest = rng.choice(DESTS)
        short = rng.choice(SHORT)
        kind = rng.randrange(6)
        if kind == 0:
            self.emit(f"lui {dest}, {rng.randint(0, 0xFFFFF):#x}")
            self.emit(f"addi {dest}, {dest}, {rng.randint(-2048, 2047)}")
        elif kind == 1:
            self.emit(f"c.lui {dest}, {rng.randint(1, 0x1F):#x}")
            self.emit(f"c.addi {dest}, {rng.choice([i for i in range(-32, 32) if i])}")
        elif kind == 2:
            self.emit(f"slli {dest}, {rng.choice(SOURCES)}, {rng.randint(0, 63)}")
            self.emit(f"srli {dest}, {dest}, {rng.randint(0, 63)}")
        elif kind == 3:
            self.emit(f"c.slli {short}, {rng.randint(1, 63)}")
            self.emit(f"c.srli {short}, {rng.randint(1, 63)}")
        elif kind == 4:
            here = self.label()
            self.place(here)
            self.emit(f"auipc ra, %pcrel_hi(gz_leaf_{rng.randrange(self.leaves)})")
            self.emit(f"jalr ra, %pcrel_lo({here})(ra)")
        else:
            # near miss: the second instruction names another register
            other = rng.choice([reg for reg in DESTS if reg != dest])
            self.emit(f"lui {dest}, {rng.randint(0, 0xFFFFF):#x}")
            self.emit(f"addi {other}, {dest}, {rng.randint(-2048, 2047)}")

    def seg_branch(self):
        rng = self.rng
        target = self.label()
        self.emit(f"{rng.choice(BRANCHES)} {rng.choice(SOURCES)}, {rng.choice(SOURCES)}, {target}")
        for _ in range(rng.randint(1, 6)):
            self.simple()
        self.place(target)

    def seg_jump(self):
        target = self.label()
        self.emit(f"j {target}")
        for _ in range(self.rng.randint(0, 3)):
            self.simple()
        self.place(target)

    def seg_loop(self, depth=0):
        rng = self.rng
        counter = COUNTERS[depth]
        head = self.label()
        self.emit(f"li {counter}, {rng.randint(2, 6)}")
        self.place(head)
        for _ in range(rng.randint(1, 4)):
            choice = rng.randrange(4)
            if choice == 0:
                self.seg_branch()
            elif choice == 1 and depth == 0 and rng.random() < 0.3:
                self.seg_loop(depth + 1)
            elif choice == 2:
                self.seg_pair()
            else:
                self.simple()
        self.emit(f"addi {counter}, {counter}, -1")
        self.emit(f"bnez {counter}, {head}")

    def seg_call(self):
        self.emit(f"call gz_leaf_{self.rng.randrange(self.leaves)}")

    def seg_mem(self):
        rng = self.rng
        for _ in range(rng.randint(1, 4)):
            offset = rng.randrange(32) * 8
            kind = rng.randrange(4)
            if kind == 0:
                self.emit(f"sd {rng.choice(DESTS)}, {offset}(s1)")
            elif kind == 1:
                self.emit(f"ld {rng.choice(DESTS)}, {offset}(s1)")
            elif kind == 2:
                self.emit(f"c.sd {rng.choice(SHORT)}, {offset}(s1)")
            else:
                self.emit(f"sw {rng.choice(DESTS)}, {offset}(s1)")

    def seg_fp(self):
        rng = self.rng
        dest = rng.randrange(32)
        self.emit(f"fcvt.d.l f{dest}, {rng.choice(DESTS)}")
        self.emit(f"fadd.d f{rng.randrange(32)}, f{dest}, f{rng.randrange(32)}")
        self.emit(f"fmv.x.d {rng.choice(DESTS)}, f{dest}")

    def seg_cross_line(self):
        # 31 compressed instructions after a line start put a 32-bit one at byte 62
        target = self.label()
        self.emit(f"j {target}")
        self.emit(".balign 64")
        self.place(target)
        for _ in range(31):
            self.rvc()
        self.emit(".option push")
        self.emit(".option norvc")
        self.emit(f"addi {self.rng.choice(DESTS)}, {self.rng.choice(SOURCES)}, 1")
        self.emit(".option pop")

    def seg_cross_page(self):
        if self.page_crossings >= 4:
            self.seg_cross_line()
            return
        self.page_crossings += 1
        target = self.label()
        self.emit(f"j {target}")
        self.emit(".balign 4096")
        self.emit(".skip 4096 - 64")
        self.place(target)
        for _ in range(31):
            self.rvc()
        self.emit(".option push")
        self.emit(".option norvc")
        self.emit(f"addi {self.rng.choice(DESTS)}, {self.rng.choice(SOURCES)}, 1")
        self.emit(".option pop")

    def seg_ecall(self):
        self.emit("li a7, GZ_ECALL_RETURN")
        self.emit("ecall")

    def seg_ebreak(self):
        self.emit(self.rng.choice(["ebreak", "c.ebreak"]))

    def seg_illegal(self):
        if self.rng.random() < 0.5:
            self.emit(f".insn 4, {self.rng.choice(ILLEGAL_32):#010x}")
        else:
            self.emit(f".half {self.rng.choice(ILLEGAL_16):#06x}")

    def seg_policy(self):
        self.emit(f"GZ_POLICY_WRITEI GZ_FLUSH, {self.rng.randint(0, 7)}")

    # -------------------------------------------------------------------------
    # Program
    # -------------------------------------------------------------------------

    def program(self, segments):
        rng = self.rng
        names = list(self.weights)
        weights = [self.weights[name] for name in names]

        header = [
            f"// generated by gen_prog.py --profile {self.profile}, do not edit",
            '#include "gz_test.h"',
            "        .option norelax",
            "        .text",
            "        .globl  main",
            "main:",
            "        la      s1, gz_scratch",
        ]
        self.lines = header
        for reg in DESTS:
            self.emit(f"li {reg}, {rng.randint(-(1 << 40), 1 << 40)}")
        if self.profile == "trap":
            self.emit("GZ_ENTER GZ_PRIV_S, gz_body")
        self.place("gz_body")

        for _ in range(segments):
            getattr(self, "seg_" + rng.choices(names, weights)[0])()
        self.emit("GZ_PASS")

        for leaf in range(self.leaves):
            self.place(f"gz_leaf_{leaf}")
            for _ in range(rng.randint(1, 5)):
                self.simple()
            self.emit("ret")

        self.lines += ["        .bss", "        .balign 64", "gz_scratch:", "        .zero 256"]
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--profile", required=True, choices=sorted(PROFILES))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--segments", type=int, default=200)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    text = Generator(args.profile, args.seed).program(args.segments)
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
