// =============================================================================
// gz_dec_pkg.sv: decode table types and floating-point groups
// =============================================================================

package gz_dec_pkg;

  import gz_pkg::*;

  // ===========================================================================
  // Encodings
  // ===========================================================================

  typedef logic [4:0] gz_major_t;

  // major opcodes, bits 6:2
  localparam gz_major_t MajLoad = 5'b00000;
  localparam gz_major_t MajLoadFp = 5'b00001;
  localparam gz_major_t MajMiscMem = 5'b00011;
  localparam gz_major_t MajOpImm = 5'b00100;
  localparam gz_major_t MajAuipc = 5'b00101;
  localparam gz_major_t MajOpImmW = 5'b00110;
  localparam gz_major_t MajStore = 5'b01000;
  localparam gz_major_t MajStoreFp = 5'b01001;
  localparam gz_major_t MajAmo = 5'b01011;
  localparam gz_major_t MajOp = 5'b01100;
  localparam gz_major_t MajLui = 5'b01101;
  localparam gz_major_t MajOpW = 5'b01110;
  localparam gz_major_t MajMadd = 5'b10000;
  localparam gz_major_t MajMsub = 5'b10001;
  localparam gz_major_t MajNmsub = 5'b10010;
  localparam gz_major_t MajNmadd = 5'b10011;
  localparam gz_major_t MajOpFp = 5'b10100;
  localparam gz_major_t MajBranch = 5'b11000;
  localparam gz_major_t MajJalr = 5'b11001;
  localparam gz_major_t MajJal = 5'b11011;
  localparam gz_major_t MajSystem = 5'b11100;

  localparam logic [6:0] Funct7Base = 7'b0000000;
  localparam logic [6:0] Funct7Alt = 7'b0100000;
  localparam logic [6:0] Funct7Mul = 7'b0000001;

  localparam logic [1:0] FmtSingle = 2'b00;
  localparam logic [1:0] FmtDouble = 2'b01;

  localparam logic [InstrW-1:0] EncEcall = 32'h0000_0073;
  localparam logic [InstrW-1:0] EncEbreak = 32'h0010_0073;
  localparam logic [InstrW-1:0] EncSret = 32'h1020_0073;
  localparam logic [InstrW-1:0] EncMret = 32'h3020_0073;
  localparam logic [InstrW-1:0] EncWfi = 32'h1050_0073;

  typedef enum logic [3:0] {
    ImmNone,
    ImmI,
    ImmS,
    ImmB,
    ImmU,
    ImmJ,
    ImmShamt,
    ImmCsr,
    ImmCsrUimm,
    ImmFence,
    ImmLabel
  } gz_imm_sel_e;

  // register file of each operand
  typedef enum logic [1:0] {
    RegOff,
    RegInt,
    RegFp
  } gz_reg_kind_e;

  typedef struct packed {
    gz_op_e       op;
    logic         illegal;
    gz_imm_sel_e  imm_sel;
    gz_reg_kind_e rd_kind;
    gz_reg_kind_e rs1_kind;
    gz_reg_kind_e rs2_kind;
    gz_reg_kind_e rs3_kind;
    logic         rm_used;
    logic         ordered;
  } gz_decode_t;

  // ===========================================================================
  // Floating-point groups
  // ===========================================================================

  // fused multiply-add and OP-FP, which read no rd or rs1 field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gz_decode_t gz_decode_fp(input logic [InstrW-1:0] word);
    gz_decode_t         result;
    gz_major_t          major;
    logic         [2:0] funct3;
    logic         [4:0] funct5;
    logic         [1:0] fmt;
    logic         [4:0] rs2_field;
    logic               bad_rm;
    gz_op_e             op;
    logic               illegal;
    gz_reg_kind_e       rd_kind;
    gz_reg_kind_e       rs1_kind;
    gz_reg_kind_e       rs2_kind;
    gz_reg_kind_e       rs3_kind;
    logic               rm_used;

    major     = word[6:2];
    funct3    = word[14:12];
    funct5    = word[31:27];
    fmt       = word[26:25];
    rs2_field = word[24:20];

    // static rounding modes 5 and 6 are reserved
    bad_rm    = (funct3 == 3'b101) || (funct3 == 3'b110);

    op        = OpAddi;
    illegal   = 1'b0;
    rd_kind   = RegOff;
    rs1_kind  = RegOff;
    rs2_kind  = RegOff;
    rs3_kind  = RegOff;
    rm_used   = 1'b0;

    unique case (major)
      // fused multiply-add
      MajMadd, MajMsub, MajNmsub, MajNmadd: begin
        rd_kind  = RegFp;
        rs1_kind = RegFp;
        rs2_kind = RegFp;
        rs3_kind = RegFp;
        rm_used  = 1'b1;
        illegal  = bad_rm || (fmt != FmtSingle && fmt != FmtDouble);
        unique case ({
          major[1:0], fmt[0]
        })
          3'b000:  op = OpFmaddS;
          3'b001:  op = OpFmaddD;
          3'b010:  op = OpFmsubS;
          3'b011:  op = OpFmsubD;
          3'b100:  op = OpFnmsubS;
          3'b101:  op = OpFnmsubD;
          3'b110:  op = OpFnmaddS;
          default: op = OpFnmaddD;
        endcase
      end

      // other floating point
      MajOpFp: begin
        rd_kind  = RegFp;
        rs1_kind = RegFp;
        rs2_kind = RegFp;
        rm_used  = 1'b1;
        if (fmt != FmtSingle && fmt != FmtDouble) illegal = 1'b1;
        unique case (funct5)
          5'b00000: begin
            op = fmt[0] ? OpFaddD : OpFaddS;
            if (bad_rm) illegal = 1'b1;
          end
          5'b00001: begin
            op = fmt[0] ? OpFsubD : OpFsubS;
            if (bad_rm) illegal = 1'b1;
          end
          5'b00010: begin
            op = fmt[0] ? OpFmulD : OpFmulS;
            if (bad_rm) illegal = 1'b1;
          end
          5'b00011: begin
            op = fmt[0] ? OpFdivD : OpFdivS;
            if (bad_rm) illegal = 1'b1;
          end
          5'b01011: begin
            op       = fmt[0] ? OpFsqrtD : OpFsqrtS;
            rs2_kind = RegOff;
            if (bad_rm || rs2_field != '0) illegal = 1'b1;
          end
          5'b00100: begin
            unique case (funct3)
              3'b000:  op = fmt[0] ? OpFsgnjD : OpFsgnjS;
              3'b001:  op = fmt[0] ? OpFsgnjnD : OpFsgnjnS;
              3'b010:  op = fmt[0] ? OpFsgnjxD : OpFsgnjxS;
              default: illegal = 1'b1;
            endcase
          end
          5'b00101: begin
            unique case (funct3)
              3'b000:  op = fmt[0] ? OpFminD : OpFminS;
              3'b001:  op = fmt[0] ? OpFmaxD : OpFmaxS;
              default: illegal = 1'b1;
            endcase
          end
          5'b01000: begin
            rs2_kind = RegOff;
            op       = fmt[0] ? OpFcvtDS : OpFcvtSD;
            // the source format sits in the rs2 field
            if (bad_rm || rs2_field != {4'b0000, !fmt[0]}) illegal = 1'b1;
          end
          5'b10100: begin
            rd_kind = RegInt;
            unique case (funct3)
              3'b010:  op = fmt[0] ? OpFeqD : OpFeqS;
              3'b001:  op = fmt[0] ? OpFltD : OpFltS;
              3'b000:  op = fmt[0] ? OpFleD : OpFleS;
              default: illegal = 1'b1;
            endcase
          end
          5'b11000: begin
            rd_kind  = RegInt;
            rs2_kind = RegOff;
            if (bad_rm || rs2_field[4:2] != 3'b000) illegal = 1'b1;
            unique case ({
              fmt[0], rs2_field[1:0]
            })
              3'b000:  op = OpFcvtWS;
              3'b001:  op = OpFcvtWuS;
              3'b010:  op = OpFcvtLS;
              3'b011:  op = OpFcvtLuS;
              3'b100:  op = OpFcvtWD;
              3'b101:  op = OpFcvtWuD;
              3'b110:  op = OpFcvtLD;
              default: op = OpFcvtLuD;
            endcase
          end
          5'b11010: begin
            rs1_kind = RegInt;
            rs2_kind = RegOff;
            if (bad_rm || rs2_field[4:2] != 3'b000) illegal = 1'b1;
            unique case ({
              fmt[0], rs2_field[1:0]
            })
              3'b000:  op = OpFcvtSW;
              3'b001:  op = OpFcvtSWu;
              3'b010:  op = OpFcvtSL;
              3'b011:  op = OpFcvtSLu;
              3'b100:  op = OpFcvtDW;
              3'b101:  op = OpFcvtDWu;
              3'b110:  op = OpFcvtDL;
              default: op = OpFcvtDLu;
            endcase
          end
          5'b11100: begin
            rd_kind  = RegInt;
            rs2_kind = RegOff;
            if (rs2_field != '0) illegal = 1'b1;
            unique case (funct3)
              3'b000:  op = fmt[0] ? OpFmvXD : OpFmvXW;
              3'b001:  op = fmt[0] ? OpFclassD : OpFclassS;
              default: illegal = 1'b1;
            endcase
          end
          5'b11110: begin
            rs1_kind = RegInt;
            rs2_kind = RegOff;
            op       = fmt[0] ? OpFmvDX : OpFmvWX;
            if (rs2_field != '0 || funct3 != 3'b000) illegal = 1'b1;
          end
          default: illegal = 1'b1;
        endcase
      end

      default: illegal = 1'b1;
    endcase

    result          = '0;
    result.op       = op;
    result.illegal  = illegal;
    result.imm_sel  = ImmNone;
    result.rd_kind  = rd_kind;
    result.rs1_kind = rs1_kind;
    result.rs2_kind = rs2_kind;
    result.rs3_kind = rs3_kind;
    result.rm_used  = rm_used;
    result.ordered  = 1'b0;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
