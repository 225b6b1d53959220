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
    input logic                        fetch_req_ready_i
);

  // ===========================================================================
  // Size
  // ===========================================================================

  function automatic gz_cfg_t ftq_cfg(input int unsigned entries);
    gz_cfg_t cfg;
    cfg            = GzCfg;
    cfg.FtqEntries = entries;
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
  gz_priv_e      priv;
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
      .fetch_req_o      (fetch_req),
      .fetch_req_ready_i(fetch_req_ready_i),
      .flush_o          (flush),
      .kill_o           (kill),
      .ftq_head_o       (ftq_head),
      .inval_o          (inval),
      .priv_o           (priv)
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
