// =============================================================================
// tb_gz_kill_probe.sv: front-end kills while micro-ops are past stage T
// =============================================================================

// Counts the kills that gz_ifu checks against micro-ops past stage T, which
// its assertion a_no_kill_past_taint covers. Only the assertion's own state
// and the kill are read.
module tb_gz_kill_probe
  import gz_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     past_taint_valid,
    input gz_kill_t kill
);

  import gz_tb_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && past_taint_valid && kill.valid) begin
      cover_hit("kill_past_taint");
      if (kill.all) cover_hit("kill_past_taint_correction");
    end
  end

endmodule
