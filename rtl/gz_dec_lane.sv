// =============================================================================
// gz_dec_lane.sv: one RV64GC instruction decoder
// =============================================================================

module gz_dec_lane #(
    parameter gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    parameter type             inst_t = gz_pkg::gz_inst_t,
    parameter type             uop_t  = gz_pkg::gz_uop_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  inst_t inst_i,
    output uop_t  uop_o
);

  import gz_pkg::*;
  import gz_dec_pkg::*;

  // ===========================================================================
  // Operation decode
  // ===========================================================================

  function automatic gz_decode_t decode(input logic [InstrW-1:0] word);
    gz_decode_t         result;
    gz_major_t          major;
    logic         [2:0] funct3;
    logic         [6:0] funct7;
    logic         [4:0] funct5;
    logic         [4:0] rd_field;
    logic         [4:0] rs2_field;
    gz_op_e             op;
    logic               illegal;
    gz_imm_sel_e        imm_sel;
    gz_reg_kind_e       rd_kind;
    gz_reg_kind_e       rs1_kind;
    gz_reg_kind_e       rs2_kind;
    gz_reg_kind_e       rs3_kind;
    logic               rm_used;
    logic               ordered;
    gz_decode_t         fp_result;

    major     = word[6:2];
    funct3    = word[14:12];
    funct7    = word[31:25];
    funct5    = word[31:27];
    rd_field  = word[11:7];
    rs2_field = word[24:20];

    op        = OpAddi;
    illegal   = 1'b0;
    imm_sel   = ImmNone;
    rd_kind   = RegOff;
    rs1_kind  = RegOff;
    rs2_kind  = RegOff;
    rs3_kind  = RegOff;
    rm_used   = 1'b0;
    ordered   = 1'b0;

    unique case (major)
      // upper immediates and jumps
      MajLui: begin
        op      = OpLui;
        imm_sel = ImmU;
        rd_kind = RegInt;
      end
      MajAuipc: begin
        if (rd_field == '0) begin
          op      = OpLpad;
          imm_sel = ImmLabel;
        end else begin
          op      = OpAuipc;
          imm_sel = ImmU;
          rd_kind = RegInt;
        end
      end
      MajJal: begin
        op      = OpJal;
        imm_sel = ImmJ;
        rd_kind = RegInt;
      end
      MajJalr: begin
        op       = OpJalr;
        imm_sel  = ImmI;
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        illegal  = (funct3 != 3'b000);
      end

      MajBranch: begin
        imm_sel  = ImmB;
        rs1_kind = RegInt;
        rs2_kind = RegInt;
        unique case (funct3)
          3'b000:  op = OpBeq;
          3'b001:  op = OpBne;
          3'b100:  op = OpBlt;
          3'b101:  op = OpBge;
          3'b110:  op = OpBltu;
          3'b111:  op = OpBgeu;
          default: illegal = 1'b1;
        endcase
      end

      // memory
      MajLoad: begin
        imm_sel  = ImmI;
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        unique case (funct3)
          3'b000:  op = OpLb;
          3'b001:  op = OpLh;
          3'b010:  op = OpLw;
          3'b011:  op = OpLd;
          3'b100:  op = OpLbu;
          3'b101:  op = OpLhu;
          3'b110:  op = OpLwu;
          default: illegal = 1'b1;
        endcase
      end
      MajStore: begin
        imm_sel  = ImmS;
        rs1_kind = RegInt;
        rs2_kind = RegInt;
        unique case (funct3)
          3'b000:  op = OpSb;
          3'b001:  op = OpSh;
          3'b010:  op = OpSw;
          3'b011:  op = OpSd;
          default: illegal = 1'b1;
        endcase
      end
      MajLoadFp: begin
        imm_sel  = ImmI;
        rd_kind  = RegFp;
        rs1_kind = RegInt;
        unique case (funct3)
          3'b010:  op = OpFlw;
          3'b011:  op = OpFld;
          default: illegal = 1'b1;
        endcase
      end
      MajStoreFp: begin
        imm_sel  = ImmS;
        rs1_kind = RegInt;
        rs2_kind = RegFp;
        unique case (funct3)
          3'b010:  op = OpFsw;
          3'b011:  op = OpFsd;
          default: illegal = 1'b1;
        endcase
      end
      MajMiscMem: begin
        unique case (funct3)
          3'b000: begin
            op      = OpFence;
            imm_sel = ImmFence;
          end
          3'b001:  op = OpFenceI;
          default: illegal = 1'b1;
        endcase
      end

      // integer arithmetic
      MajOpImm: begin
        imm_sel  = ImmI;
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        unique case (funct3)
          3'b000: op = OpAddi;
          3'b010: op = OpSlti;
          3'b011: op = OpSltiu;
          3'b100: op = OpXori;
          3'b110: op = OpOri;
          3'b111: op = OpAndi;
          3'b001: begin
            op      = OpSlli;
            imm_sel = ImmShamt;
            illegal = (word[31:26] != 6'b000000);
          end
          default: begin
            op      = word[30] ? OpSrai : OpSrli;
            imm_sel = ImmShamt;
            illegal = ({word[31], word[29:26]} != 5'b00000);
          end
        endcase
      end
      MajOpImmW: begin
        imm_sel  = ImmI;
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        unique case (funct3)
          3'b000:  op = OpAddiw;
          3'b001: begin
            op      = OpSlliw;
            imm_sel = ImmShamt;
            illegal = (funct7 != Funct7Base);
          end
          3'b101: begin
            op      = word[30] ? OpSraiw : OpSrliw;
            imm_sel = ImmShamt;
            illegal = ({word[31], word[29:25]} != 6'b000000);
          end
          default: illegal = 1'b1;
        endcase
      end
      MajOp: begin
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        rs2_kind = RegInt;
        unique case ({
          funct7, funct3
        })
          {Funct7Base, 3'b000} : op = OpAdd;
          {Funct7Alt, 3'b000} :  op = OpSub;
          {Funct7Base, 3'b001} : op = OpSll;
          {Funct7Base, 3'b010} : op = OpSlt;
          {Funct7Base, 3'b011} : op = OpSltu;
          {Funct7Base, 3'b100} : op = OpXor;
          {Funct7Base, 3'b101} : op = OpSrl;
          {Funct7Alt, 3'b101} :  op = OpSra;
          {Funct7Base, 3'b110} : op = OpOr;
          {Funct7Base, 3'b111} : op = OpAnd;
          {Funct7Mul, 3'b000} :  op = OpMul;
          {Funct7Mul, 3'b001} :  op = OpMulh;
          {Funct7Mul, 3'b010} :  op = OpMulhsu;
          {Funct7Mul, 3'b011} :  op = OpMulhu;
          {Funct7Mul, 3'b100} :  op = OpDiv;
          {Funct7Mul, 3'b101} :  op = OpDivu;
          {Funct7Mul, 3'b110} :  op = OpRem;
          {Funct7Mul, 3'b111} :  op = OpRemu;
          default:               illegal = 1'b1;
        endcase
      end
      MajOpW: begin
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        rs2_kind = RegInt;
        unique case ({
          funct7, funct3
        })
          {Funct7Base, 3'b000} : op = OpAddw;
          {Funct7Alt, 3'b000} :  op = OpSubw;
          {Funct7Base, 3'b001} : op = OpSllw;
          {Funct7Base, 3'b101} : op = OpSrlw;
          {Funct7Alt, 3'b101} :  op = OpSraw;
          {Funct7Mul, 3'b000} :  op = OpMulw;
          {Funct7Mul, 3'b100} :  op = OpDivw;
          {Funct7Mul, 3'b101} :  op = OpDivuw;
          {Funct7Mul, 3'b110} :  op = OpRemw;
          {Funct7Mul, 3'b111} :  op = OpRemuw;
          default:               illegal = 1'b1;
        endcase
      end

      // atomics
      MajAmo: begin
        rd_kind  = RegInt;
        rs1_kind = RegInt;
        rs2_kind = RegInt;
        ordered  = 1'b1;
        illegal  = (funct3 != 3'b010) && (funct3 != 3'b011);
        unique case (funct5)
          5'b00010: begin
            op       = funct3[0] ? OpLrD : OpLrW;
            rs2_kind = RegOff;
            if (rs2_field != '0) illegal = 1'b1;
          end
          5'b00011: op = funct3[0] ? OpScD : OpScW;
          5'b00001: op = funct3[0] ? OpAmoswapD : OpAmoswapW;
          5'b00000: op = funct3[0] ? OpAmoaddD : OpAmoaddW;
          5'b00100: op = funct3[0] ? OpAmoxorD : OpAmoxorW;
          5'b01100: op = funct3[0] ? OpAmoandD : OpAmoandW;
          5'b01000: op = funct3[0] ? OpAmoorD : OpAmoorW;
          5'b10000: op = funct3[0] ? OpAmominD : OpAmominW;
          5'b10100: op = funct3[0] ? OpAmomaxD : OpAmomaxW;
          5'b11000: op = funct3[0] ? OpAmominuD : OpAmominuW;
          5'b11100: op = funct3[0] ? OpAmomaxuD : OpAmomaxuW;
          default:  illegal = 1'b1;
        endcase
      end

      // floating point
      MajMadd, MajMsub, MajNmsub, MajNmadd, MajOpFp: begin
        fp_result = gz_decode_fp(word);
        op        = fp_result.op;
        illegal   = fp_result.illegal;
        rd_kind   = fp_result.rd_kind;
        rs1_kind  = fp_result.rs1_kind;
        rs2_kind  = fp_result.rs2_kind;
        rs3_kind  = fp_result.rs3_kind;
        rm_used   = fp_result.rm_used;
        imm_sel   = fp_result.imm_sel;
        ordered   = fp_result.ordered;
      end

      // system
      MajSystem: begin
        unique case (funct3)
          3'b000: begin
            if (word == EncEcall) op = OpEcall;
            else if (word == EncEbreak) op = OpEbreak;
            else if (word == EncSret) op = OpSret;
            else if (word == EncMret) op = OpMret;
            else if (word == EncWfi) op = OpWfi;
            else if (funct7 == 7'b0001001 && rd_field == '0) begin
              op       = OpSfenceVma;
              rs1_kind = RegInt;
              rs2_kind = RegInt;
            end else begin
              illegal = 1'b1;
            end
          end
          3'b001: begin
            op       = OpCsrrw;
            imm_sel  = ImmCsr;
            rd_kind  = RegInt;
            rs1_kind = RegInt;
          end
          3'b010: begin
            op       = OpCsrrs;
            imm_sel  = ImmCsr;
            rd_kind  = RegInt;
            rs1_kind = RegInt;
          end
          3'b011: begin
            op       = OpCsrrc;
            imm_sel  = ImmCsr;
            rd_kind  = RegInt;
            rs1_kind = RegInt;
          end
          3'b101: begin
            op      = OpCsrrwi;
            imm_sel = ImmCsrUimm;
            rd_kind = RegInt;
          end
          3'b110: begin
            op      = OpCsrrsi;
            imm_sel = ImmCsrUimm;
            rd_kind = RegInt;
          end
          3'b111: begin
            op      = OpCsrrci;
            imm_sel = ImmCsrUimm;
            rd_kind = RegInt;
          end
          default: illegal = 1'b1;
        endcase
      end

      default: illegal = 1'b1;
    endcase

    result.op       = op;
    result.illegal  = illegal;
    result.imm_sel  = imm_sel;
    result.rd_kind  = rd_kind;
    result.rs1_kind = rs1_kind;
    result.rs2_kind = rs2_kind;
    result.rs3_kind = rs3_kind;
    result.rm_used  = rm_used;
    result.ordered  = ordered;
    return result;
  endfunction

  // the opcode bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [XLen-1:0] immediate(input gz_imm_sel_e imm_sel,
                                                input logic [InstrW-1:0] word);
    logic [XLen-1:0] imm;
    unique case (imm_sel)
      ImmI:       imm = {{52{word[31]}}, word[31:20]};
      ImmS:       imm = {{52{word[31]}}, word[31:25], word[11:7]};
      ImmB:       imm = {{52{word[31]}}, word[7], word[30:25], word[11:8], 1'b0};
      ImmU:       imm = {{32{word[31]}}, word[31:12], 12'b0};
      ImmJ:       imm = {{44{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
      ImmShamt:   imm = {58'b0, word[25:20]};
      ImmCsr:     imm = {52'b0, word[31:20]};
      ImmCsrUimm: imm = {47'b0, word[19:15], word[31:20]};
      ImmFence:   imm = {52'b0, word[31:20]};
      ImmLabel:   imm = {44'b0, word[31:12]};
      default:    imm = '0;
    endcase
    return imm;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Compressed expansion
  // ===========================================================================

  logic [ InstrW-1:0] raw;
  logic               compressed;
  logic [ InstrW-1:0] expanded;
  logic               rvc_illegal;
  logic [   XLen-1:0] rvc_imm;
  logic [RegIdxW-1:0] rvc_rd;
  logic [RegIdxW-1:0] rvc_rs1;
  logic [RegIdxW-1:0] rvc_rs2;

  assign raw        = inst_i.instr;
  assign compressed = (raw[1:0] != 2'b11);

  gz_dec_rvc #(
      .Cfg(Cfg)
  ) u_rvc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .instr_i  (raw[15:0]),
      .instr_o  (expanded),
      .illegal_o(rvc_illegal),
      .imm_o    (rvc_imm),
      .rd_o     (rvc_rd),
      .rs1_o    (rvc_rs1),
      .rs2_o    (rvc_rs2)
  );

  // ===========================================================================
  // Late select
  // ===========================================================================

  // The fetched word and the expansion are decoded by separate copies of the
  // table and picked at the end, so the 32-bit path never waits on the
  // expansion. Every expansion of a legal halfword decodes without an
  // exception and never to an operation with a rounding mode, ordering bits
  // or a third source, so those come from the fetched word alone.
  gz_decode_t               full_dec;
  gz_decode_t               rvc_dec;
  logic                     illegal;
  logic       [   XLen-1:0] imm;
  logic       [RegIdxW-1:0] rd_idx;
  logic       [RegIdxW-1:0] rs1_idx;
  logic       [RegIdxW-1:0] rs2_idx;
  logic                     full_word;

  assign full_dec  = decode(raw);
  assign rvc_dec   = decode(expanded);
  assign full_word = !compressed;

  assign illegal   = compressed ? rvc_illegal : full_dec.illegal;
  assign imm       = compressed ? rvc_imm : immediate(full_dec.imm_sel, raw);
  assign rd_idx    = compressed ? rvc_rd : raw[11:7];
  assign rs1_idx   = compressed ? rvc_rs1 : raw[19:15];
  assign rs2_idx   = compressed ? rvc_rs2 : raw[24:20];

  // ===========================================================================
  // Micro-op
  // ===========================================================================

  function automatic gz_reg_t operand(input gz_reg_kind_e kind, input logic [RegIdxW-1:0] idx);
    gz_reg_t result;
    result.valid = (kind != RegOff);
    result.fp    = (kind == RegFp);
    result.idx   = (kind != RegOff) ? idx : '0;
    return result;
  endfunction

  logic fetch_fault;

  assign fetch_fault = (inst_i.fault != FaultNone);

  // An exception keeps its decoded fields here, and gz_dec clears them
  // behind its output register. The illegal flag is the deepest decode
  // result and the fetch fault steers the pair checks, so both drive only the
  // exception flag and cause and not every field. The fault address is held
  // in exc_tval of every lane, and an illegal encoding gets its own there
  // after the register.
  always_comb begin
    uop_o             = '0;
    uop_o.pos         = inst_i.pos;
    uop_o.lap         = inst_i.lap;
    uop_o.pc          = inst_i.pc;
    uop_o.pred_taken  = inst_i.pred_taken;
    uop_o.pred_target = inst_i.pred_taken ? inst_i.pred_target : '0;
    uop_o.instr       = compressed ? {16'b0, raw[15:0]} : raw;
    uop_o.rvc         = compressed;
    uop_o.len         = compressed ? LenW'(2) : LenW'(4);
    uop_o.exc_valid   = fetch_fault || illegal;
    uop_o.exc_tval    = inst_i.fault_addr;
    uop_o.op          = compressed ? rvc_dec.op : full_dec.op;
    uop_o.rd          = operand(compressed ? rvc_dec.rd_kind : full_dec.rd_kind, rd_idx);
    uop_o.rs1         = operand(compressed ? rvc_dec.rs1_kind : full_dec.rs1_kind, rs1_idx);
    uop_o.rs2         = operand(compressed ? rvc_dec.rs2_kind : full_dec.rs2_kind, rs2_idx);
    uop_o.rs3         = operand(full_word ? full_dec.rs3_kind : RegOff, raw[31:27]);
    uop_o.imm         = imm;
    uop_o.rm          = (full_word && full_dec.rm_used) ? raw[14:12] : '0;
    uop_o.aq          = full_word && full_dec.ordered && raw[26];
    uop_o.rl          = full_word && full_dec.ordered && raw[25];

    unique case (inst_i.fault)
      FaultNone: uop_o.exc_cause = CauseIllegal;
      FaultPage: uop_o.exc_cause = CauseFetchPage;
      default:   uop_o.exc_cause = CauseFetchAccess;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rvc_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.valid && inst_i.fault == FaultNone |-> inst_i.rvc == compressed)
  else $error("gz_dec_lane: rvc flag disagrees with encoding %h", raw);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inst_i.valid |-> !$isunknown(uop_o))
  else $error("gz_dec_lane: unknown micro-op for %h", raw);

  // the fields read from the halfword agree with the expansion
  a_rvc_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.valid && compressed && !rvc_illegal |-> !rvc_dec.illegal && !rvc_dec.rm_used
      && !rvc_dec.ordered && rvc_dec.rs3_kind == RegOff
      && rvc_imm == immediate(
      rvc_dec.imm_sel, expanded
  ) && (rvc_dec.rd_kind == RegOff || rvc_rd == expanded[11:7]) &&
      (rvc_dec.rs1_kind == RegOff || rvc_rs1 == expanded[19:15]) &&
      (rvc_dec.rs2_kind == RegOff || rvc_rs2 == expanded[24:20]))
  else $error("gz_dec_lane: halfword fields disagree with the expansion of %h", raw[15:0]);

`endif

endmodule
