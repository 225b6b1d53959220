// =============================================================================
// gz_nextpc_stage.sv: prediction stages P1 to P3 and histories
// =============================================================================

module gz_nextpc_stage
  import gz_pkg::*;
  import gz_nextpc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg           = gz_pkg::GzCfg,
    parameter type             fetch_req_t   = gz_pkg::gz_fetch_req_t,
    parameter type             btb_rsp_t     = gz_pkg::gz_btb_rsp_t,
    parameter type             tage_rsp_t    = gz_pkg::gz_tage_rsp_t,
    parameter type             hist_update_t = gz_pkg::gz_hist_update_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // P0 block
    input logic         alloc_i,
    input fetch_req_t   p0_block_i,
    input gz_ras_ckpt_t p0_ckpt_i,
    input gz_vaddr_t    p0_line_next_i,
    input logic         p0_keepable_i,
    input logic         p0_fetched_i,

    // fetch handshake
    input logic        take_i,
    input gz_ftq_idx_t take_idx_i,

    // BTB and TAGE
    input btb_rsp_t  btb_rsp_i,
    input tage_rsp_t tage_rsp_i,
    input logic      tage_ready_i,

    // restart
    input logic running_i,
    input logic win_valid_i,
    input logic corr_accept_i,
    input logic restart_i,
    input logic restart_back_i,
    input logic override_i,
    input logic cut_i,

    // P2 and P3 blocks
    output fetch_req_t    p2_block_o,
    output logic          p3_act_o,
    output logic          p3_cut_o,
    output logic          p3_keep_o,
    output logic          p3_valid_o,
    output fetch_req_t    p3_block_o,
    output gz_ras_ckpt_t  p3_ckpt_o,
    output logic          p3_differ_o,
    output logic          p3_underflow_o,
    output gz_pred_meta_t p3_pred_o,
    output gz_ras_op_e    p3_ras_op_o,

    // history step of a back-end restart or correction
    input logic          redirect_valid_i,
    input logic          redirect_first_i,
    input logic          redirect_trap_i,
    input logic          redirect_mistaint_i,
    input gz_cfi_e       redirect_cfi_i,
    input gz_half_off_t  restart_offset_i,
    input logic          restart_survive_i,
    input logic          restart_taken_i,
    input gz_vaddr_t     back_pc_i,
    // the restart reads the histories and slots of its entry
    /* verilator lint_off UNUSEDSIGNAL */
    input gz_pred_meta_t restart_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output hist_update_t hist_update_o
);

  // ===========================================================================
  // Prediction stages
  // ===========================================================================

  // One register a stage from P0 to the override cycle (P3). A stage holds
  // the block as P0 sent it to fetch, the stack checkpoint taken before it
  // and the start of the next line, which P0 has formed already and P2 needs
  // late in its cycle.
  typedef struct packed {
    fetch_req_t   block;
    gz_ras_ckpt_t ckpt;
    gz_vaddr_t    line_next;
    logic         keepable;
    logic         fetched;
  } stage_t;

  typedef struct packed {
    fetch_req_t    block;
    gz_ras_ckpt_t  ckpt;
    logic          differ;
    logic          underflow;
    gz_hist_step_t step;
    gz_hist_step_t kept_step;
    gz_pred_meta_t pred;
    gz_ras_op_e    ras_op;
  } p3_t;

  logic          p1_valid_q;
  logic          p2_valid_q;
  logic          p3_valid_q;
  stage_t        p1_q;
  stage_t        p2_q;
  p3_t           p3_q;
  p3_t           p2_result;
  logic          p2_differ_underflow;

  gz_pred_meta_t p2_pred;
  gz_pred_meta_t p2_stop_pred;
  logic          p2_lost;
  logic          p2_stop;
  logic          p2_stop_any;
  fetch_req_t    p2_stop_block;
  gz_hist_step_t p2_stop_step;

  gz_nextpc_p2 #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .btb_rsp_t  (btb_rsp_t),
      .tage_rsp_t (tage_rsp_t)
  ) u_p2 (
      .block_i           (p2_q.block),
      .ckpt_i            (p2_q.ckpt),
      .line_next_i       (p2_q.line_next),
      .btb_rsp_i         (btb_rsp_i),
      .tage_rsp_i        (tage_rsp_i),
      .tage_ready_i      (tage_ready_i),
      .block_o           (p2_result.block),
      .differ_o          (p2_result.differ),
      .underflow_o       (p2_result.underflow),
      .differ_underflow_o(p2_differ_underflow),
      .step_o            (p2_result.step),
      .kept_step_o       (p2_result.kept_step),
      .pred_o            (p2_pred),
      .ras_op_o          (p2_result.ras_op),
      .lost_o            (p2_lost),
      .stop_o            (p2_stop),
      .stop_any_o        (p2_stop_any),
      .stop_block_o      (p2_stop_block),
      .stop_step_o       (p2_stop_step)
  );

  assign p2_result.ckpt = p2_q.ckpt;

  always_comb begin
    p2_result.pred             = p2_pred;
    p2_stop_pred               = p2_pred;
    p2_stop_pred.end_hit       = 1'b1;
    p2_stop_pred.end_kind      = CfiRet;
    p2_stop_pred.end_offset    = p2_stop_block.end_offset;
    p2_stop_pred.ras_underflow = 1'b1;
  end

  // ===========================================================================
  // Override and cut
  // ===========================================================================

  // P2 replaces the P0 block when the two differ, except in three cases where
  // the P0 prediction stands: the first block after a back-end redirect that
  // the micro-BTB predicted (or any block after a mispredicted resolution)
  // once fetch has taken it, because its refetch would add three cycles to
  // the mispredict latency, a BTB answer with a lost way, which says nothing
  // about the block, and a P0 block that ends at a return on an empty stack,
  // which must stop fetch whatever P2 predicts.
  //
  // A return on an empty stack inside the block that fetch follows cuts the
  // block after the return without a refetch. When a 4-byte return sits in
  // the last halfword of a block that did not fetch its own crossing window,
  // its second half comes from the next entry, which the cut keeps. Without
  // that entry, or when nothing takes the cut, the block is overridden and
  // refetched instead, with its crossing window. A return there that the BTB
  // gives a length of 2 is overridden as well. Its halfword 0 would start an
  // instruction that a later kill lets through once the receivers drop the
  // cut, and the length may be stale, in which case the crossing window
  // completes the return.
  logic p2_fetched;
  logic p3_kept;
  logic p0_stop;
  logic replace;
  logic stop_sel;
  logic stop_fill;
  logic stop_last;
  logic tail_open;
  logic tail_next;
  logic keep_next;
  logic act_ok;

  always_comb begin
    p2_fetched = p2_q.fetched || (take_i && take_idx_i == p2_q.block.ftq_idx);
    p3_kept    = p2_q.keepable && p2_fetched;
    p0_stop    = p2_q.block.taken && p2_q.block.cfi == CfiRet && p2_q.ckpt.count == '0;
    act_ok     = p2_valid_q && !restart_i;
    replace    = p2_result.differ && !p3_kept && !p2_lost && !p0_stop;
    stop_sel   = p2_stop && (!replace || p2_differ_underflow);
    stop_fill  = p2_stop_any && (p3_kept || p2_lost || p0_stop);
    stop_last  = p2_stop_block.end_offset == HalfOffW'(LineHalfs - 1);
    tail_open  = stop_last && !p2_q.block.crosses;
    tail_next  = tail_open && p2_stop_block.len != CfiLen2;
    keep_next  = tail_next && !p2_q.block.taken && (p1_valid_q || alloc_i);

    p3_act_o   = act_ok && (stop_sel || replace);
    p3_cut_o   = act_ok && stop_sel && !(tail_open && !keep_next);
    p3_keep_o  = keep_next;
  end

  // The P3 register takes the stop block when the P0 block stands, which is
  // the P0 block itself when P0 ended at the same return. When P2 replaces
  // the P0 block, the P2 block ends earlier than the stop, which makes the
  // two differ, or it ends at the return and equals the stop block. The
  // select so stays off the P2 compare.
  p3_t p3_next;

  always_comb begin
    p3_next = p2_result;
    if (stop_fill) begin
      p3_next.block     = p2_stop_block;
      p3_next.underflow = 1'b1;
      p3_next.step      = p2_stop_step;
      p3_next.pred      = p2_stop_pred;
      p3_next.ras_op    = RasPop;
    end
  end

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= alloc_i;
      p2_valid_q <= p1_valid_q && !restart_i;
      p3_valid_q <= p2_valid_q && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      p1_q <= '{
          block: p0_block_i,
          ckpt: p0_ckpt_i,
          line_next: p0_line_next_i,
          keepable: p0_keepable_i,
          fetched: p0_fetched_i
      };
    end
    p2_q             <= p1_q;
    p2_q.fetched     <= p1_q.fetched || (take_i && take_idx_i == p1_q.block.ftq_idx);
    p3_q             <= p3_next;
    // the step target is the block's next PC, kept once in the block field
    p3_q.step.target <= '0;
  end

  assign p2_block_o     = p2_q.block;
  assign p3_valid_o     = p3_valid_q;
  assign p3_block_o     = p3_q.block;
  assign p3_ckpt_o      = p3_q.ckpt;
  assign p3_differ_o    = p3_q.differ;
  assign p3_underflow_o = p3_q.underflow;
  assign p3_pred_o      = p3_q.pred;
  assign p3_ras_op_o    = p3_q.ras_op;

  // ===========================================================================
  // Histories
  // ===========================================================================

  // A redirect or correction restores the checkpoint of its entry and adds
  // the conditionals of the entry up to the position. The override restores
  // its own block. Otherwise the block leaving P2 in the last cycle updates
  // the histories, unless a restart kills it now.
  gz_hist_step_t restart_step;
  logic          hist_back_q;
  logic          hist_back_sel_q;
  logic          hist_override_q;
  logic          hist_override_sel_q;

  // A back-end redirect other than the first trap, or a correction, acts.
  // The valid and restore flags and the history and step selects each have
  // a copy of the flags, because one copy loaded with every select bit of
  // the history update made the slowest path into the indirect index.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_back_q         <= 1'b0;
      hist_back_sel_q     <= 1'b0;
      hist_override_q     <= 1'b0;
      hist_override_sel_q <= 1'b0;
    end else begin
      hist_back_q         <= (win_valid_i && running_i) || corr_accept_i;
      hist_back_sel_q     <= (win_valid_i && running_i) || corr_accept_i;
      hist_override_q     <= p3_act_o && !win_valid_i && !corr_accept_i;
      hist_override_sel_q <= p3_act_o && !win_valid_i && !corr_accept_i;
    end
  end

  always_comb begin
    logic [1:0] slots_before;
    logic       lane_cond;
    logic       slot_at;
    logic       slot_taken;
    slots_before = '0;
    slot_at      = 1'b0;
    slot_taken   = 1'b0;
    for (int index = 0; index < CondSlots; index++) begin
      if (restart_pred_i.cond[index].valid) begin
        if (restart_pred_i.cond[index].offset < restart_offset_i)
          slots_before = slots_before + 1'b1;
        if (restart_pred_i.cond[index].offset == restart_offset_i) begin
          slot_at    = 1'b1;
          slot_taken = restart_pred_i.cond[index].taken;
        end
      end
    end
    lane_cond = redirect_valid_i && !redirect_trap_i && !redirect_mistaint_i &&
        redirect_cfi_i == CfiCond;
    // a surviving trap at a conditional keeps its predicted direction
    slot_at = slot_at && redirect_valid_i && redirect_trap_i && restart_survive_i;

    restart_step.cond_count = (slots_before + 2'(lane_cond || slot_at) > 2'd2) ? 2'd2 :
                              slots_before + 2'(lane_cond || slot_at);
    restart_step.last_taken = lane_cond ? restart_taken_i : (slot_at && slot_taken);
    restart_step.taken = restart_taken_i;
    // only a back-end restart or a correction sends this step
    restart_step.target = back_pc_i;

    // Only the restart's own select and the FTQ read lie ahead of the
    // histories, because the indirect predictor hashes them in this cycle.
    // The history and step are not gated by the valid flag, which the
    // receiver applies.
    hist_update_o = '0;
    hist_update_o.valid = hist_back_q || hist_override_q || (p3_valid_q && !restart_i);
    hist_update_o.restore = hist_back_q || hist_override_q;
    hist_update_o.hist = hist_back_sel_q ? restart_pred_i.hist : p3_q.pred.hist;
    if (hist_back_sel_q) begin
      hist_update_o.step = restart_step;
    end else if (hist_override_sel_q || !p3_q.differ) begin
      hist_update_o.step        = p3_q.step;
      hist_update_o.step.target = p3_q.block.next_pc;
    end else begin
      hist_update_o.step = p3_q.kept_step;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hist_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hist_back_q == (restart_back_i && !(redirect_valid_i && redirect_first_i)) &&
                   hist_override_q == (override_i || cut_i) && hist_back_sel_q == hist_back_q &&
                   hist_override_sel_q == hist_override_q)
  else $error("gz_nextpc: registered history select disagrees with the restart");

  a_override_after_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) override_i || cut_i |-> $past(p2_valid_q))
  else $error("gz_nextpc: override or cut without a block in P2");

  a_override_names_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   override_i || cut_i |-> !p2_valid_q || p2_q.block.ftq_idx != p3_q.block.ftq_idx)
  else $error("gz_nextpc: two prediction stages hold one entry");
`endif

endmodule
