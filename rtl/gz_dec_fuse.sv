// =============================================================================
// gz_dec_fuse.sv: pair fusion and lane compaction
// =============================================================================

module gz_dec_fuse #(
    parameter  gz_pkg::gz_cfg_t Cfg   = gz_pkg::GzCfg,
    parameter  type             uop_t = gz_pkg::gz_uop_t,
    localparam int unsigned     Lanes = Cfg.DecodeWidth
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Lanes-1:0] valid_i,
    input  uop_t [Lanes-1:0] uop_i,
    output logic [Lanes-1:0] valid_o,
    output uop_t [Lanes-1:0] uop_o
);

  import gz_pkg::*;

  localparam int unsigned CountW = $clog2(Lanes + 1);

  typedef logic [CountW-1:0] count_t;

  // ===========================================================================
  // Pair detection
  // ===========================================================================

  // pair[i] fuses lane i with lane i+1
  logic [Lanes-1:0] pair;
  uop_t [Lanes-1:0] fused;

  for (genvar i = 0; i < Lanes - 1; i++) begin : g_pair
    logic              same_line;
    logic [LineOffW:0] next_offset;
    logic              adjacent;
    logic              same_block;
    logic              same_reg;
    logic              lui_addi;
    logic              auipc_jalr;
    logic              slli_srli;
    logic [ XLen-1:12] upper_ext;
    logic [ XLen-1:12] upper_sum;

    // Adjacency is checked within the line because a block never leaves its
    // line, which avoids a 64-bit add on the fusion path.
    assign same_line = (uop_i[i].pc[XLen-1:LineOffW] == uop_i[i+1].pc[XLen-1:LineOffW]);
    assign next_offset = {1'b0, uop_i[i].pc[LineOffW-1:0]} + (LineOffW + 1)'(uop_i[i].len);
    assign adjacent = same_line && (next_offset == {1'b0, uop_i[i+1].pc[LineOffW-1:0]});
    assign same_block = (uop_i[i].pos.ftq_idx == uop_i[i+1].pos.ftq_idx);

    // second reads and writes the register the first one wrote
    assign same_reg = uop_i[i].rd.valid && (uop_i[i].rd.idx != '0) && uop_i[i+1].rd.valid
        && uop_i[i+1].rs1.valid && (uop_i[i+1].rd.idx == uop_i[i].rd.idx)
        && (uop_i[i+1].rs1.idx == uop_i[i].rd.idx);

    assign lui_addi = (uop_i[i].op == OpLui) && (uop_i[i+1].op == OpAddi);
    assign auipc_jalr = (uop_i[i].op == OpAuipc) && (uop_i[i+1].op == OpJalr);
    assign slli_srli = (uop_i[i].op == OpSlli) && (uop_i[i+1].op == OpSrli);

    assign pair[i] = valid_i[i] && valid_i[i+1] && same_block && adjacent && same_reg
        && (lui_addi || auipc_jalr || slli_srli);

    // upper immediate plus the sign of the 12-bit one
    assign upper_ext = {{(XLen - 32) {uop_i[i].imm[31]}}, uop_i[i].imm[31:12]};
    assign upper_sum = upper_ext - (XLen - 12)'(uop_i[i+1].imm[11]);

    always_comb begin
      fused[i]             = '0;
      fused[i].pos         = uop_i[i].pos;
      fused[i].pc          = uop_i[i].pc;
      fused[i].instr       = uop_i[i].instr;
      fused[i].rvc         = uop_i[i].rvc;
      fused[i].fused       = 1'b1;
      fused[i].len         = uop_i[i].len + uop_i[i+1].len;
      fused[i].rd          = uop_i[i].rd;
      fused[i].pred_taken  = uop_i[i+1].pred_taken;
      fused[i].pred_target = uop_i[i+1].pred_target;
      fused[i].taint       = uop_i[i].taint || uop_i[i+1].taint;

      if (slli_srli) begin
        fused[i].op        = OpSlliSrli;
        fused[i].rs1       = uop_i[i].rs1;
        fused[i].imm[5:0]  = uop_i[i].imm[5:0];
        fused[i].imm[11:6] = uop_i[i+1].imm[5:0];
      end else begin
        fused[i].op             = auipc_jalr ? OpAuipcJalr : OpLuiAddi;
        fused[i].imm[XLen-1:12] = upper_sum;
        fused[i].imm[11:0]      = uop_i[i+1].imm[11:0];
      end
    end
  end

  assign pair[Lanes-1]  = 1'b0;
  assign fused[Lanes-1] = '0;

  // ===========================================================================
  // Compaction
  // ===========================================================================

  // The second of a pair is dropped. Firsts and seconds are disjoint sets of
  // operations, so two pairs never share a lane.
  logic   [Lanes-1:0] keep;
  count_t [Lanes-1:0] dest;
  uop_t   [Lanes-1:0] merged;

  always_comb begin
    count_t dropped;
    dropped = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (i > 0 && pair[i-1]) dropped = dropped + 1'b1;
      keep[i]   = valid_i[i] && !(i > 0 && pair[i-1]);
      dest[i]   = count_t'(i) - dropped;
      merged[i] = pair[i] ? fused[i] : uop_i[i];
    end
  end

  always_comb begin
    valid_o = '0;
    uop_o   = '0;
    for (int j = 0; j < Lanes; j++) begin
      for (int i = j; i < Lanes; i++) begin
        if (keep[i] && dest[i] == count_t'(j)) begin
          valid_o[j] = 1'b1;
          uop_o[j]   = uop_o[j] | merged[i];
        end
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

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      valid_o
  ) == $countones(
      valid_i
  ) - $countones(
      pair
  ))
  else $error("gz_dec_fuse: %b in, %b out, pairs %b", valid_i, valid_o, pair);
`endif

endmodule
