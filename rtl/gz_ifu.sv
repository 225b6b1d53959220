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

  localparam int unsigned SetW = $clog2(Cfg.IcacheSets);
  localparam int unsigned WayW = $clog2(Cfg.IcacheWays);

  // ===========================================================================
  // Wires
  // ===========================================================================

  logic                     flush;
  gz_kill_t                 kill;
  gz_ftq_idx_t              ftq_head;
  gz_inval_t                inval;
  gz_priv_e                 priv;

  gz_fetch_req_t            fetch_req;
  logic                     fetch_req_ready;
  gz_window_t               window;
  logic                     window_ready;
  gz_dec_group_t            dec_group;
  logic                     dec_group_ready;
  gz_dec_corr_t             dec_corr;
  gz_bundle_t               dec_bundle;
  logic                     dec_bundle_ready;
  gz_bundle_t               merge_bundle;
  logic                     merge_bundle_ready;
  gz_bundle_t               taint_bundle;
  logic                     taint_bundle_ready;
  gz_bundle_t               guard_bundle;
  logic                     guard_bundle_ready;
  gz_restart_t              restart;

  gz_policy_t               policy;
  gz_flush_req_t            flush_req;

  // I-cache invalidations, for the micro-op cache's inclusion
  logic                     icache_inval_valid;
  logic                     icache_inval_all;
  logic          [SetW-1:0] icache_inval_set;
  logic          [WayW-1:0] icache_inval_way;

  // ===========================================================================
  // Next PC and FTQ
  // ===========================================================================

  gz_nextpc #(
      .Cfg(Cfg)
  ) u_nextpc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .trap_i           (trap_i),
      .resolve_i        (resolve_i),
      .mistaint_i       (mistaint_i),
      .commit_i         (commit_i),
      .dec_corr_i       (dec_corr),
      .fetch_req_o      (fetch_req),
      .fetch_req_ready_i(fetch_req_ready),
      .flush_o          (flush),
      .kill_o           (kill),
      .ftq_head_o       (ftq_head),
      .inval_o          (inval),
      .priv_o           (priv),
      .restart_o        (restart)
  );

  // ===========================================================================
  // Fetch
  // ===========================================================================

  gz_ifetch #(
      .Cfg(Cfg)
  ) u_ifetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .kill_i              (kill),
      .ftq_head_i          (ftq_head),
      .fetch_req_i         (fetch_req),
      .fetch_req_ready_o   (fetch_req_ready),
      .window_o            (window),
      .window_ready_i      (window_ready),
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
      .icache_inval_way_o  (icache_inval_way)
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
      .ftq_head_i       (ftq_head),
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
      .dec_group_i       (dec_group),
      .dec_group_ready_o (dec_group_ready),
      .dec_bundle_o      (dec_bundle),
      .dec_bundle_ready_i(dec_bundle_ready)
  );

  // ===========================================================================
  // Merge, taint and guard
  // ===========================================================================

  gz_merge #(
      .Cfg(Cfg)
  ) u_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .dec_bundle_i      (dec_bundle),
      .dec_bundle_ready_o(dec_bundle_ready),
      .bundle_o          (merge_bundle),
      .bundle_ready_i    (merge_bundle_ready)
  );

  gz_taint #(
      .Cfg(Cfg)
  ) u_taint (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .bundle_i      (merge_bundle),
      .bundle_ready_o(merge_bundle_ready),
      .bundle_o      (taint_bundle),
      .bundle_ready_i(taint_bundle_ready)
  );

  gz_guard #(
      .Cfg(Cfg)
  ) u_guard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .bundle_i      (taint_bundle),
      .bundle_ready_o(taint_bundle_ready),
      .bundle_o      (guard_bundle),
      .bundle_ready_i(guard_bundle_ready)
  );

  // ===========================================================================
  // Micro-op queue and policy
  // ===========================================================================

  gz_uq #(
      .Cfg(Cfg)
  ) u_uq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .ftq_head_i        (ftq_head),
      .dec_bundle_i      (guard_bundle),
      .dec_bundle_ready_o(guard_bundle_ready),
      .uop_o             (uop_o),
      .uop_ready_i       (uop_ready_i),
      .csr_req_i         (csr_req_i),
      .csr_req_ready_o   (csr_req_ready_o),
      .csr_rsp_o         (csr_rsp_o),
      .policy_o          (policy),
      .flush_req_o       (flush_req)
  );

endmodule
