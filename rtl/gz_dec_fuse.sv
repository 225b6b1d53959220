// =============================================================================
// gz_dec_fuse.sv: pair fusion and lane compaction
// =============================================================================

module gz_dec_fuse #(
    parameter  gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    parameter  type             inst_t = gz_pkg::gz_inst_t,
    parameter  type             uop_t  = gz_pkg::gz_uop_t,
    localparam int unsigned     Lanes  = Cfg.DecodeWidth
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic  [Lanes-1:0] valid_i,
    input  logic  [Lanes-1:0] live_i,
    input  inst_t [Lanes-1:0] inst_i,
    input  uop_t  [Lanes-1:0] uop_i,
    output logic  [Lanes-1:0] valid_o,
    output uop_t  [Lanes-1:0] uop_o
);

  import gz_pkg::*;

  typedef logic [RegIdxW-1:0] reg_idx_t;
  typedef logic [InstrW-1:0] word_t;

  // ===========================================================================
  // Candidates from the raw encoding
  // ===========================================================================

  // The pair check reads the fetched encoding and not the decoded micro-op,
  // so that it runs beside the expansion and decode instead of after them.
  // Only encodings that decode to the listed operation without an exception
  // are candidates, which the assertions below compare with the decode.
  localparam logic [6:0] OpcLui = 7'b0110111;
  localparam logic [6:0] OpcAuipc = 7'b0010111;
  localparam logic [6:0] OpcOpImm = 7'b0010011;
  localparam logic [6:0] OpcJalr = 7'b1100111;

  localparam logic [1:0] QuadOne = 2'b01;
  localparam logic [1:0] QuadTwo = 2'b10;

  localparam reg_idx_t RegRa = 5'd1;
  localparam reg_idx_t RegSp = 5'd2;

  typedef struct packed {
    logic        lui;
    logic        auipc;
    logic        slli;
    logic        addi;
    logic        jalr;
    logic        srli;
    reg_idx_t    rd;
    reg_idx_t    rs1;
    // upper immediate of a first, sign of the 12-bit immediate of a second
    logic [19:0] upper;
    logic        sign;
  } cand_t;

  // immediate bits 25:20 are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cand_t candidate_full(input word_t raw);
    cand_t    result;
    logic     shift_base;
    reg_idx_t rd_full;

    result       = '0;
    shift_base   = (raw[31:26] == 6'b000000);
    rd_full      = raw[11:7];
    result.rd    = rd_full;
    result.rs1   = raw[19:15];
    result.upper = raw[31:12];
    result.sign  = raw[31];
    result.lui   = (raw[6:0] == OpcLui);
    result.auipc = (raw[6:0] == OpcAuipc) && (rd_full != '0);
    result.addi  = (raw[6:0] == OpcOpImm) && (raw[14:12] == 3'b000);
    result.slli  = (raw[6:0] == OpcOpImm) && (raw[14:12] == 3'b001) && shift_base;
    result.srli  = (raw[6:0] == OpcOpImm) && (raw[14:12] == 3'b101) && shift_base;
    result.jalr  = (raw[6:0] == OpcJalr) && (raw[14:12] == 3'b000);
    return result;
  endfunction

  function automatic cand_t candidate_half(input word_t raw);
    cand_t    result;
    reg_idx_t rd_full;
    reg_idx_t rd_prime;

    result       = '0;
    rd_full      = raw[11:7];
    rd_prime     = {2'b01, raw[9:7]};
    result.rd    = rd_full;
    result.rs1   = rd_full;
    result.upper = {{14{raw[12]}}, raw[12], raw[6:2]};
    result.sign  = raw[12];
    unique case ({
      raw[1:0], raw[15:13]
    })
      // c.addi, and c.addi16sp or c.lui
      {QuadOne, 3'b000} : result.addi = 1'b1;
      {
        QuadOne, 3'b011
      } : begin
        result.addi = (rd_full == RegSp) && ({raw[12], raw[6:2]} != '0);
        result.lui  = (rd_full != RegSp) && ({raw[12], raw[6:2]} != '0);
      end
      // c.srli
      {
        QuadOne, 3'b100
      } : begin
        result.rd   = rd_prime;
        result.rs1  = rd_prime;
        result.srli = (raw[11:10] == 2'b00);
      end
      // c.slli
      {QuadTwo, 3'b000} : result.slli = 1'b1;
      // c.jalr
      {
        QuadTwo, 3'b100
      } : begin
        result.rd   = RegRa;
        result.sign = 1'b0;
        result.jalr = raw[12] && (raw[6:2] == '0) && (rd_full != '0);
      end
      default:            ;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic cand_t candidate(input word_t raw);
    return (raw[1:0] == 2'b11) ? candidate_full(raw) : candidate_half(raw);
  endfunction

  // Upper immediate of a first less one, for a second with a negative sign.
  // The decrement is written out bit by bit, because synthesis otherwise
  // folds the later select back into a subtraction that borrows the sign.
  function automatic logic [20:0] decrement(input logic [20:0] value);
    logic [20:0] result;
    logic        zero_below;
    zero_below = 1'b1;
    for (int k = 0; k < 21; k++) begin
      result[k]  = value[k] ^ zero_below;
      zero_below = zero_below && !value[k];
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [20:0] upper_minus_one(input word_t raw);
    if (raw[1:0] == 2'b11) return decrement({raw[31], raw[31:12]});
    return decrement({{15{raw[12]}}, raw[12], raw[6:2]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Each encoding is also classified as each length, and the pair check
  // compares the registers of every pair of lengths beside the length
  // decode, which then only selects the result.
  cand_t [Lanes-1:0] cand;
  cand_t [Lanes-1:0] cand_full;
  cand_t [Lanes-1:0] cand_half;
  logic  [Lanes-1:0] full;
  logic  [Lanes-1:0] clean;

  for (genvar i = 0; i < Lanes; i++) begin : g_cand
    assign cand_full[i] = candidate_full(inst_i[i].instr);
    assign cand_half[i] = candidate_half(inst_i[i].instr);
    assign full[i]      = (inst_i[i].instr[1:0] == 2'b11);
    assign cand[i]      = full[i] ? cand_full[i] : cand_half[i];
    assign clean[i]     = valid_i[i] && (inst_i[i].fault == FaultNone);
  end

  // registers and operations of a first and a second that fuse
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fuses(input cand_t first, input cand_t second);
    return (first.rd != '0) && (second.rd == first.rd) && (second.rs1 == first.rd) &&
        ((first.lui && second.addi) || (first.auipc && second.jalr) || (first.slli && second.srli));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Pair detection
  // ===========================================================================

  // The second offset is the first plus the length when the bits below the
  // length agree and, above them, the bits that differ are the trailing ones
  // of the first and the zero above them. This replaces the carry chain of
  // an add on the pair path, and an offset past the line never matches.
  function automatic logic follows(input logic [LineOffW-1:0] first,
                                   input logic [LineOffW-1:0] second, input logic wide);
    logic [LineOffW-1:0] diff;
    logic [LineOffW-1:0] upper;
    logic                low_same;
    diff = first ^ second;
    if (wide) begin
      low_same = (diff[1:0] == '0);
      upper    = diff >> 2;
      return low_same && upper[0] && ((upper & ~{upper[LineOffW-2:0], 1'b1}) == '0) &&
          (((first >> 2) & upper) == (upper >> 1));
    end
    low_same = !diff[0];
    upper    = diff >> 1;
    return low_same && upper[0] && ((upper & ~{upper[LineOffW-2:0], 1'b1}) == '0) &&
        (((first >> 1) & upper) == (upper >> 1));
  endfunction

  // pair[i] fuses lane i with lane i+1
  logic [Lanes-1:0] pair;
  uop_t [Lanes-1:0] fused;

  for (genvar i = 0; i < Lanes - 1; i++) begin : g_pair
    logic            same_line;
    logic [LenW-1:0] first_len;
    logic [LenW-1:0] second_len;
    logic            adjacent;
    logic            same_block;
    logic [     3:0] fuses_as;
    logic [    20:0] upper_less;
    logic [    20:0] upper_sum;

    // Adjacency is checked within the line because a block never leaves its
    // line, which avoids a 64-bit add on the fusion path.
    assign first_len = (inst_i[i].instr[1:0] == 2'b11) ? LenW'(4) : LenW'(2);
    assign second_len = (inst_i[i+1].instr[1:0] == 2'b11) ? LenW'(4) : LenW'(2);
    assign same_line = (inst_i[i].pc[XLen-1:LineOffW] == inst_i[i+1].pc[XLen-1:LineOffW]);
    assign adjacent = same_line && follows(
        inst_i[i].pc[LineOffW-1:0], inst_i[i+1].pc[LineOffW-1:0], inst_i[i].instr[1:0] == 2'b11
    );
    assign same_block = (inst_i[i].pos.ftq_idx == inst_i[i+1].pos.ftq_idx);

    // The second reads and writes the register the first one wrote. Index
    // {first full, second full} of fuses_as picks the lengths.
    assign fuses_as[0] = fuses(cand_half[i], cand_half[i+1]);
    assign fuses_as[1] = fuses(cand_half[i], cand_full[i+1]);
    assign fuses_as[2] = fuses(cand_full[i], cand_half[i+1]);
    assign fuses_as[3] = fuses(cand_full[i], cand_full[i+1]);

    assign pair[i] = clean[i] && clean[i+1] && same_block && adjacent &&
        fuses_as[{full[i], full[i+1]}];

    // Upper immediate plus the sign of the 12-bit one, from the raw fields.
    // The difference fits 21 bits and is sign-extended above. The borrow is
    // taken by a select of the first's precomputed decrement, because the
    // sign of the second arrives too late to ripple through the subtraction.
    assign upper_less = upper_minus_one(inst_i[i].instr);
    assign upper_sum = cand[i+1].sign ? upper_less : {cand[i].upper[19], cand[i].upper};

    // The first's micro-op already holds the fused pc, position, encoding,
    // registers and zero fields, so only the fields below change and the
    // pair select fans out to them alone.
    always_comb begin
      fused[i]             = uop_i[i];
      fused[i].fused       = 1'b1;
      fused[i].len         = first_len + second_len;
      fused[i].pred_taken  = uop_i[i+1].pred_taken;
      fused[i].pred_target = uop_i[i+1].pred_target;

      if (cand[i].slli) begin
        fused[i].op        = OpSlliSrli;
        fused[i].imm       = '0;
        fused[i].imm[5:0]  = uop_i[i].imm[5:0];
        fused[i].imm[11:6] = uop_i[i+1].imm[5:0];
      end else begin
        fused[i].op             = cand[i].auipc ? OpAuipcJalr : OpLuiAddi;
        fused[i].imm[XLen-1:12] = {{(XLen - 33) {upper_sum[20]}}, upper_sum};
        fused[i].imm[11:0]      = uop_i[i+1].imm[11:0];
      end
    end
  end

  assign pair[Lanes-1]  = 1'b0;
  assign fused[Lanes-1] = '0;

  // ===========================================================================
  // Compaction
  // ===========================================================================

  // The second of a pair is dropped and every kept lane moves down by the
  // pairs before it. Only live lanes, those not behind an exception, come
  // out valid. Firsts and seconds are disjoint sets of operations, so
  // two pairs never share a lane, at most i/2 lanes are dropped below lane i,
  // and output lane j only looks at input lanes j to 2j.
  //
  // The payload select ignores the valid and live lanes, because the
  // exception flag is the deepest decode result and a fetch fault would
  // otherwise steer every payload bit. An output lane that comes out
  // invalid may hold the payload of a dropped lane and is cleared behind the
  // output register in gz_dec. Non-second lanes land on
  // distinct output lanes, so a valid output lane still gets its own lane.
  //
  // The pairs below each lane are counted one-hot, and each output lane picks
  // a plain or a fused micro-op with one select, so the pair flags reach the
  // wide payload selects through no adder, compare or second select.
  logic [Lanes-1:0]            keep;
  logic [Lanes-1:0]            second;
  logic [Lanes-1:0][Lanes-1:0] dropped_hot;

  always_comb begin
    logic [Lanes-1:0] dropped;
    dropped = Lanes'(1);
    for (int i = 0; i < Lanes; i++) begin
      if (i > 0 && pair[i-1]) dropped = dropped << 1;
      second[i]      = (i > 0 && pair[i-1]);
      keep[i]        = live_i[i] && !second[i];
      dropped_hot[i] = dropped;
    end
  end

  always_comb begin
    valid_o = '0;
    for (int j = 0; j < Lanes; j++) begin
      uop_o[j] = '0;
      for (int i = j; i < Lanes && i <= 2 * j; i++) begin
        if (keep[i] && dropped_hot[i][i-j]) valid_o[j] = 1'b1;
        if (!second[i] && dropped_hot[i][i-j] && !pair[i]) uop_o[j] = uop_o[j] | uop_i[i];
        if (!second[i] && dropped_hot[i][i-j] && pair[i]) uop_o[j] = uop_o[j] | fused[i];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar i = 0; i < Lanes - 1; i++) begin : g_pair_checks
    a_pair_one_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair[i] |-> uop_i[i].pos.ftq_idx == uop_i[i+1].pos.ftq_idx
        && uop_i[i+1].pc == uop_i[i].pc + XLen'(uop_i[i].len))
    else $error("gz_dec_fuse: lanes %0d and %0d fused across blocks", i, i + 1);

    a_pair_no_fault :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair[i] |-> !uop_i[i].exc_valid && !uop_i[i+1].exc_valid)
    else $error("gz_dec_fuse: exception micro-op fused in lane %0d", i);

    // the raw candidates agree with the decode
    a_pair_decoded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair[i] |-> uop_i[i].rd.valid && !uop_i[i].rd.fp && uop_i[i].rd.idx == cand[i].rd
        && uop_i[i+1].rd.valid && !uop_i[i+1].rd.fp && uop_i[i+1].rd.idx == cand[i+1].rd
        && uop_i[i+1].rs1.valid && !uop_i[i+1].rs1.fp && uop_i[i+1].rs1.idx == cand[i+1].rs1
        && ((uop_i[i].op == OpLui && uop_i[i+1].op == OpAddi)
        || (uop_i[i].op == OpAuipc && uop_i[i+1].op == OpJalr)
        || (uop_i[i].op == OpSlli && uop_i[i+1].op == OpSrli)))
    else $error("gz_dec_fuse: lanes %0d and %0d fused without a decoded pair", i, i + 1);

    a_fused_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair[i] |-> !uop_i[i].rs2.valid && !uop_i[i].rs3.valid && uop_i[i].rm == '0
        && !uop_i[i].aq && !uop_i[i].rl
        && (cand[i].slli || uop_i[i].rs1 == '0))
    else $error("gz_dec_fuse: first of the pair in lane %0d has fields fusion drops", i);

    a_fused_imm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair[i] && !cand[i].slli |-> fused[i].imm == uop_i[i].imm + uop_i[i+1].imm)
    else $error("gz_dec_fuse: fused immediate in lane %0d is not the sum", i);

    a_pair_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[i] && valid_i[i+1] && !uop_i[i].exc_valid && !uop_i[i+1].exc_valid
        && (uop_i[i].pos.ftq_idx == uop_i[i+1].pos.ftq_idx)
        && (uop_i[i].pc[XLen-1:LineOffW] == uop_i[i+1].pc[XLen-1:LineOffW])
        && (uop_i[i+1].pc == uop_i[i].pc + XLen'(uop_i[i].len))
        && (uop_i[i].rd.idx != '0) && (uop_i[i+1].rd.idx == uop_i[i].rd.idx)
        && (uop_i[i+1].rs1.idx == uop_i[i].rd.idx)
        && ((uop_i[i].op == OpLui && uop_i[i+1].op == OpAddi)
        || (uop_i[i].op == OpAuipc && uop_i[i+1].op == OpJalr)
        || (uop_i[i].op == OpSlli && uop_i[i+1].op == OpSrli)) |-> pair[i])
    else $error("gz_dec_fuse: decoded pair in lanes %0d and %0d not fused", i, i + 1);

    if (i < Lanes - 2) begin : g_disjoint
      a_pairs_disjoint :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(pair[i] && pair[i+1]))
      else $error("gz_dec_fuse: lane %0d in two pairs", i + 1);
    end
  end

  a_in_no_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_i & (valid_i + 1'b1)) == '0)
  else $error("gz_dec_fuse: input lanes %b have gaps", valid_i);

  a_out_no_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o & (valid_o + 1'b1)) == '0)
  else $error("gz_dec_fuse: output lanes %b have gaps", valid_o);

  a_live_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (live_i & ~valid_i) == '0
      && (live_i & (live_i + 1'b1)) == '0)
  else $error("gz_dec_fuse: live lanes %b for valid lanes %b", live_i, valid_i);

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      valid_o
  ) == $countones(
      live_i
  ) - $countones(
      pair & live_i
  ))
  else $error("gz_dec_fuse: %b live, %b out, pairs %b", live_i, valid_o, pair);
`endif

endmodule
