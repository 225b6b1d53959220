// =============================================================================
// gz_uopc_join.sv: micro-op cache line join into a packet in F2
// =============================================================================

module gz_uopc_join
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter type             pkt_t       = gz_uopc_pkg::gz_uopc_cpkt_t
) (
    // Only the start, index, stack flag and next PC of the block are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // lines A to D with the picks of the packet lanes and the flags settled
    // in F1
    input gz_uopc_data_t                              a_data_i,
    input gz_uopc_data_t                              b_data_i,
    input gz_uopc_data_t                              c_data_i,
    input gz_uopc_data_t                              d_data_i,
    input logic          [LineUops-1:0]               a_pick_i,
    input logic          [PktLanes-1:0][LineUops-1:0] b_pick_i,
    input logic          [PktLanes-1:0][LineUops-1:0] c_pick_i,
    input logic          [PktLanes-1:0][LineUops-1:0] d_pick_i,
    input logic          [ SeqUops-1:0]               out_i,
    input logic          [ SeqUops-1:0]               pred_i,
    input logic          [ SeqUops-1:0]               fix_first_i,
    input logic                                       last_i,
    // the last micro-op alone, in lane 0
    input logic                                       solo_i,
    input logic          [ SeqUops-1:0]               final_one_i,

    // packet of the block
    output pkt_t pkt_o,

    // corrected micro-op and the upper address parts around the block
    output gz_cuop_t                   fix_cuop_o,
    output logic     [VaddrW-ImmW-1:0] high_up_o,
    output logic     [VaddrW-ImmW-1:0] high_down_o
);

  localparam int unsigned JumpW = ImmW;

  if (Cfg.UopcLineUops != LineUops) begin : g_bad_cfg
    $error("gz_uopc_join: built for %0d-micro-op lines", LineUops);
  end

  // ===========================================================================
  // Join
  // ===========================================================================

  // The lines are joined without gaps into the sixteen packet lanes, which
  // keep the stored form. Which lanes are delivered and predicted was
  // settled in F1, and the picks of a second packet are those of lanes 16
  // to 31.
  gz_cuop_t [     SeqUops-1:0] seq;
  gz_cuop_t [    PktLanes-1:0] join_cuop;
  logic     [    PktLanes-1:0] lane_out;
  logic     [    PktLanes-1:0] lane_pred;
  logic     [VaddrW-JumpW-1:0] high_same;
  logic     [VaddrW-JumpW-1:0] high_up;
  logic     [VaddrW-JumpW-1:0] high_down;

  assign seq       = {d_data_i, c_data_i, b_data_i, a_data_i};
  assign high_same = req_i.start_pc[VaddrW-1:JumpW];
  assign high_up   = high_same + 1'b1;
  assign high_down = high_same - 1'b1;

  always_comb begin
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      join_cuop[lane] = '0;
      lane_out[lane]  = 1'b0;
      lane_pred[lane] = 1'b0;
      if (lane == 0 && solo_i) begin
        lane_out[lane]  = 1'b1;
        lane_pred[lane] = (pred_i & final_one_i) != '0;
        for (int pos = 0; pos < int'(SeqUops); pos++) begin
          if (final_one_i[pos]) join_cuop[lane] = join_cuop[lane] | seq[pos];
        end
      end
      if (lane < int'(LineUops) && a_pick_i[lane%LineUops]) begin
        join_cuop[lane] = a_data_i[lane%LineUops];
        lane_out[lane]  = out_i[lane%LineUops];
        lane_pred[lane] = pred_i[lane%LineUops];
      end
      for (int slot = 0; slot < int'(LineUops); slot++) begin
        if (b_pick_i[lane][slot]) begin
          join_cuop[lane] = join_cuop[lane] | b_data_i[slot];
          lane_out[lane]  = lane_out[lane] | out_i[LineUops+slot];
          lane_pred[lane] = lane_pred[lane] | pred_i[LineUops+slot];
        end
        if (c_pick_i[lane][slot]) begin
          join_cuop[lane] = join_cuop[lane] | c_data_i[slot];
          lane_out[lane]  = lane_out[lane] | out_i[2*LineUops+slot];
          lane_pred[lane] = lane_pred[lane] | pred_i[2*LineUops+slot];
        end
        if (d_pick_i[lane][slot]) begin
          join_cuop[lane] = join_cuop[lane] | d_data_i[slot];
          lane_out[lane]  = lane_out[lane] | out_i[3*LineUops+slot];
          lane_pred[lane] = lane_pred[lane] | pred_i[3*LineUops+slot];
        end
      end
    end
  end

  // ===========================================================================
  // Predicted target
  // ===========================================================================

  // Only a delivered lane is marked, because the lanes behind a correction
  // keep their prediction flags. At most one lane of a packet is marked, so
  // its micro-op is picked first and a single add gives the target. A direct
  // jump is predicted to its own target, which equals the next PC when the
  // block predicted it.
  logic      [PktLanes-1:0] lane_mark;
  gz_cuop_t                 mark_cuop;
  logic      [   JumpW-1:0] low_pc;
  logic      [     JumpW:0] low_sum;
  gz_vaddr_t                jump_target;
  logic                     mark_ret;

  assign lane_mark = lane_pred & lane_out;
  assign mark_ret  = gz_uopc_cfi_of(mark_cuop.op, mark_cuop.rd.idx, mark_cuop.rs1.idx) == CfiRet;

  always_comb begin
    mark_cuop = '0;
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      if (lane_mark[lane]) mark_cuop = mark_cuop | join_cuop[lane];
    end
  end

  always_comb begin
    low_pc      = {req_i.start_pc[JumpW-1:6], mark_cuop.offset, 1'b0};
    low_sum     = {1'b0, low_pc} + {1'b0, mark_cuop.imm};
    jump_target = {high_same, low_sum[JumpW-1:0]};
    if (low_sum[JumpW] && !mark_cuop.imm[JumpW-1]) jump_target[VaddrW-1:JumpW] = high_up;
    if (!low_sum[JumpW] && mark_cuop.imm[JumpW-1]) jump_target[VaddrW-1:JumpW] = high_down;
  end

  always_comb begin
    pkt_o            = '0;
    pkt_o.valid      = 1'b1;
    pkt_o.ftq_idx    = req_i.ftq_idx;
    pkt_o.last       = last_i;
    pkt_o.lane_valid = lane_out;
    pkt_o.line       = req_i.start_pc[VaddrW-1:6];
    pkt_o.target     = (mark_cuop.op == OpJal) ? jump_target : req_i.next_pc;
    // a return on an empty stack is predicted to its own PC
    if (req_i.ras_empty && mark_ret)
      pkt_o.target = {req_i.start_pc[VaddrW-1:6], mark_cuop.offset, 1'b0};
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      pkt_o.lane[lane].pred_taken = lane_mark[lane];
      pkt_o.lane[lane].cuop       = join_cuop[lane];
    end
  end

  // ===========================================================================
  // Corrected micro-op
  // ===========================================================================

  // picked by the one-hot position from F1
  always_comb begin
    fix_cuop_o = '0;
    for (int pos = 0; pos < int'(SeqUops); pos++) begin
      if (fix_first_i[pos]) fix_cuop_o = fix_cuop_o | seq[pos];
    end
  end

  assign high_up_o   = high_up;
  assign high_down_o = high_down;

endmodule
