// =============================================================================
// tb_gz_ifu.sv: top-level testbench of gz_ifu
// =============================================================================

// A port of a bind that names no signal of its target must not become an
// implicit net, which would leave the probe reading nothing.
`default_nettype none

module tb_gz_ifu;

  import gz_pkg::*;
  import gz_tb_pkg::*;

  logic clk;
  logic rst_n;

  gz_bundle_t                 uop;
  logic                       uop_ready;
  gz_resolve_t [ResolveW-1:0] resolve;
  gz_mistaint_t               mistaint;
  gz_commit_t                 commit;
  gz_trap_t                   trap;
  gz_csr_req_t                csr_req;
  logic                       csr_req_ready;
  gz_csr_rsp_t                csr_rsp;
  gz_state_t                  state;
  gz_l2_req_t                 l2_req;
  logic                       l2_req_ready;
  gz_l2_rsp_t                 l2_rsp;
  gz_snoop_t                  snoop;
  logic                       snoop_ready;
  gz_walk_req_t               walk_req;
  logic                       walk_req_ready;
  gz_walk_rsp_t               walk_rsp;
  logic                       redirect;
  logic                       started;
  logic                       done;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) cycle++;

  // Reset is released just after a clock edge, as a synchronizer would, and
  // asserted again at +reset_at in mid-traffic, or once the micro-op at
  // +reset_pc has been accepted +reset_count times.
  logic [63:0] reset_pc;
  bit          reset_pc_valid;
  int unsigned reset_pc_seen;

  initial begin
    int unsigned reset_at;
    int unsigned reset_count;
    reset_at = knob("reset_at", 0);
    reset_pc_valid = knob_address("reset_pc", reset_pc);
    reset_count = knob("reset_count", 1);

    // a real falling edge after time 0, so random start state is reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    if (reset_at != 0 || reset_pc_valid) begin
      if (reset_at != 0) wait (cycle >= reset_at);
      else wait (reset_pc_seen >= reset_count);
      @(posedge clk);
      #2 rst_n = 1'b0;
      repeat (4) @(posedge clk);
      #1 rst_n = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_pc_valid && uop_ready)
      for (int lane = 0; lane < BundleLanes; lane++)
        if (uop.valid[lane] && uop.uop[lane].pc == reset_pc) reset_pc_seen++;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  gz_ifu u_ifu (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .uop_o           (uop),
      .uop_ready_i     (uop_ready),
      .resolve_i       (resolve),
      .mistaint_i      (mistaint),
      .commit_i        (commit),
      .trap_i          (trap),
      .csr_req_i       (csr_req),
      .csr_req_ready_o (csr_req_ready),
      .csr_rsp_o       (csr_rsp),
      .state_i         (state),
      .l2_req_o        (l2_req),
      .l2_req_ready_i  (l2_req_ready),
      .l2_rsp_i        (l2_rsp),
      .snoop_i         (snoop),
      .snoop_ready_o   (snoop_ready),
      .walk_req_o      (walk_req),
      .walk_req_ready_i(walk_req_ready),
      .walk_rsp_i      (walk_rsp)
  );

  // ===========================================================================
  // Models
  // ===========================================================================

  tb_gz_backend u_backend (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .uop_i          (uop),
      .uop_ready_o    (uop_ready),
      .resolve_o      (resolve),
      .mistaint_o     (mistaint),
      .commit_o       (commit),
      .trap_o         (trap),
      .csr_req_o      (csr_req),
      .csr_req_ready_i(csr_req_ready),
      .csr_rsp_i      (csr_rsp),
      .state_o        (state),
      .redirect_o     (redirect),
      .started_o      (started),
      .done_o         (done)
  );

  tb_gz_l2 u_l2 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (l2_req),
      .req_ready_o  (l2_req_ready),
      .rsp_o        (l2_rsp),
      .snoop_o      (snoop),
      .snoop_ready_i(snoop_ready)
  );

  tb_gz_walker u_walker (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (walk_req),
      .req_ready_o(walk_req_ready),
      .rsp_o      (walk_rsp)
  );

  // ===========================================================================
  // Design probes
  // ===========================================================================

  // A unit that is not built yet leaves its bind without a target, which the
  // simulator only warns about, and the figures that need it then fail.
  bind gz_btb tb_gz_btb_probe u_predict_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .way_hit      (way_hit),
      .foreign_match(foreign_match)
  );

  // The FTQ's own full_o port serves as the probe, so gz_nextpc needs no
  // probe wire for it.
  bind gz_ftq tb_gz_ftq_probe u_predict_probe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .full  (full_o)
  );

  bind gz_uopc tb_gz_uopc_probe u_predict_probe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .uopc_hit_block  (uopc_hit_block),
      .uopc_write_valid(uopc_write_valid),
      .uopc_write_addr (uopc_write_addr)
  );

  // ===========================================================================
  // Checker
  // ===========================================================================

  tb_gz_ifu_checker u_checker (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .uop           (uop),
      .uop_ready     (uop_ready),
      .csr_req_ready (csr_req_ready),
      .csr_req       (csr_req),
      .csr_rsp       (csr_rsp),
      .l2_req        (l2_req),
      .l2_req_ready  (l2_req_ready),
      .snoop_ready   (snoop_ready),
      .walk_req      (walk_req),
      .walk_req_ready(walk_req_ready),
      .redirect      (redirect),
      .started       (started)
  );

endmodule

`default_nettype wire
