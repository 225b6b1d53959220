// =============================================================================
// gz_align_pkg.sv: aligner buffer entry and predecode
// =============================================================================

package gz_align_pkg;

  import gz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BufWindows = 4;
  localparam int unsigned BufCntW = $clog2(BufWindows + 1);
  localparam int unsigned SpanHalfs = 2 * WindowHalfs;
  localparam int unsigned SpanIdxW = $clog2(SpanHalfs);
  localparam int unsigned PickLanes = DecodeLanes + 1;

  // ===========================================================================
  // Fusion classes
  // ===========================================================================

  typedef enum logic [1:0] {
    FuseNone  = 2'd0,
    FuseLui   = 2'd1,
    FuseAuipc = 2'd2,
    FuseSlli  = 2'd3
  } gz_fuse_e;

  // first or second half of a fusible pair, with the register that links them
  typedef struct packed {
    gz_fuse_e           kind;
    logic [RegIdxW-1:0] rd;
  } gz_fuse_t;

  typedef struct packed {
    gz_cfi_e    cfi;
    logic       direct;
    gz_vaddr_t  offset;
    gz_ras_op_e ras_op;
    gz_fuse_t   fuse_first;
    gz_fuse_t   fuse_second;
  } gz_predecode_t;

  // ===========================================================================
  // Halfword checks
  // ===========================================================================

  // Checks of the instruction that starts at one halfword, made in A0. For a
  // 32-bit instruction in the last halfword they are redone in A1.
  typedef struct packed {
    logic     correct;
    logic     empty_ret;
    logic     slot_hit;
    logic     covers_end;
    gz_fuse_t fuse_first;
    gz_fuse_t fuse_second;
  } gz_align_half_t;

  // ===========================================================================
  // Fetch buffer entry
  // ===========================================================================

  // One window after A0. starts marks the instruction starts of the block that
  // have not been picked yet. end_in_carry marks the first window of a block
  // whose end lies in the second half of the instruction carried into it.
  typedef struct packed {
    gz_ftq_idx_t                      ftq_idx;
    logic                             lap;
    gz_vaddr_t                        pc;
    logic [WindowBits-1:0]            data;
    logic [WindowHalfs-1:0]           starts;
    gz_align_half_t [WindowHalfs-1:0] half;
    gz_fault_e                        fault;
    gz_half_off_t                     end_offset;
    logic                             taken;
    gz_cfi_e                          cfi;
    gz_vaddr_t                        next_pc;
    logic                             ras_empty;
    gz_cfi_len_e                      len;
    logic                             end_in_carry;
  } gz_align_entry_t;

  // ===========================================================================
  // Predecode
  // ===========================================================================

  function automatic logic gz_is_link(input logic [RegIdxW-1:0] idx);
    return (idx == 5'd1) || (idx == 5'd5);
  endfunction

  // RAS action of a jump through a register, following the ISA's hint table
  function automatic gz_ras_op_e gz_jalr_ras(input logic [RegIdxW-1:0] rd,
                                             input logic [RegIdxW-1:0] rs1);
    logic push;
    logic pop;
    push = gz_is_link(rd);
    pop  = gz_is_link(rs1) && (rs1 != rd);
    if (push && pop) return RasPopPush;
    if (push) return RasPush;
    if (pop) return RasPop;
    return RasNone;
  endfunction

  function automatic gz_cfi_e gz_jalr_kind(input logic [RegIdxW-1:0] rd,
                                           input logic [RegIdxW-1:0] rs1);
    if (gz_is_link(rd)) return CfiIndCall;
    if (gz_is_link(rs1)) return CfiRet;
    return CfiInd;
  endfunction

  function automatic gz_predecode_t gz_predecode(input logic [InstrW-1:0] instr);
    gz_predecode_t               result;
    logic          [        6:0] opcode;
    logic          [        2:0] funct3;
    logic          [RegIdxW-1:0] rd;
    logic          [RegIdxW-1:0] rs1;
    logic          [RegIdxW-1:0] rs2;
    logic          [        5:0] cimm;
    logic          [RegIdxW-1:0] rd_prime;

    result   = '0;
    opcode   = instr[6:0];
    funct3   = instr[14:12];
    rd       = instr[11:7];
    rs1      = instr[19:15];
    rs2      = instr[6:2];
    cimm     = {instr[12], instr[6:2]};
    rd_prime = {2'b01, instr[9:7]};

    if (instr[1:0] == 2'b11) begin
      // 32-bit encodings
      case (opcode)
        7'b1101111: begin
          result.cfi    = gz_is_link(rd) ? CfiCall : CfiJump;
          result.direct = 1'b1;
          result.offset = {{44{instr[31]}}, instr[19:12], instr[20], instr[30:21], 1'b0};
          result.ras_op = gz_is_link(rd) ? RasPush : RasNone;
        end
        7'b1100111: begin
          if (funct3 == 3'b000) begin
            result.cfi    = gz_jalr_kind(rd, rs1);
            result.ras_op = gz_jalr_ras(rd, rs1);
            if (rd == rs1) result.fuse_second = '{kind: FuseAuipc, rd: rd};
          end
        end
        7'b1100011: begin
          if (funct3 != 3'b010 && funct3 != 3'b011) result.cfi = CfiCond;
        end
        7'b0110111: result.fuse_first = '{kind: FuseLui, rd: rd};
        7'b0010111: result.fuse_first = '{kind: FuseAuipc, rd: rd};
        7'b0010011: begin
          if (funct3 == 3'b001 && instr[31:26] == 6'd0) begin
            result.fuse_first = '{kind: FuseSlli, rd: rd};
          end
          if (funct3 == 3'b000 && rd == rs1) result.fuse_second = '{kind: FuseLui, rd: rd};
          if (funct3 == 3'b101 && instr[31:26] == 6'd0 && rd == rs1) begin
            result.fuse_second = '{kind: FuseSlli, rd: rd};
          end
        end
        default:    ;
      endcase
    end else begin
      // compressed encodings, classified as their expansion
      case ({
        instr[1:0], instr[15:13]
      })
        5'b01_000: begin
          // c.addi, c.nop and the c.addi hints
          result.fuse_second = '{kind: FuseLui, rd: rd};
        end
        5'b01_011: begin
          // c.addi16sp or c.lui, both reserved with a zero immediate
          if (cimm != 6'd0) begin
            if (rd == 5'd2) result.fuse_second = '{kind: FuseLui, rd: rd};
            else result.fuse_first = '{kind: FuseLui, rd: rd};
          end
        end
        5'b01_100: begin
          if (instr[11:10] == 2'b00) result.fuse_second = '{kind: FuseSlli, rd: rd_prime};
        end
        5'b01_101: begin
          result.cfi = CfiJump;
          result.direct = 1'b1;
          result.offset = {
            {53{instr[12]}},
            instr[8],
            instr[10:9],
            instr[6],
            instr[7],
            instr[2],
            instr[11],
            instr[5:3],
            1'b0
          };
        end
        5'b01_110, 5'b01_111: result.cfi = CfiCond;
        5'b10_000:            result.fuse_first = '{kind: FuseSlli, rd: rd};
        5'b10_100: begin
          if (rs2 == 5'd0 && rd != 5'd0) begin
            if (instr[12]) begin
              // c.jalr is jalr x1, 0(rs1)
              result.cfi    = gz_jalr_kind(5'd1, rd);
              result.ras_op = gz_jalr_ras(5'd1, rd);
              if (rd == 5'd1) result.fuse_second = '{kind: FuseAuipc, rd: 5'd1};
            end else begin
              result.cfi    = gz_jalr_kind(5'd0, rd);
              result.ras_op = gz_jalr_ras(5'd0, rd);
            end
          end
        end
        default:              ;
      endcase
    end
    return result;
  endfunction

  // two adjacent instructions of one block that decode fuses
  function automatic logic gz_fuses(input gz_fuse_t first, input gz_fuse_t second);
    return (first.kind != FuseNone) && (first.kind == second.kind) &&
        (first.rd == second.rd) && (first.rd != '0);
  endfunction

  // ===========================================================================
  // Slot and jump checks
  // ===========================================================================

  // a + b == sum without a carry chain: the carry into every bit follows
  // from the three operands, and each must match the carry out below it.
  function automatic logic gz_align_sum_equals(input gz_vaddr_t a, input gz_vaddr_t b,
                                               input gz_vaddr_t sum);
    gz_vaddr_t              carry_in;
    logic      [VaddrW-2:0] carry_out;
    carry_in = a ^ b ^ sum;
    carry_out = (a[VaddrW-2:0] & b[VaddrW-2:0]) |
        ((a[VaddrW-2:0] ^ b[VaddrW-2:0]) & carry_in[VaddrW-2:0]);
    return !carry_in[0] && (carry_in[VaddrW-1:1] == carry_out);
  endfunction

  function automatic gz_align_half_t gz_align_check(
      input logic [InstrW-1:0] instr, input gz_vaddr_t pc, input gz_half_off_t line_off,
      input gz_half_off_t end_offset, input logic taken, input gz_cfi_e cfi,
      input gz_vaddr_t next_pc, input logic ras_empty, input gz_cfi_len_e len, input logic faulted);
    gz_align_half_t result;
    // verilator lint_off UNUSEDSIGNAL
    // the RAS action is not checked here
    gz_predecode_t  predecode;
    // verilator lint_on UNUSEDSIGNAL
    logic           is_long;
    logic           slot;
    logic           exact;
    logic           stop;
    logic           stop_exact;
    logic           miss;

    predecode = gz_predecode(instr);
    is_long = instr[1:0] == 2'b11;
    result = '0;
    result.covers_end = (line_off == end_offset) ||
        (is_long && ({1'b0, line_off} + 1'b1 == {1'b0, end_offset}));
    slot = taken && result.covers_end;
    exact = (line_off == end_offset) && (predecode.cfi == cfi) &&
        (!predecode.direct || gz_align_sum_equals(pc, predecode.offset, next_pc));
    // A block that ends at a branch predicted not taken falls through by the
    // predicted length, so the instruction must start at the end with that
    // kind and length. A stale BTB entry can name any offset, and a mismatch
    // would lose or repeat code in the next block. A block without a
    // predicted branch runs to its line end and is not checked.
    stop = !taken && (cfi != CfiNone) && result.covers_end;
    stop_exact = (line_off == end_offset) && (predecode.cfi == cfi) &&
        (is_long == (len != CfiLen2));
    // A stale BTB slot can give a compressed return on an empty stack a
    // length of 4, and the cut behind it would then keep an entry that starts
    // an instruction. Such a return is not the slot and is corrected.
    if (ras_empty && predecode.cfi == CfiRet && is_long != (len != CfiLen2)) exact = 1'b0;
    miss = (slot && !exact) || (stop && !stop_exact);
    // A return that the block does not end at, in a block that starts on an
    // empty stack, meets the empty stack itself, because a predicted call or
    // return would have ended the block before it.
    if (!faulted) begin
      result.empty_ret   = ras_empty && predecode.cfi == CfiRet && !(slot && exact);
      result.correct     = miss || (!slot && predecode.direct) || result.empty_ret;
      result.slot_hit    = slot && exact;
      result.fuse_first  = predecode.fuse_first;
      result.fuse_second = predecode.fuse_second;
    end
    return result;
  endfunction

endpackage
