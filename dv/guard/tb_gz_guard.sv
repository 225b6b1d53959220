// =============================================================================
// tb_gz_guard.sv: fence guard testbench with a micro-op stream model
// =============================================================================

module tb_gz_guard;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Lanes = GzCfg.DeliverWidth;
  localparam int unsigned Resolves = GzCfg.ResolveLanes;
  localparam int unsigned Watchdog = 2000000;

  localparam int unsigned KindOff = 0;
  localparam int unsigned KindSerial = 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       flush;
  gz_restart_t                restart;
  gz_policy_t                 policy;
  gz_state_t                  state;
  gz_resolve_t [Resolves-1:0] resolve;
  gz_bundle_t                 bundle_in;
  logic        [   Lanes-1:0] taint_in;
  logic                       in_ready;
  gz_bundle_t                 bundle_out;
  logic                       out_ready;
  logic                       lpad_stall;

  gz_guard u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .restart_i     (restart),
      .policy_i      (policy),
      .state_i       (state),
      .resolve_i     (resolve),
      .bundle_i      (bundle_in),
      .rs1_taint_i   (taint_in),
      .bundle_ready_o(in_ready),
      .bundle_o      (bundle_out),
      .bundle_ready_i(out_ready),
      .lpad_stall_o  (lpad_stall)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned groups_target;
  int unsigned ready_pct;
  int unsigned idle_pct;
  int unsigned flush_permille;
  int unsigned reset_permille;
  int unsigned taint_pct;
  int unsigned load_pct;
  int unsigned jump_pct;
  int unsigned lpad_pct;
  int unsigned lpad_hit_pct;
  int unsigned gap_pct;
  int unsigned mispredict_pct;
  int unsigned resolve_pct;
  int unsigned policy_permille;
  int unsigned full_pct;

  // ===========================================================================
  // Counters
  // ===========================================================================

  int unsigned cycle;
  int unsigned errors;
  int unsigned uops_in;
  int unsigned uops_out;
  int unsigned groups_in;
  int unsigned fences_noalloc;
  int unsigned fences_serial;
  int unsigned fences_skipped;
  int unsigned jump_fences;
  int unsigned fences_u;
  int unsigned fences_s;
  int unsigned fences_m;
  int unsigned spill_groups;
  int unsigned lpad_passes;
  int unsigned holds;
  int unsigned released_early;
  int unsigned released_late;
  int unsigned held_mispredicts;
  int unsigned fault_passes;
  int unsigned misaligned_held;
  int unsigned illegal_held;
  int unsigned flushes;
  int unsigned resets;
  int unsigned first_cycle_takes;
  int unsigned ready_low;
  int unsigned closed_drops;

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Written from the fence and landing-pad rules, one micro-op at a time.
  gz_uop_t     expected   [$];
  gz_priv_e    m_priv;
  int unsigned m_kind;
  logic        m_lpad_on;
  int unsigned m_block;
  logic        m_wait;
  gz_pos_t     m_jump_pos;
  logic        m_jump_ok;
  // hold state: 0 none, 1 held, 2 released and not yet delivered
  int unsigned m_hold;
  gz_uop_t     m_hold_uop;
  logic        m_closed;

  function automatic logic model_is_load(input gz_op_e op);
    return op inside {OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD};
  endfunction

  function automatic logic model_is_control(input gz_op_e op);
    return op inside {OpJal, OpJalr, OpAuipcJalr, OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu};
  endfunction

  function automatic int unsigned policy_kind(input gz_priv_e priv);
    case (priv)
      PrivU:   return int'(policy.fence_u);
      PrivS:   return int'(policy.fence_s);
      default: return int'(policy.fence_m);
    endcase
  endfunction

  function automatic logic state_lpad(input gz_priv_e priv);
    case (priv)
      PrivU:   return state.lpad_en_u;
      PrivS:   return state.lpad_en_s;
      default: return state.lpad_en_m;
    endcase
  endfunction

  function automatic gz_uop_t model_fence(input gz_uop_t uop, input int unsigned kind);
    gz_uop_t fence;
    fence     = '0;
    fence.pos = uop.pos;
    fence.pc  = uop.pc;
    fence.op  = (kind == KindSerial) ? OpFenceSerial : OpFenceNoAlloc;
    return fence;
  endfunction

  function automatic gz_uop_t model_fault(input gz_uop_t uop);
    gz_uop_t fault;
    fault           = '0;
    fault.pos       = uop.pos;
    fault.pc        = uop.pc;
    fault.taint     = uop.taint;
    fault.op        = OpException;
    fault.exc_valid = 1'b1;
    fault.exc_cause = 5'd18;
    fault.exc_tval  = 64'd2;
    return fault;
  endfunction

  function automatic void model_clear();
    expected.delete();
    m_block   = KindOff;
    m_wait    = 1'b0;
    m_jump_ok = 1'b0;
    m_hold    = 0;
    m_closed  = 1'b0;
  endfunction

  function automatic void model_reset();
    model_clear();
    m_priv    = PrivM;
    m_kind    = KindOff;
    m_lpad_on = 1'b0;
  endfunction

  function automatic void model_uop(input gz_uop_t uop, input logic rs1_taint);
    int unsigned       need;
    logic        [4:0] jump_reg;

    // first micro-op after a jump that needs a landing pad
    if (m_wait) begin
      m_wait = 1'b0;
      // Zicfilp takes a landing pad only on a 4-byte boundary
      if ((uop.op == OpLpad && !uop.exc_valid && uop.pc[1:0] == 2'b00) ||
          (uop.exc_valid && uop.exc_cause != 5'd2)) begin
        if (uop.exc_valid) fault_passes++;
        else lpad_passes++;
      end else begin
        holds++;
        if (uop.exc_valid) illegal_held++;
        if (uop.op == OpLpad) misaligned_held++;
        m_closed   = 1'b1;
        m_hold_uop = model_fault(uop);
        if (m_jump_ok) begin
          expected.push_back(m_hold_uop);
          m_hold = 2;
          released_early++;
        end else begin
          m_hold = 1;
        end
        return;
      end
    end

    need = KindOff;
    if (!uop.exc_valid && m_kind != KindOff && uop.rs1.valid && rs1_taint) begin
      if (model_is_load(uop.op)) need = m_kind;
      else if (uop.op == OpJalr) need = KindSerial;
    end
    if (need > m_block) begin
      expected.push_back(model_fence(uop, need));
      m_block = need;
      if (need == KindSerial) fences_serial++;
      else fences_noalloc++;
      if (uop.op == OpJalr) jump_fences++;
      case (m_priv)
        PrivU:   fences_u++;
        PrivS:   fences_s++;
        default: fences_m++;
      endcase
    end else if (need != KindOff) begin
      fences_skipped++;
    end

    expected.push_back(uop);
    if (!uop.exc_valid && model_is_control(uop.op)) m_block = KindOff;

    jump_reg = (uop.op == OpAuipcJalr) ? uop.rd.idx : uop.rs1.idx;
    if (!uop.exc_valid && m_lpad_on && uop.pred_taken && (uop.op == OpJalr || uop.op == OpAuipcJalr)
        && !(jump_reg inside {5'd1, 5'd5, 5'd7})) begin
      m_wait     = 1'b1;
      m_jump_pos = uop.pos;
      m_jump_ok  = 1'b0;
    end
  endfunction

  function automatic void model_group(input gz_bundle_t bundle, input logic [Lanes-1:0] taint);
    int unsigned size_before;
    size_before = expected.size();
    groups_in++;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!bundle.valid[lane]) continue;
      uops_in++;
      if (m_closed) begin
        closed_drops++;
        continue;
      end
      model_uop(bundle.uop[lane], taint[lane]);
    end
    if (expected.size() - size_before > Lanes) spill_groups++;
  endfunction

  function automatic void model_resolve(input gz_resolve_t report);
    if (!report.valid || report.mispredict || report.pos != m_jump_pos) return;
    if (m_wait) m_jump_ok = 1'b1;
    if (m_hold == 1) begin
      m_jump_ok = 1'b1;
      expected.push_back(m_hold_uop);
      m_hold = 2;
      released_late++;
    end
  endfunction

  // ===========================================================================
  // Back-end model
  // ===========================================================================

  gz_pos_t jumps        [$];
  gz_pos_t branches     [$];
  int      trap_timer;
  logic    redirect_due;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic    first_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      jumps.delete();
      branches.delete();
      trap_timer   = -1;
      redirect_due = 1'b0;
    end else begin
      cycle++;

      // landing-pad stall against the hold state of the model
      if (m_hold == 1 && lpad_stall !== 1'b1) fail("landing-pad hold without a stall");
      if (m_hold == 0 && lpad_stall !== 1'b0) fail("stall without a held block");

      if (first_cycle) begin
        if (in_ready !== 1'b1) fail("input not ready in the first cycle after reset");
        if (bundle_in.valid != '0) first_cycle_takes++;
      end
      first_cycle = 1'b0;
      if (!in_ready) ready_low++;

      if (flush) begin
        flushes++;
        model_clear();
        if (restart.valid) m_priv = restart.priv;
        jumps.delete();
        branches.delete();
        trap_timer = -1;
      end else begin
        // output against the model
        if (((bundle_out.valid + 1'b1) & bundle_out.valid) != '0) begin
          fail($sformatf("output lanes %b with a gap", bundle_out.valid));
        end
        if (out_ready) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            gz_uop_t seen;
            if (!bundle_out.valid[lane]) continue;
            seen = bundle_out.uop[lane];
            uops_out++;
            if (expected.size() == 0) begin
              fail($sformatf("lane %0d op %s pc %h not expected", lane, seen.op.name(), seen.pc));
              continue;
            end
            if (seen !== expected[0]) begin
              fail($sformatf(
                   "lane %0d: op %s pc %h pos %h exc %b, model op %s pc %h pos %h exc %b",
                   lane,
                   seen.op.name(),
                   seen.pc,
                   seen.pos,
                   seen.exc_valid,
                   expected[0].op.name(),
                   expected[0].pc,
                   expected[0].pos,
                   expected[0].exc_valid
                   ));
            end
            void'(expected.pop_front());
            if (seen.exc_valid) begin
              if (m_hold == 2 && seen.exc_cause == 5'd18) m_hold = 0;
              if (trap_timer < 0) trap_timer = $urandom_range(1, 12);
            end else if (seen.op inside {OpJalr, OpAuipcJalr}) begin
              jumps.push_back(seen.pos);
            end else if (seen.op inside {OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu}) begin
              branches.push_back(seen.pos);
            end
          end
        end

        // resolutions come before the group of this edge
        for (int port = 0; port < Resolves; port++) model_resolve(resolve[port]);

        // input group
        if (bundle_in.valid != '0 && in_ready) model_group(bundle_in, taint_in);
      end

      // kinds and enables as the unit registers them
      m_kind    = policy_kind(m_priv);
      m_lpad_on = state_lpad(m_priv);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seq;
  logic        stream_stopped;
  int unsigned gap_timer;
  logic        last_was_jump;

  function automatic gz_pos_t seq_pos(input int unsigned number);
    gz_pos_t pos;
    pos.offset  = HalfOffW'(number % LineHalfs);
    pos.ftq_idx = FtqIdxW'((number / LineHalfs) % GzCfg.FtqEntries);
    return pos;
  endfunction

  function automatic gz_reg_t random_reg(input logic fp);
    gz_reg_t operand;
    operand.valid = 1'b1;
    operand.fp    = fp;
    case ($urandom_range(
        0, 5
    ))
      0:       operand.idx = 5'd1;
      1:       operand.idx = 5'd5;
      2:       operand.idx = 5'd7;
      default: operand.idx = 5'($urandom);
    endcase
    return operand;
  endfunction

  function automatic gz_uop_t make_uop();
    gz_uop_t uop;
    int unsigned pick;
    gz_op_e loads[] = '{OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD};
    gz_op_e others[] = '{
        OpSd,
        OpSw,
        OpAddi,
        OpAdd,
        OpScD,
        OpAmoaddW,
        OpCsrrw,
        OpFsd,
        OpLui,
        OpFence,
        OpMul,
        OpFaddD
    };
    gz_op_e branch_ops[] = '{OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu};

    uop       = '0;
    uop.pos   = seq_pos(seq);
    uop.pc    = {32'($urandom), 32'(seq)};
    uop.instr = 32'($urandom);
    uop.rvc   = 1'($urandom);
    uop.len   = uop.rvc ? 4'd2 : 4'd4;
    uop.imm   = {32'($urandom), 32'($urandom)};
    uop.taint = 1'($urandom);
    seq++;

    if (last_was_jump && $urandom_range(0, 99) < lpad_hit_pct) begin
      uop.op  = OpLpad;
      uop.imm = 64'($urandom_range(0, 1 << 20));
      return uop;
    end

    pick = $urandom_range(0, 99);
    if (pick < load_pct) begin
      uop.op  = loads[$urandom_range(0, loads.size()-1)];
      uop.rd  = random_reg(uop.op inside {OpFlw, OpFld});
      uop.rs1 = random_reg(1'b0);
    end else if (pick < load_pct + jump_pct) begin
      case ($urandom_range(
          0, 5
      ))
        0: begin
          uop.op = OpJal;
          uop.rd = random_reg(1'b0);
        end
        1, 2: begin
          uop.op  = branch_ops[$urandom_range(0, branch_ops.size()-1)];
          uop.rs1 = random_reg(1'b0);
          uop.rs2 = random_reg(1'b0);
        end
        3: begin
          uop.op    = OpAuipcJalr;
          uop.fused = 1'b1;
          uop.rd    = random_reg(1'b0);
        end
        default: begin
          uop.op  = OpJalr;
          uop.rd  = random_reg(1'b0);
          uop.rs1 = random_reg(1'b0);
        end
      endcase
      uop.pred_taken = (uop.op inside {OpJal, OpJalr, OpAuipcJalr}) ? ($urandom_range(0, 9) != 0) :
          1'($urandom);
      if (uop.pred_taken) uop.pred_target = {32'($urandom), 32'($urandom)};
    end else if (pick < load_pct + jump_pct + 3) begin
      uop.op        = OpException;
      uop.exc_valid = 1'b1;
      case ($urandom_range(
          0, 2
      ))
        0:       uop.exc_cause = 5'd1;
        1:       uop.exc_cause = 5'd12;
        default: uop.exc_cause = 5'd2;
      endcase
      uop.exc_tval = {32'($urandom), 32'($urandom)};
      uop.imm      = '0;
    end else if (pick < load_pct + jump_pct + 3 + lpad_pct) begin
      uop.op  = OpLpad;
      uop.imm = 64'($urandom_range(0, 1 << 20));
    end else begin
      uop.op  = others[$urandom_range(0, others.size()-1)];
      uop.rd  = random_reg(1'b0);
      uop.rs1 = random_reg(1'b0);
      uop.rs2 = random_reg(1'b0);
    end
    return uop;
  endfunction

  task automatic new_group();
    int unsigned count;
    bundle_in = '0;
    taint_in  = '0;
    count     = ($urandom_range(0, 99) < full_pct) ? Lanes : $urandom_range(1, Lanes);
    for (int lane = 0; lane < count; lane++) begin
      gz_uop_t uop;
      uop                   = make_uop();
      bundle_in.valid[lane] = 1'b1;
      bundle_in.uop[lane]   = uop;
      taint_in[lane]        = ($urandom_range(0, 99) < taint_pct);
      last_was_jump         = uop.op inside {OpJalr, OpAuipcJalr} && uop.pred_taken;
      if (uop.exc_valid) begin
        // nothing younger comes from decode until the redirect
        stream_stopped = 1'b1;
        break;
      end
      if (last_was_jump && $urandom_range(0, 99) < gap_pct) begin
        // a cold target: the jump can resolve before its block arrives
        gap_timer = $urandom_range(1, 40);
        break;
      end
    end
  endtask

  function automatic gz_resolve_t make_report(input gz_pos_t pos, input gz_cfi_e kind,
                                              input logic mispredict);
    gz_resolve_t report;
    report            = '0;
    report.valid      = 1'b1;
    report.pos        = pos;
    report.kind       = kind;
    report.taken      = 1'b1;
    report.target     = {32'($urandom), 32'($urandom)};
    report.mispredict = mispredict;
    return report;
  endfunction

  task automatic random_policy();
    policy.fence_u  = gz_fence_e'($urandom_range(0, 2));
    policy.fence_s  = gz_fence_e'($urandom_range(0, 2));
    policy.fence_m  = gz_fence_e'($urandom_range(0, 2));
    state.lpad_en_u = ($urandom_range(0, 99) < 70);
    state.lpad_en_s = ($urandom_range(0, 99) < 70);
    state.lpad_en_m = ($urandom_range(0, 99) < 70);
  endtask

  function automatic gz_priv_e random_priv();
    case ($urandom_range(
        0, 2
    ))
      0:       return PrivU;
      1:       return PrivS;
      default: return PrivM;
    endcase
  endfunction

  // One cycle of every input, driven at the falling edge.
  task automatic drive_cycle(input logic taken, input logic was_flush, input logic generate_on);
    logic redirect_now;

    // redirect: a mispredict seen last cycle, a trap, or a random one
    redirect_now = redirect_due;
    redirect_due = 1'b0;
    if (trap_timer == 0) redirect_now = 1'b1;
    if (trap_timer > 0) trap_timer--;
    if ($urandom_range(0, 999) < flush_permille) redirect_now = 1'b1;
    if (was_flush) redirect_now = 1'b0;

    flush   = redirect_now;
    restart = '0;
    if (redirect_now) begin
      restart.valid     = 1'b1;
      restart.prev_priv = m_priv;
      restart.priv      = ($urandom_range(0, 1) == 0) ? m_priv : random_priv();
      restart.trap      = (restart.priv != m_priv);
      trap_timer        = -1;
      if ($urandom_range(0, 3) == 0) random_policy();
    end else if ($urandom_range(0, 999) < policy_permille) begin
      random_policy();
    end

    // resolution lanes, none in a flush cycle
    resolve = '0;
    if (!redirect_now) begin
      for (int port = 0; port < Resolves; port++) begin
        if ($urandom_range(0, 99) >= resolve_pct) continue;
        if (jumps.size() != 0 && $urandom_range(0, 3) != 0) begin
          int unsigned index;
          logic        mispredict;
          index         = $urandom_range(0, jumps.size() - 1);
          mispredict    = ($urandom_range(0, 99) < mispredict_pct);
          resolve[port] = make_report(jumps[index], CfiInd, mispredict);
          jumps.delete(index);
          if (mispredict) begin
            if (m_hold == 1 && resolve[port].pos == m_jump_pos) held_mispredicts++;
            redirect_due = 1'b1;
            break;
          end
        end else if (branches.size() != 0) begin
          int unsigned index;
          index               = $urandom_range(0, branches.size() - 1);
          resolve[port]       = make_report(branches[index], CfiCond, 1'b0);
          resolve[port].taken = 1'($urandom);
          branches.delete(index);
        end
      end
    end

    // decode side holds its group until taken, and drops it at a flush
    if (redirect_now || was_flush) stream_stopped = 1'b0;
    if (redirect_now) begin
      bundle_in     = '0;
      taint_in      = '0;
      last_was_jump = 1'b0;
      gap_timer     = 0;
    end else if (taken || bundle_in.valid == '0) begin
      bundle_in = '0;
      taint_in  = '0;
      if (gap_timer > 0) gap_timer--;
      else if (generate_on && !stream_stopped && $urandom_range(0, 99) >= idle_pct) new_group();
    end

    out_ready = ($urandom_range(0, 99) < ready_pct);
  endtask

  task automatic run_groups(input int unsigned target);
    logic taken;
    logic was_flush;
    while (groups_in < target) begin
      @(posedge clk);
      taken     = (bundle_in.valid != '0) && in_ready;
      was_flush = flush;
      @(negedge clk);
      if (reset_permille != 0 && $urandom_range(0, 999) < reset_permille) begin
        reset_pulse();
      end else begin
        drive_cycle(taken, was_flush, 1'b1);
      end
    end
  endtask

  task automatic reset_pulse();
    rst_n     = 1'b0;
    flush     = 1'b0;
    restart   = '0;
    resolve   = '0;
    bundle_in = '0;
    taint_in  = '0;
    resets++;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n          = 1'b1;
    stream_stopped = 1'b0;
    gap_timer      = 0;
    last_was_jump  = 1'b0;
    first_cycle    = 1'b1;
    // a group in the first cycle after reset
    new_group();
    out_ready = ($urandom_range(0, 99) < ready_pct);
  endtask

  // Stop new groups and let the back end finish every hold and trap.
  task automatic drain();
    logic        taken;
    logic        was_flush;
    int unsigned quiet;
    ready_pct       = 100;
    flush_permille  = 0;
    policy_permille = 0;
    quiet           = 0;
    while (quiet < 60) begin
      @(posedge clk);
      taken     = (bundle_in.valid != '0) && in_ready;
      was_flush = flush;
      @(negedge clk);
      drive_cycle(taken, was_flush, 1'b0);
      if (expected.size() == 0 && m_hold == 0 && bundle_in.valid == '0 && trap_timer < 0 &&
          !redirect_due)
        quiet++;
      else quiet = 0;
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string name;

    errors            = 0;
    cycle             = 0;
    uops_in           = 0;
    uops_out          = 0;
    groups_in         = 0;
    fences_noalloc    = 0;
    fences_serial     = 0;
    fences_skipped    = 0;
    jump_fences       = 0;
    fences_u          = 0;
    fences_s          = 0;
    fences_m          = 0;
    spill_groups      = 0;
    lpad_passes       = 0;
    holds             = 0;
    released_early    = 0;
    released_late     = 0;
    held_mispredicts  = 0;
    fault_passes      = 0;
    misaligned_held   = 0;
    illegal_held      = 0;
    flushes           = 0;
    resets            = 0;
    first_cycle_takes = 0;
    ready_low         = 0;
    closed_drops      = 0;
    seq               = 0;
    stream_stopped    = 1'b0;
    gap_timer         = 0;
    last_was_jump     = 1'b0;
    first_cycle       = 1'b0;
    trap_timer        = -1;
    redirect_due      = 1'b0;

    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("groups=%d", groups_target)) groups_target = 20000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 10;
    if (!$value$plusargs("flush_permille=%d", flush_permille)) flush_permille = 10;
    if (!$value$plusargs("reset_permille=%d", reset_permille)) reset_permille = 0;
    if (!$value$plusargs("taint_pct=%d", taint_pct)) taint_pct = 30;
    if (!$value$plusargs("load_pct=%d", load_pct)) load_pct = 30;
    if (!$value$plusargs("jump_pct=%d", jump_pct)) jump_pct = 15;
    if (!$value$plusargs("lpad_pct=%d", lpad_pct)) lpad_pct = 3;
    if (!$value$plusargs("lpad_hit_pct=%d", lpad_hit_pct)) lpad_hit_pct = 50;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 30;
    if (!$value$plusargs("mispredict_pct=%d", mispredict_pct)) mispredict_pct = 10;
    if (!$value$plusargs("resolve_pct=%d", resolve_pct)) resolve_pct = 20;
    if (!$value$plusargs("policy_permille=%d", policy_permille)) policy_permille = 5;
    if (!$value$plusargs("full_pct=%d", full_pct)) full_pct = 60;

    rst_n     = 1'b0;
    flush     = 1'b0;
    restart   = '0;
    resolve   = '0;
    bundle_in = '0;
    taint_in  = '0;
    out_ready = 1'b0;
    policy    = '0;
    state     = '0;
    random_policy();
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;
    first_cycle = 1'b1;
    new_group();
    out_ready = 1'b1;

    run_groups(groups_target);
    drain();

    $display("FIGURE guard %s: %0d groups, %0d micro-ops in, %0d out, %0d spilled groups", name,
             groups_in, uops_in, uops_out, spill_groups);
    $display(
        "FIGURE guard %s: fences %0d no-allocate, %0d serializing (%0d at jumps), %0d redundant",
        name, fences_noalloc, fences_serial, jump_fences, fences_skipped);
    $display("FIGURE guard %s: fences by privilege %0d U, %0d S, %0d M", name, fences_u, fences_s,
             fences_m);
    $display(
        "FIGURE guard %s: landing pads %0d passed, %0d fault passes, %0d held (%0d illegal, %0d misaligned), %0d released before, %0d after, %0d mispredicted",
        name, lpad_passes, fault_passes, holds, illegal_held, misaligned_held, released_early,
        released_late, held_mispredicts);
    $display(
        "FIGURE guard %s: %0d flushes, %0d resets, %0d first-cycle groups, %0d ready-low cycles, %0d dropped",
        name, flushes, resets, first_cycle_takes, ready_low, closed_drops);

    // every scenario the test is named for must have happened
    if (uops_out == 0 || flushes == 0) fail("no traffic or no flush");
    if (name inside {"random", "fences", "backpressure", "reset"}) begin
      if (fences_noalloc == 0 || fences_serial == 0 || fences_skipped == 0 || jump_fences == 0) begin
        fail("a fence case was never reached");
      end
      if (spill_groups == 0) fail("no group spilled past 8 slots");
      if (fences_u == 0 || fences_s == 0 || fences_m == 0) fail("a privilege placed no fence");
    end
    if (name inside {"random", "lpad", "backpressure", "reset"}) begin
      if (lpad_passes == 0 || holds == 0 || released_early == 0 || released_late == 0 ||
          held_mispredicts == 0 || misaligned_held == 0) begin
        fail("a landing-pad case was never reached");
      end
    end
    if (name == "backpressure" && ready_low == 0) fail("input was never stalled");
    if (name == "reset" && (resets == 0 || first_cycle_takes == 0)) fail("no reset in traffic");
    if (expected.size() != 0) fail($sformatf("%0d micro-ops never delivered", expected.size()));

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

endmodule
