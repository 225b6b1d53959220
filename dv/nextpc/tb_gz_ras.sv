// =============================================================================
// tb_gz_ras.sv: return stack bench with a reference stack model
// =============================================================================

module tb_gz_ras;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Depth = GzCfg.RasDepth;
  localparam int unsigned Stacks = 3;
  localparam int unsigned EpochW = RasEpochW;
  localparam int unsigned Epochs = 2 ** EpochW;
  localparam int unsigned SoakCycles = 40000;
  localparam int unsigned Saved = 64;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       clear;
  logic                       repair;
  gz_priv_e                   repair_priv;
  logic       [  RasPtrW-1:0] repair_top;
  logic       [RasCountW-1:0] repair_count;
  gz_vaddr_t                  repair_value;
  logic       [   EpochW-1:0] repair_epoch;
  gz_ras_op_e                 repair_op;
  gz_vaddr_t                  repair_link;
  gz_priv_e                   priv;
  logic                       op_valid;
  gz_ras_op_e                 op;
  gz_vaddr_t                  link;
  logic       [  RasPtrW-1:0] top;
  logic       [RasCountW-1:0] count;
  gz_vaddr_t                  value;
  logic       [   EpochW-1:0] epoch;

  gz_ras u_ras (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .repair_i      (repair),
      .repair_priv_i (repair_priv),
      .repair_top_i  (repair_top),
      .repair_count_i(repair_count),
      .repair_value_i(repair_value),
      .repair_epoch_i(repair_epoch),
      .repair_op_i   (repair_op),
      .repair_link_i (repair_link),
      .priv_i        (priv),
      .op_valid_i    (op_valid),
      .op_i          (op),
      .link_i        (link),
      .top_o         (top),
      .count_o       (count),
      .value_o       (value),
      .epoch_o       (epoch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Each stack is kept as its entries, top pointer and count. The model
  // counts clears without bound and gives every checkpoint the number of
  // clears before it, so a stale checkpoint is found by that number alone.
  typedef struct {
    int unsigned top;
    int unsigned count;
    gz_vaddr_t   entry[Depth];
  } model_stack_t;

  typedef struct {
    gz_priv_e          priv;
    int unsigned       top;
    int unsigned       count;
    gz_vaddr_t         value;
    logic [EpochW-1:0] epoch;
    longint unsigned   clears;
  } ckpt_t;

  model_stack_t    stacks                [Stacks];
  longint unsigned clears;
  ckpt_t           saved                 [     $];
  longint unsigned errors;
  longint unsigned cycle;
  longint unsigned stale_repairs;
  longint unsigned fresh_repairs;
  longint unsigned adjacent_clear_repair;
  longint unsigned adjacent_repair_clear;
  bit              clear_last;
  bit              repair_last;

  function automatic int unsigned stack_of(input gz_priv_e which);
    case (which)
      PrivU:   return 0;
      PrivS:   return 1;
      default: return 2;
    endcase
  endfunction

  function automatic void apply(ref model_stack_t stack, input gz_ras_op_e action,
                                input gz_vaddr_t address);
    case (action)
      RasPush: begin
        stack.top              = (stack.top + 1) % Depth;
        stack.entry[stack.top] = address;
        if (stack.count < Depth) stack.count++;
      end
      RasPop: begin
        stack.top = (stack.top + Depth - 1) % Depth;
        if (stack.count > 0) stack.count--;
      end
      RasPopPush: begin
        stack.entry[stack.top] = address;
        if (stack.count == 0) stack.count = 1;
      end
      default: ;
    endcase
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================

  // The repair acts first, then the clear, and the outputs show that state
  // for the P0 privilege. The P0 action follows at the clock edge.
  task automatic step(input bit do_clear, input bit do_repair, input ckpt_t ckpt,
                      input gz_ras_op_e do_repair_op, input gz_vaddr_t do_repair_link,
                      input gz_priv_e do_priv, input bit do_op, input gz_ras_op_e do_op_kind,
                      input gz_vaddr_t do_link);
    model_stack_t base;
    int unsigned  index;
    ckpt_t        taken;

    @(negedge clk);
    clear        = do_clear;
    repair       = do_repair;
    repair_priv  = ckpt.priv;
    repair_top   = RasPtrW'(ckpt.top);
    repair_count = RasCountW'(ckpt.count);
    repair_value = ckpt.value;
    repair_epoch = ckpt.epoch;
    repair_op    = do_repair_op;
    repair_link  = do_repair_link;
    priv         = do_priv;
    op_valid     = do_op;
    op           = do_op_kind;
    link         = do_link;

    if (do_repair) begin
      index                         = stack_of(ckpt.priv);
      stacks[index].top             = ckpt.top;
      stacks[index].count           = (ckpt.clears < clears) ? 0 : ckpt.count;
      stacks[index].entry[ckpt.top] = ckpt.value;
      apply(stacks[index], do_repair_op, do_repair_link);
      if (ckpt.clears < clears) stale_repairs++;
      else fresh_repairs++;
      if (clear_last) adjacent_clear_repair++;
    end
    if (do_clear) begin
      for (int stack = 0; stack < Stacks; stack++) stacks[stack].count = 0;
      if (repair_last) adjacent_repair_clear++;
    end

    #1;
    base = stacks[stack_of(do_priv)];
    if (int'(count) != int'(base.count)) fail($sformatf("count %0d, model %0d", count, base.count));
    if (int'(top) != int'(base.top)) fail($sformatf("top %0d, model %0d", top, base.top));
    if (base.count != 0 && value !== base.entry[base.top])
      fail($sformatf("top entry %h, model %h", value, base.entry[base.top]));

    // the checkpoint of a block allocated in this cycle
    taken = '{
        priv: do_priv,
        top: base.top,
        count: base.count,
        value: value,
        epoch: epoch,
        clears: clears
    };

    @(posedge clk);
    cycle++;
    if (do_clear) clears++;
    if (do_op) apply(stacks[stack_of(do_priv)], do_op_kind, do_link);
    saved.push_back(taken);
    if (saved.size() > Saved) void'(saved.pop_front());
    clear_last  = do_clear;
    repair_last = do_repair;
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  ckpt_t none;

  function automatic gz_vaddr_t next_link();
    return {$urandom(), $urandom()} & ~gz_vaddr_t'(1);
  endfunction

  task automatic idle(input gz_priv_e which);
    step(0, 0, none, RasNone, '0, which, 0, RasNone, '0);
  endtask

  task automatic push(input gz_priv_e which);
    step(0, 0, none, RasNone, '0, which, 1, RasPush, next_link());
  endtask

  task automatic clear_only(input gz_priv_e which);
    step(1, 0, none, RasNone, '0, which, 0, RasNone, '0);
  endtask

  task automatic repair_only(input ckpt_t ckpt, input gz_ras_op_e action, input bit with_clear);
    step(with_clear, 1, ckpt, action, next_link(), ckpt.priv, 0, RasNone, '0);
  endtask

  task automatic expect_count(input int unsigned want, input string label);
    if (int'(count) != int'(want))
      fail($sformatf("%s: count %0d, expected %0d", label, count, want));
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // A checkpoint taken with three links on the stack, then a fourth push,
  // then the clear and the repair in the given order.
  task automatic clear_and_repair(input gz_priv_e which, input int order, input gz_ras_op_e action);
    ckpt_t ckpt;
    for (int index = 0; index < 3; index++) push(which);
    idle(which);
    ckpt = saved[$];
    push(which);
    case (order)
      0: begin
        clear_only(which);
        repair_only(ckpt, action, 0);
      end
      1: begin
        repair_only(ckpt, action, 0);
        clear_only(which);
      end
      default: repair_only(ckpt, action, 1);
    endcase
    idle(which);
    expect_count((order == 0 && action == RasPush) ? 1 : 0, $sformatf("order %0d", order));
  endtask

  // A checkpoint taken after the clear still restores its links.
  task automatic fresh_after_clear(input gz_priv_e which);
    ckpt_t ckpt;
    clear_only(which);
    push(which);
    push(which);
    idle(which);
    ckpt = saved[$];
    push(which);
    repair_only(ckpt, RasNone, 0);
    idle(which);
    expect_count(2, "checkpoint after the clear");
  endtask

  // A stale repair of one stack leaves another that the clear emptied empty.
  task automatic stale_other_stack();
    ckpt_t ckpt;
    push(PrivU);
    push(PrivU);
    idle(PrivU);
    ckpt = saved[$];
    clear_only(PrivS);
    step(0, 1, ckpt, RasNone, '0, PrivS, 1, RasPush, next_link());
    idle(PrivU);
    expect_count(0, "stale repair of U beside a push in S");
  endtask

  // ===========================================================================
  // Random soak
  // ===========================================================================

  // A repair takes one of the recent checkpoints. The FTQ never holds a
  // checkpoint across two domain switches, which make four clears, so the
  // soak only picks checkpoints that fewer clears than the epoch count have
  // passed.
  task automatic soak();
    for (int unsigned index = 0; index < SoakCycles; index++) begin
      bit          do_clear;
      bit          do_repair;
      bit          do_op;
      ckpt_t       ckpt;
      gz_priv_e    which;
      gz_ras_op_e  action;
      gz_ras_op_e  repair_action;
      int          pick;
      int unsigned roll;

      roll      = $urandom_range(99);
      do_clear  = roll < 6;
      do_repair = $urandom_range(99) < 25 && saved.size() > 0;
      ckpt      = none;
      if (do_repair) begin
        do_repair = 0;
        for (int tries = 0; tries < 8 && !do_repair; tries++) begin
          pick = $urandom_range(saved.size() - 1);
          if (clears - saved[pick].clears < Epochs) begin
            ckpt      = saved[pick];
            do_repair = 1;
          end
        end
      end
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: action = RasPush;
        4, 5, 6:    action = RasPop;
        7:          action = RasPopPush;
        default:    action = RasNone;
      endcase
      case ($urandom_range(
          3
      ))
        0:       repair_action = RasPush;
        1:       repair_action = RasPop;
        2:       repair_action = RasPopPush;
        default: repair_action = RasNone;
      endcase
      which = ($urandom_range(3) == 0) ? PrivU : (($urandom_range(1) == 0) ? PrivS : PrivM);
      if (do_repair && $urandom_range(1) == 0) which = ckpt.priv;
      do_op = $urandom_range(99) < 60;
      step(do_clear, do_repair, ckpt, repair_action, next_link(), which, do_op, action,
           next_link());
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    none         = '{priv: PrivM, top: 0, count: 0, value: '0, epoch: '0, clears: 0};
    errors       = 0;
    cycle        = 0;
    clears       = 0;
    clear        = 0;
    repair       = 0;
    repair_priv  = PrivM;
    repair_top   = '0;
    repair_count = '0;
    repair_value = '0;
    repair_epoch = '0;
    repair_op    = RasNone;
    repair_link  = '0;
    priv         = PrivM;
    op_valid     = 0;
    op           = RasNone;
    link         = '0;
    for (int stack = 0; stack < Stacks; stack++) begin
      stacks[stack].top   = 0;
      stacks[stack].count = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int order = 0; order < 3; order++) begin
      clear_and_repair(PrivM, order, RasNone);
      clear_and_repair(PrivS, order, RasPush);
      clear_and_repair(PrivU, order, RasPop);
    end
    fresh_after_clear(PrivM);
    stale_other_stack();
    if (errors == 0) $display("directed clear and repair cases: no error");
    soak();

    $display("repairs: %0d from stale checkpoints, %0d from fresh ones", stale_repairs,
             fresh_repairs);
    $display("repair one cycle after a clear %0d times, clear one cycle after a repair %0d times",
             adjacent_clear_repair, adjacent_repair_clear);
    if (stale_repairs < 100) fail($sformatf("only %0d stale repairs", stale_repairs));
    if (adjacent_clear_repair < 10 || adjacent_repair_clear < 10)
      fail("too few clears and repairs in adjacent cycles");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
