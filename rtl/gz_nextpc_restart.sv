// =============================================================================
// gz_nextpc_restart.sv: redirects, corrections, rewinds and the restart select
// =============================================================================

module gz_nextpc_restart
  import gz_pkg::*;
  import gz_nextpc_pkg::*;
#(
    parameter  gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter  type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter  type             trap_t      = gz_pkg::gz_trap_t,
    parameter  type             resolve_t   = gz_pkg::gz_resolve_t,
    parameter  type             mistaint_t  = gz_pkg::gz_mistaint_t,
    parameter  type             inval_t     = gz_pkg::gz_inval_t,
    parameter  type             dec_corr_t  = gz_pkg::gz_dec_corr_t,
    parameter  type             rewind_t    = gz_pkg::gz_rewind_t,
    localparam int unsigned     Lanes       = Cfg.ResolveLanes,
    localparam int unsigned     Peeks       = Lanes + 3
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        running_i,
    input gz_ftq_idx_t head_i,

    // back end
    input trap_t                         trap_i,
    input resolve_t  [        Lanes-1:0] resolve_i,
    input mistaint_t                     mistaint_i,
    input logic      [VaddrW-1:LineOffW] mistaint_line_i,

    // registered trap, during which the back-end port presents nothing
    output logic trap_hold_o,

    // arbiter winner, one cycle ahead of the redirect
    output logic win_valid_o,

    // acting redirect
    output logic                    redirect_valid_o,
    output logic                    redirect_first_o,
    output logic                    redirect_trap_o,
    output gz_trap_e                redirect_trap_kind_o,
    output logic                    redirect_mistaint_o,
    output gz_pos_t                 redirect_pos_o,
    output logic                    redirect_survive_o,
    output gz_vaddr_t               redirect_target_o,
    output logic                    redirect_taken_o,
    output gz_cfi_e                 redirect_cfi_o,
    output gz_cfi_len_e             redirect_len_o,
    output inval_t                  inval_o,
    output logic        [Lanes-1:0] record_valid_o,
    output resolve_t    [Lanes-1:0] record_o,

    // front-end corrections and rewinds
    input dec_corr_t dec_corr_i,
    input dec_corr_t uopc_corr_i,
    input rewind_t   rewind_i,

    // prediction stages
    // Only the index and privilege of the P2 block and the end fields of the
    // P3 block are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_req_t p2_block_i,
    input fetch_req_t p3_block_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       p3_act_i,
    input logic       p3_cut_i,
    input logic       p3_keep_i,

    // FTQ reads
    output gz_ftq_idx_t [         Peeks-1:0] peek_idx_o,
    input  gz_priv_e    [         Peeks-1:0] peek_priv_i,
    output gz_ftq_idx_t                      next_idx_o,
    output logic        [Cfg.FtqEntries-1:0] next_hot_o,
    output logic                             next_read_o,

    // acting restart
    output logic        restart_o,
    output logic        restart_back_o,
    output logic        correct_o,
    output logic        override_o,
    output logic        cut_o,
    output logic        keep_o,
    output gz_ftq_idx_t cut_kill_idx_o,
    output gz_pos_t     restart_pos_o,
    output logic        restart_survive_o,
    output logic        restart_taken_o,
    output gz_cfi_e     restart_cfi_o,
    output gz_cfi_len_e restart_len_o,
    output gz_vaddr_t   restart_target_o,
    output gz_end_src_e restart_src_o,

    // registered selects of P0 and the micro-BTB
    output logic      restart_lookup_o,
    output logic      back_lookup_o,
    output logic      back_pc_sel_o,
    output logic      override_pc_sel_o,
    output gz_vaddr_t back_pc_o,
    output gz_priv_e  restart_priv_o,

    // corrections
    output logic        corr_accept_o,
    output logic        corr_uopc_q_o,
    output gz_ftq_idx_t corr_idx_o,
    output dec_corr_t   corr_o,

    // rewinds and refetches
    output logic        rewind_o,
    output gz_ftq_idx_t rewind_idx_o,
    output logic        refetch_o,
    output gz_ftq_idx_t refetch_idx_o,
    output logic        mode_o
);

  // ===========================================================================
  // Trap register
  // ===========================================================================

  // The trap port is registered where it enters, which keeps it off the
  // arbitration and the restart reads behind it, so a trap acts a cycle
  // late. A resolution or mistaint at an older position in the cycle of the
  // trap removes the trapping micro-op, and the trap is dropped.
  logic  trap_valid_q;
  trap_t trap_data_q;
  trap_t trap_q;
  logic  trap_beaten;

  function automatic logic older(input gz_pos_t pos, input gz_pos_t than, input gz_ftq_idx_t head);
    return !gz_ftq_at_or_after(pos.ftq_idx, than.ftq_idx, head) ||
        (pos.ftq_idx == than.ftq_idx && pos.offset < than.offset);
  endfunction

  always_comb begin
    trap_beaten = running_i && mistaint_i.valid && older(mistaint_i.pos, trap_i.pos, head_i);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (running_i && resolve_i[lane].valid && resolve_i[lane].mispredict && older(
              resolve_i[lane].pos, trap_i.pos, head_i
          ))
        trap_beaten = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trap_valid_q <= 1'b0;
    else trap_valid_q <= trap_i.valid && !trap_beaten;
  end

  // payload, qualified by trap_valid_q
  always_ff @(posedge clk_i) begin
    if (trap_i.valid) trap_data_q <= trap_i;
  end

  always_comb begin
    trap_q       = trap_data_q;
    trap_q.valid = trap_valid_q;
  end

  assign trap_hold_o = trap_q.valid;

  // ===========================================================================
  // Back-end redirects
  // ===========================================================================

  logic                    win_valid;
  logic                    win_trap;
  logic                    win_mistaint;
  logic        [Lanes-1:0] win_lane;
  gz_ftq_idx_t             win_idx;
  gz_vaddr_t               win_target;
  gz_vaddr_t               win_mistaint_target;

  logic                    redirect_valid;
  logic                    redirect_trap;
  logic                    redirect_mistaint;
  gz_pos_t                 redirect_pos;
  logic                    redirect_survive;
  logic                    redirect_taken;
  gz_cfi_e                 redirect_cfi;
  gz_cfi_len_e             redirect_len;

  gz_redirect_arb #(
      .Cfg       (Cfg),
      .trap_t    (trap_t),
      .resolve_t (resolve_t),
      .mistaint_t(mistaint_t),
      .inval_t   (inval_t)
  ) u_redirect_arb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .running_i            (running_i),
      .head_i               (head_i),
      .trap_i               (trap_q),
      .resolve_i            (resolve_i),
      .mistaint_i           (mistaint_i),
      .mistaint_line_i      (mistaint_line_i),
      .win_valid_o          (win_valid),
      .win_trap_o           (win_trap),
      .win_mistaint_o       (win_mistaint),
      .win_lane_o           (win_lane),
      .win_idx_o            (win_idx),
      .win_target_o         (win_target),
      .win_mistaint_target_o(win_mistaint_target),
      .redirect_valid_o     (redirect_valid),
      .redirect_first_o     (redirect_first_o),
      .redirect_trap_o      (redirect_trap),
      .redirect_trap_kind_o (redirect_trap_kind_o),
      .redirect_mistaint_o  (redirect_mistaint),
      .redirect_pos_o       (redirect_pos),
      .redirect_survive_o   (redirect_survive),
      .redirect_target_o    (redirect_target_o),
      .redirect_taken_o     (redirect_taken),
      .redirect_cfi_o       (redirect_cfi),
      .redirect_len_o       (redirect_len),
      .inval_o              (inval_o),
      .record_valid_o       (record_valid_o),
      .record_o             (record_o)
  );

  assign win_valid_o         = win_valid;
  assign redirect_valid_o    = redirect_valid;
  assign redirect_trap_o     = redirect_trap;
  assign redirect_mistaint_o = redirect_mistaint;
  assign redirect_pos_o      = redirect_pos;
  assign redirect_survive_o  = redirect_survive;
  assign redirect_taken_o    = redirect_taken;
  assign redirect_cfi_o      = redirect_cfi;
  assign redirect_len_o      = redirect_len;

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
  logic        corr_accept;
  logic        corr_valid_q;
  gz_pos_t     corr_pos_q;
  dec_corr_t   corr_in;
  logic        corr_uopc;
  logic        corr_uopc_q;
  dec_corr_t   corr_q;
  logic        corr_past_cut;
  logic        corr_take;
  logic        take_uopc;
  logic        take_dec;
  gz_ftq_idx_t head;

  assign head = head_i;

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

    // Each source is taken by its own product of the compares, so the
    // selects of the read ahead wait for no choice between them.
    take_uopc = running_i && !redirect_valid && corr_uopc && (!corr_valid_q || uopc_before);
    take_dec = running_i && !redirect_valid && dec_corr_i.valid && !corr_uopc &&
        (!corr_valid_q || dec_before);
  end

  // A correction behind a cut is left out of the restart, but not out of the
  // selects of the FTQ read ahead, which no other restart needs then.
  assign corr_take   = take_uopc || take_dec;
  assign corr_accept = corr_take && !corr_past_cut;

  // The position is reset as well, because the kill shows it in every cycle.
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

  assign corr_accept_o = corr_accept;
  assign corr_uopc_q_o = corr_uopc_q;
  assign corr_idx_o    = corr_pos_q.ftq_idx;
  assign corr_o        = corr_q;

  // ===========================================================================
  // Next restart
  // ===========================================================================

  localparam int unsigned PeekMistaint = Lanes;
  localparam int unsigned PeekDec = Lanes + 1;
  localparam int unsigned PeekUopc = Lanes + 2;

  // The privilege of every source's entry is read beside the arbitration and
  // the winner picks one, which keeps the FTQ read off the age compare.
  gz_ftq_idx_t [Peeks-1:0] peek_idx;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) peek_idx[lane] = resolve_i[lane].pos.ftq_idx;
    peek_idx[PeekMistaint] = mistaint_i.pos.ftq_idx;
    peek_idx[PeekDec]      = dec_corr_i.pos.ftq_idx;
    peek_idx[PeekUopc]     = uopc_corr_i.pos.ftq_idx;
  end

  assign peek_idx_o = peek_idx;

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

  entry_hot_t  next_hot;
  gz_ftq_idx_t next_idx;
  gz_vaddr_t   next_target;
  gz_priv_e    next_priv;

  always_comb begin
    // the mistaint target comes from an FTQ read and is selected last
    next_target = win_valid ? win_target : corr_in.next_pc;
    if (win_mistaint) next_target = win_mistaint_target;
    // Each source's decode and index are qualified by a product of their
    // own, with no select between the arbiter and the correction, because
    // the read ahead and the FTQ pointer compares start from them.
    next_hot = (entry_hot(trap_q.pos.ftq_idx) & {Cfg.FtqEntries{win_trap}}) |
        (entry_hot(peek_idx[PeekMistaint]) & {Cfg.FtqEntries{win_mistaint}}) |
        (entry_hot(peek_idx[PeekUopc]) & {Cfg.FtqEntries{take_uopc && !win_valid}}) |
        (entry_hot(peek_idx[PeekDec]) & {Cfg.FtqEntries{take_dec && !win_valid}}) |
        (entry_hot(p2_block_i.ftq_idx) & {Cfg.FtqEntries{!win_valid && !corr_take}});
    for (int lane = 0; lane < Lanes; lane++) begin
      next_hot = next_hot | (entry_hot(peek_idx[lane]) & {Cfg.FtqEntries{win_lane[lane]}});
    end
    next_idx = win_idx | (uopc_corr_i.pos.ftq_idx & {$bits(gz_ftq_idx_t) {take_uopc && !win_valid}})
        | (dec_corr_i.pos.ftq_idx & {$bits(gz_ftq_idx_t) {take_dec && !win_valid}}) |
        (p2_block_i.ftq_idx & {$bits(gz_ftq_idx_t) {!win_valid && !corr_take}});

    if (win_valid) begin
      next_priv = gz_priv_e'((trap_q.priv & {PrivW{win_trap}}) |
                               (peek_priv_i[PeekMistaint] & {PrivW{win_mistaint}}));
      for (int lane = 0; lane < Lanes; lane++) begin
        next_priv = gz_priv_e'(next_priv | (peek_priv_i[lane] & {PrivW{win_lane[lane]}}));
      end
    end else if (corr_take) begin
      next_priv = gz_priv_e'((peek_priv_i[PeekUopc] & {PrivW{take_uopc}}) |
                             (peek_priv_i[PeekDec] & {PrivW{take_dec}}));
    end else begin
      next_priv = p2_block_i.priv;
    end
  end

  // a mistaint's entry is read at its own index in the FTQ
  assign next_read_o = win_valid && win_mistaint;
  assign next_idx_o  = next_idx;
  assign next_hot_o  = next_hot;

  // ===========================================================================
  // Restart registers
  // ===========================================================================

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
  logic        p3_act_q;
  logic        cut_q;
  logic        keep_q;
  gz_ftq_idx_t restart_idx_q;
  gz_vaddr_t   back_pc_q;
  gz_priv_e    restart_priv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q         <= 1'b0;
      restart_lookup_q  <= 1'b0;
      back_q            <= 1'b0;
      back_pc_sel_q     <= 1'b0;
      back_lookup_q     <= 1'b0;
      override_pc_sel_q <= 1'b0;
      p3_act_q          <= 1'b0;
      cut_q             <= 1'b0;
      keep_q            <= 1'b0;
      restart_idx_q     <= '0;
    end else begin
      restart_q         <= win_valid || corr_accept || p3_act_i;
      restart_lookup_q  <= win_valid || corr_accept || p3_act_i;
      back_q            <= win_valid || corr_accept;
      back_pc_sel_q     <= win_valid || corr_accept;
      back_lookup_q     <= win_valid || corr_accept;
      override_pc_sel_q <= p3_act_i;
      p3_act_q          <= p3_act_i;
      cut_q             <= p3_cut_i;
      keep_q            <= p3_keep_i;
      restart_idx_q     <= next_idx;
    end
  end

  // a trap sets the privilege, any other restart returns to its entry's
  always_ff @(posedge clk_i) begin
    back_pc_q      <= next_target;
    restart_priv_q <= next_priv;
  end

  assign restart_lookup_o  = restart_lookup_q;
  assign back_lookup_o     = back_lookup_q;
  assign back_pc_sel_o     = back_pc_sel_q;
  assign override_pc_sel_o = override_pc_sel_q;
  assign back_pc_o         = back_pc_q;
  assign restart_priv_o    = restart_priv_q;

  // ===========================================================================
  // Restart select
  // ===========================================================================

  // A back-end redirect wins over a decode correction, and both over the
  // override, which truncates its own entry and fetches it again, and the
  // cut, which truncates it and kills the younger entries only.
  logic override;
  logic cut;
  logic restart_back;

  always_comb begin
    restart_o         = restart_q;
    restart_back      = back_q;
    correct_o         = corr_valid_q && !redirect_valid;
    override          = p3_act_q && !cut_q && !back_q;
    cut               = p3_act_q && cut_q && !back_q;
    restart_target_o  = back_q ? back_pc_q : p3_block_i.next_pc;
    restart_pos_o     = '{ftq_idx: restart_idx_q, offset: p3_block_i.end_offset};
    restart_survive_o = 1'b1;
    restart_taken_o   = p3_block_i.taken;
    restart_cfi_o     = p3_block_i.cfi;
    restart_len_o     = p3_block_i.len;
    restart_src_o     = EndPredicted;
    if (redirect_valid) begin
      restart_pos_o.offset = redirect_pos.offset;
      restart_survive_o    = redirect_survive;
      restart_taken_o      = redirect_taken;
      restart_cfi_o        = redirect_cfi;
      restart_len_o        = redirect_len;
      restart_src_o        = (redirect_trap || redirect_mistaint) ? EndTrap : EndResolved;
    end else if (corr_valid_q) begin
      restart_pos_o.offset = corr_pos_q.offset;
      restart_taken_o      = corr_q.cfi != CfiNone;
      restart_cfi_o        = corr_q.cfi;
      restart_len_o        = corr_q.len;
      restart_src_o        = EndCorrected;
    end
  end

  // the last entry the cut keeps and the first one it kills
  gz_ftq_idx_t cut_last_idx;
  gz_ftq_idx_t cut_kill_idx;

  assign cut_last_idx = keep_q ? gz_ftq_next(
      p3_block_i.ftq_idx, Cfg.FtqEntries
  ) : p3_block_i.ftq_idx;

  assign cut_kill_idx = gz_ftq_next(cut_last_idx, Cfg.FtqEntries);

  assign restart_back_o = restart_back;
  assign override_o = override;
  assign cut_o = cut;
  assign keep_o = keep_q;
  assign cut_kill_idx_o = cut_kill_idx;

  // ===========================================================================
  // Cut hold
  // ===========================================================================

  // Until the next restart, a correction behind the return of a cut comes
  // from an instruction that the cut drops, and it is ignored.
  logic    cut_held_q;
  gz_pos_t cut_pos_q;
  gz_pos_t cut_pos;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_held_q <= 1'b0;
    else if (cut) cut_held_q <= 1'b1;
    else if (restart_q) cut_held_q <= 1'b0;
  end

  // qualified by cut_held_q
  always_ff @(posedge clk_i) begin
    if (cut) cut_pos_q <= cut_pos;
  end

  always_comb begin
    cut_pos = cut ? '{ftq_idx: p3_block_i.ftq_idx, offset: p3_block_i.end_offset} : cut_pos_q;
    corr_past_cut = (cut || cut_held_q) &&
        ((corr_in.pos.ftq_idx == cut_pos.ftq_idx) ? corr_in.pos.offset > cut_pos.offset :
                                                     gz_ftq_at_or_after(corr_in.pos.ftq_idx,
                                                                        cut_pos.ftq_idx, head));
  end

  // ===========================================================================
  // Rewind register
  // ===========================================================================

  // A rewind is acted on in the cycle after it arrives. It is dropped when a
  // redirect or correction acts in either cycle, and when the override, the
  // cut or an earlier rewind acting on its arrival kills its block. A held
  // rewind of a block that a cut keeps waits one more cycle, so that it reads
  // the entry as the cut leaves it. A new rewind in that cycle replaces it
  // only when it names an older block, since the older one refetches both.
  logic        rewind_valid_q;
  gz_ftq_idx_t rewind_idx_q;
  logic        rewind_mode_q;
  logic        rewind;
  logic        rewind_keep;
  logic        rewind_defer;
  logic        rewind_load;
  logic        refetch;
  gz_ftq_idx_t refetch_idx;
  logic        mode_q;
  logic        mode;
  logic        rewind_older_q;
  logic        rewind_kept_q;

  // Whether the held rewind names a block older than the one entering P3, and
  // one that a cut of that block keeps, is compared a cycle ahead, because
  // the rewind selects the fetch read. The order of two live entries does not
  // change when the head moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewind_older_q <= 1'b0;
      rewind_kept_q  <= 1'b0;
    end else begin
      gz_ftq_idx_t rewind_next;
      gz_ftq_idx_t cut_last;
      rewind_next = rewind_load ? rewind_i.ftq_idx : rewind_idx_q;
      cut_last    = p2_block_i.ftq_idx;
      if (p3_keep_i) cut_last = gz_ftq_next(cut_last, Cfg.FtqEntries);
      rewind_older_q <= !gz_ftq_at_or_after(rewind_next, p2_block_i.ftq_idx, head);
      rewind_kept_q  <= gz_ftq_at_or_after(cut_last, rewind_next, head);
    end
  end

  always_comb begin
    rewind = rewind_valid_q && !restart_back && !(override && !rewind_older_q) && !cut;
    rewind_defer = rewind_valid_q && cut && rewind_kept_q;
    refetch = override || rewind;
    refetch_idx = rewind ? rewind_idx_q : p3_block_i.ftq_idx;
    rewind_keep = running_i && rewind_i.valid && !restart_back &&
        !(refetch && gz_ftq_at_or_after(rewind_i.ftq_idx, refetch_idx, head)) &&
        !(cut && !gz_ftq_at_or_after(cut_last_idx, rewind_i.ftq_idx, head));
    rewind_load = rewind_keep &&
        !(rewind_defer && gz_ftq_at_or_after(rewind_i.ftq_idx, rewind_idx_q, head));

    if (restart_back) mode = 1'b0;
    else if (rewind_valid_q && !rewind_defer) mode = rewind_mode_q;
    else mode = mode_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewind_valid_q <= 1'b0;
      rewind_idx_q   <= '0;
      rewind_mode_q  <= 1'b0;
      mode_q         <= 1'b0;
    end else begin
      rewind_valid_q <= rewind_keep || rewind_defer;
      if (rewind_load) begin
        rewind_idx_q  <= rewind_i.ftq_idx;
        rewind_mode_q <= rewind_i.uopc_mode;
      end
      mode_q <= mode;
    end
  end

  assign rewind_o      = rewind;
  assign rewind_idx_o  = rewind_idx_q;
  assign refetch_o     = refetch;
  assign refetch_idx_o = refetch_idx;
  assign mode_o        = mode;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_restart_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_q == (redirect_valid || corr_valid_q || p3_act_q) &&
                   restart_lookup_q == restart_q && back_q == (redirect_valid || corr_valid_q) &&
                   back_pc_sel_q == back_q && back_lookup_q == back_q &&
                   override_pc_sel_q == p3_act_q && (!cut_q || p3_act_q))
  else $error("gz_nextpc: registered restart select disagrees with its sources");

  a_rewind_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rewind_valid_q && override |->
                   rewind_older_q == !gz_ftq_at_or_after(
      rewind_idx_q, p3_block_i.ftq_idx, head
  ))
  else $error("gz_nextpc: registered rewind order disagrees with the entries");

  a_one_restart_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(redirect_valid && correct_o))
  else $error("gz_nextpc: a redirect and a decode correction acted on together");

  a_correction_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_accept |=> redirect_valid || ((correct_o || refetch) && restart_q))
  else $error("gz_nextpc: decode correction not acted on in the next cycle");
`endif

endmodule
