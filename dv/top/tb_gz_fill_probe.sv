// =============================================================================
// tb_gz_fill_probe.sv: I-cache installs against committed lines
// =============================================================================

`default_nettype none

// With DEFERRED_FILL set, a line may be installed only after a block that used
// it has committed, so every install must name a line that the back end has
// already retired a micro-op from. Bound into gz_ifetch.
module tb_gz_fill_probe
  import gz_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      install_valid,
    input gz_pline_t install_line
);

  always @(posedge clk_i) begin
    if (rst_ni && install_valid) begin
      gz_tb_pkg::cover_hit("icache_install");
      $display("FILL_INSTALL %h", {install_line, 6'd0});
      if (gz_tb_pkg::deferred_fill_held) begin
        if (!gz_tb_pkg::committed_lines.exists(install_line))
          gz_tb_pkg::fail($sformatf("line %h installed before any micro-op from it committed",
                                    {install_line, 6'd0}));
        else gz_tb_pkg::cover_hit("deferred_install_checked");
      end
    end
  end

endmodule

bind gz_ifetch tb_gz_fill_probe u_fill_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .install_valid(icache_install_valid),
    .install_line (icache_install_line)
);

`default_nettype wire
