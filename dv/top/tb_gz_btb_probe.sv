// =============================================================================
// tb_gz_btb_probe.sv: BTB hit and foreign-domain probe
// =============================================================================

module tb_gz_btb_probe (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] way_hit,
    input logic [63:0] foreign_match
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  initial btb_probe_bound = 1;

  // Both probe wires are read zero-extended, so a bit of one lines up with
  // the same way of the other whatever their declared width.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (way_hit != '0) btb_way_hits++;
      if (foreign_match != '0) btb_foreign_matches++;
      if ((way_hit & foreign_match) != '0) begin
        btb_foreign_hits++;
        fail($sformatf("BTB hit on an entry of another domain or privilege: way_hit %h, foreign_match %h",
                       way_hit, foreign_match));
      end
    end
  end

endmodule
