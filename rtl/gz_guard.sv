// =============================================================================
// gz_guard.sv: fence guard stage G
// =============================================================================

module gz_guard #(
    parameter gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter type             bundle_t = gz_pkg::gz_bundle_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic flush_i,

    input  bundle_t bundle_i,
    output logic    bundle_ready_o,

    output bundle_t bundle_o,
    input  logic    bundle_ready_i
);

  // ===========================================================================
  // Stage register
  // ===========================================================================

  logic    valid_q;
  bundle_t bundle_q;
  logic    load;

  assign bundle_ready_o = rst_ni && (!valid_q || bundle_ready_i);
  assign load = bundle_ready_o && (|bundle_i.valid) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else if (flush_i) valid_q <= 1'b0;
    else if (bundle_ready_o) valid_q <= |bundle_i.valid;
  end

  always_ff @(posedge clk_i) begin
    if (load) bundle_q <= bundle_i;
  end

  always_comb begin
    bundle_o       = bundle_q;
    bundle_o.valid = valid_q ? bundle_q.valid : '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q && !bundle_ready_i && !flush_i |=> valid_q && $stable(bundle_q))
  else $error("gz_guard: bundle changed before it was taken");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_q))
  else $error("gz_guard: valid unknown");
`endif

endmodule
