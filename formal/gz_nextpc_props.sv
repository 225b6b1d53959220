// =============================================================================
// gz_nextpc_props.sv: FTQ port handshakes of gz_nextpc
// =============================================================================

// The FTQ proof assumes these handshakes, so they are proved here on the one
// module that drives the FTQ ports.
module gz_nextpc_props
  import gz_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input gz_trap_t                    trap_i,
    input gz_resolve_t  [ResolveW-1:0] resolve_i,
    input gz_mistaint_t                mistaint_i,
    input gz_commit_t                  commit_i,
    input gz_dec_corr_t                dec_corr_i,
    input gz_dec_corr_t                uopc_corr_i,
    input gz_rewind_t                  rewind_i,
    input logic                        lpad_stall_i,
    input gz_policy_t                  policy_i,
    input gz_flush_req_t               flush_req_i,
    input gz_btb_rsp_t                 btb_rsp_i,
    input gz_tage_rsp_t                tage_rsp_i,
    input logic                        tage_ready_i,
    input logic                        btb_train_ready_i,
    input logic                        ind_train_ready_i,
    input logic                        tage_train_ready_i,
    input logic [RasPtrW-1:0]          ras_top_i,
    input logic [RasCountW-1:0]        ras_count_i,
    input gz_vaddr_t                   ras_value_i,
    input logic [RasEpochW-1:0]        ras_epoch_i,
    input logic                        fetch_req_ready_i
);

  // ===========================================================================
  // Size
  // ===========================================================================

  function automatic gz_cfg_t ftq_cfg(input int unsigned entries);
    gz_cfg_t cfg;
    cfg            = GzCfg;
    cfg.FtqEntries  = entries;
    cfg.UbtbEntries = 2;
    return cfg;
  endfunction

  localparam gz_cfg_t Cfg = ftq_cfg(4);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  gz_fetch_req_t fetch_req;
  logic          flush;
  gz_kill_t      kill;
  gz_ftq_idx_t   ftq_head;
  gz_inval_t     inval;
  gz_restart_t   restart;
  /* verilator lint_on UNUSEDSIGNAL */

  gz_nextpc #(
      .Cfg(Cfg)
  ) u_nextpc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .trap_i           (trap_i),
      .resolve_i        (resolve_i),
      .mistaint_i       (mistaint_i),
      .commit_i         (commit_i),
      .dec_corr_i       (dec_corr_i),
      .uopc_corr_i      (uopc_corr_i),
      .rewind_i         (rewind_i),
      .lpad_stall_i     (lpad_stall_i),
      .policy_i         (policy_i),
      .flush_req_i      (flush_req_i),
      .fetch_req_o      (fetch_req),
      .fetch_req_ready_i(fetch_req_ready_i),
      .copy_valid_i     (1'b0),
      .copy_idx_i       ('0),
      .copy_lap_i       (1'b0),
      .pred_req_o       (),
      .pred_flush_o     (),
      .btb_rsp_i        (btb_rsp_i),
      .tage_rsp_i       (tage_rsp_i),
      .tage_ready_i     (tage_ready_i),
      .hist_update_o    (),
      .btb_train_o      (),
      .btb_train_ready_i(btb_train_ready_i),
      .ind_train_o      (),
      .ind_train_ready_i(ind_train_ready_i),
      .tage_train_o     (),
      .tage_train_ready_i(tage_train_ready_i),
      .ras_clear_o      (),
      .ras_repair_o     (),
      .ras_repair_priv_o(),
      .ras_repair_top_o (),
      .ras_repair_count_o(),
      .ras_repair_value_o(),
      .ras_repair_epoch_o(),
      .ras_repair_op_o  (),
      .ras_repair_link_o(),
      .ras_priv_o       (),
      .ras_op_valid_o   (),
      .ras_op_o         (),
      .ras_link_o       (),
      .ras_top_i        (ras_top_i),
      .ras_count_i      (ras_count_i),
      .ras_value_i      (ras_value_i),
      .ras_epoch_i      (ras_epoch_i),
      .flush_o          (flush),
      .kill_o           (kill),
      .trap_hold_o      (),
      .cut_o            (),
      .ftq_head_o       (ftq_head),
      .inval_o          (inval),
      .restart_o        (restart)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (rst_ni && !init_q) begin
      p_no_alloc_when_full : assert (!(u_nextpc.alloc && u_nextpc.full));
      p_take_needs_entry : assert (!u_nextpc.take || !u_nextpc.bypass || u_nextpc.alloc);
    end
  end

endmodule
