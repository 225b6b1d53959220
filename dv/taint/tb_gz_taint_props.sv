// =============================================================================
// tb_gz_taint_props.sv: random stimulus for the taint restore properties
// =============================================================================

module tb_gz_taint_props;

  import gz_pkg::*;

  // ===========================================================================
  // Size, as in the proof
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
  localparam int unsigned RegCount = 4;
  localparam int unsigned Offsets = 4;
  localparam gz_cfg_t Cfg = taint_cfg(Entries, Lanes);
  localparam int unsigned MapW = 2 * RegCount;

  typedef struct packed {
    logic [Lanes-1:0]    valid;
    gz_uop_t [Lanes-1:0] uop;
  } bundle_t;

  // ===========================================================================
  // Free choices
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  logic        [Lanes-1:0]      in_valid;
  logic        [Lanes-1:0]      new_block;
  logic        [Lanes-1:0][1:0] start_off;
  logic        [Lanes-1:0][1:0] step;
  logic        [Lanes-1:0][2:0] op_sel;
  logic        [Lanes-1:0][3:0] reg_valid;
  logic        [Lanes-1:0][3:0] reg_fp;
  logic        [Lanes-1:0][7:0] reg_idx;
  logic        [Lanes-1:0]      force_taint;
  logic                         restart_req;
  logic        [      1:0]      restart_idx;
  logic        [      1:0]      restart_off;
  logic                         restart_survive;
  logic        [      1:0]      restart_kind;
  logic        [      1:0]      priv;
  logic        [      1:0]      prev_priv;
  logic                         head_step;
  logic                         out_ready;
  gz_policy_t                   policy;

  // ===========================================================================
  // Model, device and properties
  // ===========================================================================

  bundle_t                      bundle_in;
  bundle_t                      bundle_out;
  logic                         ready;
  gz_restart_t                  restart;
  logic                         flush;
  gz_ftq_idx_t                  head;
  logic        [ MapW-1:0]      model_map;
  logic                         map_check;
  logic        [Lanes-1:0]      exp_valid;
  logic        [Lanes-1:0]      exp_taint;
  gz_pos_t     [Lanes-1:0]      exp_pos;
  logic        [Lanes-1:0]      out_taint;
  gz_pos_t     [Lanes-1:0]      out_pos;

  gz_taint_model #(
      .Entries (Entries),
      .Lanes   (Lanes),
      .RegCount(RegCount),
      .Offsets (Offsets),
      .bundle_t(bundle_t)
  ) u_model (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (in_valid),
      .new_block_i      (new_block),
      .start_off_i      (start_off),
      .step_i           (step),
      .op_sel_i         (op_sel),
      .reg_valid_i      (reg_valid),
      .reg_fp_i         (reg_fp),
      .reg_idx_i        (reg_idx),
      .force_i          (force_taint),
      .restart_req_i    (restart_req),
      .restart_idx_i    (restart_idx),
      .restart_off_i    (restart_off),
      .restart_survive_i(restart_survive),
      .restart_kind_i   (restart_kind),
      .priv_i           (priv),
      .prev_priv_i      (prev_priv),
      .head_step_i      (head_step),
      .ready_i          (ready),
      .out_ready_i      (out_ready),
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
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .kill_i        ('0),
      .restart_i     (restart),
      .policy_i      (policy),
      .ftq_head_i    (head),
      .bundle_i      (bundle_in),
      .bundle_ready_o(ready),
      .bundle_o      (bundle_out),
      .bundle_ready_i(out_ready)
  );

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      out_taint[lane] = bundle_out.uop[lane].taint;
      out_pos[lane]   = bundle_out.uop[lane].pos;
    end
  end

  gz_taint_sva #(
      .Lanes(Lanes),
      .MapW (MapW)
  ) u_sva (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .restart_valid_i  (restart.valid),
      .map_i            (u_dut.map_now),
      .valid_i          (bundle_out.valid),
      .taint_i          (out_taint),
      .pos_i            (out_pos),
      .model_map_check_i(map_check),
      .model_map_i      (model_map),
      .exp_valid_i      (exp_valid),
      .exp_taint_i      (exp_taint),
      .exp_pos_i        (exp_pos)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  int unsigned cycles;
  int unsigned restart_rate;
  int unsigned reset_rate;
  int unsigned restarts;
  int unsigned restores_nonzero;
  int unsigned replays_forced;
  int unsigned replays_dropped;
  int unsigned delivered;
  int unsigned resets;

  task automatic draw();
    in_valid        = 2'($urandom);
    new_block       = ($urandom_range(0, 3) == 0) ? 2'($urandom) : '0;
    start_off       = 4'($urandom);
    step            = 4'($urandom);
    op_sel          = 6'($urandom);
    reg_valid       = 8'($urandom);
    reg_fp          = 8'($urandom);
    reg_idx         = 16'($urandom);
    force_taint     = ($urandom_range(0, 7) == 0) ? 2'($urandom) : '0;
    restart_req     = $urandom_range(1, 100) <= restart_rate;
    restart_idx     = 2'($urandom);
    restart_off     = 2'($urandom);
    restart_survive = 1'($urandom);
    restart_kind    = 2'($urandom);
    priv            = 2'($urandom);
    prev_priv       = 2'($urandom);
    head_step       = $urandom_range(0, 3) == 0;
    out_ready       = $urandom_range(0, 3) != 0;
    if ($urandom_range(0, 99) == 0) begin
      policy                     = '0;
      policy.taint_trap_args     = 1'($urandom);
      policy.taint_arg_mask[3:0] = 4'($urandom);
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    if (!$value$plusargs("restart=%d", restart_rate)) restart_rate = 30;
    if (!$value$plusargs("reset=%d", reset_rate)) reset_rate = 0;
    policy                     = '0;
    policy.taint_trap_args     = 1'b1;
    policy.taint_arg_mask[3:0] = 4'b1010;
    draw();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (rst_n && restart.valid) restarts++;
      if (rst_n && !flush)
        for (int lane = 0; lane < Lanes; lane++) if (exp_valid[lane] && out_ready) delivered++;
      if (rst_n && map_check && model_map != '0) restores_nonzero++;
      if (rst_n && u_dut.load && (u_dut.lane_force & u_dut.live) != '0) replays_forced++;
      if (rst_n && restart.valid && !restart.mistaint && u_dut.force_q != '0) replays_dropped++;
      #1;
      if (reset_rate != 0 && $urandom_range(1, 10000) <= reset_rate) begin
        rst_n = 1'b0;
        resets++;
        #2 rst_n = 1'b1;
      end
      draw();
    end

    $display("restarts %0d, delivered %0d, resets %0d, checks with a tainted map %0d", restarts,
             delivered, resets, restores_nonzero);
    $display("replayed loads forced %0d, replay flags dropped by a later redirect %0d",
             replays_forced, replays_dropped);
    if (restarts == 0 || delivered == 0 || restores_nonzero == 0 || replays_forced == 0 ||
        replays_dropped == 0)
      $display("TEST FAILED: the stimulus reached no redirect, tainted map, replay or dropped replay");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
