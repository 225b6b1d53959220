// =============================================================================
// gz_dec.sv: four-lane decode stage with pair fusion
// =============================================================================

module gz_dec #(
    parameter gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter type             inst_t   = gz_pkg::gz_inst_t,
    parameter type             group_t  = gz_pkg::gz_dec_group_t,
    parameter type             uop_t    = gz_pkg::gz_uop_t,
    parameter type             bundle_t = gz_pkg::gz_bundle_t
) (
    input  logic    clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic    flush_i,
    input  group_t  dec_group_i,
    output logic    dec_group_ready_o,
    output bundle_t dec_bundle_o,
    input  logic    dec_bundle_ready_i
);

  localparam int unsigned Lanes = Cfg.DecodeWidth;
  localparam int unsigned BundleLanes = gz_pkg::BundleLanes;

  if (Lanes > BundleLanes) begin : g_bad_width
    $error("gz_dec: %0d decode lanes do not fit a bundle of %0d", Lanes, BundleLanes);
  end

  // ===========================================================================
  // Decoders
  // ===========================================================================

  logic  [Lanes-1:0] lane_valid;
  inst_t [Lanes-1:0] lane_inst;
  uop_t  [Lanes-1:0] lane_uop;

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    always_comb begin
      lane_inst[i]       = dec_group_i.inst[i];
      lane_inst[i].valid = dec_group_i.valid[i];
    end

    assign lane_valid[i] = dec_group_i.valid[i];

    gz_dec_lane #(
        .Cfg   (Cfg),
        .inst_t(inst_t),
        .uop_t (uop_t)
    ) u_lane (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .inst_i(lane_inst[i]),
        .uop_o (lane_uop[i])
    );
  end

  // ===========================================================================
  // Exception halt
  // ===========================================================================

  // Nothing younger than an exception micro-op is delivered until the next
  // flush, so lanes behind one are dropped and later groups are consumed.
  // Exceptions are never fused, so lanes behind one are found before the
  // compaction.
  logic [Lanes-1:0] lane_live;
  logic             exception_seen;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      lane_live[i] = lane_valid[i] && !seen;
      seen         = seen || (lane_valid[i] && lane_uop[i].exc_valid);
    end
    exception_seen = seen;
  end

  // ===========================================================================
  // Fusion and compaction
  // ===========================================================================

  logic [Lanes-1:0] packed_valid;
  uop_t [Lanes-1:0] packed_uop;

  gz_dec_fuse #(
      .Cfg   (Cfg),
      .inst_t(inst_t),
      .uop_t (uop_t)
  ) u_fuse (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lane_valid),
      .live_i (lane_live),
      .inst_i (lane_inst),
      .uop_i  (lane_uop),
      .valid_o(packed_valid),
      .uop_o  (packed_uop)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic [Lanes-1:0] valid_q;
  logic [Lanes-1:0] filled_q;
  uop_t [Lanes-1:0] uop_q;
  logic             take;
  logic             halted_q;

  assign dec_group_ready_o = halted_q || (valid_q == '0) || dec_bundle_ready_i;
  assign take              = (dec_group_i.valid != '0) && dec_group_ready_o && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      halted_q <= 1'b0;
    end else if (flush_i) begin
      valid_q  <= '0;
      halted_q <= 1'b0;
    end else begin
      if (take && exception_seen) halted_q <= 1'b1;
      if (take && !halted_q) valid_q <= packed_valid;
      else if (dec_bundle_ready_i) valid_q <= '0;
    end
  end

  // payload, qualified by valid_q
  always_ff @(posedge clk_i) begin
    if (take && !halted_q) begin
      uop_q    <= packed_uop;
      filled_q <= packed_valid;
    end
  end

  // ===========================================================================
  // Exception clean-up
  // ===========================================================================

  // The lanes leave the decoded fields of an illegal encoding in place, so
  // they are cleared here, behind the register, and the operation is set.
  // A lane that was written invalid holds the payload of a lane behind an
  // exception and is cleared whole, as if the compaction had left it empty.
  always_comb begin
    dec_bundle_o       = '0;
    dec_bundle_o.valid = BundleLanes'(valid_q);
    for (int i = 0; i < Lanes; i++) begin
      if (filled_q[i]) begin
        dec_bundle_o.uop[i] = uop_q[i];
        if (uop_q[i].exc_valid) begin
          dec_bundle_o.uop[i].op  = gz_pkg::OpException;
          dec_bundle_o.uop[i].rd  = '0;
          dec_bundle_o.uop[i].rs1 = '0;
          dec_bundle_o.uop[i].rs2 = '0;
          dec_bundle_o.uop[i].rs3 = '0;
          dec_bundle_o.uop[i].imm = '0;
          dec_bundle_o.uop[i].rm  = '0;
          dec_bundle_o.uop[i].aq  = 1'b0;
          dec_bundle_o.uop[i].rl  = 1'b0;
        end else begin
          dec_bundle_o.uop[i].exc_cause = '0;
          dec_bundle_o.uop[i].exc_tval  = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Lanes-1:0] group_valid;

  assign group_valid = dec_group_i.valid;

  a_bundle_no_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_bundle_o.valid & (dec_bundle_o.valid + 1'b1)) == '0)
  else $error("gz_dec: bundle lanes %b have gaps", dec_bundle_o.valid);

  a_bundle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_bundle_o.valid != '0 && !dec_bundle_ready_i && !flush_i |=> $stable(
      dec_bundle_o
  ))
  else $error("gz_dec: bundle changed while stalled");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> dec_bundle_o.valid == '0)
  else $error("gz_dec: bundle valid after flush");

  for (genvar i = 0; i < Lanes; i++) begin : g_lane_checks
    a_exception_no_operands :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_bundle_o.valid[i] && dec_bundle_o.uop[i].exc_valid |-> !dec_bundle_o.uop[i].fused
        && !dec_bundle_o.uop[i].rd.valid && !dec_bundle_o.uop[i].rs1.valid
        && !dec_bundle_o.uop[i].rs2.valid && !dec_bundle_o.uop[i].rs3.valid)
    else $error("gz_dec: exception micro-op with operands in lane %0d", i);

    a_fused_len :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] && uop_q[i].fused |-> uop_q[i].len >= 4 && uop_q[i].len <= 8)
    else $error("gz_dec: fused micro-op in lane %0d has length %0d", i, uop_q[i].len);
  end

  a_group_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid != '0 && !dec_group_ready_o && !flush_i |=> $stable(
      dec_group_i
  ))
  else $error("gz_dec: group changed while stalled");

  a_group_no_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (group_valid & (group_valid + 1'b1)) == '0)
  else $error("gz_dec: group lanes %b have gaps", group_valid);
`endif

endmodule
