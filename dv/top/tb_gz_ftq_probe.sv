// =============================================================================
// tb_gz_ftq_probe.sv: full-FTQ cycle counter
// =============================================================================

module tb_gz_ftq_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic full
);

  import gz_tb_predict_pkg::*;

  initial ftq_probe_bound = 1;

  always @(posedge clk_i) begin
    if (rst_ni && full) ftq_full_cycles++;
  end

endmodule
