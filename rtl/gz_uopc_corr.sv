// =============================================================================
// gz_uopc_corr.sv: micro-op cache decode correction builder
// =============================================================================

module gz_uopc_corr
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg        = gz_pkg::GzCfg,
    parameter type             dec_corr_t = gz_pkg::gz_dec_corr_t,
    parameter type             kill_t     = gz_pkg::gz_kill_t
) (
    input logic        clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic        flush_i,
    input kill_t       kill_i,
    input gz_ftq_idx_t ftq_head_i,

    // corrected micro-op of the block completing F2
    input logic                          take_i,
    input logic                          start_i,
    input gz_cuop_t                      cuop_i,
    input gz_vaddr_t                     base_i,
    input logic        [VaddrW-ImmW-1:0] high_up_i,
    input logic        [VaddrW-ImmW-1:0] high_down_i,
    input gz_ftq_idx_t                   ftq_idx_i,
    input logic                          taken_i,
    input logic                          ras_empty_i,

    output dec_corr_t corr_o
);

  localparam int unsigned JumpW = ImmW;

  if (Cfg.LineBytes != 64) begin : g_bad_cfg
    $error("gz_uopc_corr: built for 64-byte lines");
  end

  // ===========================================================================
  // Correction register
  // ===========================================================================

  // The corrected micro-op is kept with its block, and the next cycle builds
  // the correction from these flops alone, with short adds, so corr_o leaves
  // a register. The upper parts one above and one below the block come from
  // the F2 adds of the lane targets.
  logic                           start_q;
  gz_cuop_t                       cuop_q;
  gz_vaddr_t                      base_q;
  logic        [VaddrW-JumpW-1:0] high_up_q;
  logic        [VaddrW-JumpW-1:0] high_down_q;
  gz_ftq_idx_t                    ftq_idx_q;
  logic                           taken_q;
  logic                           ras_empty_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      cuop_q      <= cuop_i;
      base_q      <= base_i;
      high_up_q   <= high_up_i;
      high_down_q <= high_down_i;
      ftq_idx_q   <= ftq_idx_i;
      taken_q     <= taken_i;
      ras_empty_q <= ras_empty_i;
    end
  end

  // ===========================================================================
  // Correction fields
  // ===========================================================================

  gz_uop_t                      uop;
  logic      [       JumpW-1:0] pc_low;
  logic      [         JumpW:0] link_sum;
  logic      [         JumpW:0] low_sum;
  logic      [VaddrW-JumpW-1:0] high;
  gz_vaddr_t                    link;
  gz_vaddr_t                    target;
  logic                         empty_ret;
  logic                         falls;

  assign uop      = gz_uopc_expand(cuop_q, base_q, ftq_idx_q);
  assign pc_low   = {base_q[JumpW-1:6], cuop_q.offset, 1'b0};
  assign link_sum = {1'b0, pc_low} + (JumpW + 1)'(uop.len);
  assign link     = {link_sum[JumpW] ? high_up_q : base_q[VaddrW-1:JumpW], link_sum[JumpW-1:0]};
  assign low_sum  = {1'b0, pc_low} + {1'b0, cuop_q.imm};

  always_comb begin
    high = base_q[VaddrW-1:JumpW];
    if (low_sum[JumpW] && !cuop_q.imm[JumpW-1]) high = high_up_q;
    if (!low_sum[JumpW] && cuop_q.imm[JumpW-1]) high = high_down_q;
  end
  assign target    = {high, low_sum[JumpW-1:0]};

  // A return on an empty stack is corrected to its own PC with no stack
  // action, which gz_nextpc holds P0 on, as for the aligner's correction.
  assign empty_ret = ras_empty_q && gz_uopc_cfi(uop) == CfiRet;

  // In a block predicted not taken, any correction other than of a direct
  // jump or a return on an empty stack is of its end, which falls through
  // with no branch, as the aligner's does.
  assign falls     = !taken_q && uop.op != OpJal && !empty_ret;

  // The correction leaves one cycle after its micro-op is picked. A kill in
  // that cycle, such as that of an older aligner correction, drops it, since
  // the block is then off the fetched range.
  logic killed;

  assign killed = gz_ftq_killed(ftq_idx_q, kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      corr_o  <= '0;
    end else begin
      start_q <= start_i;
      corr_o  <= '0;
      if (start_q && !flush_i && !killed) begin
        corr_o.valid <= 1'b1;
        corr_o.pos <= uop.pos;
        corr_o.cfi <= falls ? CfiNone : gz_uopc_cfi(uop);
        corr_o.len <= (uop.len == LenW'(2)) ? CfiLen2 : (uop.len == LenW'(8)) ? CfiLen8 :
            (uop.len == LenW'(6)) ? CfiLen6 : CfiLen4;
        corr_o.ras_op <= (empty_ret || falls) ? RasNone : gz_uopc_ras(uop);
        corr_o.link <= link;
        corr_o.next_pc <= (uop.op == OpJal) ? target : empty_ret ? uop.pc : link;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> take_i)
  else $error("gz_uopc_corr: correction started without its micro-op");

  a_corr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_o.valid |=> !corr_o.valid)
  else $error("gz_uopc_corr: correction held");
`endif

endmodule
