// =============================================================================
// gz_nextpc.sv: P0 next-PC select, stack repair and unit wiring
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
    parameter  type             cut_t         = gz_pkg::gz_cut_t,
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

    // oldest decoded copy held by fetch
    input logic                copy_valid_i,
    input gz_pkg::gz_ftq_idx_t copy_idx_i,
    input logic                copy_lap_i,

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
    output logic               [gz_pkg::RasEpochW-1:0] ras_repair_epoch_o,
    output gz_pkg::gz_ras_op_e                         ras_repair_op_o,
    output gz_pkg::gz_vaddr_t                          ras_repair_link_o,
    output gz_pkg::gz_priv_e                           ras_priv_o,
    output logic                                       ras_op_valid_o,
    output gz_pkg::gz_ras_op_e                         ras_op_o,
    output gz_pkg::gz_vaddr_t                          ras_link_o,
    input  logic               [  gz_pkg::RasPtrW-1:0] ras_top_i,
    input  logic               [gz_pkg::RasCountW-1:0] ras_count_i,
    input  gz_pkg::gz_vaddr_t                          ras_value_i,
    input  logic               [gz_pkg::RasEpochW-1:0] ras_epoch_i,

    // global
    output logic                flush_o,
    output kill_t               kill_o,
    output logic                trap_hold_o,
    output cut_t                cut_o,
    output gz_pkg::gz_ftq_idx_t ftq_head_o,
    output logic                ftq_head_lap_o,
    output inval_t              inval_o,
    output restart_t            restart_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Back-end redirects and restart select
  // ===========================================================================

  logic                            run_q;
  gz_priv_e                        priv_q;
  gz_ftq_idx_t                     head;
  logic                            head_lap;
  logic        [VaddrW-1:LineOffW] mistaint_line;

  logic                            win_valid;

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

  localparam int unsigned Peeks = Lanes + 3;
  localparam int unsigned CountW = $clog2(Cfg.FtqEntries + 1);

  gz_ftq_idx_t   [         Peeks-1:0] peek_idx;
  gz_priv_e      [         Peeks-1:0] peek_priv;
  gz_ftq_idx_t                        next_idx;
  logic          [Cfg.FtqEntries-1:0] next_hot;
  logic                               next_read;

  logic                               correct;
  logic                               override;
  logic                               cut;
  logic                               keep;
  gz_ftq_idx_t                        cut_kill_idx;
  logic                               cut_younger;
  logic                               restart;
  logic                               restart_back;
  gz_pos_t                            restart_pos;
  logic                               restart_survive;
  logic                               restart_taken;
  gz_cfi_e                            restart_cfi;
  gz_cfi_len_e                        restart_len;
  gz_vaddr_t                          restart_target;
  gz_end_src_e                        restart_src;

  logic                               restart_lookup_q;
  logic                               back_lookup_q;
  logic                               back_pc_sel_q;
  logic                               override_pc_sel_q;
  gz_vaddr_t                          back_pc_q;
  gz_priv_e                           restart_priv_q;

  logic                               corr_accept;
  logic                               corr_uopc_q;
  gz_ftq_idx_t                        corr_idx_q;
  // only the stack action and link of the correction are read here
  /* verilator lint_off UNUSEDSIGNAL */
  dec_corr_t                          corr_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               rewind;
  gz_ftq_idx_t                        rewind_idx_q;
  logic                               refetch;
  gz_ftq_idx_t                        refetch_idx;
  logic                               mode;

  // prediction stages
  fetch_req_t                         p2_block;
  logic                               p3_act;
  logic                               p3_cut;
  logic                               p3_keep;
  logic                               p3_valid_q;
  fetch_req_t                         p3_block;
  gz_ras_ckpt_t                       p3_ckpt;
  logic                               p3_differ;
  logic                               p3_underflow;
  gz_pred_meta_t                      p3_pred;
  gz_ras_op_e                         p3_ras_op;

  gz_nextpc_restart #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .trap_t     (trap_t),
      .resolve_t  (resolve_t),
      .mistaint_t (mistaint_t),
      .inval_t    (inval_t),
      .dec_corr_t (dec_corr_t),
      .rewind_t   (rewind_t)
  ) u_restart (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .running_i           (run_q),
      .head_i              (head),
      .trap_i              (trap_i),
      .resolve_i           (resolve_i),
      .mistaint_i          (mistaint_i),
      .mistaint_line_i     (mistaint_line),
      .trap_hold_o         (trap_hold_o),
      .win_valid_o         (win_valid),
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
      .record_o            (record_resolve),
      .dec_corr_i          (dec_corr_i),
      .uopc_corr_i         (uopc_corr_i),
      .rewind_i            (rewind_i),
      .p2_block_i          (p2_block),
      .p3_block_i          (p3_block),
      .p3_act_i            (p3_act),
      .p3_cut_i            (p3_cut),
      .p3_keep_i           (p3_keep),
      .peek_idx_o          (peek_idx),
      .peek_priv_i         (peek_priv),
      .next_idx_o          (next_idx),
      .next_hot_o          (next_hot),
      .next_read_o         (next_read),
      .restart_o           (restart),
      .restart_back_o      (restart_back),
      .correct_o           (correct),
      .override_o          (override),
      .cut_o               (cut),
      .keep_o              (keep),
      .cut_kill_idx_o      (cut_kill_idx),
      .restart_pos_o       (restart_pos),
      .restart_survive_o   (restart_survive),
      .restart_taken_o     (restart_taken),
      .restart_cfi_o       (restart_cfi),
      .restart_len_o       (restart_len),
      .restart_target_o    (restart_target),
      .restart_src_o       (restart_src),
      .restart_lookup_o    (restart_lookup_q),
      .back_lookup_o       (back_lookup_q),
      .back_pc_sel_o       (back_pc_sel_q),
      .override_pc_sel_o   (override_pc_sel_q),
      .back_pc_o           (back_pc_q),
      .restart_priv_o      (restart_priv_q),
      .corr_accept_o       (corr_accept),
      .corr_uopc_q_o       (corr_uopc_q),
      .corr_idx_o          (corr_idx_q),
      .corr_o              (corr_q),
      .rewind_o            (rewind),
      .rewind_idx_o        (rewind_idx_q),
      .refetch_o           (refetch),
      .refetch_idx_o       (refetch_idx),
      .mode_o              (mode)
  );

  // ===========================================================================
  // FTQ reads and training
  // ===========================================================================

  logic          [VaddrW-1:LineOffW] restart_line;
  // A restart reads the stack checkpoint, histories and slots of its entry.
  /* verilator lint_off UNUSEDSIGNAL */
  gz_p0_meta_t                       restart_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  gz_pred_meta_t                     restart_pred;

  logic                              bypass;
  logic                              take;

  // the count is read by the testbench and the proofs
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [       CountW-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */


  // ===========================================================================
  // P0 next-PC select
  // ===========================================================================

  logic                              corr_empty;
  logic                              clear_pending_q;
  gz_domain_t                        domain;
  gz_vaddr_t                         p0_pc;
  gz_priv_e                          p0_priv;
  logic                              p0_keepable;
  gz_vaddr_t                         p0_line_next;
  fetch_req_t                        p0_block;
  gz_p0_meta_t                       p0_meta;
  gz_ras_ckpt_t                      p0_ckpt;
  gz_ras_op_e                        p0_ras_op;
  gz_vaddr_t                         p0_link;

  logic                              ubtb_write;
  gz_vaddr_t                         ubtb_write_pc;
  gz_priv_e                          ubtb_write_priv;
  gz_domain_t                        ubtb_write_domain;
  gz_ubtb_data_t                     ubtb_write_data;

  logic                              full;
  gz_ftq_idx_t                       tail;
  logic                              tail_lap;
  logic                              alloc;

  gz_nextpc_p0 #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t)
  ) u_p0 (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .redirect_valid_i   (redirect_valid),
      .redirect_trap_i    (redirect_trap),
      .redirect_mistaint_i(redirect_mistaint),
      .restart_i          (restart),
      .restart_back_i     (restart_back),
      .restart_lookup_i   (restart_lookup_q),
      .back_lookup_i      (back_lookup_q),
      .back_pc_sel_i      (back_pc_sel_q),
      .override_pc_sel_i  (override_pc_sel_q),
      .back_pc_i          (back_pc_q),
      .restart_priv_i     (restart_priv_q),
      .mode_i             (mode),
      .override_pc_i      (p3_block.next_pc),
      .p3_stall_i         (((override || cut) && p3_underflow) || corr_empty),
      .lpad_stall_i       (lpad_stall_i),
      .domain_i           (policy_i.domain),
      .tage_ready_i       (tage_ready_i),
      .tail_i             (tail),
      .tail_lap_i         (tail_lap),
      .full_i             (full),
      .ubtb_flush_i       (pred_flush_o),
      .ubtb_write_i       (ubtb_write),
      .ubtb_write_pc_i    (ubtb_write_pc),
      .ubtb_write_priv_i  (ubtb_write_priv),
      .ubtb_write_domain_i(ubtb_write_domain),
      .ubtb_write_data_i  (ubtb_write_data),
      .ras_top_i          (ras_top_i),
      .ras_count_i        (ras_count_i),
      .ras_value_i        (ras_value_i),
      .ras_epoch_i        (ras_epoch_i),
      .running_o          (run_q),
      .priv_o             (priv_q),
      .domain_o           (domain),
      .alloc_o            (alloc),
      .pc_o               (p0_pc),
      .p0_priv_o          (p0_priv),
      .keepable_o         (p0_keepable),
      .line_next_o        (p0_line_next),
      .block_o            (p0_block),
      .meta_o             (p0_meta),
      .ckpt_o             (p0_ckpt),
      .ras_op_o           (p0_ras_op),
      .link_o             (p0_link)
  );

  // The aligner corrects a return that only predecode found on an empty stack
  // to its own address, and gives it no stack action, which no other
  // correction of a return has.
  assign corr_empty = correct && corr_q.cfi == CfiRet && corr_q.ras_op == RasNone;

  // A domain switch clears the stacks again with the first redirect after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clear_pending_q <= 1'b0;
    else clear_pending_q <= flush_req_i.domain_switch || (clear_pending_q && !redirect_valid);
  end

  // ===========================================================================
  // Prediction stages
  // ===========================================================================

  gz_nextpc_stage #(
      .Cfg          (Cfg),
      .fetch_req_t  (fetch_req_t),
      .btb_rsp_t    (btb_rsp_t),
      .tage_rsp_t   (tage_rsp_t),
      .hist_update_t(hist_update_t)
  ) u_stage (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (alloc),
      .p0_block_i         (p0_block),
      .p0_ckpt_i          (p0_ckpt),
      .p0_line_next_i     (p0_line_next),
      .p0_keepable_i      (p0_keepable),
      .p0_fetched_i       (bypass && take),
      .take_i             (take),
      .take_idx_i         (fetch_req_o.ftq_idx),
      .btb_rsp_i          (btb_rsp_i),
      .tage_rsp_i         (tage_rsp_i),
      .tage_ready_i       (tage_ready_i),
      .running_i          (run_q),
      .win_valid_i        (win_valid),
      .corr_accept_i      (corr_accept),
      .restart_i          (restart),
      .restart_back_i     (restart_back),
      .override_i         (override),
      .cut_i              (cut),
      .p2_block_o         (p2_block),
      .p3_act_o           (p3_act),
      .p3_cut_o           (p3_cut),
      .p3_keep_o          (p3_keep),
      .p3_valid_o         (p3_valid_q),
      .p3_block_o         (p3_block),
      .p3_ckpt_o          (p3_ckpt),
      .p3_differ_o        (p3_differ),
      .p3_underflow_o     (p3_underflow),
      .p3_pred_o          (p3_pred),
      .p3_ras_op_o        (p3_ras_op),
      .redirect_valid_i   (redirect_valid),
      .redirect_first_i   (redirect_first),
      .redirect_trap_i    (redirect_trap),
      .redirect_mistaint_i(redirect_mistaint),
      .redirect_cfi_i     (redirect_cfi),
      .restart_offset_i   (restart_pos.offset),
      .restart_survive_i  (restart_survive),
      .restart_taken_i    (restart_taken),
      .back_pc_i          (back_pc_q),
      .restart_pred_i     (restart_pred),
      .hist_update_o      (hist_update_o)
  );


  // ===========================================================================
  // FTQ
  // ===========================================================================

  gz_nextpc_ftq #(
      .Cfg         (Cfg),
      .fetch_req_t (fetch_req_t),
      .resolve_t   (resolve_t),
      .btb_train_t (btb_train_t),
      .ind_train_t (ind_train_t),
      .tage_train_t(tage_train_t)
  ) u_ftq_if (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .restart_i         (restart),
      .restart_first_i   (redirect_valid && redirect_first),
      .restart_back_i    (restart_back),
      .override_i        (override),
      .cut_i             (cut),
      .keep_i            (cut && keep),
      .restart_pos_i     (restart_pos),
      .restart_survive_i (restart_survive),
      .restart_taken_i   (restart_taken),
      .restart_cfi_i     (restart_cfi),
      .restart_len_i     (restart_len),
      .restart_target_i  (restart_target),
      .restart_src_i     (restart_src),
      .next_idx_i        (next_idx),
      .next_hot_i        (next_hot),
      .next_read_i       (next_read),
      .peek_idx_i        (peek_idx),
      .peek_priv_o       (peek_priv),
      .restart_line_o    (restart_line),
      .restart_meta_o    (restart_meta),
      .restart_pred_o    (restart_pred),
      .rewind_i          (rewind),
      .rewind_idx_i      (rewind_idx_q),
      .full_o            (full),
      .tail_o            (tail),
      .tail_lap_o        (tail_lap),
      .alloc_i           (alloc),
      .p0_block_i        (p0_block),
      .p0_meta_i         (p0_meta),
      .p3_valid_i        (p3_valid_q),
      .p3_block_i        (p3_block),
      .p3_differ_i       (p3_differ),
      .p3_pred_i         (p3_pred),
      .fetch_req_o       (fetch_req_o),
      .fetch_req_ready_i (fetch_req_ready_i),
      .mode_i            (mode),
      .bypass_o          (bypass),
      .take_o            (take),
      .cut_younger_o     (cut_younger),
      .record_valid_i    (record_valid),
      .record_i          (record_resolve),
      .read_idx_i        (mistaint_i.pos.ftq_idx),
      .read_line_o       (mistaint_line),
      .commit_idx_i      (commit_i.ftq_idx),
      .domain_i          (policy_i.domain),
      .flush_i           (pred_flush_o),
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
      .ubtb_data_o       (ubtb_write_data),
      .head_o            (head),
      .head_lap_o        (head_lap),
      .count_o           (count),
      .copy_valid_i      (copy_valid_i),
      .copy_idx_i        (copy_idx_i),
      .copy_lap_i        (copy_lap_i)
  );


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

  assign restart_pc = gz_pos_pc({restart_line, LineOffW'(0)}, redirect_pos.offset);

  always_comb begin
    if (override || cut) begin
      repair_ckpt = p3_ckpt;
      repair_op = p3_ras_op;
      repair_link = gz_fall_through(p3_block.start_pc, gz_line_next(p3_block.start_pc),
                                    p3_block.end_offset, p3_block.len);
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
    ras_repair_epoch_o = repair_ckpt.epoch;
    ras_repair_op_o    = repair_op;
    ras_repair_link_o  = repair_link;
    ras_priv_o         = p0_priv;
    ras_op_valid_o     = alloc && p0_ras_op != RasNone;
    ras_op_o           = p0_ras_op;
    ras_link_o         = p0_link;
  end

  // ===========================================================================
  // Predictor requests and flush
  // ===========================================================================

  always_comb begin
    pred_req_o = '0;
    pred_req_o.valid = alloc;
    pred_req_o.pc = p0_pc;
    pred_req_o.priv = p0_priv;
    pred_req_o.domain = domain;
    pred_flush_o = flush_req_i.pred || (flush_req_i.domain_switch && policy_i.flush_pred_on_switch);
  end

  // ===========================================================================
  // Deferred kill
  // ===========================================================================

  // A micro-op cache correction of a full queue's youngest entry holds its
  // kill until commit frees the head, because the entry after it is the head
  // and the kill would cover blocks past stage T. Nothing is allocated in the
  // meantime, and any other restart or kill drops the held one.
  logic        corr_full;
  logic        late_kill;
  logic        late_kill_q;
  gz_ftq_idx_t late_kill_idx_q;

  assign corr_full = correct && corr_uopc_q && gz_ftq_next(corr_idx_q, Cfg.FtqEntries) == head;
  assign late_kill = late_kill_q && !restart && !refetch && head != late_kill_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_kill_q     <= 1'b0;
      late_kill_idx_q <= '0;
    end else begin
      if (corr_full) begin
        late_kill_q     <= 1'b1;
        late_kill_idx_q <= head;
      end else if (restart || refetch || late_kill) begin
        late_kill_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Previous privilege of a redirect
  // ===========================================================================

  // A redirect leaves the privilege of the micro-op at its position, which
  // is that of its entry and not the fetch privilege, because a trap at a
  // younger position can have raised that already. A surviving interrupt is
  // taken after its micro-op, at the privilege that a return there or a trap
  // after it has set, so it takes the fetch privilege, as does the first
  // trap, whose entry holds nothing.
  gz_priv_e restart_prev_priv;

  always_comb begin
    restart_prev_priv = restart_meta.ras.priv;
    if (redirect_first || (redirect_trap && redirect_trap_kind == TrapInterrupt &&
                           redirect_survive))
      restart_prev_priv = priv_q;
  end

  // ===========================================================================
  // Global outputs
  // ===========================================================================

  always_comb begin
    flush_o      = redirect_valid;
    // The micro-op cache corrects a block that only it delivers, ahead of
    // decode, so its kill spares the older blocks still on the decode path.
    // A cut keeps its own block, and the next one when that holds the second
    // half of the return. It kills only when a younger entry is allocated,
    // because the entry after a full queue's youngest is its head.
    kill_o.valid = (correct && !corr_full) || refetch || (cut && cut_younger) || late_kill;
    kill_o.all   = correct && !corr_uopc_q;
    if (late_kill) kill_o.ftq_idx = late_kill_idx_q;
    else if (refetch && !correct) kill_o.ftq_idx = refetch_idx;
    else if (cut) kill_o.ftq_idx = cut_kill_idx;
    else if (corr_uopc_q) kill_o.ftq_idx = gz_ftq_next(corr_idx_q, Cfg.FtqEntries);
    else kill_o.ftq_idx = corr_idx_q;

    cut_o = '0;
    cut_o.valid = cut;
    cut_o.last = '{ftq_idx: p3_block.ftq_idx, offset: p3_block.end_offset};
    inval_o = redirect_inval;
    inval_o.fence_i = redirect_valid && redirect_inval.fence_i;
    inval_o.sfence_vma = redirect_valid && redirect_inval.sfence_vma;
    ftq_head_o = head;
    ftq_head_lap_o = head_lap;

    restart_o = '0;
    restart_o.valid = redirect_valid;
    restart_o.pos = redirect_pos;
    restart_o.survive = redirect_survive;
    restart_o.trap      = redirect_trap && (redirect_trap_kind == TrapException ||
                                            redirect_trap_kind == TrapInterrupt);
    restart_o.xret = redirect_trap && redirect_trap_kind == TrapXret;
    restart_o.mistaint = redirect_mistaint;
    restart_o.priv = p0_priv;
    restart_o.prev_priv = restart_prev_priv;
    restart_o.target = redirect_target;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_restart_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redirect_valid |-> restart_pos.ftq_idx == redirect_pos.ftq_idx &&
                                      back_pc_q == redirect_target)
  else $error("gz_nextpc: registered restart entry disagrees with the redirect");

  a_fetch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_req_o.valid && !fetch_req_ready_i |=>
                   restart || refetch || (fetch_req_o.valid && $stable(
      fetch_req_o
  )))
  else $error("gz_nextpc: fetch request changed before it was taken");

  a_no_fetch_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(run_q || redirect_valid) |-> !fetch_req_o.valid)
  else $error("gz_nextpc: fetch before the first trap");

  a_first_redirect_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_back && alloc && bypass |-> fetch_req_o.redirect)
  else $error("gz_nextpc: first block after a redirect without its flag");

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
