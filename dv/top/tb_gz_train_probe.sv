// =============================================================================
// tb_gz_train_probe.sv: BTB training against committed instructions
// =============================================================================

`default_nettype none

// Predictor training comes from committed blocks only, so every BTB write
// must name the PC of a committed instruction. Bound into gz_ifu.
module tb_gz_train_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input gz_btb_train_t train
);

  always @(posedge clk_i) begin
    if (rst_ni && train.valid && !train.remove) begin
      if (!gz_tb_pkg::committed_pcs.exists(train.pc))
        gz_tb_pkg::fail($sformatf("BTB trained at %h, which no committed instruction holds", train.pc));
      else gz_tb_pkg::cover_hit("btb_train_checked");
    end
  end

endmodule

bind gz_ifu tb_gz_train_probe u_train_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .train (btb_train)
);

`default_nettype wire
