// =============================================================================
// tb_gz_ifu_checker.sv: port protocol assertions of gz_ifu
// =============================================================================

module tb_gz_ifu_checker
  import gz_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input gz_bundle_t   uop,
    input logic         uop_ready,
    input logic         csr_req_ready,
    input gz_csr_req_t  csr_req,
    input gz_csr_rsp_t  csr_rsp,
    input gz_l2_req_t   l2_req,
    input logic         l2_req_ready,
    input logic         snoop_ready,
    input gz_walk_req_t walk_req,
    input logic         walk_req_ready,
    input logic         redirect,
    input logic         started
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  ResetQuiet :
  assert property (@(posedge clk_i) !rst_ni |->
                   uop.valid == '0 && !csr_req_ready && !snoop_ready && !l2_req.valid &&
                   !walk_req.valid && !csr_rsp.valid)
  else gz_tb_pkg::fail("a valid or ready output is high in reset");

  NothingBeforeStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !started |-> uop.valid == '0 && !l2_req.valid && !walk_req.valid)
  else gz_tb_pkg::fail("fetch activity before the first trap");

  // ===========================================================================
  // Micro-op port
  // ===========================================================================

  LanesFromZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((uop.valid + 1'b1) & uop.valid) == '0)
  else gz_tb_pkg::fail($sformatf("bundle lanes not filled from lane 0: %b", uop.valid));

  BundleHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   uop.valid != '0 && !uop_ready && !redirect |=> $stable(uop))
  else gz_tb_pkg::fail("bundle changed while not accepted and without a redirect");

  // ===========================================================================
  // CSR port
  // ===========================================================================

  CsrReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_req_ready)
  else gz_tb_pkg::fail("csr_req_ready_o low out of reset");

  // ===========================================================================
  // L2 and walker requests
  // ===========================================================================

  L2RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l2_req.valid && !l2_req_ready && !redirect |=> $stable(l2_req))
  else gz_tb_pkg::fail("L2 request changed while not accepted and without a redirect");

  WalkRequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_req.valid && !walk_req_ready && !redirect |=> $stable(walk_req))
  else gz_tb_pkg::fail("walk request changed while not accepted and without a redirect");

  // ===========================================================================
  // Forbidden code
  // ===========================================================================

  // Code in +forbid is reached only through a secret-steered jump, so the
  // unit must neither request its lines nor deliver micro-ops from it. The
  // tests that use it run with physical addresses equal to virtual ones.
  bit          forbid_valid;
  logic [63:0] forbid_low;
  logic [63:0] forbid_high;

  initial forbid_valid = gz_tb_pkg::knob_range("forbid", forbid_low, forbid_high);

  always @(posedge clk_i) begin
    if (rst_ni && forbid_valid) begin
      if (l2_req.valid && {8'd0, l2_req.line, 6'd0} + 64'd64 > forbid_low &&
          {8'd0, l2_req.line, 6'd0} < forbid_high)
        gz_tb_pkg::fail($sformatf("L2 request for line %h of the forbidden range", {l2_req.line, 6'd0}));
      for (int lane = 0; lane < gz_pkg::BundleLanes; lane++)
        if (uop.valid[lane] && uop.uop[lane].pc >= forbid_low && uop.uop[lane].pc < forbid_high)
          gz_tb_pkg::fail($sformatf("micro-op at %h of the forbidden range", uop.uop[lane].pc));
    end
  end

endmodule
