# =============================================================================
# isa_all.S: every RV64GC encoding for the decoder check
# =============================================================================

# Assembled only, never run. The checker takes the expected fields from the
# disassembly of .text and .fuse, and treats every word of .illegal32 and
# every halfword of .illegal16 as illegal.

        .option norvc
        .section .text, "ax"
        .globl  _start
_start:

# -----------------------------------------------------------------------------
# RV64I
# -----------------------------------------------------------------------------
        lui     x1, 0x12345
        lui     x31, 0xfffff
        lui     x0, 0x80000
        auipc   x2, 0x7ffff
        auipc   x30, 0x80001
        auipc   x0, 0x12345
        auipc   x0, 0
        jal     x1, 1f
        jal     x0, _start
1:      jal     x5, 1b
        jalr    x1, 0(x2)
        jalr    x0, -2048(x31)
        jalr    x7, 2047(x0)
        beq     x1, x2, 1b
        bne     x3, x4, 2f
        blt     x5, x6, _start
        bge     x7, x8, 2f
        bltu    x9, x10, 1b
        bgeu    x0, x31, 2f
2:      lb      x1, -1(x2)
        lh      x3, 2047(x4)
        lw      x5, -2048(x6)
        ld      x7, 8(x8)
        lbu     x9, 0(x10)
        lhu     x11, 12(x0)
        lwu     x0, 16(x31)
        sb      x1, -1(x2)
        sh      x3, 2047(x4)
        sw      x5, -2048(x6)
        sd      x0, 24(x31)
        addi    x0, x0, 0
        addi    x1, x2, -1
        slti    x3, x4, 2047
        sltiu   x5, x6, -2048
        xori    x7, x8, -1
        ori     x9, x10, 0x555
        andi    x11, x12, 0x7f
        slli    x13, x14, 0
        slli    x13, x14, 63
        srli    x15, x16, 32
        srai    x17, x18, 63
        srai    x17, x18, 1
        add     x1, x2, x3
        sub     x4, x5, x6
        sll     x7, x8, x9
        slt     x10, x11, x12
        sltu    x13, x14, x15
        xor     x16, x17, x18
        srl     x19, x20, x21
        sra     x22, x23, x24
        or      x25, x26, x27
        and     x28, x29, x30
        addiw   x1, x2, -5
        slliw   x3, x4, 31
        srliw   x5, x6, 0
        sraiw   x7, x8, 17
        addw    x9, x10, x11
        subw    x12, x13, x14
        sllw    x15, x16, x17
        srlw    x18, x19, x20
        sraw    x21, x22, x23
        fence   iorw, iorw
        fence   r, w
        fence   io, rw
        fence.tso
        .insn   4, 0x0100000f
        ecall
        ebreak

# -----------------------------------------------------------------------------
# Zifencei and Zicsr
# -----------------------------------------------------------------------------
        fence.i
        csrrw   x1, 0x5c0, x2
        csrrw   x0, 0x5c3, x31
        csrrs   x3, 0x7c0, x0
        csrrc   x4, 0xbc0, x5
        csrrw   x6, mstatus, x7
        csrrs   x8, satp, x9
        csrrc   x10, fcsr, x11
        csrrwi  x1, 0x5c1, 31
        csrrsi  x2, 0x800, 0
        csrrci  x0, mepc, 17
        csrrs   x12, cycle, x0
        csrrw   x13, fflags, x14
        csrrs   x15, frm, x16

# -----------------------------------------------------------------------------
# M
# -----------------------------------------------------------------------------
        mul     x1, x2, x3
        mulh    x4, x5, x6
        mulhsu  x7, x8, x9
        mulhu   x10, x11, x12
        div     x13, x14, x15
        divu    x16, x17, x18
        rem     x19, x20, x21
        remu    x22, x23, x24
        mulw    x25, x26, x27
        divw    x28, x29, x30
        divuw   x31, x0, x1
        remw    x2, x3, x4
        remuw   x5, x6, x7

# -----------------------------------------------------------------------------
# A
# -----------------------------------------------------------------------------
        lr.w        x1, (x2)
        lr.w.aq     x3, (x4)
        sc.w.rl     x5, x6, (x7)
        amoswap.w   x8, x9, (x10)
        amoadd.w.aqrl x11, x12, (x13)
        amoxor.w    x14, x15, (x16)
        amoand.w.aq x17, x18, (x19)
        amoor.w.rl  x20, x21, (x22)
        amomin.w    x23, x24, (x25)
        amomax.w    x26, x27, (x28)
        amominu.w   x29, x30, (x31)
        amomaxu.w   x0, x1, (x2)
        lr.d.aqrl   x3, (x4)
        sc.d        x5, x6, (x7)
        amoswap.d.aq x8, x9, (x10)
        amoadd.d    x11, x12, (x13)
        amoxor.d.rl x14, x15, (x16)
        amoand.d    x17, x18, (x19)
        amoor.d     x20, x21, (x22)
        amomin.d.aqrl x23, x24, (x25)
        amomax.d    x26, x27, (x28)
        amominu.d   x29, x30, (x31)
        amomaxu.d   x0, x1, (x2)

# -----------------------------------------------------------------------------
# F
# -----------------------------------------------------------------------------
        flw         f1, -4(x2)
        fsw         f3, 2044(x4)
        fmadd.s     f1, f2, f3, f4
        fmadd.s     f5, f6, f7, f8, rne
        fmsub.s     f9, f10, f11, f12, rtz
        fnmsub.s    f13, f14, f15, f16, rdn
        fnmadd.s    f17, f18, f19, f31, rup
        fadd.s      f1, f2, f3, rmm
        fsub.s      f4, f5, f6
        fmul.s      f7, f8, f9, rne
        fdiv.s      f10, f11, f12, rtz
        fsqrt.s     f13, f14, rdn
        fsgnj.s     f15, f16, f17
        fsgnjn.s    f18, f19, f20
        fsgnjx.s    f21, f22, f23
        fmin.s      f24, f25, f26
        fmax.s      f27, f28, f29
        fcvt.w.s    x1, f2, rtz
        fcvt.wu.s   x3, f4
        fmv.x.w     x5, f6
        feq.s       x7, f8, f9
        flt.s       x10, f11, f12
        fle.s       x13, f14, f15
        fclass.s    x16, f17
        fcvt.s.w    f18, x19
        fcvt.s.wu   f20, x21, rup
        fmv.w.x     f22, x23
        fcvt.l.s    x24, f25, rmm
        fcvt.lu.s   x26, f27
        fcvt.s.l    f28, x29, rne
        fcvt.s.lu   f30, x31

# -----------------------------------------------------------------------------
# D
# -----------------------------------------------------------------------------
        fld         f1, -8(x2)
        fsd         f3, 2040(x4)
        fmadd.d     f1, f2, f3, f4, rtz
        fmsub.d     f5, f6, f7, f8
        fnmsub.d    f9, f10, f11, f12, rmm
        fnmadd.d    f13, f14, f15, f16
        fadd.d      f1, f2, f3
        fsub.d      f4, f5, f6, rdn
        fmul.d      f7, f8, f9
        fdiv.d      f10, f11, f12, rup
        fsqrt.d     f13, f14
        fsgnj.d     f15, f16, f17
        fsgnjn.d    f18, f19, f20
        fsgnjx.d    f21, f22, f23
        fmin.d      f24, f25, f26
        fmax.d      f27, f28, f29
        fcvt.s.d    f30, f31, rtz
        fcvt.d.s    f0, f1
        feq.d       x2, f3, f4
        flt.d       x5, f6, f7
        fle.d       x8, f9, f10
        fclass.d    x11, f12
        fcvt.w.d    x13, f14, rtz
        fcvt.wu.d   x15, f16
        fcvt.d.w    f17, x18
        fcvt.d.wu   f19, x20
        fcvt.l.d    x21, f22
        fcvt.lu.d   x23, f24, rne
        fmv.x.d     x25, f26
        fcvt.d.l    f27, x28, rdn
        fcvt.d.lu   f29, x30
        fmv.d.x     f31, x0

# -----------------------------------------------------------------------------
# Privileged
# -----------------------------------------------------------------------------
        sret
        mret
        wfi
        sfence.vma  x0, x0
        sfence.vma  x1, x0
        sfence.vma  x0, x2
        sfence.vma  x3, x4

# -----------------------------------------------------------------------------
# Compressed
# -----------------------------------------------------------------------------
        .option rvc
        c.addi4spn  x8, x2, 4
        c.addi4spn  x15, x2, 1020
        c.fld       f8, 0(x9)
        c.fld       f15, 248(x15)
        c.lw        x10, 124(x11)
        c.lw        x8, 4(x8)
        c.ld        x12, 248(x13)
        c.fsd       f14, 8(x15)
        c.sw        x9, 64(x10)
        c.sd        x11, 136(x12)
        c.nop
        c.addi      x1, 31
        c.addi      x31, -32
        c.addiw     x2, -1
        c.addiw     x3, 0
        c.li        x4, -32
        c.li        x0, 5
        c.addi16sp  x2, -512
        c.addi16sp  x2, 496
        c.lui       x5, 1
        c.lui       x6, 0xfffe0
        c.lui       x7, 0x1f
        c.lui       x0, 3
        c.srli      x8, 63
        c.srai      x9, 1
        c.srai      x9, 32
        c.andi      x10, -1
        c.andi      x11, 0
        c.sub       x8, x9
        c.xor       x10, x11
        c.or        x12, x13
        c.and       x14, x15
        c.subw      x8, x15
        c.addw      x9, x14
        c.j         3f
        c.j         _start + 0x100
3:      c.beqz      x8, 3b
        c.bnez      x15, 4f
4:      c.slli      x1, 1
        c.slli      x31, 63
        c.fldsp     f0, 0(x2)
        c.fldsp     f31, 504(x2)
        c.lwsp      x1, 252(x2)
        c.ldsp      x31, 504(x2)
        c.jr        x1
        c.jr        x31
        c.mv        x1, x2
        c.mv        x31, x30
        c.ebreak
        c.jalr      x5
        c.add       x6, x7
        c.add       x0, x1
        c.fsdsp     f1, 504(x2)
        c.swsp      x2, 252(x2)
        c.sdsp      x31, 0(x2)

# hints and shift-by-zero forms
        .insn   2, 0x0002
        .insn   2, 0x0082
        .insn   2, 0x8001
        .insn   2, 0x8401
        .insn   2, 0x4001
        .insn   2, 0x8006
        .insn   2, 0x9006
        .insn   2, 0x0005
        .insn   2, 0x1002

# -----------------------------------------------------------------------------
# Pairs, checked in order two at a time
# -----------------------------------------------------------------------------
        .section .fuse, "ax"
        .option norvc
        lui     x5, 0x12345
        addi    x5, x5, -1
        lui     x6, 0x80000
        addi    x6, x6, 0x7ff
        lui     x0, 1
        addi    x0, x0, 1
        lui     x7, 1
        addi    x8, x7, 1
        lui     x7, 1
        addi    x7, x8, 1
        auipc   x1, 0x1
        jalr    x1, -4(x1)
        auipc   x6, 0xfffff
        jalr    x6, 2047(x6)
        auipc   x1, 0x1
        jalr    x0, 8(x1)
        auipc   x1, 0x1
        jalr    x1, 8(x2)
        slli    x10, x11, 32
        srli    x10, x10, 32
        slli    x12, x12, 48
        srli    x12, x12, 63
        slli    x12, x13, 3
        srai    x12, x12, 3
        slli    x12, x13, 3
        srli    x14, x12, 3
        slliw   x12, x13, 3
        srliw   x12, x12, 3
        slli    x0, x13, 3
        srli    x0, x0, 3
        addi    x5, x5, 1
        lui     x5, 2
        .option rvc
        c.lui   x9, 1
        c.addi  x9, -1
        c.lui   x9, 1
        .option norvc
        addi    x9, x9, 8
        lui     x10, 3
        .option rvc
        c.addi  x10, 4
        c.slli  x8, 16
        c.srli  x8, 16
        c.slli  x11, 4
        .option norvc
        srli    x11, x11, 60
        auipc   x1, 0
        .option rvc
        c.jalr  x1
        .option norvc
        auipc   x5, 0x10
        jalr    x5, 0(x5)

# -----------------------------------------------------------------------------
# Illegal encodings
# -----------------------------------------------------------------------------
        .section .illegal32, "ax"
        .word   0xffffffff
        .word   0x0000001f
        .word   0x0000003f
        .word   0x0000007f
        .word   0x0000005b
        .word   0x0000006b
        .word   0x0000007b
        .word   0x0000000b
        .word   0x0000002b
        .word   0x00001067
        .word   0x00002063
        .word   0x00003063
        .word   0x00007003
        .word   0x00004023
        .word   0x80001013
        .word   0x22005013
        .word   0x0200101b
        .word   0x0200501b
        .word   0x4200501b
        .word   0x0000201b
        .word   0x40002033
        .word   0x40001033
        .word   0x0400003b
        .word   0x0200103b
        .word   0x0000203b
        .word   0x0000200f
        .word   0x001000f3
        .word   0x00200073
        .word   0x00000173
        .word   0x30208073
        .word   0x105000f3
        .word   0x7b200073
        .word   0x00004073
        .word   0x120000f3
        .word   0x22000073
        .word   0x1010202f
        .word   0x0000002f
        .word   0x0000402f
        .word   0x2800202f
        .word   0x00001007
        .word   0x00004007
        .word   0x00001027
        .word   0x003150d3
        .word   0x003160d3
        .word   0x023150d3
        .word   0x203150c3
        .word   0x223160c7
        .word   0x0400004b
        .word   0x0600004f
        .word   0x581150d3
        .word   0x58110053
        .word   0x58100053
        .word   0xc04100d3
        .word   0xd0410053
        .word   0x20003053
        .word   0x28002053
        .word   0xa0003053
        .word   0xe0111053
        .word   0xe0012053
        .word   0xf0001053
        .word   0x40000053
        .word   0x42110053
        .word   0x06000053

        .section .illegal16, "ax"
        .half   0x0000
        .half   0x0010
        .half   0x8000
        .half   0x9ffc
        .half   0x2001
        .half   0x6001
        .half   0x6081
        .half   0x6101
        .half   0x6f81
        .half   0x9c41
        .half   0x9c61
        .half   0x9fe1
        .half   0x4002
        .half   0x6002
        .half   0x8002
