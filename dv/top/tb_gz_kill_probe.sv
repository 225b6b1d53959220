// =============================================================================
// tb_gz_kill_probe.sv: front-end kills while micro-ops are past stage T
// =============================================================================

`default_nettype none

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

// =============================================================================
// Held kill of a full FTQ's youngest entry
// =============================================================================

// gz_nextpc holds the kill of a micro-op cache correction of a full queue's
// youngest entry until commit frees the head. The probe reads the hold and
// the kill it later sends by their internal names, corr_full and late_kill.
module tb_gz_held_kill_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic held,
    input logic sent
);

  import gz_tb_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && held) cover_hit("held_kill_set");
    if (rst_ni && sent) cover_hit("held_kill_sent");
  end

endmodule

// The probes read internal signals of the RTL, so the gate-level bench leaves
// this file out.
bind gz_nextpc tb_gz_held_kill_probe u_held_kill_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .held  (corr_full),
    .sent  (late_kill)
);

bind gz_ifu tb_gz_kill_probe u_kill_probe (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .past_taint_valid(past_taint_valid_q),
    .kill            (kill)
);

`default_nettype wire
