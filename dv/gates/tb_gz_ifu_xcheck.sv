// =============================================================================
// tb_gz_ifu_xcheck.sv: unknown values at the ports of gz_ifu
// =============================================================================

module tb_gz_ifu_xcheck
  import gz_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input gz_bundle_t   uop,
    input logic         csr_req_ready,
    input gz_csr_rsp_t  csr_rsp,
    input gz_l2_req_t   l2_req,
    input logic         snoop_ready,
    input gz_walk_req_t walk_req
);

  localparam int unsigned Reported = 10;

  int unsigned reset_edges;
  int unsigned checked;
  int unsigned unknown;

  function automatic void check(input string name, input bit is_unknown);
    if (!is_unknown) return;
    unknown++;
    if (unknown <= Reported) gz_tb_pkg::fail($sformatf("%s is unknown", name));
    else gz_tb_pkg::errors++;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Control outputs are checked from the first edge in reset on, so the reset
  // itself must bring them to known values. Payloads count while valid.
  always @(posedge clk_i) begin
    if (!rst_ni) reset_edges++;
    if (reset_edges > 0) begin
      checked++;
      check("uop_o.valid", $isunknown(uop.valid));
      check("csr_req_ready_o", $isunknown(csr_req_ready));
      check("csr_rsp_o.valid", $isunknown(csr_rsp.valid));
      check("l2_req_o.valid", $isunknown(l2_req.valid));
      check("snoop_ready_o", $isunknown(snoop_ready));
      check("walk_req_o.valid", $isunknown(walk_req.valid));
      for (int lane = 0; lane < BundleLanes; lane++) begin
        if (uop.valid[lane] === 1'b1)
          check($sformatf("uop_o.uop[%0d]", lane), $isunknown(uop.uop[lane]));
      end
      if (csr_rsp.valid === 1'b1) check("csr_rsp_o", $isunknown(csr_rsp));
      if (l2_req.valid === 1'b1) check("l2_req_o", $isunknown(l2_req));
      if (walk_req.valid === 1'b1) check("walk_req_o", $isunknown(walk_req));
    end
  end

  final begin
    $display("FIGURE gates_cycles_checked %0d", checked);
    $display("FIGURE gates_unknown_outputs %0d", unknown);
    if (reset_edges == 0) $display("TEST FAILED (no clock edge in reset)");
  end

endmodule

bind tb_gz_ifu tb_gz_ifu_xcheck u_xcheck (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .uop          (uop),
    .csr_req_ready(csr_req_ready),
    .csr_rsp      (csr_rsp),
    .l2_req       (l2_req),
    .snoop_ready  (snoop_ready),
    .walk_req     (walk_req)
);
