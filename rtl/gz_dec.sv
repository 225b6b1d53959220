// =============================================================================
// gz_dec.sv: four-lane decode stage with pair fusion
// =============================================================================

module gz_dec #(
    parameter gz_pkg::gz_cfg_t Cfg     = gz_pkg::GzCfg,
    parameter type             inst_t  = gz_pkg::gz_inst_t,
    parameter type             group_t = gz_pkg::gz_dec_group_t,
    parameter type             uop_t   = gz_pkg::gz_uop_t,
    parameter type             out_t   = gz_pkg::gz_dec_out_t,
    parameter type             kill_t  = gz_pkg::gz_kill_t
) (
    input  logic                clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                flush_i,
    input  kill_t               kill_i,
    input  gz_pkg::gz_ftq_idx_t ftq_head_i,
    input  logic                ftq_head_lap_i,
    input  group_t              dec_group_i,
    output logic                dec_group_ready_o,
    output out_t                dec_bundle_o,
    input  logic                dec_bundle_ready_i
);

  localparam int unsigned Lanes = Cfg.DecodeWidth;

  if (Lanes != gz_pkg::DecodeLanes) begin : g_bad_width
    $error("gz_dec: %0d decode lanes, the output has %0d", Lanes, gz_pkg::DecodeLanes);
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
  logic                [Lanes-1:0] lane_live;
  logic                [Lanes-1:0] lane_killed;
  logic                [Lanes-1:0] lane_kept;
  logic                            exception_dropped;
  logic                            exception_seen;
  gz_pkg::gz_ftq_idx_t             exception_idx;
  logic                            exception_killed;

  // A front-end kill of the block that holds the exception ends the halt.
  function automatic logic killed(input gz_pkg::gz_ftq_idx_t idx);
    return gz_pkg::gz_ftq_killed(idx, kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i);
  endfunction

  // A block that the head has passed is never killed.
  function automatic logic lap_killed(input gz_pkg::gz_ftq_idx_t idx, input logic lap);
    return gz_pkg::gz_ftq_killed_lap(idx, lap, kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i,
                                     ftq_head_lap_i);
  endfunction

  // The kill is checked on every lane beside the decoders, and the first
  // exception lane picks its result, which keeps the age compare off the
  // exception flag.
  always_comb begin
    logic seen;
    seen              = 1'b0;
    exception_idx     = '0;
    exception_killed  = 1'b0;
    exception_dropped = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      lane_live[i] = lane_valid[i] && !seen;
      if (lane_valid[i] && lane_uop[i].exc_valid && !seen) begin
        exception_idx     = lane_uop[i].pos.ftq_idx;
        exception_killed  = lap_killed(dec_group_i.inst[i].pos.ftq_idx, dec_group_i.inst[i].lap);
        exception_dropped = lane_killed[i];
      end
      seen = seen || (lane_valid[i] && lane_uop[i].exc_valid);
    end
    exception_seen = seen;
  end

  // The aligner hands on its group without the kill of this cycle. The lanes
  // that a kill covers are dropped here, as the aligner drops them from its
  // own register, and they reach only the valid bits. They are always the
  // younger end of the group.
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_killed[i] = lap_killed(dec_group_i.inst[i].pos.ftq_idx, dec_group_i.inst[i].lap);
    end
    lane_kept = lane_live & ~lane_killed;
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
      .live_i (lane_kept),
      .inst_i (lane_inst),
      .uop_i  (lane_uop),
      .valid_o(packed_valid),
      .uop_o  (packed_uop)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic                [Lanes-1:0] valid_q;
  logic                [Lanes-1:0] filled_q;
  uop_t                [Lanes-1:0] uop_q;
  logic                            take;
  logic                            halted_q;
  gz_pkg::gz_ftq_idx_t             halt_idx_q;

  // block ends of the input lanes, matched to the packed lanes after the register
  logic                [Lanes-1:0] end_q;
  gz_pkg::gz_ftq_idx_t [Lanes-1:0] end_idx_q;
  logic                [Lanes-1:0] lane_end;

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
      if (halted_q && killed(halt_idx_q)) halted_q <= 1'b0;
      if (take && exception_seen && !exception_killed) halted_q <= 1'b1;
      if (take && !halted_q) valid_q <= packed_valid;
      else if (dec_bundle_ready_i) valid_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && exception_seen && !exception_dropped) halt_idx_q <= exception_idx;
  end

  // payload, qualified by valid_q
  always_ff @(posedge clk_i) begin
    if (take && !halted_q) begin
      uop_q    <= packed_uop;
      filled_q <= packed_valid;
      for (int i = 0; i < Lanes; i++) begin
        end_q[i]     <= lane_live[i] && dec_group_i.block_end[i];
        end_idx_q[i] <= dec_group_i.inst[i].pos.ftq_idx;
      end
    end
  end

  // ===========================================================================
  // Exception clean-up
  // ===========================================================================

  // The lanes leave the decoded fields of an exception in place, so they are
  // cleared here, behind the register, and the operation is set. exc_tval
  // holds the fault address, and an illegal encoding takes its encoding
  // instead, while a fetch fault clears the encoding, whose fetch failed.
  // A lane that was written invalid holds the payload of a lane behind an
  // exception and is cleared whole, as if the compaction had left it empty.
  always_comb begin
    dec_bundle_o           = '0;
    dec_bundle_o.valid     = valid_q;
    dec_bundle_o.block_end = lane_end;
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
          if (uop_q[i].exc_cause == gz_pkg::CauseIllegal) begin
            dec_bundle_o.uop[i].exc_tval = gz_pkg::XLen'(uop_q[i].instr);
          end else begin
            dec_bundle_o.uop[i].instr = '0;
            dec_bundle_o.uop[i].rvc   = 1'b0;
            dec_bundle_o.uop[i].len   = '0;
          end
        end else begin
          dec_bundle_o.uop[i].exc_cause = '0;
          dec_bundle_o.uop[i].exc_tval  = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Block ends
  // ===========================================================================

  // A pair never spans a block end, so the packed lane that ends a block is
  // the last one of its FTQ entry in the group.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic last_of_block;
      logic ended;
      last_of_block = (lane == Lanes - 1) || !valid_q[(lane+1)%Lanes] ||
          (uop_q[(lane+1)%Lanes].pos.ftq_idx != uop_q[lane].pos.ftq_idx);
      ended = 1'b0;
      for (int source = 0; source < Lanes; source++) begin
        ended = ended || (end_q[source] && (end_idx_q[source] == uop_q[lane].pos.ftq_idx));
      end
      lane_end[lane] = valid_q[lane] && last_of_block && ended;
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
      group_valid != '0 && !dec_group_ready_o && !flush_i && !kill_i.valid |=>
      kill_i.valid || $stable(
      dec_group_i
  ))
  else $error("gz_dec: group changed while stalled");

  a_group_no_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (group_valid & (group_valid + 1'b1)) == '0)
  else $error("gz_dec: group lanes %b have gaps", group_valid);
`endif

endmodule
