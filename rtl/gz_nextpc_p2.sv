// =============================================================================
// gz_nextpc_p2.sv: P2 block from the BTB, TAGE and stack
// =============================================================================

module gz_nextpc_p2
  import gz_pkg::*;
  import gz_nextpc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter type             btb_rsp_t   = gz_pkg::gz_btb_rsp_t,
    parameter type             tage_rsp_t  = gz_pkg::gz_tage_rsp_t
) (
    // the block as P0 predicted it, with its stack checkpoint
    input fetch_req_t   block_i,
    // the privilege and top pointer of the checkpoint are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input gz_ras_ckpt_t ckpt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // start of the next line, formed at P0
    input gz_vaddr_t    line_next_i,

    input btb_rsp_t  btb_rsp_i,
    // the TAGE valid is implied by the BTB valid of the same request
    /* verilator lint_off UNUSEDSIGNAL */
    input tage_rsp_t tage_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      tage_ready_i,

    output fetch_req_t    block_o,
    output logic          differ_o,
    output logic          underflow_o,
    output logic          differ_underflow_o,
    output gz_hist_step_t step_o,
    output gz_hist_step_t kept_step_o,
    output gz_pred_meta_t pred_o,
    output gz_ras_op_e    ras_op_o,

    // a lost BTB way could hold a branch of the block
    output logic lost_o,

    // first return on an empty stack up to the end of the P0 block
    output logic          stop_o,
    output logic          stop_any_o,
    output fetch_req_t    stop_block_o,
    output gz_hist_step_t stop_step_o
);

  localparam int unsigned Hits = BtbHits;
  localparam int unsigned BankHalfs = LineHalfs / Cfg.BtbBanks;

  // ===========================================================================
  // Hits in the block
  // ===========================================================================

  gz_half_off_t                      start_offset;
  logic         [Hits-1:0]           hit;
  logic         [Hits-1:0]           cond;
  gz_half_off_t [Hits-1:0]           offset;

  // older[a][b]: hit b lies before hit a, with the index breaking a tie
  logic         [Hits-1:0][Hits-1:0] older;

  always_comb begin
    start_offset = block_i.start_pc[LineOffW-1:1];
    for (int slot = 0; slot < Hits; slot++) begin
      offset[slot] = btb_rsp_i.slot[slot].offset;
      hit[slot] = btb_rsp_i.valid && btb_rsp_i.slot[slot].valid &&
          btb_rsp_i.slot[slot].offset >= start_offset;
      cond[slot] = hit[slot] && btb_rsp_i.slot[slot].kind == CfiCond;
    end
    for (int a = 0; a < Hits; a++) begin
      for (int b = 0; b < Hits; b++) begin
        older[a][b] = (offset[b] < offset[a]) || (offset[b] == offset[a] && b < a);
      end
    end
  end

  // ===========================================================================
  // Conditional ranks and the block end
  // ===========================================================================

  // Only the first two conditionals get a TAGE direction, and the block ends
  // at the second one when neither is taken. A hit is the first end when no
  // older hit ends: no older non-conditional, no older conditional with slot
  // 0 taken, and no two older conditionals. This keeps each hit's test to
  // masked ORs of the older hits.
  logic [     Hits-1:0] first_cond;
  logic [     Hits-1:0] second_cond;
  logic [     Hits-1:0] first_end;
  logic [     Hits-1:0] cond_stop;
  logic [     Hits-1:0] in_block;

  // While TAGE sweeps its tables after reset, conditionals are predicted not
  // taken and every other kind of branch is predicted from the BTB.
  logic [CondSlots-1:0] taken;

  assign taken = tage_ready_i ? tage_rsp_i.taken : '0;

  always_comb begin
    for (int a = 0; a < Hits; a++) begin
      logic [Hits-1:0] older_cond;
      logic [Hits-1:0] older_other;
      logic            no_older_cond;
      logic            one_older_cond;
      logic            blocked;
      older_cond = cond & older[a];
      older_other = hit & ~cond & older[a];
      older_cond[a] = 1'b0;
      older_other[a] = 1'b0;
      no_older_cond = older_cond == '0;
      one_older_cond = gz_exactly_one_hit(older_cond);
      first_cond[a] = cond[a] && no_older_cond;
      second_cond[a] = cond[a] && one_older_cond;
      blocked = older_other != '0 || (taken[0] && !no_older_cond) ||
          (!no_older_cond && !one_older_cond);
      in_block[a] = !blocked;
      first_end[a] = hit[a] && !blocked &&
          (!cond[a] || (no_older_cond && taken[0]) ||
           (one_older_cond && taken[1]));
      // A second conditional in the last halfword does not end the block,
      // because a 32-bit one there takes its second half from the next
      // block.
      cond_stop[a] = second_cond[a] && !blocked && !taken[1] &&
          offset[a] != HalfOffW'(LineHalfs - 1);
    end
  end

  // ===========================================================================
  // Next PC and difference of each hit
  // ===========================================================================

  // Each hit's target and its compare with the P0 block are formed beside the
  // ranks, and the first end only selects among them. Every candidate target
  // is compared with the P0 next PC on its own and the hit's kind picks a
  // result, so no target select lies ahead of the wide compare.
  gz_vaddr_t  [Hits-1:0] hit_next;
  logic       [Hits-1:0] hit_differs;
  gz_vaddr_t  [Hits-1:0] stop_next;
  logic       [Hits-1:0] stop_differs;
  logic       [Hits-1:0] hit_ret;
  gz_ras_op_e [Hits-1:0] hit_op;
  logic                  ind_same;
  logic                  value_same;
  logic                  own_line_same;

  always_comb begin
    ind_same = btb_rsp_i.ind_target == block_i.next_pc;
    value_same = ckpt_i.value == block_i.next_pc;
    own_line_same = block_i.next_pc[VaddrW-1:LineOffW] == block_i.start_pc[VaddrW-1:LineOffW] &&
        !block_i.next_pc[0];
  end

  // An empty stack gives the return its own address as the target, which no
  // real return reaches, so the back end reports it and releases P0.
  always_comb begin
    for (int a = 0; a < Hits; a++) begin
      logic target_same;
      logic next_same;
      target_same = btb_rsp_i.slot[a].target == block_i.next_pc;
      hit_ret[a]  = btb_rsp_i.slot[a].kind == CfiRet;
      case (btb_rsp_i.slot[a].kind)
        CfiRet: begin
          hit_next[a] = (ckpt_i.count == '0) ? gz_pos_pc(block_i.start_pc, offset[a]) :
              ckpt_i.value;
          next_same = (ckpt_i.count == '0) ?
              own_line_same && block_i.next_pc[LineOffW-1:1] == offset[a] : value_same;
        end
        CfiInd, CfiIndCall: begin
          hit_next[a] = btb_rsp_i.ind_hit ? btb_rsp_i.ind_target : btb_rsp_i.slot[a].target;
          next_same   = btb_rsp_i.ind_hit ? ind_same : target_same;
        end
        default: begin
          hit_next[a] = btb_rsp_i.slot[a].target;
          next_same   = target_same;
        end
      endcase
      hit_op[a] = gz_ras_action(btb_rsp_i.slot[a].kind, 1'b1);
      // a call's length sets the link that P0 pushed
      hit_differs[a] = offset[a] != block_i.end_offset || !block_i.taken ||
          btb_rsp_i.slot[a].kind != block_i.cfi || !next_same ||
          (hit_op[a] == RasPush && btb_rsp_i.slot[a].len != block_i.len);

      stop_next[a] =
          gz_fall_through(block_i.start_pc, line_next_i, offset[a], btb_rsp_i.slot[a].len);
      stop_differs[a] = offset[a] != block_i.end_offset || block_i.taken ||
          block_i.cfi != CfiCond || block_i.next_pc != stop_next[a];
    end
  end

  // ===========================================================================
  // Final block
  // ===========================================================================

  // A taken end and a stop at the second conditional never meet in one
  // block, so both are one AND-OR over the hits and their results are ORed.
  logic                          any_end;
  logic                          any_stop;
  logic          [     Hits-1:0] block_end;
  gz_half_off_t                  end_offset;
  gz_cfi_e                       end_kind;
  gz_cfi_len_e                   end_len;
  gz_vaddr_t                     end_next;
  gz_ras_op_e                    end_op;
  gz_cond_slot_t [CondSlots-1:0] slot;

  always_comb begin
    any_end    = |first_end;
    any_stop   = |cond_stop;
    block_end  = first_end | cond_stop;
    end_offset = '0;
    end_kind   = CfiNone;
    end_len    = CfiLen2;
    end_next   = '0;
    end_op     = RasNone;
    slot       = '0;
    for (int a = 0; a < Hits; a++) begin
      if (block_end[a]) begin
        end_offset = end_offset | offset[a];
        end_kind   = gz_cfi_e'(end_kind | btb_rsp_i.slot[a].kind);
        end_len    = gz_cfi_len_e'(end_len | btb_rsp_i.slot[a].len);
      end
      if (first_end[a]) begin
        end_next = end_next | hit_next[a];
        end_op   = gz_ras_op_e'(end_op | hit_op[a]);
      end
      if (cond_stop[a]) end_next = end_next | stop_next[a];
      // conditionals after the end are not in the block
      if (first_cond[a] && in_block[a]) begin
        slot[0] = '{valid: 1'b1, offset: offset[a], taken: taken[0]};
      end
      if (second_cond[a] && in_block[a]) begin
        slot[1] = '{valid: 1'b1, offset: offset[a], taken: taken[1]};
      end
    end

    underflow_o = |(first_end & hit_ret) && ckpt_i.count == '0;

    // the length of a block without an end is not used
    block_o     = block_i;
    block_o.len = end_len;
    if (any_end || any_stop) begin
      block_o.next_pc    = end_next;
      block_o.end_offset = end_offset;
      block_o.taken      = any_end;
      block_o.cfi        = end_kind;
      block_o.crosses    = any_end && end_offset == HalfOffW'(LineHalfs - 1);
      differ_o           = |((first_end & hit_differs) | (cond_stop & stop_differs));
    end else begin
      block_o.next_pc = line_next_i;
      block_o.end_offset = HalfOffW'(LineHalfs - 1);
      block_o.taken = 1'b0;
      block_o.cfi = CfiNone;
      block_o.crosses = 1'b0;
      differ_o = block_i.taken || block_i.end_offset != HalfOffW'(LineHalfs - 1) ||
          block_i.cfi != CfiNone || block_i.next_pc != line_next_i;
    end

    ras_op_o = end_op;
  end

  // ===========================================================================
  // Lost ways
  // ===========================================================================

  // The BTB reports the ways that a training access took from this lookup in
  // bits 15:8 of its metadata. Such a way may hold a branch of the block, so
  // the answer says nothing about the block and P2 must not override P0.
  // Only a bank that reaches the start offset counts.
  logic [Hits-1:0] lost;
  logic [Hits-1:0] reach;

  always_comb begin
    lost = btb_rsp_i.meta[Hits+:Hits];
    for (int index = 0; index < Hits; index++) begin
      reach[index] = HalfOffW'((index / Cfg.BtbWays + 1) * BankHalfs - 1) >= start_offset;
    end
    lost_o = btb_rsp_i.valid && |(lost & reach);
  end

  // ===========================================================================
  // History step and FTQ record
  // ===========================================================================

  // conditionals up to the end of the P0 block, compared beside the ranks
  logic [Hits-1:0] kept_hit;

  always_comb begin
    for (int a = 0; a < Hits; a++) kept_hit[a] = offset[a] <= block_i.end_offset;
  end

  // A difference at a return on an empty stack inside the block as P0 sent
  // it, from flags formed beside the ranks, so the override of a kept block
  // costs one select after the end.
  logic [Hits-1:0] ret_kept_empty;

  always_comb begin
    for (int a = 0; a < Hits; a++) begin
      ret_kept_empty[a] = hit_ret[a] && kept_hit[a] && ckpt_i.count == '0;
    end
    differ_underflow_o = |(first_end & hit_differs & ret_kept_empty);
  end

  // ===========================================================================
  // Stop at a return on an empty stack
  // ===========================================================================

  // Fetch follows the P0 block whenever P2 does not replace it, so the first
  // return on an empty stack up to the P0 end stops the block there, whatever
  // P2 predicts for the branches before it. Its block is the P0 block cut
  // after the return, with the conditionals before it not taken.
  logic         [Hits-1:0] stop_hit;
  logic         [Hits-1:0] first_stop;
  logic         [Hits-1:0] before_stop;
  gz_half_off_t            stop_offset;
  gz_cfi_len_e             stop_len;
  logic                    stop_same;

  always_comb begin
    for (int a = 0; a < Hits; a++) stop_hit[a] = hit[a] && ret_kept_empty[a];
    for (int a = 0; a < Hits; a++) first_stop[a] = stop_hit[a] && !(|(stop_hit & older[a]));

    stop_offset = '0;
    stop_len    = CfiLen2;
    before_stop = '0;
    for (int a = 0; a < Hits; a++) begin
      if (first_stop[a]) begin
        stop_offset = stop_offset | offset[a];
        stop_len    = gz_cfi_len_e'(stop_len | btb_rsp_i.slot[a].len);
        before_stop = before_stop | older[a];
      end
    end

    // P0 ended at the same return on the same empty stack and holds already
    stop_same = block_i.taken && block_i.cfi == CfiRet && block_i.end_offset == stop_offset;
    stop_any_o = |stop_hit;
    stop_o = stop_any_o && !stop_same;

    stop_block_o = block_i;
    stop_block_o.end_offset = stop_offset;
    stop_block_o.taken = 1'b1;
    stop_block_o.cfi = CfiRet;
    stop_block_o.len = stop_len;
    stop_block_o.crosses = stop_offset == HalfOffW'(LineHalfs - 1);
    stop_block_o.next_pc = gz_pos_pc(block_i.start_pc, stop_offset);

    stop_step_o.cond_count = 2'(|(first_cond & before_stop)) + 2'(|(second_cond & before_stop));
    stop_step_o.last_taken = 1'b0;
    stop_step_o.taken = 1'b1;
    stop_step_o.target = stop_block_o.next_pc;
  end

  always_comb begin
    step_o.cond_count      = 2'(slot[0].valid) + 2'(slot[1].valid);
    step_o.last_taken      = slot[1].valid ? slot[1].taken : (slot[0].valid && slot[0].taken);
    step_o.taken           = block_o.taken;
    step_o.target          = block_o.next_pc;

    // the step of the block as P0 sent it, for a difference that is not acted on
    kept_step_o.cond_count = 2'(|(first_cond & kept_hit)) + 2'(|(second_cond & kept_hit));
    kept_step_o.last_taken = block_i.taken && block_i.cfi == CfiCond;
    kept_step_o.taken      = block_i.taken;
    kept_step_o.target     = block_i.next_pc;

    pred_o                 = '0;
    pred_o.cond            = slot;
    pred_o.tage            = tage_rsp_i.meta;
    pred_o.btb             = btb_rsp_i.meta;
    pred_o.ind             = btb_rsp_i.ind_meta;
    pred_o.hist            = tage_rsp_i.hist;
    pred_o.end_hit         = any_end;
    pred_o.end_kind        = end_kind;
    pred_o.end_offset      = end_offset;
    pred_o.ind_hit         = btb_rsp_i.ind_hit;
    pred_o.ras_underflow   = underflow_o;
  end

endmodule
