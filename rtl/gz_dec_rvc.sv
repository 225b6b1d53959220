// =============================================================================
// gz_dec_rvc.sv: RV64C expansion to 32-bit encodings
// =============================================================================

// The expansion is the same for every configuration.
/* verilator lint_off UNUSEDPARAM */
module gz_dec_rvc #(
    parameter gz_pkg::gz_cfg_t Cfg = gz_pkg::GzCfg
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [               15:0] instr_i,
    output logic [ gz_pkg::InstrW-1:0] instr_o,
    output logic                       illegal_o,
    output logic [   gz_pkg::XLen-1:0] imm_o,
    output logic [gz_pkg::RegIdxW-1:0] rd_o,
    output logic [gz_pkg::RegIdxW-1:0] rs1_o,
    output logic [gz_pkg::RegIdxW-1:0] rs2_o
);

  // ===========================================================================
  // Encodings
  // ===========================================================================

  typedef logic [gz_pkg::InstrW-1:0] word_t;
  typedef logic [gz_pkg::XLen-1:0] imm_t;
  typedef logic [4:0] reg_idx_t;
  typedef logic [6:0] opcode_t;

  localparam opcode_t OpcLoad = 7'b0000011;
  localparam opcode_t OpcLoadFp = 7'b0000111;
  localparam opcode_t OpcOpImm = 7'b0010011;
  localparam opcode_t OpcOpImmW = 7'b0011011;
  localparam opcode_t OpcStore = 7'b0100011;
  localparam opcode_t OpcStoreFp = 7'b0100111;
  localparam opcode_t OpcOp = 7'b0110011;
  localparam opcode_t OpcLui = 7'b0110111;
  localparam opcode_t OpcOpW = 7'b0111011;
  localparam opcode_t OpcBranch = 7'b1100011;
  localparam opcode_t OpcJalr = 7'b1100111;
  localparam opcode_t OpcJal = 7'b1101111;
  localparam opcode_t OpcSystem = 7'b1110011;

  localparam reg_idx_t RegZero = 5'd0;
  localparam reg_idx_t RegRa = 5'd1;
  localparam reg_idx_t RegSp = 5'd2;

  localparam logic [1:0] QuadZero = 2'b00;
  localparam logic [1:0] QuadOne = 2'b01;
  localparam logic [1:0] QuadTwo = 2'b10;

  function automatic word_t enc_r(input logic [6:0] f7, input reg_idx_t rs2, input reg_idx_t rs1,
                                  input logic [2:0] f3, input reg_idx_t rd, input opcode_t opcode);
    return {f7, rs2, rs1, f3, rd, opcode};
  endfunction

  function automatic word_t enc_i(input logic [11:0] offset, input reg_idx_t rs1,
                                  input logic [2:0] f3, input reg_idx_t rd, input opcode_t opcode);
    return {offset, rs1, f3, rd, opcode};
  endfunction

  function automatic word_t enc_s(input logic [11:0] offset, input reg_idx_t rs2,
                                  input reg_idx_t rs1, input logic [2:0] f3, input opcode_t opcode);
    return {offset[11:5], rs2, rs1, f3, offset[4:0], opcode};
  endfunction

  function automatic word_t enc_b(input logic [12:1] offset, input reg_idx_t rs2,
                                  input reg_idx_t rs1, input logic [2:0] f3);
    return {offset[12], offset[10:5], rs2, rs1, f3, offset[4:1], offset[11], OpcBranch};
  endfunction

  function automatic word_t enc_j(input logic [20:1] offset, input reg_idx_t rd);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, OpcJal};
  endfunction

  // ===========================================================================
  // Fields
  // ===========================================================================

  logic     [15:0] c;
  reg_idx_t        rd_full;
  reg_idx_t        rs2_full;
  reg_idx_t        rd_prime;
  reg_idx_t        rs2_prime;
  logic     [ 5:0] imm6;
  logic     [11:0] imm6_sext;
  logic     [11:0] shamt;
  logic     [11:0] addi4spn_imm;
  logic     [11:0] addi16sp_imm;
  logic     [11:0] lw_imm;
  logic     [11:0] ld_imm;
  logic     [11:0] lwsp_imm;
  logic     [11:0] ldsp_imm;
  logic     [11:0] swsp_imm;
  logic     [11:0] sdsp_imm;
  logic     [19:0] lui_imm;
  logic     [20:1] jump_imm;
  logic     [12:1] branch_imm;

  assign c            = instr_i;
  assign rd_full      = c[11:7];
  assign rs2_full     = c[6:2];
  assign rd_prime     = {2'b01, c[9:7]};
  assign rs2_prime    = {2'b01, c[4:2]};

  assign imm6         = {c[12], c[6:2]};
  assign imm6_sext    = {{6{c[12]}}, imm6};
  assign shamt        = {6'b0, imm6};

  assign addi4spn_imm = {2'b0, c[10:7], c[12:11], c[5], c[6], 2'b0};
  assign addi16sp_imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0};
  assign lw_imm       = {5'b0, c[5], c[12:10], c[6], 2'b0};
  assign ld_imm       = {4'b0, c[6:5], c[12:10], 3'b0};
  assign lwsp_imm     = {4'b0, c[3:2], c[12], c[6:4], 2'b0};
  assign ldsp_imm     = {3'b0, c[4:2], c[12], c[6:5], 3'b0};
  assign swsp_imm     = {4'b0, c[8:7], c[12:9], 2'b0};
  assign sdsp_imm     = {3'b0, c[9:7], c[12:10], 3'b0};
  assign lui_imm      = {{14{c[12]}}, imm6};
  assign jump_imm     = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
  assign branch_imm   = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3]};

  // ===========================================================================
  // Expansion
  // ===========================================================================

  always_comb begin
    instr_o   = '0;
    illegal_o = 1'b0;

    unique case (c[1:0])
      QuadZero: begin
        unique case (c[15:13])
          3'b000: begin
            // c.addi4spn, zero immediate reserved (and the all-zero halfword)
            instr_o   = enc_i(addi4spn_imm, RegSp, 3'b000, rs2_prime, OpcOpImm);
            illegal_o = (c[12:5] == '0);
          end
          3'b001:  instr_o = enc_i(ld_imm, rd_prime, 3'b011, rs2_prime, OpcLoadFp);
          3'b010:  instr_o = enc_i(lw_imm, rd_prime, 3'b010, rs2_prime, OpcLoad);
          3'b011:  instr_o = enc_i(ld_imm, rd_prime, 3'b011, rs2_prime, OpcLoad);
          3'b101:  instr_o = enc_s(ld_imm, rs2_prime, rd_prime, 3'b011, OpcStoreFp);
          3'b110:  instr_o = enc_s(lw_imm, rs2_prime, rd_prime, 3'b010, OpcStore);
          3'b111:  instr_o = enc_s(ld_imm, rs2_prime, rd_prime, 3'b011, OpcStore);
          default: illegal_o = 1'b1;
        endcase
      end

      QuadOne: begin
        unique case (c[15:13])
          3'b000:  instr_o = enc_i(imm6_sext, rd_full, 3'b000, rd_full, OpcOpImm);
          3'b001: begin
            instr_o   = enc_i(imm6_sext, rd_full, 3'b000, rd_full, OpcOpImmW);
            illegal_o = (rd_full == RegZero);
          end
          3'b010:  instr_o = enc_i(imm6_sext, RegZero, 3'b000, rd_full, OpcOpImm);
          3'b011: begin
            if (rd_full == RegSp) begin
              instr_o = enc_i(addi16sp_imm, RegSp, 3'b000, RegSp, OpcOpImm);
            end else begin
              instr_o = {lui_imm, rd_full, OpcLui};
            end
            illegal_o = (imm6 == '0);
          end
          3'b100: begin
            unique case (c[11:10])
              2'b00: instr_o = enc_i(shamt, rd_prime, 3'b101, rd_prime, OpcOpImm);
              2'b01: begin
                instr_o = enc_i(shamt | 12'h400, rd_prime, 3'b101, rd_prime, OpcOpImm);
              end
              2'b10: instr_o = enc_i(imm6_sext, rd_prime, 3'b111, rd_prime, OpcOpImm);
              default: begin
                unique case ({
                  c[12], c[6:5]
                })
                  3'b000: instr_o = enc_r(7'b0100000, rs2_prime, rd_prime, 3'b000, rd_prime, OpcOp);
                  3'b001: instr_o = enc_r(7'b0000000, rs2_prime, rd_prime, 3'b100, rd_prime, OpcOp);
                  3'b010: instr_o = enc_r(7'b0000000, rs2_prime, rd_prime, 3'b110, rd_prime, OpcOp);
                  3'b011: instr_o = enc_r(7'b0000000, rs2_prime, rd_prime, 3'b111, rd_prime, OpcOp);
                  3'b100: begin
                    instr_o = enc_r(7'b0100000, rs2_prime, rd_prime, 3'b000, rd_prime, OpcOpW);
                  end
                  3'b101: begin
                    instr_o = enc_r(7'b0000000, rs2_prime, rd_prime, 3'b000, rd_prime, OpcOpW);
                  end
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  instr_o = enc_j(jump_imm, RegZero);
          3'b110:  instr_o = enc_b(branch_imm, RegZero, rd_prime, 3'b000);
          default: instr_o = enc_b(branch_imm, RegZero, rd_prime, 3'b001);
        endcase
      end

      QuadTwo: begin
        unique case (c[15:13])
          3'b000:  instr_o = enc_i(shamt, rd_full, 3'b001, rd_full, OpcOpImm);
          3'b001:  instr_o = enc_i(ldsp_imm, RegSp, 3'b011, rd_full, OpcLoadFp);
          3'b010: begin
            instr_o   = enc_i(lwsp_imm, RegSp, 3'b010, rd_full, OpcLoad);
            illegal_o = (rd_full == RegZero);
          end
          3'b011: begin
            instr_o   = enc_i(ldsp_imm, RegSp, 3'b011, rd_full, OpcLoad);
            illegal_o = (rd_full == RegZero);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2_full == RegZero) begin
                // c.jr, x0 base reserved
                instr_o   = enc_i(12'b0, rd_full, 3'b000, RegZero, OpcJalr);
                illegal_o = (rd_full == RegZero);
              end else begin
                instr_o = enc_r(7'b0, rs2_full, RegZero, 3'b000, rd_full, OpcOp);
              end
            end else if (rs2_full == RegZero) begin
              if (rd_full == RegZero) begin
                instr_o = enc_i(12'b1, RegZero, 3'b000, RegZero, OpcSystem);
              end else begin
                instr_o = enc_i(12'b0, rd_full, 3'b000, RegRa, OpcJalr);
              end
            end else begin
              instr_o = enc_r(7'b0, rs2_full, rd_full, 3'b000, rd_full, OpcOp);
            end
          end
          3'b101:  instr_o = enc_s(sdsp_imm, rs2_full, RegSp, 3'b011, OpcStoreFp);
          3'b110:  instr_o = enc_s(swsp_imm, rs2_full, RegSp, 3'b010, OpcStore);
          default: instr_o = enc_s(sdsp_imm, rs2_full, RegSp, 3'b011, OpcStore);
        endcase
      end

      // a 32-bit encoding never reaches here
      default: illegal_o = 1'b1;
    endcase
  end

  // ===========================================================================
  // Immediate and registers
  // ===========================================================================

  // The immediate and the register fields are read from the halfword beside
  // the expansion, so that only the operation and operand kinds wait for the
  // decode of the expanded word. Each value equals what the 32-bit decode
  // takes from the expansion, and the lane asserts that. Fields of a reserved
  // encoding and of an unused operand are left as they fall.
  always_comb begin
    imm_o = '0;
    rd_o  = rd_full;
    rs1_o = rd_full;
    rs2_o = rs2_full;

    unique case (c[1:0])
      QuadZero: begin
        rd_o  = rs2_prime;
        rs1_o = (c[15:13] == 3'b000) ? RegSp : rd_prime;
        rs2_o = rs2_prime;
        unique case (c[15:13])
          3'b000:         imm_o = imm_t'(addi4spn_imm);
          3'b010, 3'b110: imm_o = imm_t'(lw_imm);
          default:        imm_o = imm_t'(ld_imm);
        endcase
      end

      QuadOne: begin
        unique case (c[15:13])
          3'b000, 3'b001: imm_o = imm_t'(signed'(imm6));
          3'b010: begin
            rs1_o = RegZero;
            imm_o = imm_t'(signed'(imm6));
          end
          3'b011: begin
            if (rd_full == RegSp) imm_o = imm_t'(signed'(addi16sp_imm));
            else imm_o = imm_t'(signed'({lui_imm, 12'b0}));
          end
          3'b100: begin
            rd_o  = rd_prime;
            rs1_o = rd_prime;
            rs2_o = rs2_prime;
            unique case (c[11:10])
              2'b00, 2'b01: imm_o = imm_t'(imm6);
              2'b10:        imm_o = imm_t'(signed'(imm6));
              default:      imm_o = '0;
            endcase
          end
          3'b101: begin
            rd_o  = RegZero;
            imm_o = imm_t'(signed'({jump_imm, 1'b0}));
          end
          default: begin
            rs1_o = rd_prime;
            rs2_o = RegZero;
            imm_o = imm_t'(signed'({branch_imm, 1'b0}));
          end
        endcase
      end

      QuadTwo: begin
        unique case (c[15:13])
          3'b000: imm_o = imm_t'(imm6);
          3'b001, 3'b011: begin
            rs1_o = RegSp;
            imm_o = imm_t'(ldsp_imm);
          end
          3'b010: begin
            rs1_o = RegSp;
            imm_o = imm_t'(lwsp_imm);
          end
          3'b100: begin
            // c.jr and c.jalr link to x0 and ra, c.mv reads x0
            if (rs2_full == RegZero) rd_o = c[12] ? RegRa : RegZero;
            if (!c[12] && rs2_full != RegZero) rs1_o = RegZero;
          end
          3'b110: begin
            rs1_o = RegSp;
            imm_o = imm_t'(swsp_imm);
          end
          default: begin
            rs1_o = RegSp;
            imm_o = imm_t'(sdsp_imm);
          end
        endcase
      end

      default: ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_expanded_wide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      instr_i
  ) && !illegal_o |-> instr_o[1:0] == 2'b11)
  else $error("gz_dec_rvc: expansion of %h is not a 32-bit encoding", instr_i);
`endif

endmodule
