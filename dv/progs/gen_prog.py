#!/usr/bin/env python3
# =============================================================================
# gen_prog.py: random test program generator
# =============================================================================
"""Writes one random assembly program for a profile and a seed.

Every program ends: branches skip forward, loops count down a register that
nothing else writes, calls go to leaf functions or down a fixed chain of
nested ones, jump tables only hold forward targets, and traps return through
the common handler. The hotloop profile instead writes one loop kernel at
each 4-byte alignment of a line, with the symbols gz_khead_NAME and
gz_ktail_NAME around each loop, the hotwide, hotrvc and hotfused profiles do
the same in one kind of code each, and the stale profile lays out chunks of code
whose BTB entries fall inside addi instructions. With --flush-every-pass the
kernel programs branch from each loop's end to a stub after gz_ktail_NAME that
writes gzflush bit 0 twice and jumps back to the head, so every pass is
fetched with the micro-op cache empty. The kernel bytes stay the same but for that branch
offset. The output is a build product and is never committed.
"""

import argparse
import random
import sys

DESTS = ["a0", "a1", "a2", "a3", "a4", "a5", "a6", "s2", "s3", "s4", "s5", "s6", "s7"]
SHORT = ["a0", "a1", "a2", "a3", "a4", "a5"]
SOURCES = DESTS + ["x0"]
COUNTERS = ["s8", "s9"]

# s0 is the selector of indirect jumps and the state of the xorshift that
# steers unpredictable branches; t0 to t2 are scratch for both
SELECTOR = "s0"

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
    "predict": {"alu": 1, "rvc": 1, "branch": 3, "pattern": 3, "loop": 4, "call": 2,
                "deep_call": 2, "indirect": 2, "indirect_call": 2, "jump": 1, "pair": 1},
    "uopc":    {"alu": 1, "rvc": 1, "hot": 5, "branch": 1, "call": 1, "indirect": 1,
                "cross_line": 1, "pair": 1},
    "hotloop": {},
    "hotwide": {},
    "hotrvc": {},
    "hotfused": {},
    "stale":   {},
    "policy":  {"alu": 3, "rvc": 2, "branch": 2, "mem": 2, "indirect": 1, "indirect_call": 1,
                "ecall": 2, "loop": 1, "call": 1, "pair": 1},
}

# loop iteration counts of each profile
LOOP_COUNTS = {"predict": (4, 24)}

# hot-loop kernel sizes in micro-ops, one kernel at each 4-byte alignment
KERNEL_SIZES = {
    1: [24, 32, 40, 48, 64, 80, 96, 112, 128, 144, 160, 176, 192, 224, 240, 256],
    2: list(range(8, 24)),
}
KERNEL_WARM = 4
KERNEL_STEADY_UOPS = 1500

# Kernel sets of one kind of code each. The slow back-end runs need enough
# passes to reach the micro-op cache from a full FTQ, so these run at least
# KERNEL_PASSES_MIN passes.
KERNEL_KINDS = {"hotwide": "wide", "hotrvc": "rvc", "hotfused": "fused"}
KERNEL_PASSES_MIN = 40

# The throughput window opens at pass ceil(FTQ_ENTRIES / L) + WINDOW_LEAD of a
# loop of L blocks and spans at least WINDOW_PASSES passes before the exit pass.
FTQ_ENTRIES = 24
WINDOW_LEAD = 4
WINDOW_PASSES = 32

# single micro-ops that never fuse with a neighbour
KERNEL_RVC = ["c.add", "c.xor", "c.or", "c.and", "c.sub", "c.mv", "c.addi", "c.li"]

# stale profile: chunks with jumps into the middle of an addi
STALE_CHUNKS = 12
STALE_WARM = 3
STALE_PASSES = 20
STALE_RUNGS = 10
STALE_STRIDE = 2048
STALE_RVC = ["c.addi a1, 1", "c.add a2, a1", "c.xor a3, a2", "c.mv a4, a3", "c.or a5, a4",
             "c.sub a0, a1", "c.and a2, a5"]
KERNEL_32 = ["add", "sub", "xor", "or", "and", "addi", "xori", "ori", "andi", "addw", "mul"]


class Generator:
    def __init__(self, profile, seed, flush_every_pass=False):
        self.rng = random.Random(f"{profile}:{seed}")
        self.profile = profile
        self.flush_every_pass = flush_every_pass
        self.weights = PROFILES[profile]
        self.lines = []
        self.labels = 0
        self.leaves = 4
        self.nest_depth = 6
        self.page_crossings = 0
        self.tables = []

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
        low, high = LOOP_COUNTS.get(self.profile, (2, 6))
        self.emit(f"li {counter}, {rng.randint(low, high)}")
        self.place(head)
        for _ in range(rng.randint(1, 4)):
            choice = rng.randrange(4)
            if choice == 0:
                self.seg_branch()
            elif choice == 1 and depth == 0 and rng.random() < 0.3:
                self.seg_loop(depth + 1)
            elif choice == 2:
                if self.profile == "predict":
                    self.seg_pattern(counter)
                else:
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

    def seg_pattern(self, source=None):
        # a branch on low bits of a counter, taken in a repeating pattern
        rng = self.rng
        source = source or rng.choice(COUNTERS + [SELECTOR])
        target = self.label()
        self.emit(f"andi t2, {source}, {rng.choice([1, 2, 3, 4, 7])}")
        self.emit(f"{rng.choice(['beqz', 'bnez'])} t2, {target}")
        for _ in range(rng.randint(1, 4)):
            self.simple()
        self.place(target)

    def seg_random_branch(self):
        # a branch on a xorshift bit, which no history predicts
        rng = self.rng
        target = self.label()
        self.emit(f"slli t2, {SELECTOR}, 13")
        self.emit(f"xor {SELECTOR}, {SELECTOR}, t2")
        self.emit(f"srli t2, {SELECTOR}, 7")
        self.emit(f"xor {SELECTOR}, {SELECTOR}, t2")
        self.emit(f"andi t2, {SELECTOR}, {rng.choice([1, 2, 4])}")
        self.emit(f"beqz t2, {target}")
        for _ in range(rng.randint(1, 3)):
            self.simple()
        self.place(target)

    def table(self, targets):
        name = self.label()
        self.tables.append((name, targets))
        return name

    def select(self, targets):
        # t1 gets entry SELECTOR mod len(targets) of a new table; a jump
        # through t0 (x5) would count as a return
        table = self.table(targets)
        self.emit(f"addi {SELECTOR}, {SELECTOR}, 1")
        self.emit(f"andi t1, {SELECTOR}, {len(targets) - 1}")
        self.emit("slli t1, t1, 3")
        self.emit(f"la t0, {table}")
        self.emit("add t0, t0, t1")
        self.emit("ld t1, 0(t0)")

    def seg_indirect(self):
        rng = self.rng
        join = self.label()
        targets = [self.label() for _ in range(rng.choice([2, 4]))]
        self.select(targets)
        self.emit("jr t1")
        for target in targets:
            self.place(target)
            for _ in range(rng.randint(0, 3)):
                self.simple()
            self.emit(f"j {join}")
        self.place(join)

    def seg_indirect_call(self):
        count = self.rng.choice([2, 4])
        self.select([f"gz_leaf_{leaf % self.leaves}" for leaf in range(count)])
        self.emit("jalr ra, 0(t1)")

    def seg_deep_call(self):
        self.emit(f"call gz_nest_{self.rng.randrange(self.nest_depth)}")

    def seg_hot(self):
        # a loop run often enough for the micro-op cache, with a pattern
        # branch, an unpredictable branch and sometimes a line-crossing body
        rng = self.rng
        head = self.label()
        self.emit(f"li s9, {rng.randint(6, 30)}")
        if rng.random() < 0.3:
            self.emit(f"j {head}")
            self.emit(".balign 64")
            self.emit(f".skip {rng.randrange(0, 64, 2)}")
        self.place(head)
        for _ in range(rng.randint(2, 8)):
            choice = rng.randrange(6)
            if choice == 0:
                self.seg_pattern("s9")
            elif choice == 1:
                self.seg_random_branch()
            elif choice == 2:
                self.seg_pair()
            elif choice == 3 and rng.random() < 0.3:
                self.seg_call()
            elif rng.random() < 0.5:
                self.seg_rvc()
            else:
                self.seg_alu()
        self.emit("addi s9, s9, -1")
        self.emit(f"bnez s9, {head}")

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
        if self.profile in ("predict", "uopc", "policy"):
            self.emit(f"li {SELECTOR}, {rng.randint(1, 1 << 40)}")
        if self.profile in ("trap", "policy"):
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
        if "deep_call" in self.weights:
            self.nests()
        self.data()
        return "\n".join(self.lines) + "\n"

    def nests(self):
        # gz_nest_K calls gz_nest_K+1, the last one a leaf
        for depth in range(self.nest_depth):
            self.place(f"gz_nest_{depth}")
            self.emit("addi sp, sp, -16")
            self.emit("sd ra, 8(sp)")
            self.simple()
            if depth + 1 < self.nest_depth:
                self.emit(f"call gz_nest_{depth + 1}")
            else:
                self.seg_call()
            self.simple()
            self.emit("ld ra, 8(sp)")
            self.emit("addi sp, sp, 16")
            self.emit("ret")

    def data(self):
        if self.tables:
            self.lines += ["        .section .rodata", "        .balign 8"]
        for name, targets in self.tables:
            self.place(name)
            for target in targets:
                self.emit(f".dword {target}")
        self.lines += ["        .bss", "        .balign 64", "gz_scratch:", "        .zero 256"]

    # -------------------------------------------------------------------------
    # Hot-loop kernels
    # -------------------------------------------------------------------------

    def kernel_body(self, uops):
        # straight-line micro-ops: compressed, 32-bit and fused pairs
        rng = self.rng
        while uops > 0:
            kind = rng.randrange(5)
            dest = rng.choice(DESTS)
            short = rng.choice(SHORT)
            if kind < 2:
                op = rng.choice(KERNEL_RVC)
                if op in ("c.addi", "c.li"):
                    value = rng.choice([i for i in range(-32, 32) if i or op == "c.li"])
                    self.emit(f"{op} {dest}, {value}")
                elif op in ("c.add", "c.mv"):
                    self.emit(f"{op} {dest}, {rng.choice(DESTS)}")
                else:
                    self.emit(f"{op} {short}, {rng.choice(SHORT)}")
            elif kind < 4:
                op = rng.choice(KERNEL_32)
                self.emit(".option push")
                self.emit(".option norvc")
                if op in ("addi", "xori", "ori", "andi"):
                    self.emit(f"{op} {dest}, {rng.choice(SOURCES)}, {rng.randint(-2048, 2047)}")
                else:
                    self.emit(f"{op} {dest}, {rng.choice(SOURCES)}, {rng.choice(SOURCES)}")
                self.emit(".option pop")
            else:
                pair = rng.randrange(3)
                if pair == 0:
                    self.emit(f"lui {dest}, {rng.randint(0, 0xFFFFF):#x}")
                    self.emit(f"addi {dest}, {dest}, {rng.randint(-2048, 2047)}")
                elif pair == 1:
                    self.emit(f"c.slli {short}, {rng.randint(1, 63)}")
                    self.emit(f"c.srli {short}, {rng.randint(1, 63)}")
                else:
                    self.emit(".option push")
                    self.emit(".option norvc")
                    self.emit(f"slli {dest}, {rng.choice(SOURCES)}, {rng.randint(0, 63)}")
                    self.emit(f"srli {dest}, {dest}, {rng.randint(0, 63)}")
                    self.emit(".option pop")
            uops -= 1

    def wide_body(self, uops):
        # unfused 32-bit micro-ops; no two neighbours form a pair
        rng = self.rng
        self.emit(".option push")
        self.emit(".option norvc")
        for _ in range(uops):
            op = rng.choice(KERNEL_32)
            dest = rng.choice(DESTS)
            if op in ("addi", "xori", "ori", "andi"):
                self.emit(f"{op} {dest}, {rng.choice(SOURCES)}, {rng.randint(-2048, 2047)}")
            else:
                self.emit(f"{op} {dest}, {rng.choice(SOURCES)}, {rng.choice(SOURCES)}")
        self.emit(".option pop")

    def rvc_body(self, uops):
        # compressed micro-ops only, none of them fusible
        rng = self.rng
        for _ in range(uops):
            op = rng.choice(KERNEL_RVC)
            if op in ("c.addi", "c.li"):
                value = rng.choice([i for i in range(-32, 32) if i or op == "c.li"])
                self.emit(f"{op} {rng.choice(DESTS)}, {value}")
            elif op in ("c.add", "c.mv"):
                self.emit(f"{op} {rng.choice(DESTS)}, {rng.choice(DESTS)}")
            else:
                self.emit(f"{op} {rng.choice(SHORT)}, {rng.choice(SHORT)}")

    def fused_body(self, uops):
        # three pairs in four micro-ops, in all three pair forms
        rng = self.rng
        while uops > 0:
            dest = rng.choice(DESTS)
            short = rng.choice(SHORT)
            kind = rng.randrange(8)
            if kind == 0:
                self.rvc_body(1)
            elif kind < 3:
                self.emit(f"lui {dest}, {rng.randint(0, 0xFFFFF):#x}")
                self.emit(".option push")
                self.emit(".option norvc")
                self.emit(f"addi {dest}, {dest}, {rng.randint(-2048, 2047)}")
                self.emit(".option pop")
            elif kind < 5:
                self.emit(f"c.slli {short}, {rng.randint(1, 63)}")
                self.emit(f"c.srli {short}, {rng.randint(1, 63)}")
            else:
                self.emit(".option push")
                self.emit(".option norvc")
                self.emit(f"slli {dest}, {rng.choice(SOURCES)}, {rng.randint(0, 63)}")
                self.emit(f"srli {dest}, {dest}, {rng.randint(0, 63)}")
                self.emit(".option pop")
            uops -= 1

    def kernels(self, seed, kind="mixed"):
        rng = self.rng
        alignments = list(range(0, 64, 4))
        if kind == "mixed":
            sizes = KERNEL_SIZES.get(seed) or sorted(rng.randint(24, 256) for _ in range(16))
            rng.shuffle(alignments)
        else:
            # seed 1 pairs sizes and alignments at random, seed 2 puts the
            # smallest bodies at the latest alignments
            sizes = list(KERNEL_SIZES[1])
            if seed == 1:
                rng.shuffle(alignments)
            else:
                alignments.reverse()
        body = {"mixed": self.kernel_body, "wide": self.wide_body, "rvc": self.rvc_body,
                "fused": self.fused_body}[kind]
        for size, alignment in zip(sizes, alignments):
            name = f"s{size:03d}_a{alignment:02d}"
            steady = max(8, -(-KERNEL_STEADY_UOPS // size))
            passes = KERNEL_WARM + steady + 1
            if kind != "mixed":
                passes = max(passes, KERNEL_PASSES_MIN)
            count_at = len(self.lines)
            self.emit("li s8, 0")
            self.emit(f"j gz_khead_{name}")
            self.emit(".balign 64")
            if alignment:
                self.emit(f".skip {alignment}")
            self.place(f"gz_khead_{name}")
            # the loop counter and branch are two of the micro-ops
            body_at = len(self.lines)
            body(size - 2)

            # The assembler may compress an instruction written in full, so
            # the lines are counted from 2 bytes an instruction, which gives
            # the fewest blocks and the latest window.
            instructions = sum(1 for line in self.lines[body_at:] if not line.strip().startswith("."))
            least_bytes = (4 if kind == "wide" else 2) * instructions + 4
            least_blocks = -(-(alignment + least_bytes) // 64)
            window_first = -(-FTQ_ENTRIES // least_blocks) + WINDOW_LEAD
            passes = max(passes, window_first + WINDOW_PASSES)
            self.lines[count_at] = f"        li s8, {passes}"
            if kind == "wide":
                self.emit(".option push")
                self.emit(".option norvc")
                self.emit("addi s8, s8, -1")
                self.emit(".option pop")
            elif kind == "mixed":
                self.emit("addi s8, s8, -1")
            else:
                self.emit("c.addi s8, -1")
            if not self.flush_every_pass:
                self.emit(f"bnez s8, gz_khead_{name}")
                self.place(f"gz_ktail_{name}")
                continue
            # Lines of the pass may still be written into the micro-op cache
            # when the first gzflush write commits, so a second one follows
            # its refetch, and the next pass is fetched after both.
            after = self.label()
            self.emit(f"bnez s8, gz_kflush_{name}")
            self.place(f"gz_ktail_{name}")
            self.emit(f"j {after}")
            self.place(f"gz_kflush_{name}")
            self.emit("GZ_POLICY_WRITEI GZ_FLUSH, 1")
            self.emit("GZ_POLICY_WRITEI GZ_FLUSH, 1")
            self.emit(f"j gz_khead_{name}")
            self.place(after)

    def hotloop(self, seed):
        option = " --flush-every-pass" if self.flush_every_pass else ""
        self.lines = [
            f"// generated by gen_prog.py --profile {self.profile} --seed {seed}{option}, do not edit",
            '#include "gz_test.h"',
            "        .option norelax",
            "        .text",
            "        .globl  main",
            "main:",
        ]
        for reg in DESTS:
            self.emit(f"li {reg}, {self.rng.randint(-(1 << 40), 1 << 40)}")
        self.kernels(seed, KERNEL_KINDS.get(self.profile, "mixed"))
        self.emit("GZ_PASS")
        return "\n".join(self.lines) + "\n"


    # A chunk is a ladder of ten long lines and the lines L, O and Y. L and
    # Y each hold an addi whose upper half is a c.j, and the program also
    # jumps into that upper half, so the BTB learns a jump in the middle of
    # the addi. Warm-up passes (s7 = 0) run O, Y, the ladder and L of each
    # chunk in turn without entering a c.j, so that O and Y are built into
    # the micro-op cache. Later passes (s7 = 1) enter L at its c.j, which
    # leads through O to Y; Y jumps to its own c.j and goes to the ladder,
    # which leads to the start of L. There the BTB predicts the c.j of L, so
    # the path runs through O, a clean hit after more than eight decoded
    # blocks, into Y in micro-op cache mode, which sees the stale jump, while
    # the aligner corrects the long block L. The ladder lines and the L lines
    # of all chunks share nine micro-op cache sets and keep missing there,
    # and O and Y sit in sets of their own.
    def stale(self, seed):
        rng = self.rng

        def c_j(offset):
            bits = [(11, 12), (4, 11), (9, 10), (8, 9), (10, 8), (6, 7), (7, 6), (3, 5), (2, 4),
                    (1, 3), (5, 2)]
            half = 0b101 << 13 | 0b01
            for source, place in bits:
                half |= ((offset >> source) & 1) << place
            return half

        def overlap(offset):
            # addi t0, rs1, imm with the c.j in bits 31:16
            return ".word 0x{:08x}".format(c_j(offset) << 16 | 0x0293)

        def wide(text):
            self.emit(".option push")
            self.emit(".option norvc")
            self.emit(text)
            self.emit(".option pop")

        def pad(count):
            for _ in range(count):
                self.emit("c.nop")

        def rvc(count):
            for _ in range(count):
                self.emit(rng.choice(STALE_RVC))

        chunks = STALE_CHUNKS
        sizes = [rng.randint(16, 24) for _ in range(chunks)]
        entry = [f"gz_stale_l{chunk} + {2 * sizes[chunk] + 2}" for chunk in range(chunks)]
        lane = [STALE_RUNGS + 1 + 2 * (chunk % 10) for chunk in range(chunks)]

        self.lines = [
            f"// generated by gen_prog.py --profile stale --seed {seed}, do not edit",
            '#include "gz_test.h"',
            "        .option norelax",
            "        .text",
            "        .globl  main",
            "main:",
        ]
        self.emit("li s7, 0")
        self.emit(f"li s6, {STALE_WARM}")
        self.place("gz_stale_warm")
        wide("jal x0, gz_stale_o0")
        self.place("gz_stale_warm_tail")
        self.emit("addi s6, s6, -1")
        self.emit("bnez s6, gz_stale_warm")
        self.emit("li s7, 1")
        self.emit(f"li s8, {STALE_PASSES}")
        self.place("gz_stale_pass")
        wide(f"jal x0, {entry[0]}")
        self.place("gz_stale_tail")
        self.emit("addi s8, s8, -1")
        self.emit("bnez s8, gz_stale_pass")
        self.emit("GZ_PASS")

        self.emit('.section .text.stale, "ax"')
        self.emit(".balign 4096")
        for chunk in range(chunks):
            base = chunk * STALE_STRIDE
            last = chunk + 1 == chunks
            for rung in range(STALE_RUNGS):
                self.emit(f".org {base + 64 * rung}")
                if rung == 0:
                    self.place(f"gz_stale_ladder{chunk}")
                rvc(17)
                wide(f"jal x0, gz_stale_l{chunk}" if rung + 1 == STALE_RUNGS else "jal x0, . + 30")
                pad(13)

            size = sizes[chunk]
            self.emit(f".org {base + 64 * STALE_RUNGS}")
            self.place(f"gz_stale_l{chunk}")
            rvc(size)
            self.emit(overlap(64 * (lane[chunk] - STALE_RUNGS) - (2 * size + 2)))
            rvc(24 - size)
            wide("beqz s7, . + 8")
            wide(f"jal x0, {'gz_stale_tail' if last else entry[chunk + 1]}")
            wide(f"jal x0, {'gz_stale_warm_tail' if last else f'gz_stale_o{chunk + 1}'}")

            count = rng.randint(2, 12)
            self.emit(f".org {base + 64 * lane[chunk]}")
            self.place(f"gz_stale_o{chunk}")
            rvc(count)
            wide(f"jal x0, gz_stale_y{chunk}")
            pad(30 - count)

            lead = rng.randint(1, 8)
            self.emit(f".org {base + 64 * lane[chunk] + 64}")
            self.place(f"gz_stale_y{chunk}")
            rvc(lead)
            self.emit(overlap(48 - (2 * lead + 2)))
            rvc(20 - lead)
            wide(f"bnez s7, gz_stale_y{chunk} + {2 * lead + 2}")
            wide(f"jal x0, gz_stale_ladder{chunk}")
            pad(6)
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--profile", required=True, choices=sorted(PROFILES))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--segments", type=int, default=200)
    parser.add_argument("--flush-every-pass", action="store_true",
                        help="flush the micro-op cache in every pass of each kernel")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    if args.flush_every_pass and not (args.profile == "hotloop" or args.profile in KERNEL_KINDS):
        parser.error("--flush-every-pass needs a kernel profile")

    generator = Generator(args.profile, args.seed, args.flush_every_pass)
    if args.profile == "hotloop" or args.profile in KERNEL_KINDS:
        text = generator.hotloop(args.seed)
    elif args.profile == "stale":
        text = generator.stale(args.seed)
    else:
        text = generator.program(args.segments)
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
