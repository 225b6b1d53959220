// =============================================================================
// tb_gz_btb_train_probe.sv: cycles of BTB training transfers
// =============================================================================

`default_nettype none

module tb_gz_btb_train_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input gz_btb_train_t train
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  initial btb_train_probe_bound = 1;

  always @(posedge clk_i) begin
    if (rst_ni && train.valid) btb_train_at[cycle] = 1;
  end

endmodule

bind gz_ifu tb_gz_btb_train_probe u_btb_train_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .train (btb_train)
);

`default_nettype wire
