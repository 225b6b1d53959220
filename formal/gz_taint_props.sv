// =============================================================================
// gz_taint_props.sv: taint checkpoint restore proof harness
// =============================================================================

// The inputs are the proof's free environment, shaped into a legal stream by
// gz_taint_model.
module gz_taint_props
  import gz_pkg::*;
#(
`ifdef GZ_FORMAL_TAINT_SMALL
    parameter  int unsigned RegCount = 2,
    parameter  int unsigned Offsets  = 2,
`else
    parameter  int unsigned RegCount = 4,
    parameter  int unsigned Offsets  = 4,
`endif
    localparam int unsigned RegW     = $clog2(RegCount),
    localparam int unsigned OffW     = $clog2(Offsets)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [     1:0]             in_valid_i,
    input logic [     1:0]             new_block_i,
    input logic [     1:0][  OffW-1:0] start_off_i,
    input logic [     1:0][  OffW-1:0] step_i,
    input logic [     1:0][       2:0] op_sel_i,
    input logic [     1:0][       3:0] reg_valid_i,
    input logic [     1:0][       3:0] reg_fp_i,
    input logic [     1:0][RegW*4-1:0] reg_idx_i,
    input logic [     1:0]             force_i,
    input logic                        restart_req_i,
    input logic [     1:0]             restart_idx_i,
    input logic [OffW-1:0]             restart_off_i,
    input logic                        restart_survive_i,
    input logic [     1:0]             restart_kind_i,
    input logic [     1:0]             priv_i,
    input logic [     1:0]             prev_priv_i,
    input logic                        head_step_i,
    input logic                        out_ready_i,
    input logic                        trap_args_i,
    input logic [     3:0]             arg_mask_i
);

  // ===========================================================================
  // Size
  // ===========================================================================

  function automatic gz_cfg_t taint_cfg(input int unsigned entries, input int unsigned lanes);
    gz_cfg_t cfg;
    cfg              = GzCfg;
    cfg.FtqEntries   = entries;
    cfg.DeliverWidth = lanes;
    return cfg;
  endfunction

  localparam int unsigned Entries = 4;
  localparam int unsigned Lanes = 2;
  localparam gz_cfg_t Cfg = taint_cfg(Entries, Lanes);
  localparam int unsigned MapW = 2 * RegCount;

  typedef struct packed {
    logic [Lanes-1:0]    valid;
    gz_uop_t [Lanes-1:0] uop;
  } bundle_t;

  // ===========================================================================
  // Environment and device
  // ===========================================================================

  logic                    init_q = 1'b1;
  bundle_t                 bundle_in;
  bundle_t                 bundle_out;
  logic                    ready;
  gz_restart_t             restart;
  logic                    flush;
  gz_ftq_idx_t             head;
  gz_policy_t              policy;
  logic        [ MapW-1:0] model_map;
  logic                    map_check;
  logic        [Lanes-1:0] exp_valid;
  logic        [Lanes-1:0] exp_taint;
  gz_pos_t     [Lanes-1:0] exp_pos;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    policy                     = '0;
    policy.taint_trap_args     = trap_args_i;
    policy.taint_arg_mask[3:0] = arg_mask_i;
  end

  gz_taint_model #(
      .Entries (Entries),
      .Lanes   (Lanes),
      .RegCount(RegCount),
      .Offsets (Offsets),
      .bundle_t(bundle_t)
  ) u_model (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .new_block_i      (new_block_i),
      .start_off_i      (start_off_i),
      .step_i           (step_i),
      .op_sel_i         (op_sel_i),
      .reg_valid_i      (reg_valid_i),
      .reg_fp_i         (reg_fp_i),
      .reg_idx_i        (reg_idx_i),
      .force_i          (force_i),
      .restart_req_i    (restart_req_i),
      .restart_idx_i    (restart_idx_i),
      .restart_off_i    (restart_off_i),
      .restart_survive_i(restart_survive_i),
      .restart_kind_i   (restart_kind_i),
      .priv_i           (priv_i),
      .prev_priv_i      (prev_priv_i),
      .head_step_i      (head_step_i),
      .ready_i          (ready),
      .out_ready_i      (out_ready_i),
      .policy_i         (policy),
      .bundle_o         (bundle_in),
      .restart_o        (restart),
      .flush_o          (flush),
      .head_o           (head),
      .map_o            (model_map),
      .map_check_o      (map_check),
      .exp_valid_o      (exp_valid),
      .exp_taint_o      (exp_taint),
      .exp_pos_o        (exp_pos)
  );

  gz_taint #(
      .Cfg     (Cfg),
      .bundle_t(bundle_t),
      .RegCount(RegCount),
      .Offsets (Offsets)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .kill_i        ('0),
      .restart_i     (restart),
      .policy_i      (policy),
      .ftq_head_i    (head),
      .bundle_i      (bundle_in),
      .bundle_ready_o(ready),
      .bundle_o      (bundle_out),
      .bundle_ready_i(out_ready_i)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      c_restore_tainted : cover (u_dut.restore_valid && u_dut.restore_map != '0);
      c_survive : cover (restart.valid && restart.survive && restart.pos.offset != '0);
      c_restore_from_log :
      cover (u_dut.restore_valid && u_dut.u_ckpt.arg_bits_q == '0 &&
             u_dut.restore_map != u_dut.u_ckpt.sel_ckpt_q);
      c_carry : cover (restart.valid && u_dut.u_ckpt.carry_hit && u_dut.u_ckpt.carry_bits_q != '0);
      c_two_entries :
      cover (bundle_out.valid[1] && bundle_out.uop[0].pos.ftq_idx != bundle_out.uop[1].pos.ftq_idx);
      c_replay_forced : cover (u_dut.load && (u_dut.lane_force & u_dut.live) != '0);
      c_replay_x0 :
      cover (u_dut.load && u_dut.lane_force[0] && u_dut.live[0] && bundle_in.uop[0].rd.valid &&
             !bundle_in.uop[0].rd.fp && bundle_in.uop[0].rd.idx == '0);
      c_replay_dropped : cover (restart.valid && !restart.mistaint && u_dut.force_q != '0);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      // restored map, two cycles after every redirect
      if (map_check) p_restore : assert (u_dut.map_now == model_map);

      // delivered micro-ops and their taints
      p_valid : assert (bundle_out.valid == exp_valid);
      if (exp_valid[0]) begin
        p_pos_0 : assert (bundle_out.uop[0].pos == exp_pos[0]);
        p_taint_0 : assert (bundle_out.uop[0].taint == exp_taint[0]);
      end
      if (exp_valid[1]) begin
        p_pos_1 : assert (bundle_out.uop[1].pos == exp_pos[1]);
        p_taint_1 : assert (bundle_out.uop[1].taint == exp_taint[1]);
      end
    end
  end

endmodule
