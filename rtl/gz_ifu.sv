// =============================================================================
// gz_ifu.sv: instruction fetch unit top level
// =============================================================================

module gz_ifu #(
    parameter  gz_pkg::gz_cfg_t Cfg        = gz_pkg::GzCfg,
    parameter  type             bundle_t   = gz_pkg::gz_bundle_t,
    parameter  type             resolve_t  = gz_pkg::gz_resolve_t,
    parameter  type             mistaint_t = gz_pkg::gz_mistaint_t,
    parameter  type             commit_t   = gz_pkg::gz_commit_t,
    parameter  type             trap_t     = gz_pkg::gz_trap_t,
    parameter  type             csr_req_t  = gz_pkg::gz_csr_req_t,
    parameter  type             csr_rsp_t  = gz_pkg::gz_csr_rsp_t,
    parameter  type             state_t    = gz_pkg::gz_state_t,
    parameter  type             l2_req_t   = gz_pkg::gz_l2_req_t,
    parameter  type             l2_rsp_t   = gz_pkg::gz_l2_rsp_t,
    parameter  type             snoop_t    = gz_pkg::gz_snoop_t,
    parameter  type             walk_req_t = gz_pkg::gz_walk_req_t,
    parameter  type             walk_rsp_t = gz_pkg::gz_walk_rsp_t,
    localparam int unsigned     Lanes      = Cfg.ResolveLanes
) (
    input logic clk_i,
    input logic rst_ni,

    // micro-op port
    output bundle_t uop_o,
    input  logic    uop_ready_i,

    // back-end reports
    input resolve_t  [Lanes-1:0] resolve_i,
    input mistaint_t             mistaint_i,
    input commit_t               commit_i,
    input trap_t                 trap_i,

    // policy CSRs and state
    input  csr_req_t csr_req_i,
    output logic     csr_req_ready_o,
    output csr_rsp_t csr_rsp_o,
    input  state_t   state_i,

    // L2
    output l2_req_t l2_req_o,
    input  logic    l2_req_ready_i,
    input  l2_rsp_t l2_rsp_i,
    input  snoop_t  snoop_i,
    output logic    snoop_ready_o,

    // page walker
    output walk_req_t walk_req_o,
    input  logic      walk_req_ready_i,
    input  walk_rsp_t walk_rsp_i
);

  import gz_pkg::*;
  import gz_uopc_pkg::gz_uopc_order_t;
  import gz_uopc_pkg::gz_uopc_pkt_t;

  localparam int unsigned SetW = $clog2(Cfg.IcacheSets);
  localparam int unsigned WayW = $clog2(Cfg.IcacheWays);

  // ===========================================================================
  // Wires
  // ===========================================================================

  logic                              flush;
  gz_kill_t                          kill;
  logic                              trap_hold;
  gz_cut_t                           cut;
  gz_ftq_idx_t                       ftq_head;
  logic                              ftq_head_lap;
  logic                              copy_valid;
  gz_ftq_idx_t                       copy_idx;
  logic                              copy_lap;
  gz_inval_t                         inval;

  gz_fetch_req_t                     fetch_req;
  logic                              fetch_req_ready;
  gz_window_t                        window;
  logic                              window_ready;
  gz_dec_group_t                     dec_group;
  logic                              dec_group_ready;
  gz_dec_corr_t                      dec_corr;
  gz_dec_out_t                       dec_bundle;
  logic                              dec_bundle_ready;
  bundle_t                           merge_bundle;
  logic                              merge_bundle_ready;
  bundle_t                           taint_bundle;
  logic                              taint_bundle_ready;
  bundle_t                           guard_bundle;
  logic                              guard_bundle_ready;
  gz_restart_t                       restart;

  gz_policy_t                        policy;
  gz_flush_req_t                     flush_req;

  // I-cache invalidations, for the micro-op cache's inclusion
  logic                              icache_inval_valid;
  logic                              icache_inval_all;
  logic            [       SetW-1:0] icache_inval_set;
  logic            [       WayW-1:0] icache_inval_way;

  // tag check of micro-op cache build entries
  gz_pline_t                         uopc_check_line;
  gz_pline_t                         uopc_check_next_line;
  logic                              uopc_check_hit;
  logic            [       WayW-1:0] uopc_check_way;
  logic                              uopc_check_next_hit;
  logic            [       WayW-1:0] uopc_check_next_way;

  // ===========================================================================
  // Next PC, FTQ and predictors
  // ===========================================================================

  gz_pred_req_t                      pred_req;
  logic                              pred_flush;
  gz_btb_rsp_t                       btb_rsp;
  gz_tage_rsp_t                      tage_rsp;
  logic                              tage_ready;
  gz_hist_update_t                   hist_update;
  logic            [  PathHistW-1:0] path_hist;
  gz_btb_train_t                     btb_train;
  logic                              btb_train_ready;
  gz_ind_train_t                     ind_train;
  logic                              ind_train_ready;
  gz_tage_train_t                    tage_train;
  logic                              tage_train_ready;

  logic                              ras_clear;
  logic                              ras_repair;
  gz_priv_e                          ras_repair_priv;
  logic            [    RasPtrW-1:0] ras_repair_top;
  logic            [  RasCountW-1:0] ras_repair_count;
  gz_vaddr_t                         ras_repair_value;
  logic            [  RasEpochW-1:0] ras_repair_epoch;
  gz_ras_op_e                        ras_repair_op;
  gz_vaddr_t                         ras_repair_link;
  gz_priv_e                          ras_priv;
  logic                              ras_op_valid;
  gz_ras_op_e                        ras_op;
  gz_vaddr_t                         ras_link;
  logic            [    RasPtrW-1:0] ras_top;
  logic            [  RasCountW-1:0] ras_count;
  gz_vaddr_t                         ras_value;
  logic            [  RasEpochW-1:0] ras_epoch;

  gz_rewind_t                        rewind;
  gz_dec_corr_t                      uopc_corr;
  logic                              lpad_stall;
  logic            [BundleLanes-1:0] taint_rs1;

  gz_nextpc #(
      .Cfg       (Cfg),
      .trap_t    (trap_t),
      .resolve_t (resolve_t),
      .mistaint_t(mistaint_t),
      .commit_t  (commit_t)
  ) u_nextpc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trap_i            (trap_i),
      .resolve_i         (resolve_i),
      .mistaint_i        (mistaint_i),
      .commit_i          (commit_i),
      .dec_corr_i        (dec_corr),
      .uopc_corr_i       (uopc_corr),
      .rewind_i          (rewind),
      .lpad_stall_i      (lpad_stall),
      .policy_i          (policy),
      .flush_req_i       (flush_req),
      .fetch_req_o       (fetch_req),
      .fetch_req_ready_i (fetch_req_ready),
      .copy_valid_i      (copy_valid),
      .copy_idx_i        (copy_idx),
      .copy_lap_i        (copy_lap),
      .pred_req_o        (pred_req),
      .pred_flush_o      (pred_flush),
      .btb_rsp_i         (btb_rsp),
      .tage_rsp_i        (tage_rsp),
      .tage_ready_i      (tage_ready),
      .hist_update_o     (hist_update),
      .btb_train_o       (btb_train),
      .btb_train_ready_i (btb_train_ready),
      .ind_train_o       (ind_train),
      .ind_train_ready_i (ind_train_ready),
      .tage_train_o      (tage_train),
      .tage_train_ready_i(tage_train_ready),
      .ras_clear_o       (ras_clear),
      .ras_repair_o      (ras_repair),
      .ras_repair_priv_o (ras_repair_priv),
      .ras_repair_top_o  (ras_repair_top),
      .ras_repair_count_o(ras_repair_count),
      .ras_repair_value_o(ras_repair_value),
      .ras_repair_epoch_o(ras_repair_epoch),
      .ras_repair_op_o   (ras_repair_op),
      .ras_repair_link_o (ras_repair_link),
      .ras_priv_o        (ras_priv),
      .ras_op_valid_o    (ras_op_valid),
      .ras_op_o          (ras_op),
      .ras_link_o        (ras_link),
      .ras_top_i         (ras_top),
      .ras_count_i       (ras_count),
      .ras_value_i       (ras_value),
      .ras_epoch_i       (ras_epoch),
      .flush_o           (flush),
      .kill_o            (kill),
      .trap_hold_o       (trap_hold),
      .cut_o             (cut),
      .ftq_head_o        (ftq_head),
      .ftq_head_lap_o    (ftq_head_lap),
      .inval_o           (inval),
      .restart_o         (restart)
  );

  gz_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (pred_flush),
      .req_i            (pred_req),
      .path_hist_i      (path_hist),
      .rsp_o            (btb_rsp),
      .train_i          (btb_train),
      .train_ready_o    (btb_train_ready),
      .ind_train_i      (ind_train),
      .ind_train_ready_o(ind_train_ready)
  );

  gz_tage #(
      .Cfg(Cfg)
  ) u_tage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pred_req),
      .btb_rsp_i    (btb_rsp),
      .rsp_o        (tage_rsp),
      .hist_update_i(hist_update),
      .path_hist_o  (path_hist),
      .train_i      (tage_train),
      .train_ready_o(tage_train_ready),
      .ready_o      (tage_ready)
  );

  gz_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (ras_clear),
      .repair_i      (ras_repair),
      .repair_priv_i (ras_repair_priv),
      .repair_top_i  (ras_repair_top),
      .repair_count_i(ras_repair_count),
      .repair_value_i(ras_repair_value),
      .repair_epoch_i(ras_repair_epoch),
      .repair_op_i   (ras_repair_op),
      .repair_link_i (ras_repair_link),
      .priv_i        (ras_priv),
      .op_valid_i    (ras_op_valid),
      .op_i          (ras_op),
      .link_i        (ras_link),
      .top_o         (ras_top),
      .count_o       (ras_count),
      .value_o       (ras_value),
      .epoch_o       (ras_epoch)
  );

  // ===========================================================================
  // Micro-op cache
  // ===========================================================================

  // A block is taken by fetch and the micro-op cache together, so fetch sees
  // it only while the cache is ready.
  gz_fetch_req_t  ifetch_req;
  logic           ifetch_ready;
  logic           uopc_ready;
  gz_fetch_info_t fetch_info;
  gz_uopc_order_t uopc_order;
  logic           uopc_order_ready;
  gz_uopc_pkt_t   uopc_pkt;
  logic           uopc_pkt_ready;
  gz_dec_out_t    uopc_build;

  always_comb begin
    ifetch_req       = fetch_req;
    ifetch_req.valid = fetch_req.valid && uopc_ready;
  end

  assign fetch_req_ready = ifetch_ready && uopc_ready;

  gz_uopc #(
      .Cfg(Cfg)
  ) u_uopc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .kill_i              (kill),
      .ftq_head_i          (ftq_head),
      .restart_i           (restart),
      .inval_i             (inval),
      .policy_i            (policy),
      .flush_req_i         (flush_req),
      .fetch_req_i         (fetch_req),
      .fetch_req_ready_i   (fetch_req_ready),
      .ready_o             (uopc_ready),
      .fetch_info_i        (fetch_info),
      .icache_inval_valid_i(icache_inval_valid),
      .icache_inval_all_i  (icache_inval_all),
      .icache_inval_set_i  (icache_inval_set),
      .icache_inval_way_i  (icache_inval_way),
      .check_line_o        (uopc_check_line),
      .check_next_line_o   (uopc_check_next_line),
      .check_hit_i         (uopc_check_hit),
      .check_way_i         (uopc_check_way),
      .check_next_hit_i    (uopc_check_next_hit),
      .check_next_way_i    (uopc_check_next_way),
      .snoop_valid_i       (snoop_i.valid && snoop_ready_o),
      .build_i             (uopc_build),
      .order_o             (uopc_order),
      .order_ready_i       (uopc_order_ready),
      .pkt_o               (uopc_pkt),
      .pkt_ready_i         (uopc_pkt_ready),
      .rewind_o            (rewind),
      .corr_o              (uopc_corr)
  );

  // ===========================================================================
  // Fetch
  // ===========================================================================

  gz_ifetch #(
      .Cfg       (Cfg),
      .state_t   (state_t),
      .l2_req_t  (l2_req_t),
      .l2_rsp_t  (l2_rsp_t),
      .snoop_t   (snoop_t),
      .walk_req_t(walk_req_t),
      .walk_rsp_t(walk_rsp_t)
  ) u_ifetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .restart_i           (restart),
      .kill_i              (kill),
      .ftq_head_i          (ftq_head),
      .ftq_head_lap_i      (ftq_head_lap),
      .fetch_req_i         (ifetch_req),
      .fetch_req_ready_o   (ifetch_ready),
      .window_o            (window),
      .window_ready_i      (window_ready),
      .fetch_info_o        (fetch_info),
      .copy_valid_o        (copy_valid),
      .copy_idx_o          (copy_idx),
      .copy_lap_o          (copy_lap),
      .inval_i             (inval),
      .state_i             (state_i),
      .policy_i            (policy),
      .flush_req_i         (flush_req),
      .l2_req_o            (l2_req_o),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_rsp_i            (l2_rsp_i),
      .snoop_i             (snoop_i),
      .snoop_ready_o       (snoop_ready_o),
      .walk_req_o          (walk_req_o),
      .walk_req_ready_i    (walk_req_ready_i),
      .walk_rsp_i          (walk_rsp_i),
      .icache_inval_valid_o(icache_inval_valid),
      .icache_inval_all_o  (icache_inval_all),
      .icache_inval_set_o  (icache_inval_set),
      .icache_inval_way_o  (icache_inval_way),
      .uopc_line_i         (uopc_check_line),
      .uopc_next_line_i    (uopc_check_next_line),
      .uopc_hit_o          (uopc_check_hit),
      .uopc_way_o          (uopc_check_way),
      .uopc_next_hit_o     (uopc_check_next_hit),
      .uopc_next_way_o     (uopc_check_next_way)
  );

  // ===========================================================================
  // Align and decode
  // ===========================================================================

  gz_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .kill_i           (kill),
      .cut_i            (cut),
      .ftq_head_i       (ftq_head),
      .ftq_head_lap_i   (ftq_head_lap),
      .window_i         (window),
      .window_ready_o   (window_ready),
      .dec_group_o      (dec_group),
      .dec_group_ready_i(dec_group_ready),
      .dec_corr_o       (dec_corr)
  );

  gz_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .kill_i            (kill),
      .ftq_head_i        (ftq_head),
      .ftq_head_lap_i    (ftq_head_lap),
      .dec_group_i       (dec_group),
      .dec_group_ready_o (dec_group_ready),
      .dec_bundle_o      (dec_bundle),
      .dec_bundle_ready_i(dec_bundle_ready)
  );

  // ===========================================================================
  // Merge, taint and guard
  // ===========================================================================

  gz_merge #(
      .Cfg     (Cfg),
      .bundle_t(bundle_t)
  ) u_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .kill_i            (kill),
      .ftq_head_i        (ftq_head),
      .ftq_head_lap_i    (ftq_head_lap),
      .cut_i             (cut),
      .order_i           (uopc_order),
      .order_ready_o     (uopc_order_ready),
      .dec_bundle_i      (dec_bundle),
      .dec_bundle_ready_o(dec_bundle_ready),
      .pkt_i             (uopc_pkt),
      .pkt_ready_o       (uopc_pkt_ready),
      .build_o           (uopc_build),
      .bundle_o          (merge_bundle),
      .bundle_ready_i    (merge_bundle_ready)
  );

  gz_taint #(
      .Cfg     (Cfg),
      .bundle_t(bundle_t)
  ) u_taint (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .kill_i        (kill),
      .restart_i     (restart),
      .policy_i      (policy),
      .ftq_head_i    (ftq_head),
      .bundle_i      (merge_bundle),
      .bundle_ready_o(merge_bundle_ready),
      .bundle_o      (taint_bundle),
      .rs1_taint_o   (taint_rs1),
      .bundle_ready_i(taint_bundle_ready)
  );

  gz_guard #(
      .Cfg      (Cfg),
      .bundle_t (bundle_t),
      .resolve_t(resolve_t),
      .state_t  (state_t)
  ) u_guard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .restart_i     (restart),
      .policy_i      (policy),
      .state_i       (state_i),
      .resolve_i     (resolve_i),
      .bundle_i      (taint_bundle),
      .rs1_taint_i   (taint_rs1),
      .bundle_ready_o(taint_bundle_ready),
      .bundle_o      (guard_bundle),
      .bundle_ready_i(guard_bundle_ready),
      .lpad_stall_o  (lpad_stall)
  );

  // ===========================================================================
  // Micro-op queue and policy
  // ===========================================================================

  gz_uq #(
      .Cfg      (Cfg),
      .bundle_t (bundle_t),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t)
  ) u_uq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .ftq_head_i        (ftq_head),
      .dec_bundle_i      (guard_bundle),
      .dec_bundle_ready_o(guard_bundle_ready),
      .uop_o             (uop_o),
      .uop_ready_i       (uop_ready_i),
      .trap_hold_i       (trap_hold),
      .csr_req_i         (csr_req_i),
      .csr_req_ready_o   (csr_req_ready_o),
      .csr_rsp_o         (csr_rsp_o),
      .policy_o          (policy),
      .flush_req_o       (flush_req)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // L2 IDs and walks outstanding, as the ports show them
  logic [Cfg.MissEntries-1:0] l2_busy_q;
  logic                       walk_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_busy_q   <= '0;
      walk_busy_q <= 1'b0;
    end else begin
      if (l2_rsp_i.valid && l2_rsp_i.beat) l2_busy_q[l2_rsp_i.id] <= 1'b0;
      if (l2_req_o.valid && l2_req_ready_i) l2_busy_q[l2_req_o.id] <= 1'b1;
      if (walk_rsp_i.valid) walk_busy_q <= 1'b0;
      if (walk_req_o.valid && walk_req_ready_i) walk_busy_q <= 1'b1;
    end
  end

  // The youngest FTQ entry that stage T has taken since the last back-end
  // redirect stands for every micro-op past T until the head passes it. A
  // kill in the cycle T takes a bundle is applied by T itself.
  logic        past_taint_valid_q;
  gz_ftq_idx_t past_taint_idx_q;
  gz_ftq_idx_t past_taint_head_q;
  logic        taint_take;
  gz_ftq_idx_t taint_take_idx;

  always_comb begin
    taint_take     = 1'b0;
    taint_take_idx = past_taint_idx_q;
    for (int lane = 0; lane < BundleLanes; lane++) begin
      if (merge_bundle_ready && !flush && merge_bundle.valid[lane] && !gz_ftq_killed(
              merge_bundle.uop[lane].pos.ftq_idx, kill.valid, kill.all, kill.ftq_idx, ftq_head
          )) begin
        taint_take     = 1'b1;
        taint_take_idx = merge_bundle.uop[lane].pos.ftq_idx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_taint_valid_q <= 1'b0;
      past_taint_idx_q   <= '0;
      past_taint_head_q  <= '0;
    end else begin
      past_taint_head_q <= ftq_head;
      if (flush) past_taint_valid_q <= 1'b0;
      else if (taint_take) past_taint_valid_q <= 1'b1;
      else if (!gz_ftq_at_or_after(past_taint_idx_q, ftq_head, past_taint_head_q))
        past_taint_valid_q <= 1'b0;
      if (taint_take) past_taint_idx_q <= taint_take_idx;
    end
  end

  a_no_kill_past_taint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_taint_valid_q |-> !gz_ftq_killed(
      past_taint_idx_q, kill.valid, kill.all, kill.ftq_idx, ftq_head
  ))
  else
    $error(
        "gz_ifu: kill of FTQ entry %0d covers entry %0d, whose micro-ops have passed stage T",
        kill.ftq_idx,
        past_taint_idx_q
    );

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
                   !csr_req_ready_o && !snoop_ready_o && uop_o.valid == '0 &&
                   !l2_req_o.valid && !walk_req_o.valid)
  else $error("gz_ifu: a ready or valid output is high in reset");

  a_lanes_from_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (uop_o.valid & (uop_o.valid + 1'b1)) == '0)
  else $error("gz_ifu: micro-op lanes not filled from lane 0");

  a_bundle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   uop_o.valid != '0 && !uop_ready_i && !flush |=> flush || trap_hold || $stable(
      uop_o
  ))
  else $error("gz_ifu: bundle changed before it was accepted");

  a_l2_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l2_req_o.valid && !l2_req_ready_i && !flush |=>
                   flush || (l2_req_o.valid && $stable(
      l2_req_o
  )))
  else $error("gz_ifu: L2 request changed before it was accepted");

  a_l2_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l2_req_o.valid |-> !l2_busy_q[l2_req_o.id])
  else $error("gz_ifu: L2 request on an outstanding ID");

  a_l2_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l2_rsp_i.valid |-> l2_busy_q[l2_rsp_i.id])
  else $error("gz_ifu: L2 response on an ID with no request");

  a_walk_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_req_o.valid && !walk_req_ready_i && !flush |=>
                   flush || (walk_req_o.valid && $stable(
      walk_req_o
  )))
  else $error("gz_ifu: walk request changed before it was accepted");

  a_one_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_req_o.valid |-> !walk_busy_q || walk_rsp_i.valid)
  else $error("gz_ifu: second walk requested while one is outstanding");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        uop_o.valid,
        csr_req_ready_o,
        csr_rsp_o.valid,
        l2_req_o.valid,
        snoop_ready_o,
        walk_req_o.valid
      }
  ))
  else $error("gz_ifu: control output unknown");
`endif

endmodule
