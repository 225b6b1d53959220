// =============================================================================
// gz_ref_decode_pkg.sv: reference decoder and pair fusion
// =============================================================================

package gz_ref_decode_pkg;

  import gz_pkg::*;

  // ===========================================================================
  // Table types
  // ===========================================================================

  typedef enum logic [1:0] {
    RegNone  = 2'd0,
    RegInt   = 2'd1,
    RegFloat = 2'd2
  } ref_reg_e;

  typedef enum logic [3:0] {
    ImmNone,
    ImmItype,
    ImmShift,
    ImmStype,
    ImmBtype,
    ImmJtype,
    ImmUtype,
    ImmCsr,
    ImmCsrUimm,
    ImmFence,
    ImmLabel
  } ref_imm_e;

  // field of bits 14:12 that decode copies into rm
  typedef enum logic [1:0] {
    RmZero     = 2'd0,
    RmFunction = 2'd1,
    RmRound    = 2'd2
  } ref_rm_e;

  typedef struct packed {
    logic [31:0] mask;
    logic [31:0] match;
    gz_op_e      op;
    ref_reg_e    rd;
    ref_reg_e    rs1;
    ref_reg_e    rs2;
    ref_reg_e    rs3;
    ref_imm_e    imm;
    ref_rm_e     rm;
    logic        ordered;
  } ref_row_t;

  function automatic ref_row_t row(input logic [31:0] mask, input logic [31:0] match,
                                   input gz_op_e op, input ref_reg_e rd, input ref_reg_e rs1,
                                   input ref_reg_e rs2, input ref_reg_e rs3, input ref_imm_e imm,
                                   input ref_rm_e rm = RmZero, input logic ordered = 1'b0);
    ref_row_t entry;
    entry.mask    = mask;
    entry.match   = match;
    entry.op      = op;
    entry.rd      = rd;
    entry.rs1     = rs1;
    entry.rs2     = rs2;
    entry.rs3     = rs3;
    entry.imm     = imm;
    entry.rm      = rm;
    entry.ordered = ordered;
    return entry;
  endfunction

  // ===========================================================================
  // Masks
  // ===========================================================================

  localparam logic [31:0] MOpc     = 32'h0000_007F;
  localparam logic [31:0] MF3      = 32'h0000_707F;
  localparam logic [31:0] MR       = 32'hFE00_707F;
  localparam logic [31:0] MShift64 = 32'hFC00_707F;
  localparam logic [31:0] MExact   = 32'hFFFF_FFFF;
  localparam logic [31:0] MLr      = 32'hF9F0_707F;
  localparam logic [31:0] MAmo     = 32'hF800_707F;
  localparam logic [31:0] MFpRound = 32'hFE00_007F;
  localparam logic [31:0] MFpUnary = 32'hFFF0_007F;
  localparam logic [31:0] MFpFunc  = 32'hFFF0_707F;
  localparam logic [31:0] MFma     = 32'h0600_007F;

  // match of an OP-FP encoding from funct7, rs2 and funct3
  function automatic logic [31:0] fp(input logic [6:0] funct7, input logic [4:0] rs2,
                                     input logic [2:0] funct3);
    return {funct7, rs2, 5'd0, funct3, 5'd0, 7'h53};
  endfunction

  function automatic logic [31:0] amo(input logic [4:0] funct5, input logic [2:0] funct3);
    return {funct5, 2'b00, 5'd0, 5'd0, funct3, 5'd0, 7'h2F};
  endfunction

  // ===========================================================================
  // 32-bit instruction table
  // ===========================================================================

  localparam int unsigned Rows = 161;

  localparam ref_row_t Table[Rows] = '{
      // RV64I
      row(32'h0000_0FFF, 32'h0000_0017, OpLpad, RegNone, RegNone, RegNone, RegNone, ImmLabel),
      row(MOpc, 32'h0000_0037, OpLui, RegInt, RegNone, RegNone, RegNone, ImmUtype),
      row(MOpc, 32'h0000_0017, OpAuipc, RegInt, RegNone, RegNone, RegNone, ImmUtype),
      row(MOpc, 32'h0000_006F, OpJal, RegInt, RegNone, RegNone, RegNone, ImmJtype),
      row(MF3, 32'h0000_0067, OpJalr, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_0063, OpBeq, RegNone, RegInt, RegInt, RegNone, ImmBtype),
      row(MF3, 32'h0000_1063, OpBne, RegNone, RegInt, RegInt, RegNone, ImmBtype),
      row(MF3, 32'h0000_4063, OpBlt, RegNone, RegInt, RegInt, RegNone, ImmBtype),
      row(MF3, 32'h0000_5063, OpBge, RegNone, RegInt, RegInt, RegNone, ImmBtype),
      row(MF3, 32'h0000_6063, OpBltu, RegNone, RegInt, RegInt, RegNone, ImmBtype),
      row(MF3, 32'h0000_7063, OpBgeu, RegNone, RegInt, RegInt, RegNone, ImmBtype),
      row(MF3, 32'h0000_0003, OpLb, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_1003, OpLh, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_2003, OpLw, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_3003, OpLd, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_4003, OpLbu, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_5003, OpLhu, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_6003, OpLwu, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_0023, OpSb, RegNone, RegInt, RegInt, RegNone, ImmStype),
      row(MF3, 32'h0000_1023, OpSh, RegNone, RegInt, RegInt, RegNone, ImmStype),
      row(MF3, 32'h0000_2023, OpSw, RegNone, RegInt, RegInt, RegNone, ImmStype),
      row(MF3, 32'h0000_3023, OpSd, RegNone, RegInt, RegInt, RegNone, ImmStype),
      row(MF3, 32'h0000_0013, OpAddi, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_2013, OpSlti, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_3013, OpSltiu, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_4013, OpXori, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_6013, OpOri, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_7013, OpAndi, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MShift64, 32'h0000_1013, OpSlli, RegInt, RegInt, RegNone, RegNone, ImmShift),
      row(MShift64, 32'h0000_5013, OpSrli, RegInt, RegInt, RegNone, RegNone, ImmShift),
      row(MShift64, 32'h4000_5013, OpSrai, RegInt, RegInt, RegNone, RegNone, ImmShift),
      row(MR, 32'h0000_0033, OpAdd, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h4000_0033, OpSub, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_1033, OpSll, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_2033, OpSlt, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_3033, OpSltu, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_4033, OpXor, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_5033, OpSrl, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h4000_5033, OpSra, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_6033, OpOr, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_7033, OpAnd, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MF3, 32'h0000_001B, OpAddiw, RegInt, RegInt, RegNone, RegNone, ImmItype),
      row(MR, 32'h0000_101B, OpSlliw, RegInt, RegInt, RegNone, RegNone, ImmShift),
      row(MR, 32'h0000_501B, OpSrliw, RegInt, RegInt, RegNone, RegNone, ImmShift),
      row(MR, 32'h4000_501B, OpSraiw, RegInt, RegInt, RegNone, RegNone, ImmShift),
      row(MR, 32'h0000_003B, OpAddw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h4000_003B, OpSubw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_103B, OpSllw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0000_503B, OpSrlw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h4000_503B, OpSraw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MF3, 32'h0000_000F, OpFence, RegNone, RegNone, RegNone, RegNone, ImmFence),
      row(MExact, 32'h0000_0073, OpEcall, RegNone, RegNone, RegNone, RegNone, ImmNone),
      row(MExact, 32'h0010_0073, OpEbreak, RegNone, RegNone, RegNone, RegNone, ImmNone),

      // Zifencei and Zicsr
      row(MF3, 32'h0000_100F, OpFenceI, RegNone, RegNone, RegNone, RegNone, ImmNone),
      row(MF3, 32'h0000_1073, OpCsrrw, RegInt, RegInt, RegNone, RegNone, ImmCsr),
      row(MF3, 32'h0000_2073, OpCsrrs, RegInt, RegInt, RegNone, RegNone, ImmCsr),
      row(MF3, 32'h0000_3073, OpCsrrc, RegInt, RegInt, RegNone, RegNone, ImmCsr),
      row(MF3, 32'h0000_5073, OpCsrrwi, RegInt, RegNone, RegNone, RegNone, ImmCsrUimm),
      row(MF3, 32'h0000_6073, OpCsrrsi, RegInt, RegNone, RegNone, RegNone, ImmCsrUimm),
      row(MF3, 32'h0000_7073, OpCsrrci, RegInt, RegNone, RegNone, RegNone, ImmCsrUimm),

      // M
      row(MR, 32'h0200_0033, OpMul, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_1033, OpMulh, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_2033, OpMulhsu, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_3033, OpMulhu, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_4033, OpDiv, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_5033, OpDivu, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_6033, OpRem, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_7033, OpRemu, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_003B, OpMulw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_403B, OpDivw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_503B, OpDivuw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_603B, OpRemw, RegInt, RegInt, RegInt, RegNone, ImmNone),
      row(MR, 32'h0200_703B, OpRemuw, RegInt, RegInt, RegInt, RegNone, ImmNone),

      // A
      row(MLr, amo(5'h02, 3'd2), OpLrW, RegInt, RegInt, RegNone, RegNone, ImmNone, RmZero, 1'b1),
      row(MAmo, amo(5'h03, 3'd2), OpScW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero, 1'b1),
      row(MAmo, amo(5'h01, 3'd2), OpAmoswapW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h00, 3'd2), OpAmoaddW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h04, 3'd2), OpAmoxorW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h0C, 3'd2), OpAmoandW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h08, 3'd2), OpAmoorW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h10, 3'd2), OpAmominW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h14, 3'd2), OpAmomaxW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h18, 3'd2), OpAmominuW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h1C, 3'd2), OpAmomaxuW, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MLr, amo(5'h02, 3'd3), OpLrD, RegInt, RegInt, RegNone, RegNone, ImmNone, RmZero, 1'b1),
      row(MAmo, amo(5'h03, 3'd3), OpScD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero, 1'b1),
      row(MAmo, amo(5'h01, 3'd3), OpAmoswapD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h00, 3'd3), OpAmoaddD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h04, 3'd3), OpAmoxorD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h0C, 3'd3), OpAmoandD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h08, 3'd3), OpAmoorD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h10, 3'd3), OpAmominD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h14, 3'd3), OpAmomaxD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h18, 3'd3), OpAmominuD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),
      row(MAmo, amo(5'h1C, 3'd3), OpAmomaxuD, RegInt, RegInt, RegInt, RegNone, ImmNone, RmZero,
          1'b1),

      // F
      row(MF3, 32'h0000_2007, OpFlw, RegFloat, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_2027, OpFsw, RegNone, RegInt, RegFloat, RegNone, ImmStype),
      row(MFma, 32'h0000_0043, OpFmaddS, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone, RmRound),
      row(MFma, 32'h0000_0047, OpFmsubS, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone, RmRound),
      row(MFma, 32'h0000_004B, OpFnmsubS, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone,
          RmRound),
      row(MFma, 32'h0000_004F, OpFnmaddS, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h00, 0, 0), OpFaddS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h04, 0, 0), OpFsubS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h08, 0, 0), OpFmulS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h0C, 0, 0), OpFdivS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h2C, 0, 0), OpFsqrtS, RegFloat, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MR, fp(7'h10, 0, 0), OpFsgnjS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h10, 0, 1), OpFsgnjnS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h10, 0, 2), OpFsgnjxS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h14, 0, 0), OpFminS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h14, 0, 1), OpFmaxS, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MFpUnary, fp(7'h60, 0, 0), OpFcvtWS, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h60, 1, 0), OpFcvtWuS, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpFunc, fp(7'h70, 0, 0), OpFmvXW, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h50, 0, 2), OpFeqS, RegInt, RegFloat, RegFloat, RegNone, ImmNone, RmFunction),
      row(MR, fp(7'h50, 0, 1), OpFltS, RegInt, RegFloat, RegFloat, RegNone, ImmNone, RmFunction),
      row(MR, fp(7'h50, 0, 0), OpFleS, RegInt, RegFloat, RegFloat, RegNone, ImmNone, RmFunction),
      row(MFpFunc, fp(7'h70, 0, 1), OpFclassS, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmFunction),
      row(MFpUnary, fp(7'h68, 0, 0), OpFcvtSW, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h68, 1, 0), OpFcvtSWu, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpFunc, fp(7'h78, 0, 0), OpFmvWX, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmFunction),
      row(MFpUnary, fp(7'h60, 2, 0), OpFcvtLS, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h60, 3, 0), OpFcvtLuS, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h68, 2, 0), OpFcvtSL, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h68, 3, 0), OpFcvtSLu, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),

      // D
      row(MF3, 32'h0000_3007, OpFld, RegFloat, RegInt, RegNone, RegNone, ImmItype),
      row(MF3, 32'h0000_3027, OpFsd, RegNone, RegInt, RegFloat, RegNone, ImmStype),
      row(MFma, 32'h0200_0043, OpFmaddD, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone, RmRound),
      row(MFma, 32'h0200_0047, OpFmsubD, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone, RmRound),
      row(MFma, 32'h0200_004B, OpFnmsubD, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone,
          RmRound),
      row(MFma, 32'h0200_004F, OpFnmaddD, RegFloat, RegFloat, RegFloat, RegFloat, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h01, 0, 0), OpFaddD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h05, 0, 0), OpFsubD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h09, 0, 0), OpFmulD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpRound, fp(7'h0D, 0, 0), OpFdivD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h2D, 0, 0), OpFsqrtD, RegFloat, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MR, fp(7'h11, 0, 0), OpFsgnjD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h11, 0, 1), OpFsgnjnD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h11, 0, 2), OpFsgnjxD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h15, 0, 0), OpFminD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MR, fp(7'h15, 0, 1), OpFmaxD, RegFloat, RegFloat, RegFloat, RegNone, ImmNone,
          RmFunction),
      row(MFpUnary, fp(7'h20, 1, 0), OpFcvtSD, RegFloat, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h21, 0, 0), OpFcvtDS, RegFloat, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MR, fp(7'h51, 0, 2), OpFeqD, RegInt, RegFloat, RegFloat, RegNone, ImmNone, RmFunction),
      row(MR, fp(7'h51, 0, 1), OpFltD, RegInt, RegFloat, RegFloat, RegNone, ImmNone, RmFunction),
      row(MR, fp(7'h51, 0, 0), OpFleD, RegInt, RegFloat, RegFloat, RegNone, ImmNone, RmFunction),
      row(MFpFunc, fp(7'h71, 0, 1), OpFclassD, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmFunction),
      row(MFpUnary, fp(7'h61, 0, 0), OpFcvtWD, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h61, 1, 0), OpFcvtWuD, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h69, 0, 0), OpFcvtDW, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h69, 1, 0), OpFcvtDWu, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h61, 2, 0), OpFcvtLD, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h61, 3, 0), OpFcvtLuD, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpFunc, fp(7'h71, 0, 0), OpFmvXD, RegInt, RegFloat, RegNone, RegNone, ImmNone,
          RmFunction),
      row(MFpUnary, fp(7'h69, 2, 0), OpFcvtDL, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpUnary, fp(7'h69, 3, 0), OpFcvtDLu, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmRound),
      row(MFpFunc, fp(7'h79, 0, 0), OpFmvDX, RegFloat, RegInt, RegNone, RegNone, ImmNone,
          RmFunction),

      // privileged
      row(MExact, 32'h1020_0073, OpSret, RegNone, RegNone, RegNone, RegNone, ImmNone),
      row(MExact, 32'h3020_0073, OpMret, RegNone, RegNone, RegNone, RegNone, ImmNone),
      row(MExact, 32'h1050_0073, OpWfi, RegNone, RegNone, RegNone, RegNone, ImmNone),
      row(32'hFE00_7FFF, 32'h1200_0073, OpSfenceVma, RegNone, RegInt, RegInt, RegNone, ImmNone)
  };

  // ===========================================================================
  // Compressed expansion table
  // ===========================================================================

  typedef enum logic [5:0] {
    CReserved,
    CAddi4spn, CFld, CLw, CLd, CFsd, CSw, CSd,
    CAddi, CAddiw, CLi, CAddi16sp, CLui,
    CSrli, CSrai, CAndi, CSub, CXor, COr, CAnd, CSubw, CAddw,
    CJ, CBeqz, CBnez,
    CSlli, CFldsp, CLwsp, CLdsp, CJr, CMv, CEbreak, CJalr, CAdd,
    CFsdsp, CSwsp, CSdsp
  } ref_rvc_e;

  typedef struct packed {
    logic [15:0] mask;
    logic [15:0] match;
    ref_rvc_e    kind;
  } ref_rvc_row_t;

  localparam int unsigned RvcRows = 44;

  // First match wins, so reserved slots sit ahead of the forms they carve out.
  localparam ref_rvc_row_t RvcTable[RvcRows] = '{
      '{16'hFFE3, 16'h0000, CReserved},
      '{16'hE003, 16'h0000, CAddi4spn},
      '{16'hE003, 16'h2000, CFld},
      '{16'hE003, 16'h4000, CLw},
      '{16'hE003, 16'h6000, CLd},
      '{16'hE003, 16'h8000, CReserved},
      '{16'hE003, 16'hA000, CFsd},
      '{16'hE003, 16'hC000, CSw},
      '{16'hE003, 16'hE000, CSd},

      '{16'hE003, 16'h0001, CAddi},
      '{16'hEF83, 16'h2001, CReserved},
      '{16'hE003, 16'h2001, CAddiw},
      '{16'hE003, 16'h4001, CLi},
      '{16'hF07F, 16'h6001, CReserved},
      '{16'hEF83, 16'h6101, CAddi16sp},
      '{16'hE003, 16'h6001, CLui},
      '{16'hEC03, 16'h8001, CSrli},
      '{16'hEC03, 16'h8401, CSrai},
      '{16'hEC03, 16'h8801, CAndi},
      '{16'hFC63, 16'h8C01, CSub},
      '{16'hFC63, 16'h8C21, CXor},
      '{16'hFC63, 16'h8C41, COr},
      '{16'hFC63, 16'h8C61, CAnd},
      '{16'hFC63, 16'h9C01, CSubw},
      '{16'hFC63, 16'h9C21, CAddw},
      '{16'hFC43, 16'h9C41, CReserved},
      '{16'hE003, 16'hA001, CJ},
      '{16'hE003, 16'hC001, CBeqz},
      '{16'hE003, 16'hE001, CBnez},

      '{16'hE003, 16'h0002, CSlli},
      '{16'hE003, 16'h2002, CFldsp},
      '{16'hEF83, 16'h4002, CReserved},
      '{16'hE003, 16'h4002, CLwsp},
      '{16'hEF83, 16'h6002, CReserved},
      '{16'hE003, 16'h6002, CLdsp},
      '{16'hFFFF, 16'h8002, CReserved},
      '{16'hF07F, 16'h8002, CJr},
      '{16'hF003, 16'h8002, CMv},
      '{16'hFFFF, 16'h9002, CEbreak},
      '{16'hF07F, 16'h9002, CJalr},
      '{16'hF003, 16'h9002, CAdd},
      '{16'hE003, 16'hA002, CFsdsp},
      '{16'hE003, 16'hC002, CSwsp},
      '{16'hE003, 16'hE002, CSdsp}
  };

  // ===========================================================================
  // Encoders for the expansion
  // ===========================================================================

  function automatic logic [31:0] enc_r(input logic [6:0] funct7, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] funct3,
                                        input logic [4:0] rd, input logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_i(input logic [11:0] imm, input logic [4:0] rs1,
                                        input logic [2:0] funct3, input logic [4:0] rd,
                                        input logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(input logic [11:0] imm, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] funct3,
                                        input logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_b(input logic [12:0] imm, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], 7'h63};
  endfunction

  function automatic logic [31:0] enc_j(input logic [20:0] imm, input logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'h6F};
  endfunction

  // ===========================================================================
  // Compressed expansion
  // ===========================================================================

  // returns 0 for a reserved encoding
  function automatic logic gz_ref_expand(input logic [15:0] c, output logic [31:0] word);
    ref_rvc_e    kind;
    logic [4:0]  rd_full;
    logic [4:0]  rs2_full;
    logic [4:0]  rd_short;
    logic [4:0]  rs2_short;
    logic [11:0] imm6;
    logic [11:0] uimm_w;
    logic [11:0] uimm_d;
    logic [11:0] sp_w_load;
    logic [11:0] sp_d_load;
    logic [11:0] sp_w_store;
    logic [11:0] sp_d_store;
    logic [11:0] spn;
    logic [11:0] sp16;
    logic [12:0] branch;
    logic [20:0] jump;
    logic [11:0] shamt;
    logic [19:0] upper;

    kind = CReserved;
    for (int i = RvcRows - 1; i >= 0; i--) begin
      if ((c & RvcTable[i].mask) == RvcTable[i].match) kind = RvcTable[i].kind;
    end

    // operand fields
    rd_full    = c[11:7];
    rs2_full   = c[6:2];
    rd_short   = {2'b01, c[9:7]};
    rs2_short  = {2'b01, c[4:2]};
    imm6       = {{6{c[12]}}, c[12], c[6:2]};
    shamt      = {6'd0, c[12], c[6:2]};
    uimm_w     = {5'd0, c[5], c[12:10], c[6], 2'b00};
    uimm_d     = {4'd0, c[6:5], c[12:10], 3'b000};
    sp_w_load  = {4'd0, c[3:2], c[12], c[6:4], 2'b00};
    sp_d_load  = {3'd0, c[4:2], c[12], c[6:5], 3'b000};
    sp_w_store = {4'd0, c[8:7], c[12:9], 2'b00};
    sp_d_store = {3'd0, c[9:7], c[12:10], 3'b000};
    spn        = {2'd0, c[10:7], c[12:11], c[5], c[6], 2'b00};
    sp16       = {{2{c[12]}}, c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
    branch     = {{4{c[12]}}, c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
    jump       = {{9{c[12]}}, c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
    upper      = {{14{c[12]}}, c[12], c[6:2]};

    word = '0;
    unique case (kind)
      CAddi4spn: word = enc_i(spn, 5'd2, 3'd0, rs2_short, 7'h13);
      CFld:      word = enc_i(uimm_d, rd_short, 3'd3, rs2_short, 7'h07);
      CLw:       word = enc_i(uimm_w, rd_short, 3'd2, rs2_short, 7'h03);
      CLd:       word = enc_i(uimm_d, rd_short, 3'd3, rs2_short, 7'h03);
      CFsd:      word = enc_s(uimm_d, rs2_short, rd_short, 3'd3, 7'h27);
      CSw:       word = enc_s(uimm_w, rs2_short, rd_short, 3'd2, 7'h23);
      CSd:       word = enc_s(uimm_d, rs2_short, rd_short, 3'd3, 7'h23);
      CAddi:     word = enc_i(imm6, rd_full, 3'd0, rd_full, 7'h13);
      CAddiw:    word = enc_i(imm6, rd_full, 3'd0, rd_full, 7'h1B);
      CLi:       word = enc_i(imm6, 5'd0, 3'd0, rd_full, 7'h13);
      CAddi16sp: word = enc_i(sp16, 5'd2, 3'd0, 5'd2, 7'h13);
      CLui:      word = {upper, rd_full, 7'h37};
      CSrli:     word = enc_i(shamt, rd_short, 3'd5, rd_short, 7'h13);
      CSrai:     word = enc_i(shamt | 12'h400, rd_short, 3'd5, rd_short, 7'h13);
      CAndi:     word = enc_i(imm6, rd_short, 3'd7, rd_short, 7'h13);
      CSub:      word = enc_r(7'h20, rs2_short, rd_short, 3'd0, rd_short, 7'h33);
      CXor:      word = enc_r(7'h00, rs2_short, rd_short, 3'd4, rd_short, 7'h33);
      COr:       word = enc_r(7'h00, rs2_short, rd_short, 3'd6, rd_short, 7'h33);
      CAnd:      word = enc_r(7'h00, rs2_short, rd_short, 3'd7, rd_short, 7'h33);
      CSubw:     word = enc_r(7'h20, rs2_short, rd_short, 3'd0, rd_short, 7'h3B);
      CAddw:     word = enc_r(7'h00, rs2_short, rd_short, 3'd0, rd_short, 7'h3B);
      CJ:        word = enc_j(jump, 5'd0);
      CBeqz:     word = enc_b(branch, 5'd0, rd_short, 3'd0);
      CBnez:     word = enc_b(branch, 5'd0, rd_short, 3'd1);
      CSlli:     word = enc_i(shamt, rd_full, 3'd1, rd_full, 7'h13);
      CFldsp:    word = enc_i(sp_d_load, 5'd2, 3'd3, rd_full, 7'h07);
      CLwsp:     word = enc_i(sp_w_load, 5'd2, 3'd2, rd_full, 7'h03);
      CLdsp:     word = enc_i(sp_d_load, 5'd2, 3'd3, rd_full, 7'h03);
      CJr:       word = enc_i(12'd0, rd_full, 3'd0, 5'd0, 7'h67);
      CMv:       word = enc_r(7'h00, rs2_full, 5'd0, 3'd0, rd_full, 7'h33);
      CEbreak:   word = 32'h0010_0073;
      CJalr:     word = enc_i(12'd0, rd_full, 3'd0, 5'd1, 7'h67);
      CAdd:      word = enc_r(7'h00, rs2_full, rd_full, 3'd0, rd_full, 7'h33);
      CFsdsp:    word = enc_s(sp_d_store, rs2_full, 5'd2, 3'd3, 7'h27);
      CSwsp:     word = enc_s(sp_w_store, rs2_full, 5'd2, 3'd2, 7'h23);
      CSdsp:     word = enc_s(sp_d_store, rs2_full, 5'd2, 3'd3, 7'h23);
      default:   word = '0;
    endcase
    return kind != CReserved;
  endfunction

  // ===========================================================================
  // Operands and immediates
  // ===========================================================================

  function automatic gz_reg_t operand(input ref_reg_e kind, input logic [4:0] idx);
    gz_reg_t result;
    result       = '0;
    result.valid = kind != RegNone;
    result.fp    = kind == RegFloat;
    result.idx   = (kind != RegNone) ? idx : 5'd0;
    return result;
  endfunction

  function automatic logic [63:0] immediate(input ref_imm_e kind, input logic [31:0] w);
    unique case (kind)
      ImmItype:   return {{52{w[31]}}, w[31:20]};
      ImmShift:   return {58'd0, w[25:20]};
      ImmStype:   return {{52{w[31]}}, w[31:25], w[11:7]};
      ImmBtype:   return {{51{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
      ImmJtype:   return {{43{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
      ImmUtype:   return {{32{w[31]}}, w[31:12], 12'd0};
      ImmCsr:     return {52'd0, w[31:20]};
      ImmCsrUimm: return {47'd0, w[19:15], w[31:20]};
      ImmFence:   return {52'd0, w[31:20]};
      ImmLabel:   return {44'd0, w[31:12]};
      default:    return 64'd0;
    endcase
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================

  function automatic gz_uop_t gz_ref_decode(input logic [31:0] raw, input gz_vaddr_t pc);
    gz_uop_t     uop;
    logic        compressed;
    logic        legal;
    logic [31:0] word;
    int          hit;

    compressed = raw[1:0] != 2'b11;
    uop        = '0;
    uop.pc     = pc;
    uop.rvc    = compressed;
    uop.len    = compressed ? 4'd2 : 4'd4;
    uop.instr  = compressed ? {16'd0, raw[15:0]} : raw;

    // expansion
    if (compressed) legal = gz_ref_expand(raw[15:0], word);
    else begin
      legal = 1'b1;
      word  = raw;
    end

    // table lookup, first match
    hit = -1;
    if (legal) begin
      for (int i = 0; i < Rows; i++) begin
        if (hit < 0 && (word & Table[i].mask) == Table[i].match) hit = i;
      end
    end
    if (hit >= 0 && Table[hit].rm == RmRound && word[14:12] inside {3'd5, 3'd6}) hit = -1;

    if (hit < 0) begin
      uop.op        = OpException;
      uop.exc_valid = 1'b1;
      uop.exc_cause = CauseIllegal;
      uop.exc_tval  = compressed ? {48'd0, raw[15:0]} : {32'd0, raw};
      return uop;
    end

    // fields
    uop.op  = Table[hit].op;
    uop.rd  = operand(Table[hit].rd, word[11:7]);
    uop.rs1 = operand(Table[hit].rs1, word[19:15]);
    uop.rs2 = operand(Table[hit].rs2, word[24:20]);
    uop.rs3 = operand(Table[hit].rs3, word[31:27]);
    uop.imm = immediate(Table[hit].imm, word);
    uop.rm  = (Table[hit].rm != RmZero) ? word[14:12] : 3'd0;
    uop.aq  = Table[hit].ordered & word[26];
    uop.rl  = Table[hit].ordered & word[25];
    return uop;
  endfunction

  // ===========================================================================
  // Fusion
  // ===========================================================================

  function automatic logic gz_ref_fuse(input gz_uop_t first, input gz_uop_t second,
                                       output gz_uop_t fused);
    logic        pair;
    logic [4:0]  dest;
    logic        chained;

    fused   = first;
    dest    = first.rd.idx;
    chained = first.rd.valid && !first.rd.fp && dest != 5'd0 && second.rd.valid &&
              !second.rd.fp && second.rd.idx == dest && second.rs1.valid && !second.rs1.fp &&
              second.rs1.idx == dest && !first.exc_valid && !second.exc_valid && !first.fused &&
              !second.fused;

    pair = 1'b0;
    if (chained && first.op == OpLui && second.op == OpAddi) begin
      pair      = 1'b1;
      fused.op  = OpLuiAddi;
      fused.rs1 = '0;
      fused.imm = first.imm + second.imm;
    end else if (chained && first.op == OpAuipc && second.op == OpJalr) begin
      pair      = 1'b1;
      fused.op  = OpAuipcJalr;
      fused.rs1 = '0;
      fused.imm = first.imm + second.imm;
    end else if (chained && first.op == OpSlli && second.op == OpSrli) begin
      pair      = 1'b1;
      fused.op  = OpSlliSrli;
      fused.imm = {52'd0, second.imm[5:0], first.imm[5:0]};
    end

    if (!pair) begin
      fused = '0;
      return 1'b0;
    end

    // pair fields
    fused.fused       = 1'b1;
    fused.len         = first.len + second.len;
    fused.rs2         = '0;
    fused.rs3         = '0;
    fused.pred_taken  = second.pred_taken;
    fused.pred_target = second.pred_target;
    fused.taint       = first.taint | second.taint;
    return 1'b1;
  endfunction

endpackage
