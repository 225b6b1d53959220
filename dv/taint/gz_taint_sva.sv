// =============================================================================
// gz_taint_sva.sv: taint restore properties as concurrent assertions
// =============================================================================

module gz_taint_sva
  import gz_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned MapW  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // device
    input logic                restart_valid_i,
    input logic    [ MapW-1:0] map_i,
    input logic    [Lanes-1:0] valid_i,
    input logic    [Lanes-1:0] taint_i,
    input gz_pos_t [Lanes-1:0] pos_i,

    // reference
    input logic                model_map_check_i,
    input logic    [ MapW-1:0] model_map_i,
    input logic    [Lanes-1:0] exp_valid_i,
    input logic    [Lanes-1:0] exp_taint_i,
    input gz_pos_t [Lanes-1:0] exp_pos_i
);

  p_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_valid_i ##1 !restart_valid_i |=> map_i == model_map_i)
  else $error("gz_taint_sva: map %h after a redirect, expected %h", map_i, model_map_i);

  p_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   model_map_check_i |-> map_i == model_map_i)
  else $error("gz_taint_sva: map %h, expected %h", map_i, model_map_i);

  p_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i == exp_valid_i)
  else $error("gz_taint_sva: lanes %b valid, expected %b", valid_i, exp_valid_i);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    p_pos :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     exp_valid_i[lane] |-> pos_i[lane] == exp_pos_i[lane])
    else $error("gz_taint_sva: lane %0d at the wrong position", lane);

    p_taint :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     exp_valid_i[lane] |-> taint_i[lane] == exp_taint_i[lane])
    else
      $error(
          "gz_taint_sva: lane %0d taint %b, expected %b", lane, taint_i[lane], exp_taint_i[lane]
      );
  end

  c_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  restart_valid_i ##1 !restart_valid_i ##1 map_i != '0);

endmodule
