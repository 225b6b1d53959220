#!/usr/bin/env python3
# =============================================================================
# spike_trace.py: ISA simulator commit log to testbench trace
# =============================================================================
"""Converts an ISA simulator log (--log-commits with -l) into the trace.

Trace lines, hex without 0x:
  I <priv> <pc> <instr>                          committed instruction
  M <addr> <bytes> <data>                        store of that instruction
  L <addr>                                       load address of that instruction
  C <csr> <value>                                satp or policy CSR write
  X <cause> <epc> <tval> <new_priv> <handler_pc> trap, epc did not commit
  E                                              end

The simulator has no policy CSRs (0x5c0 to 0x5c3). A write to one traps as an
illegal instruction into the handler at gz_trap_entry, which steps over it.
That trap, every handler instruction up to and including its mret, and their
stores, are folded into one I line for the CSR instruction and a C line with
the value written, taken from the integer registers tracked through the log.
"""

import argparse
import re
import subprocess
import sys

CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11,
    "trap_instruction_page_fault": 12,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
    "trap_software_check": 18,
    "trap_software_check_fault": 18,
}

RAM_BASE = 0x80000000
TRACED_CSRS = {0x180}
POLICY_CSRS = range(0x5C0, 0x5C4)
MRET = 0x30200073
SRET = 0x10200073
CSR_MSTATUS = 0x300
CSR_SSTATUS = 0x100

COMMIT = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
FETCH = re.compile(r"^core\s+\d+: 0x[0-9a-f]+ \(0x[0-9a-f]+\) ")
EXCEPTION = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)$")
TVAL = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)$")
SYMBOL = re.compile(r"^core\s+\d+: >>>>")


class TraceError(Exception):
    pass


def policy_write(instr):
    """CSR address of a policy write with rd x0, or None."""
    opcode = instr & 0x7F
    funct3 = (instr >> 12) & 7
    rd = (instr >> 7) & 0x1F
    csr = instr >> 20
    if opcode == 0x73 and funct3 in (1, 5) and rd == 0 and csr in POLICY_CSRS:
        return csr
    return None


class Converter:
    def __init__(self, tohost, handler):
        self.tohost = tohost
        self.handler = handler
        self.regs = [0] * 32
        self.lines = []
        self.started = False
        self.done = False
        self.priv = 3
        self.mpp = 0
        self.spp = 0
        self.trap = None
        self.fold = None
        self.expect_priv = None
        self.resume_pc = 0

    # -------------------------------------------------------------------------
    # Log lines
    # -------------------------------------------------------------------------

    def feed(self, number, line):
        line = line.rstrip()
        if self.done or not line:
            return
        match = COMMIT.match(line)
        if match:
            self.commit(int(match.group(1)), int(match.group(2), 16), match.group(3),
                        match.group(4).split())
            return
        match = EXCEPTION.match(line)
        if match:
            if match.group(1) not in CAUSES:
                raise TraceError(f"line {number}: unknown exception {match.group(1)}")
            if self.started:
                self.take_trap(CAUSES[match.group(1)], int(match.group(2), 16))
            return
        match = TVAL.match(line)
        if match:
            if self.trap is not None:
                self.trap["tval"] = int(match.group(1), 16)
            return
        if FETCH.match(line) or SYMBOL.match(line):
            return
        raise TraceError(f"line {number}: not understood: {line}")

    def take_trap(self, cause, epc):
        if self.trap is not None:
            raise TraceError(f"trap at {epc:x} before the handler of the previous one ran")
        if self.fold is not None:
            raise TraceError(f"trap at {epc:x} inside the policy CSR emulation")
        if self.expect_priv is not None:
            if epc != self.resume_pc:
                raise TraceError(f"policy CSR emulation returned to {epc:x}, not {self.resume_pc:x}")
            self.expect_priv = None
        self.trap = {"cause": cause, "epc": epc, "tval": 0, "priv": self.priv}

    def commit(self, priv, pc, instr_text, fields):
        instr = int(instr_text, 16)

        # boot ROM
        if not self.started:
            if pc < RAM_BASE:
                self.apply(fields, record=False)
                return
            self.started = True
            self.priv = priv

        # first handler instruction closes a pending trap
        if self.trap is not None:
            self.open_handler(priv, pc)
        elif priv != self.priv:
            raise TraceError(f"{pc:x} runs at privilege {priv}, tracked {self.priv}")

        after = self.next_priv(instr, priv)
        if self.fold is not None:
            self.apply(fields, record=False)
            self.priv = after
            if instr == MRET:
                fold = self.fold
                self.fold = None
                self.emit(f"I {fold['priv']:x} {fold['epc']:016x} {fold['instr']}")
                self.emit(f"C {fold['csr']:03x} {fold['value']:016x}")
                self.expect_priv = fold["priv"]
                self.resume_pc = fold["epc"] + 4
            return

        if self.expect_priv is not None:
            if pc != self.resume_pc:
                raise TraceError(f"policy CSR emulation returned to {pc:x}, not {self.resume_pc:x}")
            self.expect_priv = None

        self.emit(f"I {priv:x} {pc:016x} {instr_text}")
        self.apply(fields, record=True)
        self.priv = after

    def open_handler(self, priv, pc):
        trap = self.trap
        self.trap = None
        if priv == 3:
            self.mpp = trap["priv"]
        elif priv == 1:
            self.spp = 1 if trap["priv"] == 1 else 0
        self.priv = priv

        csr = policy_write(trap["tval"]) if trap["cause"] == 2 else None
        if csr is not None:
            if pc != self.handler:
                raise TraceError(f"policy CSR trap at {trap['epc']:x} went to {pc:x}")
            instr = trap["tval"]
            if (instr >> 12) & 7 == 5:
                value = (instr >> 15) & 0x1F
            else:
                value = self.regs[(instr >> 15) & 0x1F]
            self.fold = {"priv": trap["priv"], "epc": trap["epc"], "instr": f"{instr:08x}",
                         "csr": csr, "value": value}
            return
        self.emit(f"X {trap['cause']:x} {trap['epc']:016x} {trap['tval']:016x} {priv:x} {pc:016x}")

    def next_priv(self, instr, priv):
        """Privilege after this instruction, read before its status write."""
        if instr == MRET:
            return self.mpp
        if instr == SRET:
            return self.spp
        return priv

    # -------------------------------------------------------------------------
    # Register, CSR and memory effects
    # -------------------------------------------------------------------------

    def apply(self, fields, record):
        index = 0
        while index < len(fields):
            name = fields[index]
            if name == "mem":
                addr = int(fields[index + 1], 16)
                if index + 2 < len(fields) and fields[index + 2].startswith("0x"):
                    data = fields[index + 2][2:]
                    index += 3
                    if record:
                        self.store(addr, data)
                else:
                    index += 2
                    if record:
                        self.emit(f"L {addr:016x}")
                continue
            value = int(fields[index + 1], 16)
            index += 2
            match = re.fullmatch(r"x(\d+)", name)
            if match:
                if int(match.group(1)) != 0:
                    self.regs[int(match.group(1))] = value
                continue
            if re.fullmatch(r"f\d+", name):
                continue
            match = re.fullmatch(r"c(\d+)_\w+", name)
            if not match:
                raise TraceError(f"unknown commit field {name}")
            csr = int(match.group(1))
            if csr == CSR_MSTATUS:
                self.mpp = (value >> 11) & 3
                self.spp = (value >> 8) & 1
            elif csr == CSR_SSTATUS:
                self.spp = (value >> 8) & 1
            if record and csr in TRACED_CSRS:
                self.emit(f"C {csr:03x} {value:016x}")

    def store(self, addr, data):
        size = len(data) // 2
        if size not in (1, 2, 4, 8):
            raise TraceError(f"store of {len(data)} digits at {addr:x}")
        self.emit(f"M {addr:016x} {size:x} {data}")
        if addr == self.tohost:
            code = int(data, 16)
            if code != 1:
                raise TraceError(f"program failed with code {code >> 1:#x}")
            self.emit("E")
            self.done = True

    def emit(self, text):
        self.lines.append(text)


def symbols(nm, elf):
    out = subprocess.run([nm, elf], check=True, capture_output=True, text=True).stdout
    table = {}
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("elf")
    parser.add_argument("output")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    args = parser.parse_args()

    try:
        table = symbols(args.nm, args.elf)
        for name in ("tohost", "gz_trap_entry"):
            if name not in table:
                raise TraceError(f"symbol {name} missing from {args.elf}")
        converter = Converter(table["tohost"], table["gz_trap_entry"])
        with open(args.log, encoding="ascii", errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                converter.feed(number, line)
        if not converter.done:
            raise TraceError("log ends without a write to tohost")
    except (TraceError, OSError, subprocess.CalledProcessError) as error:
        print(f"spike_trace: {error}", file=sys.stderr)
        return 1

    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(converter.lines) + "\n")
    count = sum(1 for line in converter.lines if line.startswith("I "))
    print(f"spike_trace: {count} instructions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
