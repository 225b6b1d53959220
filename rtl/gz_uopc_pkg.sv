// =============================================================================
// gz_uopc_pkg.sv: micro-op cache line, tag and packet types
// =============================================================================

package gz_uopc_pkg;

  import gz_pkg::*;

  // Each unit that imports the package reads part of it.
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Banks = GzCfg.UopcBanks;
  localparam int unsigned Sets = GzCfg.UopcSets;
  localparam int unsigned Ways = GzCfg.UopcWays;
  localparam int unsigned LineUops = GzCfg.UopcLineUops;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned CountW = $clog2(LineUops + 1);
  localparam int unsigned LaneW = $clog2(LineUops);
  localparam int unsigned PktLanes = 2 * LineUops;
  localparam int unsigned BlockLines = 4;
  localparam int unsigned SeqUops = BlockLines * LineUops;
  localparam int unsigned TagLsb = 6 + SetW;
  localparam int unsigned CuopW = 96;
  localparam int unsigned LineW = LineUops * CuopW;
  localparam int unsigned ImmW = 21;
  localparam int unsigned EndW = 6;
  localparam int unsigned BuildEntries = 16;
  localparam int unsigned OrderEntries = GzCfg.FtqEntries;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [IcacheWayW-1:0] gz_icache_way_t;

  // ===========================================================================
  // Compact micro-op
  // ===========================================================================

  // How the 64-bit immediate is rebuilt from the stored 21 bits and the
  // encoding.
  typedef enum logic [1:0] {
    ImmDirect   = 2'd0,
    ImmUpper    = 2'd1,
    ImmUpperAdd = 2'd2
  } gz_uopc_imm_e;

  typedef struct packed {
    gz_half_off_t      offset;
    logic [InstrW-1:0] instr;
    logic              fused;
    logic              second_long;
    gz_op_e            op;
    gz_reg_t           rd;
    gz_reg_t           rs1;
    gz_reg_t           rs2;
    logic              rs3_valid;
    logic              rs3_fp;
    logic              rm_used;
    logic              aq;
    logic              rl;
    gz_uopc_imm_e      imm_mode;
    logic [ImmW-1:0]   imm;
  } gz_cuop_t;

  typedef gz_cuop_t [LineUops-1:0] gz_uopc_data_t;

  // ===========================================================================
  // Tag
  // ===========================================================================

  // end_off is the halfword after the last instruction, counted from the base
  // of the 64-byte line, so a value above 32 marks a crossing instruction.
  typedef struct packed {
    logic [VaddrW-1:TagLsb] va_high;
    logic [3:0]             first;
    logic                   line_no;
    gz_priv_e               priv;
    gz_domain_t             domain;
    logic [CountW-1:0]      count;
    logic [EndW-1:0]        end_off;
    logic                   ends_block;
    gz_icache_way_t         way;
    logic                   crosses;
    gz_icache_way_t         next_way;
  } gz_uopc_tag_t;

  // A line of the build buffer, on its way to the cache. A line whose
  // I-cache line (or next line) was not in the I-cache when its block was
  // fetched takes that way from a check of the I-cache tags at its write,
  // by the physical page numbers kept here.
  typedef struct packed {
    gz_uopc_tag_t    tag;
    logic            bank;
    logic [5:0]      va_set;
    gz_ftq_idx_t     ftq_idx;
    gz_half_off_t    last_off;
    logic            check_own;
    logic            check_next;
    logic [PpnW-1:0] ppn;
    logic [PpnW-1:0] next_ppn;
    gz_uopc_data_t   data;
  } gz_uopc_line_t;

  // ===========================================================================
  // Lookup result
  // ===========================================================================

  // What F1 settles about a block from its lines A, B, C and D. The need
  // masks hold the I-cache ways (and next-line ways) that every line used
  // allows. Positions count the micro-ops of A, then B, C and D. The picks
  // name, for each lane of the joined block, the micro-op of a line that the
  // join puts there. Lanes 16 to 31 go out in a second packet. Found marks
  // the lines, from A on, that a new build of a missed block would write
  // again unchanged.
  typedef struct packed {
    logic [2**IcacheWayW-1:0]         need_way;
    logic                             need_next;
    logic [2**IcacheWayW-1:0]         need_next_way;
    logic                             covered;
    logic [BlockLines-1:0]            found;
    logic                             crosses;
    logic                             fix;
    logic [SeqUops-1:0]               out;
    logic [SeqUops-1:0]               pred;
    logic [SeqUops-1:0]               fix_first;
    logic [LineUops-1:0]              a_pick;
    logic [SeqUops-1:0][LineUops-1:0] b_pick;
    logic [SeqUops-1:0][LineUops-1:0] c_pick;
    logic [SeqUops-1:0][LineUops-1:0] d_pick;
  } gz_uopc_look_t;

  // The packet count and the last micro-op of a block are read from its
  // delivered lanes in F2, which keeps them off the line picks of F1. The
  // delivered micro-ops of each line are a run from its first slot, so
  // slot k of a line says that it delivers more than k, and the totals are
  // threshold sums of these flags instead of an adder tree.

  // more than sixteen micro-ops, which take a second packet
  function automatic logic gz_uopc_second(input logic [SeqUops-1:0] out);
    logic [2*LineUops:0] ab_at_least;
    logic [2*LineUops:0] cd_at_least;
    logic                second;
    ab_at_least = '0;
    cd_at_least = '0;
    for (int total = 0; total <= int'(2 * LineUops); total++) begin
      for (int first = 0; first <= int'(LineUops); first++) begin
        if (total - first >= 0 && total - first <= int'(LineUops)) begin
          ab_at_least[total] = ab_at_least[total] ||
              ((first == 0 || out[(first+LineUops-1)%LineUops]) &&
               (total == first || out[LineUops+(total-first+LineUops-1)%LineUops]));
          cd_at_least[total] = cd_at_least[total] ||
              ((first == 0 || out[2*LineUops+(first+LineUops-1)%LineUops]) &&
               (total == first || out[3*LineUops+(total-first+LineUops-1)%LineUops]));
        end
      end
    end
    second = 1'b0;
    for (int first = 1; first <= int'(2 * LineUops); first++) begin
      if (int'(PktLanes) + 1 - first <= int'(2 * LineUops)) begin
        second = second ||
            (ab_at_least[first] && cd_at_least[(int'(PktLanes)+1-first)%(2*LineUops+1)]);
      end
    end
    return second;
  endfunction

  // more than one micro-op
  function automatic logic gz_uopc_multi(input logic [SeqUops-1:0] out);
    logic [BlockLines-1:0] first_slot;
    logic                  multi;
    multi = 1'b0;
    for (int line = 0; line < int'(BlockLines); line++) begin
      first_slot[line] = out[line*LineUops];
      multi            = multi || out[line*LineUops+1];
    end
    return multi || !$onehot0(first_slot);
  endfunction

  // the last micro-op delivered
  function automatic logic [SeqUops-1:0] gz_uopc_final_one(input logic [SeqUops-1:0] out);
    logic [SeqUops-1:0] final_one;
    for (int pos = 0; pos < int'(SeqUops); pos++) begin
      logic later_line;
      later_line = 1'b0;
      for (int line = pos / int'(LineUops) + 1; line < int'(BlockLines); line++) begin
        later_line = later_line || out[line*LineUops];
      end
      final_one[pos] = out[pos] && !later_line &&
          (pos % int'(LineUops) == int'(LineUops) - 1 || !out[(pos+1)%SeqUops]);
    end
    return final_one;
  endfunction

  // ===========================================================================
  // Packets to the merge stage
  // ===========================================================================

  // Micro-ops of one block delivered from the cache, lanes packed low. A
  // block of more than sixteen comes in two packets, and last marks the
  // packet that ends it.
  typedef struct packed {
    logic                   valid;
    gz_ftq_idx_t            ftq_idx;
    logic                   last;
    logic [PktLanes-1:0]    lane_valid;
    gz_uop_t [PktLanes-1:0] uop;
  } gz_uopc_pkt_t;

  // A lane of a packet in the stored form, with the prediction flag that the
  // block adds to it.
  typedef struct packed {
    logic     pred_taken;
    gz_cuop_t cuop;
  } gz_uopc_lane_t;

  // A packet as the join builds it and the packet queue keeps it. The fields
  // that every lane shares are held once: the FTQ index, the PC bits above
  // the 64-byte line and the one predicted target.
  typedef struct packed {
    logic                         valid;
    gz_ftq_idx_t                  ftq_idx;
    logic                         last;
    logic [PktLanes-1:0]          lane_valid;
    logic [VaddrW-1:6]            line;
    gz_vaddr_t                    target;
    gz_uopc_lane_t [PktLanes-1:0] lane;
  } gz_uopc_cpkt_t;

  // What the build needs to know of a block, kept by FTQ index. The hit
  // bits are cleared when the I-cache drops the line, and the fetch bits
  // keep what fetch reported.
  typedef struct packed {
    logic            missed;
    logic            seen;
    logic            itlb_ok;
    logic            hit;
    logic            hit_fetch;
    gz_icache_way_t  way;
    logic            next_hit;
    logic            next_hit_fetch;
    gz_icache_way_t  next_way;
    logic            fill_buffer;
    logic            stale;
    logic [3:0]      found;
    gz_priv_e        priv;
    logic [5:0]      va_set;
    logic [PpnW-1:0] ppn;
    logic [PpnW-1:0] next_ppn;
  } gz_uopc_block_t;

  // the end of the last block that completed F2, for the sequence check
  typedef struct packed {
    logic      valid;
    logic      taken;
    logic      hit;
    logic      crosses;
    gz_vaddr_t next_pc;
  } gz_uopc_prev_t;

  // one block in program order and the path that delivers it
  typedef struct packed {
    logic        valid;
    gz_ftq_idx_t ftq_idx;
    logic        lap;
    logic        from_uopc;
    logic        dual;
  } gz_uopc_order_t;

  // ===========================================================================
  // Micro-op helpers
  // ===========================================================================

  // The helpers take whole micro-ops and encodings and read a few fields.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [LenW-1:0] gz_uopc_len(input logic [InstrW-1:0] instr, input logic fused,
                                                  input logic second_long);
    logic [LenW-1:0] first_len;
    first_len = (instr[1:0] == 2'b11) ? LenW'(4) : LenW'(2);
    if (!fused) return first_len;
    return first_len + (second_long ? LenW'(4) : LenW'(2));
  endfunction

  function automatic logic [XLen-1:0] gz_uopc_upper(input logic [InstrW-1:0] instr);
    return {{(XLen - 32) {instr[31]}}, instr[31:12], 12'b0};
  endfunction

  // 52-bit upper part of a fused pair: the first's upper immediate less the
  // sign of the second's 12-bit immediate
  function automatic logic [XLen-13:0] gz_uopc_upper_add(input logic [InstrW-1:0] instr,
                                                         input logic borrow);
    return {{(XLen - 32) {instr[31]}}, instr[31:12]} - (XLen - 12)'(borrow);
  endfunction

  function automatic logic gz_uopc_fits(input gz_uop_t uop);
    logic [LenW-1:0] len_short;
    logic [LenW-1:0] len_long;
    logic            rvc_ok;
    logic            len_ok;
    logic            rs3_ok;
    logic            rm_ok;
    logic            imm_ok;
    len_short = gz_uopc_len(uop.instr, uop.fused, 1'b0);
    len_long = gz_uopc_len(uop.instr, uop.fused, 1'b1);
    rvc_ok = uop.rvc == (uop.instr[1:0] != 2'b11);
    len_ok = (uop.len == len_short) || (uop.fused && uop.len == len_long);
    rs3_ok = (uop.rs3 == '0) || (uop.rs3.valid && uop.rs3.idx == uop.instr[31:27]);
    rm_ok = (uop.rm == '0) || (uop.rm == uop.instr[14:12]);
    imm_ok = (uop.imm[XLen-1:ImmW-1] == {(XLen - ImmW + 1) {uop.imm[ImmW-1]}}) ||
        (!uop.rvc && uop.imm == gz_uopc_upper(uop.instr)) ||
        (!uop.rvc && uop.fused && uop.imm[XLen-1:12] == gz_uopc_upper_add(uop.instr, uop.imm[11]));
    return rvc_ok && len_ok && rs3_ok && rm_ok && imm_ok && !uop.exc_valid &&
        (uop.op != OpException);
  endfunction

  function automatic gz_cuop_t gz_uopc_compact(input gz_uop_t uop);
    gz_cuop_t cuop;
    cuop.offset      = uop.pos.offset;
    cuop.instr       = uop.instr;
    cuop.fused       = uop.fused;
    cuop.second_long = uop.fused && (uop.len != gz_uopc_len(uop.instr, 1'b1, 1'b0));
    cuop.op          = uop.op;
    cuop.rd          = uop.rd;
    cuop.rs1         = uop.rs1;
    cuop.rs2         = uop.rs2;
    cuop.rs3_valid   = uop.rs3.valid;
    cuop.rs3_fp      = uop.rs3.fp;
    cuop.rm_used     = uop.rm != '0;
    cuop.aq          = uop.aq;
    cuop.rl          = uop.rl;
    if (uop.imm[XLen-1:ImmW-1] == {(XLen - ImmW + 1) {uop.imm[ImmW-1]}}) begin
      cuop.imm_mode = ImmDirect;
      cuop.imm      = uop.imm[ImmW-1:0];
    end else if (!uop.fused) begin
      cuop.imm_mode = ImmUpper;
      cuop.imm      = '0;
    end else begin
      cuop.imm_mode = ImmUpperAdd;
      cuop.imm      = ImmW'(uop.imm[11:0]);
    end
    return cuop;
  endfunction

  // Rebuilds a micro-op of the line whose 64-byte base is base. The
  // prediction fields are set by the caller.
  function automatic gz_uop_t gz_uopc_expand(input gz_cuop_t cuop, input gz_vaddr_t base,
                                             input gz_ftq_idx_t ftq_idx);
    gz_uop_t uop;
    uop             = '0;
    uop.pos.ftq_idx = ftq_idx;
    uop.pos.offset  = cuop.offset;
    uop.pc          = {base[VaddrW-1:6], cuop.offset, 1'b0};
    uop.instr       = cuop.instr;
    uop.rvc         = cuop.instr[1:0] != 2'b11;
    uop.fused       = cuop.fused;
    uop.len         = gz_uopc_len(cuop.instr, cuop.fused, cuop.second_long);
    uop.op          = cuop.op;
    uop.rd          = cuop.rd;
    uop.rs1         = cuop.rs1;
    uop.rs2         = cuop.rs2;
    if (cuop.rs3_valid) uop.rs3 = '{valid: 1'b1, fp: cuop.rs3_fp, idx: cuop.instr[31:27]};
    uop.rm = cuop.rm_used ? cuop.instr[14:12] : 3'b0;
    uop.aq = cuop.aq;
    uop.rl = cuop.rl;
    case (cuop.imm_mode)
      ImmUpper:    uop.imm = gz_uopc_upper(cuop.instr);
      ImmUpperAdd: uop.imm = {gz_uopc_upper_add(cuop.instr, cuop.imm[11]), cuop.imm[11:0]};
      default:     uop.imm = {{(XLen - ImmW) {cuop.imm[ImmW-1]}}, cuop.imm};
    endcase
    return uop;
  endfunction

  // ===========================================================================
  // Branch checks
  // ===========================================================================

  function automatic logic gz_uopc_is_link(input logic [RegIdxW-1:0] idx);
    return (idx == 5'd1) || (idx == 5'd5);
  endfunction

  function automatic gz_cfi_e gz_uopc_cfi_of(input gz_op_e op, input logic [RegIdxW-1:0] rd,
                                             input logic [RegIdxW-1:0] rs1);
    case (op)
      OpJal:                                      return gz_uopc_is_link(rd) ? CfiCall : CfiJump;
      OpAuipcJalr:                                return gz_uopc_is_link(rd) ? CfiIndCall : CfiInd;
      OpJalr: begin
        if (gz_uopc_is_link(rd)) return CfiIndCall;
        if (gz_uopc_is_link(rs1)) return CfiRet;
        return CfiInd;
      end
      OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu: return CfiCond;
      default:                                    return CfiNone;
    endcase
  endfunction

  function automatic gz_cfi_e gz_uopc_cfi(input gz_uop_t uop);
    case (uop.op)
      OpJal: return gz_uopc_is_link(uop.rd.idx) ? CfiCall : CfiJump;
      OpAuipcJalr: return gz_uopc_is_link(uop.rd.idx) ? CfiIndCall : CfiInd;
      OpJalr: begin
        if (gz_uopc_is_link(uop.rd.idx)) return CfiIndCall;
        if (gz_uopc_is_link(uop.rs1.idx)) return CfiRet;
        return CfiInd;
      end
      OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu: return CfiCond;
      default: return CfiNone;
    endcase
  endfunction

  function automatic gz_ras_op_e gz_uopc_ras(input gz_uop_t uop);
    logic push;
    logic pop;
    push = gz_uopc_is_link(uop.rd.idx);
    pop  = gz_uopc_is_link(uop.rs1.idx) && (uop.rs1.idx != uop.rd.idx);
    case (uop.op)
      OpJal:   return push ? RasPush : RasNone;
      OpJalr, OpAuipcJalr: begin
        if (push && pop) return RasPopPush;
        if (push) return RasPush;
        if (pop) return RasPop;
        return RasNone;
      end
      default: return RasNone;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
