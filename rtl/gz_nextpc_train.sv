// =============================================================================
// gz_nextpc_train.sv: commit-time training sequencer
// =============================================================================

module gz_nextpc_train
  import gz_pkg::*;
  import gz_nextpc_pkg::*;
#(
    // the configuration is taken for the house interface only
    /* verilator lint_off UNUSEDPARAM */
    parameter gz_pkg::gz_cfg_t Cfg          = gz_pkg::GzCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type             fetch_req_t  = gz_pkg::gz_fetch_req_t,
    parameter type             btb_train_t  = gz_pkg::gz_btb_train_t,
    parameter type             ind_train_t  = gz_pkg::gz_ind_train_t,
    parameter type             tage_train_t = gz_pkg::gz_tage_train_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // FTQ head, of which the fetch flags and stack checkpoint are not used
    input  logic                        pending_i,
    output logic                        ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fetch_req_t                  block_i,
    input  gz_p0_meta_t                 meta_i,
    input  gz_pred_meta_t               pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gz_end_src_e                 src_i,
    input  logic                        cut_i,
    input  gz_domain_t                  domain_i,
    input  logic                        flush_i,
    input  logic          [Records-1:0] record_used_i,
    input  gz_record_t    [Records-1:0] records_i,

    // predictors
    output btb_train_t  btb_train_o,
    input  logic        btb_train_ready_i,
    output ind_train_t  ind_train_o,
    input  logic        ind_train_ready_i,
    output tage_train_t tage_train_o,
    input  logic        tage_train_ready_i,

    // micro-BTB
    output logic          ubtb_write_o,
    output gz_vaddr_t     ubtb_pc_o,
    output gz_priv_e      ubtb_priv_o,
    output gz_domain_t    ubtb_domain_o,
    output gz_ubtb_data_t ubtb_data_o
);

  // ===========================================================================
  // Outcome at the block end
  // ===========================================================================

  logic                       end_record;
  logic                       ind_record;
  // only the kind, direction and target of these records are used
  /* verilator lint_off UNUSEDSIGNAL */
  gz_record_t                 last;
  gz_record_t                 ind;
  /* verilator lint_on UNUSEDSIGNAL */
  gz_vaddr_t                  line_next;
  gz_vaddr_t                  end_pc;

  // A block cut by a redirect can still hold the records of wrong-path
  // branches behind its end, which train nothing. When the redirect did not
  // survive, the instruction at the end offset was removed as well, so its
  // record trains nothing either, whatever it resolved before the cut.
  logic       [  Records-1:0] record_kept;
  logic       [CondSlots-1:0] slot_kept;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      record_kept[index] = record_used_i[index] &&
          (records_i[index].offset < block_i.end_offset ||
           (records_i[index].offset == block_i.end_offset && !cut_i));
    end
    for (int index = 0; index < CondSlots; index++) begin
      slot_kept[index] = pred_i.cond[index].valid &&
          (pred_i.cond[index].offset < block_i.end_offset ||
           (pred_i.cond[index].offset == block_i.end_offset && !cut_i));
    end
  end

  always_comb begin
    end_record = 1'b0;
    last       = '0;
    ind_record = 1'b0;
    ind        = '0;
    for (int index = 0; index < Records; index++) begin
      if (record_kept[index] && records_i[index].offset == block_i.end_offset &&
          records_i[index].mispredict) begin
        end_record = 1'b1;
        last       = records_i[index];
      end
    end
    for (int index = Records - 1; index >= 0; index--) begin
      if (record_kept[index] && records_i[index].kind inside {CfiInd, CfiIndCall}) begin
        ind_record = 1'b1;
        ind        = records_i[index];
      end
    end
    line_next = gz_line_next(block_i.start_pc);
    end_pc    = gz_pos_pc(block_i.start_pc, block_i.end_offset);
  end

  // Fused call position
  // The back end reports a fused auipc and jalr at its auipc, but its block is
  // predicted to end at the jalr, two halfwords on, with the jalr's own length.
  // Decode and the micro-op cache check the block end there, and a pair whose
  // jalr lies in the next line is never fused.
  function automatic logic fused_len(input gz_cfi_len_e len);
    return len inside {CfiLen6, CfiLen8};
  endfunction

  function automatic gz_cfi_len_e jalr_len(input gz_cfi_len_e len);
    case (len)
      CfiLen6: return CfiLen2;
      CfiLen8: return CfiLen4;
      default: return len;
    endcase
  endfunction

  logic         end_room;
  gz_half_off_t jalr_offset;

  assign end_room    = block_i.end_offset < HalfOffW'(LineHalfs - 2);
  assign jalr_offset = block_i.end_offset + HalfOffW'(2);

  // ===========================================================================
  // Domain
  // ===========================================================================

  // A block predicted in a domain that is no longer current writes no BTB,
  // indirect or micro-BTB entry. Blocks older than a domain switch can still
  // reach the head after the flush of that switch, and their writes would
  // otherwise leave entries of the old domain behind it. A write that already
  // waits for its port is kept across a switch, as the handshake requires,
  // except in a flush cycle, where it is withdrawn and the flush stands for it.
  logic own_domain;
  logic btb_held_q;
  logic ind_held_q;
  logic btb_keep;
  logic ind_keep;

  assign own_domain = meta_i.domain == domain_i;
  assign btb_keep   = own_domain || (btb_held_q && !flush_i);
  assign ind_keep   = own_domain || (ind_held_q && !flush_i);

  // ===========================================================================
  // BTB write
  // ===========================================================================

  // One BTB write a block at most: the branch that a decode correction found,
  // a stale entry it removed, or the mispredicted branch that ended the block
  // when the BTB did not predict it with that kind, offset and target.
  //
  // A correction ends the block at the instruction that covers the end the
  // prediction named. When the BTB named that end, its entry may lie in a
  // later halfword of the instruction, where a write at the instruction's
  // start would not find it, so the removal goes to the named end. A
  // correction gives no taken target for a conditional branch, so it only
  // removes the stale entry, and the branch is written once it resolves
  // taken. A taken resolution of a conditional that the BTB predicted taken
  // at the block end is mispredicted only by its target, so it writes the
  // entry again.
  //
  // A 32-bit instruction in the last halfword falls through by a correction
  // when the next block ends at that block's first halfword. The next block
  // is removed and never trains, so the removal goes to the next line.
  logic        btb_need;
  logic        btb_remove;
  gz_cfi_e     btb_kind;
  gz_cfi_len_e btb_len;
  gz_vaddr_t   btb_target;
  logic        btb_at_named;
  logic        btb_at_next;
  logic        tail_cross;
  logic        slot_at_end;
  logic        slot_taken_at_end;
  logic        ret_given;
  logic        named_end;
  logic        named_in_end;
  logic [HalfOffW:0] end_last;

  function automatic logic [1:0] len_tail(input gz_cfi_len_e len);
    case (len)
      CfiLen4: return 2'd1;
      CfiLen6: return 2'd2;
      CfiLen8: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  always_comb begin
    slot_at_end       = 1'b0;
    slot_taken_at_end = 1'b0;
    for (int index = 0; index < CondSlots; index++) begin
      if (pred_i.cond[index].valid && pred_i.cond[index].offset == block_i.end_offset) begin
        slot_at_end       = 1'b1;
        slot_taken_at_end = pred_i.cond[index].taken;
      end
    end

    // The BTB named a taken end or a stop at its second conditional. A
    // second conditional in the last halfword is no stop, and the end offset
    // of such a block is zero.
    named_end    = pred_i.end_hit ||
        (pred_i.cond[1].valid && pred_i.cond[1].offset == pred_i.end_offset);
    end_last     = {1'b0, block_i.end_offset} + (HalfOffW + 1)'(len_tail(block_i.len));
    named_in_end = named_end && pred_i.end_offset >= block_i.end_offset &&
        {1'b0, pred_i.end_offset} <= end_last;

    ret_given    = pred_i.end_hit && pred_i.end_kind == CfiRet && pred_i.end_offset == last.offset;
    tail_cross   = block_i.end_offset == HalfOffW'(LineHalfs - 1) && block_i.len == CfiLen4;

    btb_need     = 1'b0;
    btb_remove   = 1'b0;
    btb_at_named = 1'b0;
    btb_at_next  = 1'b0;
    btb_kind     = block_i.cfi;
    btb_len      = block_i.len;
    btb_target   = block_i.next_pc;
    if (src_i == EndCorrected && !cut_i) begin
      if (block_i.cfi == CfiNone) begin
        btb_need     = 1'b1;
        btb_remove   = 1'b1;
        btb_at_named = named_in_end;
        btb_at_next  = !named_in_end && tail_cross;
      end else if (block_i.cfi == CfiCond) begin
        btb_need     = named_in_end;
        btb_remove   = 1'b1;
        btb_at_named = 1'b1;
      end else begin
        btb_need = 1'b1;
      end
    end else if (src_i == EndResolved && end_record && !cut_i) begin
      btb_kind   = last.kind;
      btb_len    = last.len;
      btb_target = last.target;
      case (last.kind)
        CfiCond:            btb_need = last.taken && (!slot_at_end || slot_taken_at_end);
        CfiInd, CfiIndCall: btb_need = 1'b1;
        CfiRet:             btb_need = !ret_given;
        default:            btb_need = 1'b0;
      endcase
    end
    if (!btb_keep) btb_need = 1'b0;
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  // A write that was taken while the other one waits is not sent again. The
  // TAGE transfer goes with the block, so the block waits for its port.
  logic btb_sent_q;
  logic ind_sent_q;
  logic btb_wait;
  logic ind_wait;
  logic fire;

  assign btb_wait = btb_need && !btb_sent_q;
  assign ind_wait = ind_record && ind_keep && !ind_sent_q;
  assign ready_o  = (!btb_wait || btb_train_ready_i) && (!ind_wait || ind_train_ready_i) &&
      tage_train_ready_i;
  assign fire = pending_i && ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_held_q <= 1'b0;
      ind_held_q <= 1'b0;
    end else begin
      btb_held_q <= btb_train_o.valid && !btb_train_ready_i;
      ind_held_q <= ind_train_o.valid && !ind_train_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_sent_q <= 1'b0;
      ind_sent_q <= 1'b0;
    end else if (fire || !pending_i) begin
      btb_sent_q <= 1'b0;
      ind_sent_q <= 1'b0;
    end else begin
      if (btb_train_o.valid && btb_train_ready_i) btb_sent_q <= 1'b1;
      if (ind_train_o.valid && ind_train_ready_i) ind_sent_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Predictor writes
  // ===========================================================================

  always_comb begin
    btb_train_o            = '0;
    btb_train_o.valid      = pending_i && btb_wait;
    btb_train_o.pc         = end_pc;
    btb_train_o.kind       = btb_kind;
    btb_train_o.len        = btb_len;
    btb_train_o.target     = btb_target;
    btb_train_o.priv       = block_i.priv;
    btb_train_o.domain     = meta_i.domain;
    btb_train_o.remove     = btb_remove;
    btb_train_o.meta       = pred_i.btb;

    ind_train_o            = '0;
    ind_train_o.valid      = pending_i && ind_wait;
    ind_train_o.block_pc   = block_i.start_pc;
    ind_train_o.target     = ind.target;
    ind_train_o.priv       = block_i.priv;
    ind_train_o.domain     = meta_i.domain;
    ind_train_o.path_hist  = pred_i.hist.path_hist;
    ind_train_o.mispredict = ind.mispredict;
    ind_train_o.meta       = pred_i.ind;

    // a stale entry at the end the BTB named or in the next line, or a fused
    // pair at its jalr
    if (btb_at_named) begin
      btb_train_o.pc = gz_pos_pc(block_i.start_pc, pred_i.end_offset);
    end else if (btb_at_next) begin
      btb_train_o.pc = line_next;
    end else if (fused_len(btb_len) && end_room) begin
      btb_train_o.pc  = gz_pos_pc(block_i.start_pc, jalr_offset);
      btb_train_o.len = jalr_len(btb_len);
    end
  end

  // Each conditional slot trains with the outcome recorded at its offset. A
  // slot with no record was not reached or its record was dropped.
  //
  // A taken conditional that the BTB is about to learn also trains the slot
  // it will take in the block, the count of older conditional slots. TAGE
  // then answers taken on the first lookup that finds the new BTB entry,
  // instead of one mispredict later.
  logic                 new_cond;
  logic [CondSlots-1:0] new_slot;

  always_comb begin
    new_cond = src_i == EndResolved && btb_need && btb_kind == CfiCond && !slot_at_end;
    new_slot = '0;
    if (new_cond) begin
      if (!(pred_i.cond[0].valid && pred_i.cond[0].offset < block_i.end_offset)) begin
        new_slot[0] = 1'b1;
      end else if (!(pred_i.cond[1].valid && pred_i.cond[1].offset < block_i.end_offset)) begin
        new_slot[1] = 1'b1;
      end
    end
  end

  always_comb begin
    tage_train_o      = '0;
    tage_train_o.pc   = block_i.start_pc;
    tage_train_o.meta = pred_i.tage;
    for (int index = 0; index < CondSlots; index++) begin
      tage_train_o.slot_offset[index] = new_slot[index] ? block_i.end_offset :
          pred_i.cond[index].offset;
      if (new_slot[index]) begin
        tage_train_o.slot_valid[index]      = 1'b1;
        tage_train_o.slot_taken[index]      = 1'b1;
        tage_train_o.slot_mispredict[index] = 1'b1;
      end
      for (int record = 0; record < Records; record++) begin
        if (slot_kept[index] && record_kept[record] && records_i[record].kind == CfiCond &&
            records_i[record].offset == pred_i.cond[index].offset) begin
          tage_train_o.slot_valid[index]      = 1'b1;
          tage_train_o.slot_taken[index]      = records_i[record].taken;
          tage_train_o.slot_mispredict[index] = records_i[record].mispredict;
        end
      end
    end
    tage_train_o.valid = fire && |tage_train_o.slot_valid;
  end

  // ===========================================================================
  // Micro-BTB write
  // ===========================================================================

  // Only a committed block that P2 overrode is written, and only in a shape P2
  // itself predicts (taken, not taken at its second conditional slot, or run
  // to the line end), so the entry is not overridden again on its next use. A
  // block whose P2 difference was not acted on is written when the back end
  // or the aligner corrected it.
  logic second_stop;

  assign second_stop = !block_i.taken && block_i.cfi == CfiCond && pred_i.cond[1].valid &&
      pred_i.cond[1].offset == block_i.end_offset;

  always_comb begin
    ubtb_write_o = fire && !cut_i && src_i != EndTrap && own_domain &&
        (pred_i.overridden || (pred_i.kept && src_i != EndPredicted)) &&
        (block_i.taken || second_stop || block_i.end_offset == HalfOffW'(LineHalfs - 1)) &&
        !(block_i.cfi == CfiRet && pred_i.ras_underflow && src_i == EndPredicted);
    ubtb_pc_o = block_i.start_pc;
    ubtb_priv_o = block_i.priv;
    ubtb_domain_o = meta_i.domain;
    ubtb_data_o.end_offset = block_i.end_offset;
    ubtb_data_o.taken = block_i.taken;
    ubtb_data_o.cfi = (block_i.taken || second_stop) ? block_i.cfi : CfiNone;
    ubtb_data_o.len = block_i.len;
    ubtb_data_o.crosses = block_i.crosses;
    ubtb_data_o.next_pc = (block_i.taken || second_stop) ? block_i.next_pc : line_next;

    // fused pair at its jalr
    if (block_i.taken && fused_len(block_i.len) && end_room) begin
      ubtb_data_o.end_offset = jalr_offset;
      ubtb_data_o.len        = jalr_len(block_i.len);
      ubtb_data_o.crosses    = jalr_offset == HalfOffW'(LineHalfs - 1);
    end
    {ubtb_data_o.link_next, ubtb_data_o.link_low} =
        gz_fall_through_sum(ubtb_data_o.end_offset, ubtb_data_o.len);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_btb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_train_o.valid && !btb_train_ready_i |=> (flush_i && !own_domain) ||
                   (btb_train_o.valid && $stable(
      btb_train_o
  )))
  else $error("gz_nextpc_train: BTB write withdrawn before it was taken");

  a_ind_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ind_train_o.valid && !ind_train_ready_i |=> (flush_i && !own_domain) ||
                   (ind_train_o.valid && $stable(
      ind_train_o
  )))
  else $error("gz_nextpc_train: indirect write withdrawn before it was taken");
`endif

endmodule
