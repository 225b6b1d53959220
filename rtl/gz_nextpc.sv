// =============================================================================
// gz_nextpc.sv: next-PC select, FTQ, overrides and redirects
// =============================================================================

module gz_nextpc
  import gz_nextpc_pkg::*;
#(
    parameter  gz_pkg::gz_cfg_t Cfg           = gz_pkg::GzCfg,
    parameter  type             fetch_req_t   = gz_pkg::gz_fetch_req_t,
    parameter  type             trap_t        = gz_pkg::gz_trap_t,
    parameter  type             resolve_t     = gz_pkg::gz_resolve_t,
    parameter  type             mistaint_t    = gz_pkg::gz_mistaint_t,
    parameter  type             commit_t      = gz_pkg::gz_commit_t,
    parameter  type             dec_corr_t    = gz_pkg::gz_dec_corr_t,
    parameter  type             kill_t        = gz_pkg::gz_kill_t,
    parameter  type             inval_t       = gz_pkg::gz_inval_t,
    parameter  type             restart_t     = gz_pkg::gz_restart_t,
    parameter  type             rewind_t      = gz_pkg::gz_rewind_t,
    parameter  type             policy_t      = gz_pkg::gz_policy_t,
    parameter  type             flush_req_t   = gz_pkg::gz_flush_req_t,
    parameter  type             pred_req_t    = gz_pkg::gz_pred_req_t,
    parameter  type             btb_rsp_t     = gz_pkg::gz_btb_rsp_t,
    parameter  type             tage_rsp_t    = gz_pkg::gz_tage_rsp_t,
    parameter  type             hist_update_t = gz_pkg::gz_hist_update_t,
    parameter  type             btb_train_t   = gz_pkg::gz_btb_train_t,
    parameter  type             ind_train_t   = gz_pkg::gz_ind_train_t,
    parameter  type             tage_train_t  = gz_pkg::gz_tage_train_t,
    localparam int unsigned     Lanes         = Cfg.ResolveLanes
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // back end
    input trap_t                 trap_i,
    input resolve_t  [Lanes-1:0] resolve_i,
    input mistaint_t             mistaint_i,
    input commit_t               commit_i,

    // front-end corrections and holds
    input dec_corr_t dec_corr_i,
    input dec_corr_t uopc_corr_i,
    input rewind_t   rewind_i,
    input logic      lpad_stall_i,

    // Only the domain and the predictor flush fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input policy_t    policy_i,
    input flush_req_t flush_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // fetch
    output fetch_req_t fetch_req_o,
    input  logic       fetch_req_ready_i,

    // BTB and TAGE
    output pred_req_t    pred_req_o,
    output logic         pred_flush_o,
    input  btb_rsp_t     btb_rsp_i,
    input  tage_rsp_t    tage_rsp_i,
    input  logic         tage_ready_i,
    output hist_update_t hist_update_o,
    output btb_train_t   btb_train_o,
    input  logic         btb_train_ready_i,
    output ind_train_t   ind_train_o,
    input  logic         ind_train_ready_i,
    output tage_train_t  tage_train_o,
    input  logic         tage_train_ready_i,

    // return stack
    output logic                                       ras_clear_o,
    output logic                                       ras_repair_o,
    output gz_pkg::gz_priv_e                           ras_repair_priv_o,
    output logic               [  gz_pkg::RasPtrW-1:0] ras_repair_top_o,
    output logic               [gz_pkg::RasCountW-1:0] ras_repair_count_o,
    output gz_pkg::gz_vaddr_t                          ras_repair_value_o,
    output gz_pkg::gz_ras_op_e                         ras_repair_op_o,
    output gz_pkg::gz_vaddr_t                          ras_repair_link_o,
    output gz_pkg::gz_priv_e                           ras_priv_o,
    output logic                                       ras_op_valid_o,
    output gz_pkg::gz_ras_op_e                         ras_op_o,
    output gz_pkg::gz_vaddr_t                          ras_link_o,
    input  logic               [  gz_pkg::RasPtrW-1:0] ras_top_i,
    input  logic               [gz_pkg::RasCountW-1:0] ras_count_i,
    input  gz_pkg::gz_vaddr_t                          ras_value_i,

    // global
    output logic                flush_o,
    output kill_t               kill_o,
    output gz_pkg::gz_ftq_idx_t ftq_head_o,
    output inval_t              inval_o,
    output gz_pkg::gz_priv_e    priv_o,
    output restart_t            restart_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Commit register
  // ===========================================================================

  gz_ftq_idx_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_q <= '0;
    else commit_q <= commit_i.ftq_idx;
  end

  // ===========================================================================
  // Back-end redirects
  // ===========================================================================

  logic                            run_q;
  gz_priv_e                        priv_q;
  gz_ftq_idx_t                     head;
  logic        [VaddrW-1:LineOffW] mistaint_line;

  logic                            win_valid;
  logic                            win_trap;
  logic                            win_mistaint;
  logic        [        Lanes-1:0] win_lane;
  gz_ftq_idx_t                     win_idx;
  gz_vaddr_t                       win_target;

  logic                            redirect_valid;
  logic                            redirect_first;
  logic                            redirect_trap;
  gz_trap_e                        redirect_trap_kind;
  logic                            redirect_mistaint;
  gz_pos_t                         redirect_pos;
  logic                            redirect_survive;
  gz_vaddr_t                       redirect_target;
  logic                            redirect_taken;
  gz_cfi_e                         redirect_cfi;
  gz_cfi_len_e                     redirect_len;
  inval_t                          redirect_inval;
  logic        [        Lanes-1:0] record_valid;
  resolve_t    [        Lanes-1:0] record_resolve;

  gz_redirect_arb #(
      .Cfg       (Cfg),
      .trap_t    (trap_t),
      .resolve_t (resolve_t),
      .mistaint_t(mistaint_t),
      .inval_t   (inval_t)
  ) u_redirect_arb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .running_i           (run_q),
      .head_i              (head),
      .trap_i              (trap_i),
      .resolve_i           (resolve_i),
      .mistaint_i          (mistaint_i),
      .mistaint_line_i     (mistaint_line),
      .win_valid_o         (win_valid),
      .win_trap_o          (win_trap),
      .win_mistaint_o      (win_mistaint),
      .win_lane_o          (win_lane),
      .win_idx_o           (win_idx),
      .win_target_o        (win_target),
      .redirect_valid_o    (redirect_valid),
      .redirect_first_o    (redirect_first),
      .redirect_trap_o     (redirect_trap),
      .redirect_trap_kind_o(redirect_trap_kind),
      .redirect_mistaint_o (redirect_mistaint),
      .redirect_pos_o      (redirect_pos),
      .redirect_survive_o  (redirect_survive),
      .redirect_target_o   (redirect_target),
      .redirect_taken_o    (redirect_taken),
      .redirect_cfi_o      (redirect_cfi),
      .redirect_len_o      (redirect_len),
      .inval_o             (redirect_inval),
      .record_valid_o      (record_valid),
      .record_o            (record_resolve)
  );

  // ===========================================================================
  // Decode correction register
  // ===========================================================================

  // A correction is registered and acted on in the next cycle, with its kill,
  // which keeps the aligner's correction out of the fetch request path. One
  // that arrives with a redirect belongs to the killed path and is dropped,
  // and so is one that arrives while an earlier correction is acted on,
  // unless it names an older position. The micro-op cache corrects its
  // blocks ahead of decode, so the aligner can correct an older block in the
  // cycle after the cache corrected a younger one, and that kill spares it.
  // Of the aligner's and the micro-op cache's corrections the older position
  // is taken.
  logic      corr_accept;
  logic      corr_valid_q;
  gz_pos_t   corr_pos_q;
  dec_corr_t corr_in;
  logic      corr_uopc;
  logic      corr_uopc_q;
  // the position is kept in corr_pos_q, which has a reset
  /* verilator lint_off UNUSEDSIGNAL */
  dec_corr_t corr_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic      corr_older;

  always_comb begin
    logic uopc_older;
    logic dec_before;
    logic uopc_before;
    uopc_older = !gz_ftq_at_or_after(uopc_corr_i.pos.ftq_idx, dec_corr_i.pos.ftq_idx, head) ||
        (uopc_corr_i.pos.ftq_idx == dec_corr_i.pos.ftq_idx &&
         uopc_corr_i.pos.offset < dec_corr_i.pos.offset);
    corr_uopc = uopc_corr_i.valid && (!dec_corr_i.valid || uopc_older);
    corr_in = corr_uopc ? uopc_corr_i : dec_corr_i;

    // both compares against the acting correction run beside the select
    dec_before = !gz_ftq_at_or_after(dec_corr_i.pos.ftq_idx, corr_pos_q.ftq_idx, head) ||
        (dec_corr_i.pos.ftq_idx == corr_pos_q.ftq_idx && dec_corr_i.pos.offset < corr_pos_q.offset);
    uopc_before = !gz_ftq_at_or_after(uopc_corr_i.pos.ftq_idx, corr_pos_q.ftq_idx, head) ||
        (uopc_corr_i.pos.ftq_idx == corr_pos_q.ftq_idx &&
         uopc_corr_i.pos.offset < corr_pos_q.offset);
    corr_older = corr_uopc ? uopc_before : dec_before;
  end

  assign corr_accept = run_q && corr_in.valid && !redirect_valid && (!corr_valid_q || corr_older);

  // The position is reset as well, because kill_o shows it in every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_q <= 1'b0;
      corr_pos_q   <= '0;
      corr_uopc_q  <= 1'b0;
    end else begin
      corr_valid_q <= corr_accept;
      if (corr_accept) begin
        corr_pos_q  <= corr_in.pos;
        corr_uopc_q <= corr_uopc;
      end
    end
  end

  // payload, qualified by corr_valid_q
  always_ff @(posedge clk_i) begin
    if (corr_accept) corr_q <= corr_in;
  end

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

  // fetch handshake, which marks the blocks fetch has taken
  logic        bypass;
  logic        refetch_own;
  gz_ftq_idx_t fetch_idx;
  fetch_req_t  fetch_block;
  logic        take;

  logic        p1_valid_q;
  logic        p2_valid_q;
  logic        p3_valid_q;
  stage_t      p1_q;
  stage_t      p2_q;
  p3_t         p3_q;
  p3_t         p2_result;
  logic        p2_differ_underflow;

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
      .pred_o            (p2_result.pred),
      .ras_op_o          (p2_result.ras_op)
  );

  assign p2_result.ckpt = p2_q.ckpt;
  // fetch has taken the P2 block by the end of this cycle
  logic p2_fetched;

  assign p2_fetched = p2_q.fetched || (take && fetch_req_o.ftq_idx == p2_q.block.ftq_idx);

  // ===========================================================================
  // Restart select
  // ===========================================================================

  // A back-end redirect wins over a decode correction, and both over the
  // override, which truncates its own entry and fetches it again. The first
  // block after a back-end redirect is not overridden when the micro-BTB
  // predicted it and fetch has taken it, because its refetch would add three
  // cycles to the mispredict latency. After a mispredicted resolution this
  // holds after a micro-BTB miss as well. Its P0 prediction stands, and
  // training writes the micro-BTB entry if the block is then corrected.
  logic        correct;
  logic        override;
  logic        p3_act;
  logic        p3_act_q;
  logic        p3_kept;
  logic        restart;
  logic        restart_back;
  gz_pos_t     restart_pos;
  logic        restart_survive;
  logic        restart_taken;
  gz_cfi_e     restart_cfi;
  gz_cfi_len_e restart_len;
  gz_vaddr_t   restart_target;
  gz_end_src_e restart_src;

  // The source that acts in a cycle is known one cycle ahead, from the
  // arbiter's winner, the accepted correction and the P2 compare. Its select,
  // entry, target and privilege are registered then, so the P0 select, the
  // FTQ pointers and the fetch request of a restart cycle start from flops.
  // The override target stays in P3, because the P2 select ends too late to
  // pass another select. The selects are kept in copies for the control,
  // the P0 PC and the micro-BTB lookup, so that no copy drives every reader.
  logic        restart_q;
  logic        restart_lookup_q;
  logic        back_q;
  logic        back_pc_sel_q;
  logic        back_lookup_q;
  logic        override_pc_sel_q;
  gz_ftq_idx_t restart_idx_q;
  gz_vaddr_t   back_pc_q;
  gz_priv_e    restart_priv_q;
  gz_ftq_idx_t next_idx;
  gz_vaddr_t   next_target;
  gz_priv_e    next_priv;

  // The privilege of every source's entry is read beside the arbitration and
  // the winner picks one, which keeps the FTQ read off the age compare.
  localparam int unsigned PeekMistaint = Lanes;
  localparam int unsigned PeekDec = Lanes + 1;
  localparam int unsigned PeekUopc = Lanes + 2;
  localparam int unsigned Peeks = Lanes + 3;

  gz_ftq_idx_t [Peeks-1:0] peek_idx;
  gz_priv_e    [Peeks-1:0] peek_priv;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) peek_idx[lane] = resolve_i[lane].pos.ftq_idx;
    peek_idx[PeekMistaint] = mistaint_i.pos.ftq_idx;
    peek_idx[PeekDec]      = dec_corr_i.pos.ftq_idx;
    peek_idx[PeekUopc]     = uopc_corr_i.pos.ftq_idx;
  end

  // The entry of the next restart is also given one-hot for the FTQ read
  // ahead. Each source's index is decoded beside the arbitration, and the
  // winner picks one decode.
  typedef logic [Cfg.FtqEntries-1:0] entry_hot_t;

  function automatic entry_hot_t entry_hot(input gz_ftq_idx_t idx);
    entry_hot_t hot;
    for (int entry = 0; entry < int'(Cfg.FtqEntries); entry++) begin
      hot[entry] = idx == gz_ftq_idx_t'(entry);
    end
    return hot;
  endfunction

  entry_hot_t next_hot;

  always_comb begin
    next_target = win_valid ? win_target : corr_in.next_pc;
    if (win_valid) begin
      next_hot = (entry_hot(trap_i.pos.ftq_idx) & {Cfg.FtqEntries{win_trap}}) |
          (entry_hot(peek_idx[PeekMistaint]) & {Cfg.FtqEntries{win_mistaint}});
      for (int lane = 0; lane < Lanes; lane++) begin
        next_hot = next_hot | (entry_hot(peek_idx[lane]) & {Cfg.FtqEntries{win_lane[lane]}});
      end
    end else if (corr_accept) begin
      next_hot = corr_uopc ? entry_hot(peek_idx[PeekUopc]) : entry_hot(peek_idx[PeekDec]);
    end else begin
      next_hot = entry_hot(p2_q.block.ftq_idx);
    end

    if (win_valid) begin
      next_idx = win_idx;
      next_priv = gz_priv_e'((trap_i.priv & {PrivW{win_trap}}) |
                               (peek_priv[PeekMistaint] & {PrivW{win_mistaint}}));
      for (int lane = 0; lane < Lanes; lane++) begin
        next_priv = gz_priv_e'(next_priv | (peek_priv[lane] & {PrivW{win_lane[lane]}}));
      end
    end else if (corr_accept) begin
      next_idx  = corr_in.pos.ftq_idx;
      next_priv = corr_uopc ? peek_priv[PeekUopc] : peek_priv[PeekDec];
    end else begin
      next_idx  = p2_q.block.ftq_idx;
      next_priv = p2_q.block.priv;
    end
  end

  // A kept block in which P2 finds a return on an empty stack is overridden
  // after all, because only the refetched block ends at the return.
  assign p3_kept = p2_q.keepable && p2_fetched;
  assign p3_act  = p2_valid_q && !restart && (p3_kept ? p2_differ_underflow : p2_result.differ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q         <= 1'b0;
      restart_lookup_q  <= 1'b0;
      back_q            <= 1'b0;
      back_pc_sel_q     <= 1'b0;
      back_lookup_q     <= 1'b0;
      override_pc_sel_q <= 1'b0;
      restart_idx_q     <= '0;
    end else begin
      restart_q         <= win_valid || corr_accept || p3_act;
      restart_lookup_q  <= win_valid || corr_accept || p3_act;
      back_q            <= win_valid || corr_accept;
      back_pc_sel_q     <= win_valid || corr_accept;
      back_lookup_q     <= win_valid || corr_accept;
      override_pc_sel_q <= p3_act;
      restart_idx_q     <= next_idx;
    end
  end

  // a trap sets the privilege, any other restart returns to its entry's
  always_ff @(posedge clk_i) begin
    back_pc_q      <= next_target;
    restart_priv_q <= next_priv;
  end

  always_comb begin
    restart         = restart_q;
    restart_back    = back_q;
    correct         = corr_valid_q && !redirect_valid;
    override        = p3_act_q && !back_q;
    restart_target  = back_q ? back_pc_q : p3_q.block.next_pc;
    restart_pos     = '{ftq_idx: restart_idx_q, offset: p3_q.block.end_offset};
    restart_survive = 1'b1;
    restart_taken   = p3_q.block.taken;
    restart_cfi     = p3_q.block.cfi;
    restart_len     = p3_q.block.len;
    restart_src     = EndPredicted;
    if (redirect_valid) begin
      restart_pos.offset = redirect_pos.offset;
      restart_survive    = redirect_survive;
      restart_taken      = redirect_taken;
      restart_cfi        = redirect_cfi;
      restart_len        = redirect_len;
      restart_src        = (redirect_trap || redirect_mistaint) ? EndTrap : EndResolved;
    end else if (corr_valid_q) begin
      restart_pos.offset = corr_pos_q.offset;
      restart_taken      = corr_q.cfi != CfiNone;
      restart_cfi        = corr_q.cfi;
      restart_len        = corr_q.len;
      restart_src        = EndCorrected;
    end
  end

  // ===========================================================================
  // Rewind register
  // ===========================================================================

  // A rewind is acted on in the cycle after it arrives. It is dropped when a
  // redirect or correction acts in either cycle, and when the override or an
  // earlier rewind acting on its arrival kills its block.
  logic        rewind_valid_q;
  gz_ftq_idx_t rewind_idx_q;
  logic        rewind_mode_q;
  logic        rewind;
  logic        rewind_keep;
  logic        refetch;
  gz_ftq_idx_t refetch_idx;
  logic        mode_q;
  logic        mode;
  logic        rewind_older_q;

  // Whether the held rewind names a block older than the one entering P3 is
  // compared a cycle ahead, because the rewind selects the fetch read. The
  // order of two live entries does not change when the head moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rewind_older_q <= 1'b0;
    else
      rewind_older_q <= !gz_ftq_at_or_after(
          rewind_i.valid ? rewind_i.ftq_idx : rewind_idx_q, p2_q.block.ftq_idx, head
      );
  end

  always_comb begin
    rewind = rewind_valid_q && !restart_back && !(override && !rewind_older_q);
    refetch = override || rewind;
    refetch_idx = rewind ? rewind_idx_q : p3_q.block.ftq_idx;
    rewind_keep = run_q && rewind_i.valid && !restart_back &&
        !(refetch && gz_ftq_at_or_after(rewind_i.ftq_idx, refetch_idx, head));

    if (restart_back) mode = 1'b0;
    else if (rewind_valid_q) mode = rewind_mode_q;
    else mode = mode_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewind_valid_q <= 1'b0;
      rewind_idx_q   <= '0;
      rewind_mode_q  <= 1'b0;
      mode_q         <= 1'b0;
    end else begin
      rewind_valid_q <= rewind_keep;
      if (rewind_i.valid) begin
        rewind_idx_q  <= rewind_i.ftq_idx;
        rewind_mode_q <= rewind_i.uopc_mode;
      end
      mode_q <= mode;
    end
  end

  // ===========================================================================
  // FTQ restart reads
  // ===========================================================================

  logic          [VaddrW-1:LineOffW] restart_line;
  // A restart reads the stack checkpoint, histories and slots of its entry.
  /* verilator lint_off UNUSEDSIGNAL */
  gz_p0_meta_t                       restart_meta;
  gz_pred_meta_t                     restart_pred;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // P0 next-PC select
  // ===========================================================================

  // After a restart that found the FTQ full, or while P0 is held, the new
  // block waits here with its flags until it can be allocated.
  gz_vaddr_t                         pc_q;
  logic                              redirect_pending_q;
  logic                              force_taint_pending_q;
  logic                              ras_stall_q;
  logic                              clear_pending_q;
  logic                              first_pending_q;
  logic                              resolved_pending_q;
  logic                              p0_first;
  logic                              p0_resolved;
  gz_domain_t                        domain_q;
  logic                              tage_ready_q;

  gz_vaddr_t                         p0_pc;
  gz_priv_e                          p0_priv;
  logic                              p0_redirect;
  logic                              p0_force_taint;
  logic                              p0_run;
  gz_vaddr_t                         p0_line_next;
  fetch_req_t                        p0_block;
  gz_p0_meta_t                       p0_meta;
  gz_ras_ckpt_t                      p0_ckpt;
  logic                              p0_underflow;
  gz_ras_op_e                        p0_ras_op;
  gz_vaddr_t                         p0_link;

  logic                              ubtb_hit;
  gz_ubtb_data_t                     ubtb_data;
  logic                              ubtb_use;
  logic                              ubtb_write;
  gz_vaddr_t                         ubtb_write_pc;
  gz_priv_e                          ubtb_write_priv;
  gz_domain_t                        ubtb_write_domain;
  gz_ubtb_data_t                     ubtb_write_data;

  logic                              full;
  gz_ftq_idx_t                       tail;
  logic                              alloc;
  logic                              hold;

  always_comb begin
    if (back_pc_sel_q) p0_pc = back_pc_q;
    else if (override_pc_sel_q) p0_pc = p3_q.block.next_pc;
    else p0_pc = pc_q;
    p0_priv        = restart_lookup_q ? restart_priv_q : priv_q;
    p0_redirect    = restart_back || redirect_pending_q;
    p0_first       = redirect_valid || (first_pending_q && !restart);
    p0_force_taint = redirect_valid ? redirect_mistaint : !correct && force_taint_pending_q;
    p0_run         = run_q || redirect_valid;
    p0_line_next   = gz_line_next(p0_pc);

    // first block after a mispredicted resolution
    if (redirect_valid) p0_resolved = !(redirect_trap || redirect_mistaint);
    else p0_resolved = resolved_pending_q && !restart;
  end

  gz_ubtb #(
      .Cfg   (Cfg),
      .data_t(gz_ubtb_data_t)
  ) u_ubtb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (pred_flush_o),
      .lookup_pc_i    (pc_q),
      .restart_pc_i   (back_pc_q),
      .override_pc_i  (p3_q.block.next_pc),
      .lookup_priv_i  (priv_q),
      .restart_priv_i (restart_priv_q),
      .restart_i      (restart_lookup_q),
      .restart_back_i (back_lookup_q),
      .lookup_domain_i(domain_q),
      .hit_o          (ubtb_hit),
      .data_o         (ubtb_data),
      .write_i        (ubtb_write),
      .write_pc_i     (ubtb_write_pc),
      .write_priv_i   (ubtb_write_priv),
      .write_domain_i (ubtb_write_domain),
      .write_data_i   (ubtb_write_data)
  );

  // One select follows the entry compare: the entry's next PC, the stack top,
  // the line end, or for a return on an empty stack its own address, which
  // ends the block at itself and holds P0 until a restart.
  always_comb begin
    ubtb_use     = ubtb_hit && tage_ready_q;
    p0_underflow = ubtb_use && ubtb_data.cfi == CfiRet && ubtb_data.taken && ras_count_i == '0;
    p0_link      = gz_fall_through(p0_pc, p0_line_next, ubtb_data.end_offset, ubtb_data.len);
    p0_ras_op    = ubtb_use ? gz_ras_action(ubtb_data.cfi, ubtb_data.taken) : RasNone;
    if (p0_underflow) p0_ras_op = RasNone;

    p0_block             = '0;
    p0_block.valid       = 1'b1;
    p0_block.ftq_idx     = tail;
    p0_block.start_pc    = p0_pc;
    p0_block.priv        = p0_priv;
    p0_block.force_taint = p0_force_taint;
    p0_block.redirect    = p0_redirect;
    p0_block.uopc_mode   = mode;
    if (ubtb_use) begin
      p0_block.end_offset = ubtb_data.end_offset;
      p0_block.taken      = ubtb_data.taken;
      p0_block.cfi        = ubtb_data.cfi;
      p0_block.len        = ubtb_data.len;
      p0_block.crosses    = ubtb_data.crosses;
      if (ubtb_data.cfi == CfiRet && ubtb_data.taken) p0_block.next_pc = ras_value_i;
      else p0_block.next_pc = ubtb_data.next_pc;
    end else begin
      p0_block.end_offset = HalfOffW'(LineHalfs - 1);
      p0_block.taken      = 1'b0;
      p0_block.cfi        = CfiNone;
      p0_block.crosses    = 1'b0;
      p0_block.next_pc    = p0_line_next;
    end
    // the stack count comes late from gz_ras, so the empty test selects last
    if (p0_underflow) p0_block.next_pc = gz_pos_pc(p0_pc, ubtb_data.end_offset);

    p0_ckpt = '{priv: p0_priv, top: ras_top_i, count: ras_count_i, value: ras_value_i};

    p0_meta = '0;
    p0_meta.ras = p0_ckpt;
    p0_meta.domain = domain_q;
    p0_meta.ubtb_hit = ubtb_use;
    p0_meta.ras_underflow = p0_underflow;

    // An override to a return on an empty stack holds P0 from its own cycle.
    hold = lpad_stall_i || (ras_stall_q && !restart) || (override && p3_q.underflow);
    alloc = p0_run && !full && !hold;
  end

  // The domain is taken one cycle late, which is before the first prediction
  // in a new domain, because that comes from the refetch that follows the
  // domain write on the trap port. The end of the TAGE sweep is also taken
  // one cycle late, which only delays the first micro-BTB use.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      domain_q     <= '0;
      tage_ready_q <= 1'b0;
    end else begin
      domain_q     <= policy_i.domain;
      tage_ready_q <= tage_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q                 <= 1'b0;
      priv_q                <= PrivM;
      redirect_pending_q    <= 1'b0;
      force_taint_pending_q <= 1'b0;
      ras_stall_q           <= 1'b0;
      clear_pending_q       <= 1'b0;
      first_pending_q       <= 1'b0;
      resolved_pending_q    <= 1'b0;
    end else begin
      if (redirect_valid) run_q <= 1'b1;
      priv_q                <= p0_priv;
      redirect_pending_q    <= p0_redirect && !alloc;
      force_taint_pending_q <= p0_force_taint && !alloc;
      first_pending_q       <= p0_first && !alloc;
      resolved_pending_q    <= p0_resolved && !alloc;
      if ((override && p3_q.underflow) || (alloc && p0_underflow)) ras_stall_q <= 1'b1;
      else if (restart) ras_stall_q <= 1'b0;
      clear_pending_q <= flush_req_i.domain_switch || (clear_pending_q && !redirect_valid);
    end
  end

  // An underflowed return leaves pc_q unused until the restart that ends the
  // hold.
  always_ff @(posedge clk_i) begin
    pc_q <= alloc ? p0_block.next_pc : p0_pc;
  end

  // ===========================================================================
  // Prediction stage registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p3_act_q   <= 1'b0;
    end else begin
      p1_valid_q <= alloc;
      p2_valid_q <= p1_valid_q && !restart;
      p3_valid_q <= p2_valid_q && !restart;
      p3_act_q   <= p3_act;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      p1_q <= '{
          block: p0_block,
          ckpt: p0_ckpt,
          line_next: p0_line_next,
          keepable: p0_first && (ubtb_use || p0_resolved),
          fetched: bypass && take
      };
    end
    p2_q             <= p1_q;
    p2_q.fetched     <= p1_q.fetched || (take && fetch_req_o.ftq_idx == p1_q.block.ftq_idx);
    p3_q             <= p2_result;
    // the step target is the block's next PC, kept once in the block field
    p3_q.step.target <= '0;
  end

  // ===========================================================================
  // Return stack
  // ===========================================================================

  // A restart puts the cut block's stack back to its checkpoint and applies
  // the block's own action up to the restart position. A trap repairs the
  // stack of the old privilege, and P0 goes on in that of the new one.
  gz_ras_ckpt_t repair_ckpt;
  gz_ras_op_e   repair_op;
  gz_vaddr_t    repair_link;
  gz_vaddr_t    restart_pc;

  always_comb begin
    if (override) begin
      repair_ckpt = p3_q.ckpt;
      repair_op = p3_q.ras_op;
      repair_link = gz_fall_through(
        p3_q.block.start_pc,
        gz_line_next(
          p3_q.block.start_pc
        ),
        p3_q.block.end_offset,
        p3_q.block.len
      );
    end else begin
      repair_ckpt = restart_meta.ras;
      repair_op   = RasNone;
      repair_link = '0;
      if (correct) begin
        repair_op   = corr_q.ras_op;
        repair_link = corr_q.link;
      end else if (redirect_valid && !redirect_trap && !redirect_mistaint) begin
        repair_op = gz_ras_action(redirect_cfi, redirect_taken);
        repair_link = gz_fall_through(restart_pc, gz_line_next(restart_pc), redirect_pos.offset,
                                      redirect_len);
      end
    end
  end

  always_comb begin
    ras_clear_o        = flush_req_i.domain_switch || (clear_pending_q && redirect_valid);
    ras_repair_o       = restart && !(redirect_valid && redirect_first);
    ras_repair_priv_o  = repair_ckpt.priv;
    ras_repair_top_o   = repair_ckpt.top;
    ras_repair_count_o = repair_ckpt.count;
    ras_repair_value_o = repair_ckpt.value;
    ras_repair_op_o    = repair_op;
    ras_repair_link_o  = repair_link;
    ras_priv_o         = p0_priv;
    ras_op_valid_o     = alloc && p0_ras_op != RasNone;
    ras_op_o           = p0_ras_op;
    ras_link_o         = p0_link;
  end

  // ===========================================================================
  // Histories
  // ===========================================================================

  // A redirect or correction restores the checkpoint of its entry and adds
  // the conditionals of the entry up to the position. The override restores
  // its own block. Otherwise the block leaving P2 in the last cycle updates
  // the histories, unless a restart kills it now.
  gz_hist_step_t restart_step;
  logic          hist_back_q;
  logic          hist_override_q;

  // a back-end redirect other than the first trap, or a correction, acts;
  // the override has a copy of its own for the history selects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_back_q     <= 1'b0;
      hist_override_q <= 1'b0;
    end else begin
      hist_back_q     <= (win_valid && run_q) || corr_accept;
      hist_override_q <= p3_act && !win_valid && !corr_accept;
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
      if (restart_pred.cond[index].valid) begin
        if (restart_pred.cond[index].offset < restart_pos.offset)
          slots_before = slots_before + 1'b1;
        if (restart_pred.cond[index].offset == restart_pos.offset) begin
          slot_at    = 1'b1;
          slot_taken = restart_pred.cond[index].taken;
        end
      end
    end
    lane_cond = redirect_valid && !redirect_trap && !redirect_mistaint && redirect_cfi == CfiCond;
    // a surviving trap at a conditional keeps its predicted direction
    slot_at = slot_at && redirect_valid && redirect_trap && restart_survive;

    restart_step.cond_count = (slots_before + 2'(lane_cond || slot_at) > 2'd2) ? 2'd2 :
                              slots_before + 2'(lane_cond || slot_at);
    restart_step.last_taken = lane_cond ? restart_taken : (slot_at && slot_taken);
    restart_step.taken = restart_taken;
    // only a back-end restart or a correction sends this step
    restart_step.target = back_pc_q;

    // Only the restart's own select and the FTQ read lie ahead of the
    // histories, because the indirect predictor hashes them in this cycle.
    hist_update_o = '0;
    hist_update_o.valid = hist_back_q || hist_override_q || (p3_valid_q && !restart);
    hist_update_o.restore = hist_back_q || hist_override_q;
    if (hist_update_o.valid) begin
      hist_update_o.hist = hist_back_q ? restart_pred.hist : p3_q.pred.hist;
      if (hist_back_q) begin
        hist_update_o.step = restart_step;
      end else if (hist_override_q || !p3_q.differ) begin
        hist_update_o.step        = p3_q.step;
        hist_update_o.step.target = p3_q.block.next_pc;
      end else begin
        hist_update_o.step = p3_q.kept_step;
      end
    end
  end

  // ===========================================================================
  // Predictor requests and flush
  // ===========================================================================

  always_comb begin
    pred_req_o = '0;
    pred_req_o.valid = alloc;
    pred_req_o.pc = p0_pc;
    pred_req_o.priv = p0_priv;
    pred_req_o.domain = domain_q;
    pred_flush_o = flush_req_i.pred || (flush_req_i.domain_switch && policy_i.flush_pred_on_switch);
  end

  // ===========================================================================
  // FTQ
  // ===========================================================================

  localparam int unsigned CountW = $clog2(Cfg.FtqEntries + 1);

  gz_record_t    [  Lanes-1:0] record;
  gz_ftq_idx_t   [  Lanes-1:0] record_idx;
  logic                        pred_write;
  gz_pred_meta_t               pred_meta;

  logic                        train_pending;
  logic                        train_ready;
  // the training index and the free are read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        train_valid;
  gz_ftq_idx_t                 train_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  fetch_req_t                  train_block;
  gz_p0_meta_t                 train_meta;
  gz_pred_meta_t               train_pred;
  logic          [        1:0] train_src;
  logic                        train_cut;
  logic          [Records-1:0] train_record_used;
  gz_record_t    [Records-1:0] train_records;
  // the count is read by the testbench and the proofs
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ CountW-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      record[lane].offset     = record_resolve[lane].pos.offset;
      record[lane].kind       = record_resolve[lane].kind;
      record[lane].len        = record_resolve[lane].len;
      record[lane].taken      = record_resolve[lane].taken;
      record[lane].mispredict = record_resolve[lane].mispredict;
      record[lane].target     = record_resolve[lane].target;
      record_idx[lane]        = record_resolve[lane].pos.ftq_idx;
    end

    pred_write           = p3_valid_q && !restart_back;
    pred_meta            = p3_q.pred;
    pred_meta.overridden = override;
    pred_meta.kept       = p3_q.differ && !override;
  end

  gz_ftq #(
      .Cfg     (Cfg),
      .block_t (fetch_req_t),
      .meta_t  (gz_p0_meta_t),
      .record_t(gz_record_t),
      .pred_t  (gz_pred_meta_t),
      .Records (Records),
      .Peeks   (Peeks)
  ) u_ftq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart),
      .restart_first_i    (redirect_valid && redirect_first),
      .restart_pos_i      (restart_pos),
      .restart_survive_i  (restart_survive),
      .restart_taken_i    (restart_taken),
      .restart_cfi_i      (restart_cfi),
      .restart_len_i      (restart_len),
      .restart_next_pc_i  (restart_target),
      .restart_refetch_i  (override),
      .restart_src_i      (restart_src),
      .restart_ahead_idx_i(next_idx),
      .restart_ahead_hot_i(next_hot),
      .peek_idx_i         (peek_idx),
      .peek_priv_o        (peek_priv),
      .restart_line_o     (restart_line),
      .restart_meta_o     (restart_meta),
      .restart_pred_o     (restart_pred),
      .rewind_i           (rewind),
      .rewind_idx_i       (rewind_idx_q),
      .full_o             (full),
      .tail_o             (tail),
      .alloc_i            (alloc),
      .alloc_block_i      (p0_block),
      .alloc_meta_i       (p0_meta),
      .pred_write_i       (pred_write),
      .pred_idx_i         (p3_q.block.ftq_idx),
      .pred_i             (pred_meta),
      .bypass_o           (bypass),
      .restart_own_o      (refetch_own),
      .fetch_idx_o        (fetch_idx),
      .fetch_block_o      (fetch_block),
      .take_i             (take),
      .read_idx_i         (mistaint_i.pos.ftq_idx),
      .read_line_o        (mistaint_line),
      .record_valid_i     (record_valid),
      .record_idx_i       (record_idx),
      .record_i           (record),
      .commit_idx_i       (commit_q),
      .train_ready_i      (train_ready),
      .train_pending_o    (train_pending),
      .train_valid_o      (train_valid),
      .train_idx_o        (train_idx),
      .train_block_o      (train_block),
      .train_meta_o       (train_meta),
      .train_pred_o       (train_pred),
      .train_src_o        (train_src),
      .train_cut_o        (train_cut),
      .train_record_used_o(train_record_used),
      .train_records_o    (train_records),
      .head_o             (head),
      .count_o            (count)
  );

  assign restart_pc = gz_pos_pc({restart_line, LineOffW'(0)}, redirect_pos.offset);

  // ===========================================================================
  // Training sequencer
  // ===========================================================================

  gz_nextpc_train #(
      .Cfg         (Cfg),
      .fetch_req_t (fetch_req_t),
      .btb_train_t (btb_train_t),
      .ind_train_t (ind_train_t),
      .tage_train_t(tage_train_t)
  ) u_train (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pending_i         (train_pending),
      .ready_o           (train_ready),
      .block_i           (train_block),
      .meta_i            (train_meta),
      .pred_i            (train_pred),
      .src_i             (gz_end_src_e'(train_src)),
      .cut_i             (train_cut),
      .record_used_i     (train_record_used),
      .records_i         (train_records),
      .btb_train_o       (btb_train_o),
      .btb_train_ready_i (btb_train_ready_i),
      .ind_train_o       (ind_train_o),
      .ind_train_ready_i (ind_train_ready_i),
      .tage_train_o      (tage_train_o),
      .tage_train_ready_i(tage_train_ready_i),
      .ubtb_write_o      (ubtb_write),
      .ubtb_pc_o         (ubtb_write_pc),
      .ubtb_priv_o       (ubtb_write_priv),
      .ubtb_domain_o     (ubtb_write_domain),
      .ubtb_data_o       (ubtb_write_data)
  );

  // ===========================================================================
  // Fetch request
  // ===========================================================================

  // With no unfetched entry the block written at P0 goes to fetch directly.
  // The overridden block is sent from its stage register, because its entry
  // is rewritten on this edge.
  always_comb begin
    if (bypass) begin
      fetch_req_o       = p0_block;
      fetch_req_o.valid = alloc;
    end else if (override && !rewind && refetch_own) begin
      fetch_req_o       = p3_q.block;
      fetch_req_o.valid = 1'b1;
    end else begin
      fetch_req_o         = fetch_block;
      fetch_req_o.valid   = 1'b1;
      fetch_req_o.ftq_idx = fetch_idx;
    end
    fetch_req_o.uopc_mode = mode;
    take                  = fetch_req_o.valid && fetch_req_ready_i;
  end

  // ===========================================================================
  // Global outputs
  // ===========================================================================

  always_comb begin
    flush_o = redirect_valid;
    // The micro-op cache corrects a block that only it delivers, ahead of
    // decode, so its kill spares the older blocks still on the decode path.
    kill_o.valid = correct || refetch;
    kill_o.all = correct && !corr_uopc_q;
    kill_o.ftq_idx = (refetch && !correct) ? refetch_idx :
        corr_uopc_q ? gz_ftq_next(corr_pos_q.ftq_idx, Cfg.FtqEntries) : corr_pos_q.ftq_idx;
    inval_o = redirect_inval;
    inval_o.fence_i = redirect_valid && redirect_inval.fence_i;
    inval_o.sfence_vma = redirect_valid && redirect_inval.sfence_vma;
    ftq_head_o = head;
    priv_o = priv_q;

    restart_o = '0;
    restart_o.valid = redirect_valid;
    restart_o.pos = redirect_pos;
    restart_o.survive = redirect_survive;
    restart_o.trap      = redirect_trap && (redirect_trap_kind == TrapException ||
                                            redirect_trap_kind == TrapInterrupt);
    restart_o.xret = redirect_trap && redirect_trap_kind == TrapXret;
    restart_o.mistaint = redirect_mistaint;
    restart_o.priv = p0_priv;
    restart_o.prev_priv = priv_q;
    restart_o.target = redirect_target;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_restart_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_q == (redirect_valid || corr_valid_q || p3_act_q) &&
                   restart_lookup_q == restart_q && back_q == (redirect_valid || corr_valid_q) &&
                   back_pc_sel_q == back_q && back_lookup_q == back_q &&
                   override_pc_sel_q == p3_act_q)
  else $error("gz_nextpc: registered restart select disagrees with its sources");

  a_rewind_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rewind_valid_q && override |->
                   rewind_older_q == !gz_ftq_at_or_after(
      rewind_idx_q, p3_q.block.ftq_idx, head
  ))
  else $error("gz_nextpc: registered rewind order disagrees with the entries");

  a_hist_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hist_back_q == (restart_back && !(redirect_valid && redirect_first)) &&
                   hist_override_q == override)
  else $error("gz_nextpc: registered history select disagrees with the restart");

  a_restart_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redirect_valid |-> restart_idx_q == redirect_pos.ftq_idx &&
                                      back_pc_q == redirect_target)
  else $error("gz_nextpc: registered restart entry disagrees with the redirect");

  a_refetch_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   override |-> (!rewind && refetch_own) == (fetch_idx == p3_q.block.ftq_idx))
  else $error("gz_nextpc: registered refetch test disagrees with the fetch index");

  a_one_restart_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(redirect_valid && correct))
  else $error("gz_nextpc: a redirect and a decode correction acted on together");

  a_correction_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_accept |=> redirect_valid || (kill_o.valid && restart))
  else $error("gz_nextpc: decode correction not acted on in the next cycle");

  a_fetch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_req_o.valid && !fetch_req_ready_i |=>
                   restart || refetch || (fetch_req_o.valid && $stable(
      fetch_req_o
  )))
  else $error("gz_nextpc: fetch request changed before it was taken");

  a_no_fetch_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !p0_run |-> !fetch_req_o.valid)
  else $error("gz_nextpc: fetch before the first trap");

  a_first_redirect_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_back && alloc && bypass |-> fetch_req_o.redirect)
  else $error("gz_nextpc: first block after a redirect without its flag");

  a_override_after_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) override |-> $past(p2_valid_q))
  else $error("gz_nextpc: override without a block in P2");

  a_override_names_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   override |-> !p2_valid_q || p2_q.block.ftq_idx != p3_q.block.ftq_idx)
  else $error("gz_nextpc: two prediction stages hold one entry");

  a_stack_hold_until_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_stall_q && !restart |-> !alloc)
  else $error("gz_nextpc: P0 allocated while held by an empty return stack");

  a_lpad_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lpad_stall_i |-> !alloc)
  else $error("gz_nextpc: P0 allocated during a landing-pad hold");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        fetch_req_o.valid,
        flush_o,
        kill_o.valid,
        kill_o.ftq_idx,
        ftq_head_o,
        pred_req_o.valid,
        hist_update_o.valid,
        ras_repair_o,
        ras_op_valid_o
      }
  ))
  else $error("gz_nextpc: control output unknown");
`endif

endmodule
