// =============================================================================
// gz_nextpc_p0.sv: P0 next-PC select and micro-BTB
// =============================================================================

module gz_nextpc_p0
  import gz_pkg::*;
  import gz_nextpc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             fetch_req_t = gz_pkg::gz_fetch_req_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // restart select
    input logic       redirect_valid_i,
    input logic       redirect_trap_i,
    input logic       redirect_mistaint_i,
    input logic       restart_i,
    input logic       restart_back_i,
    input logic       restart_lookup_i,
    input logic       back_lookup_i,
    input logic       back_pc_sel_i,
    input logic       override_pc_sel_i,
    input gz_vaddr_t  back_pc_i,
    input gz_priv_e   restart_priv_i,
    input logic       mode_i,
    input gz_vaddr_t  override_pc_i,
    input logic       p3_stall_i,
    input logic       lpad_stall_i,
    input gz_domain_t domain_i,
    input logic       tage_ready_i,

    // FTQ
    input gz_ftq_idx_t tail_i,
    input logic        tail_lap_i,
    input logic        full_i,

    // micro-BTB flush and training write
    input logic          ubtb_flush_i,
    input logic          ubtb_write_i,
    input gz_vaddr_t     ubtb_write_pc_i,
    input gz_priv_e      ubtb_write_priv_i,
    input gz_domain_t    ubtb_write_domain_i,
    input gz_ubtb_data_t ubtb_write_data_i,

    // return stack top
    input logic      [  RasPtrW-1:0] ras_top_i,
    input logic      [RasCountW-1:0] ras_count_i,
    input gz_vaddr_t                 ras_value_i,
    input logic      [RasEpochW-1:0] ras_epoch_i,

    // P0 block
    output logic         running_o,
    output gz_priv_e     priv_o,
    output gz_domain_t   domain_o,
    output logic         alloc_o,
    output gz_vaddr_t    pc_o,
    output gz_priv_e     p0_priv_o,
    output logic         keepable_o,
    output gz_vaddr_t    line_next_o,
    output fetch_req_t   block_o,
    output gz_p0_meta_t  meta_o,
    output gz_ras_ckpt_t ckpt_o,
    output gz_ras_op_e   ras_op_o,
    output gz_vaddr_t    link_o
);

  // ===========================================================================
  // Pending restart flags
  // ===========================================================================

  // After a restart that found the FTQ full, or while P0 is held, the new
  // block waits here with its flags until it can be allocated.
  logic       run_q;
  gz_priv_e   priv_q;
  gz_vaddr_t  pc_q;
  logic       redirect_pending_q;
  logic       ras_stall_q;
  logic       first_pending_q;
  logic       resolved_pending_q;
  gz_domain_t domain_q;
  logic       tage_ready_q;

  gz_vaddr_t  p0_pc;
  gz_priv_e   p0_priv;
  logic       p0_redirect;
  logic       p0_first;
  logic       p0_resolved;
  logic       p0_run;
  gz_vaddr_t  p0_line_next;

  always_comb begin
    if (back_pc_sel_i) p0_pc = back_pc_i;
    else if (override_pc_sel_i) p0_pc = override_pc_i;
    else p0_pc = pc_q;
    p0_priv      = restart_lookup_i ? restart_priv_i : priv_q;
    p0_redirect  = restart_back_i || redirect_pending_q;
    p0_first     = redirect_valid_i || (first_pending_q && !restart_i);
    p0_run       = run_q || redirect_valid_i;
    p0_line_next = gz_line_next(p0_pc);

    // first block after a mispredicted resolution
    if (redirect_valid_i) p0_resolved = !(redirect_trap_i || redirect_mistaint_i);
    else p0_resolved = resolved_pending_q && !restart_i;
  end

  // ===========================================================================
  // Micro-BTB and block end
  // ===========================================================================

  logic          ubtb_hit;
  gz_ubtb_data_t ubtb_data;
  logic          ubtb_use;
  logic          underflow;
  logic          hold;
  logic          alloc;
  fetch_req_t    block;

  gz_ubtb #(
      .Cfg   (Cfg),
      .data_t(gz_ubtb_data_t)
  ) u_ubtb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ubtb_flush_i),
      .lookup_pc_i    (pc_q),
      .restart_pc_i   (back_pc_i),
      .override_pc_i  (override_pc_i),
      .lookup_priv_i  (priv_q),
      .restart_priv_i (restart_priv_i),
      .restart_i      (restart_lookup_i),
      .restart_back_i (back_lookup_i),
      .lookup_domain_i(domain_q),
      .hit_o          (ubtb_hit),
      .data_o         (ubtb_data),
      .write_i        (ubtb_write_i),
      .write_pc_i     (ubtb_write_pc_i),
      .write_priv_i   (ubtb_write_priv_i),
      .write_domain_i (ubtb_write_domain_i),
      .write_data_i   (ubtb_write_data_i)
  );

  // One select follows the entry compare: the entry's next PC, the stack top,
  // the line end, or for a return on an empty stack its own address, which
  // ends the block at itself and holds P0 until a restart.
  always_comb begin
    ubtb_use = ubtb_hit && tage_ready_q;
    underflow = ubtb_use && ubtb_data.cfi == CfiRet && ubtb_data.taken && ras_count_i == '0;
    link_o = {
      ubtb_data.link_next ? p0_line_next[VaddrW-1:LineOffW] : p0_pc[VaddrW-1:LineOffW],
      ubtb_data.link_low
    };
    ras_op_o = ubtb_use ? gz_ras_action(ubtb_data.cfi, ubtb_data.taken) : RasNone;
    if (underflow) ras_op_o = RasNone;

    block           = '0;
    block.valid     = 1'b1;
    block.ftq_idx   = tail_i;
    block.lap       = tail_lap_i;
    block.start_pc  = p0_pc;
    block.priv      = p0_priv;
    block.redirect  = p0_redirect;
    block.uopc_mode = mode_i;
    block.ras_empty = ras_count_i == '0;
    if (ubtb_use) begin
      block.end_offset = ubtb_data.end_offset;
      block.taken      = ubtb_data.taken;
      block.cfi        = ubtb_data.cfi;
      block.len        = ubtb_data.len;
      block.crosses    = ubtb_data.crosses;
      if (ubtb_data.cfi == CfiRet && ubtb_data.taken) block.next_pc = ras_value_i;
      else block.next_pc = ubtb_data.next_pc;
    end else begin
      block.end_offset = HalfOffW'(LineHalfs - 1);
      block.taken      = 1'b0;
      block.cfi        = CfiNone;
      block.crosses    = 1'b0;
      block.next_pc    = p0_line_next;
    end
    // the stack count comes late from gz_ras, so the empty test selects last
    if (underflow) block.next_pc = gz_pos_pc(p0_pc, ubtb_data.end_offset);

    ckpt_o = '{
        priv: p0_priv,
        top: ras_top_i,
        count: ras_count_i,
        value: ras_value_i,
        epoch: ras_epoch_i
    };

    meta_o = '0;
    meta_o.ras = ckpt_o;
    meta_o.domain = domain_q;
    meta_o.ubtb_hit = ubtb_use;
    meta_o.ras_underflow = underflow;

    // An override or cut at a return on an empty stack holds P0 from its own
    // cycle.
    hold = lpad_stall_i || (ras_stall_q && !restart_i) || p3_stall_i;
    alloc = p0_run && !full_i && !hold;
  end

  // ===========================================================================
  // State
  // ===========================================================================

  // The domain is taken one cycle late, which is before the first prediction
  // in a new domain, because that comes from the refetch that follows the
  // domain write on the trap port. The end of the TAGE sweep is also taken
  // one cycle late, which only delays the first micro-BTB use.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      domain_q     <= '0;
      tage_ready_q <= 1'b0;
    end else begin
      domain_q     <= domain_i;
      tage_ready_q <= tage_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q              <= 1'b0;
      priv_q             <= PrivM;
      redirect_pending_q <= 1'b0;
      ras_stall_q        <= 1'b0;
      first_pending_q    <= 1'b0;
      resolved_pending_q <= 1'b0;
    end else begin
      if (redirect_valid_i) run_q <= 1'b1;
      priv_q             <= p0_priv;
      redirect_pending_q <= p0_redirect && !alloc;
      first_pending_q    <= p0_first && !alloc;
      resolved_pending_q <= p0_resolved && !alloc;
      if (p3_stall_i || (alloc && underflow)) ras_stall_q <= 1'b1;
      else if (restart_i) ras_stall_q <= 1'b0;
    end
  end

  // An underflowed return leaves pc_q unused until the restart that ends the
  // hold.
  always_ff @(posedge clk_i) begin
    pc_q <= alloc ? block.next_pc : p0_pc;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    running_o   = run_q;
    priv_o      = priv_q;
    domain_o    = domain_q;
    alloc_o     = alloc;
    pc_o        = p0_pc;
    p0_priv_o   = p0_priv;
    keepable_o  = p0_first && (ubtb_use || p0_resolved);
    line_next_o = p0_line_next;
    block_o     = block;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_link_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ubtb_use |->
                   {ubtb_data.link_next, ubtb_data.link_low} == gz_fall_through_sum(
      ubtb_data.end_offset, ubtb_data.len
  ))
  else $error("gz_nextpc_p0: micro-BTB link offset disagrees with its block end");

  a_stack_hold_until_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_stall_q && !restart_i |-> !alloc)
  else $error("gz_nextpc_p0: P0 allocated while held by an empty return stack");

  a_lpad_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lpad_stall_i |-> !alloc)
  else $error("gz_nextpc_p0: P0 allocated during a landing-pad hold");

  a_alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !full_i && p0_run)
  else $error("gz_nextpc_p0: P0 allocated into a full FTQ or before the first trap");

  a_underflow_no_stack_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   underflow |-> ras_op_o == RasNone && ubtb_use)
  else $error("gz_nextpc_p0: a return on an empty stack acted on the stack");

  a_pc_select_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   back_pc_sel_i || override_pc_sel_i |-> restart_lookup_i)
  else $error("gz_nextpc_p0: restart PC selected without a restart lookup");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({alloc, run_q, p0_first}))
  else $error("gz_nextpc_p0: control output unknown");
`endif

endmodule
