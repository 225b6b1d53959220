// =============================================================================
// tb_gz_nextpc_pred.sv: prediction testbench with a program-driven back end
// =============================================================================

module tb_gz_nextpc_pred;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Entries = GzCfg.FtqEntries;
  localparam int unsigned Lanes = GzCfg.ResolveLanes;
  localparam int unsigned Depth = GzCfg.RasDepth;
  localparam int unsigned DeliverDelay = 6;
  localparam int unsigned Watchdog = 200000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  gz_trap_t                           trap;
  gz_resolve_t     [     Lanes-1:0]   resolve;
  gz_mistaint_t                       mistaint;
  gz_commit_t                         commit;
  gz_dec_corr_t                       dec_corr;
  gz_dec_corr_t                       uopc_corr;
  gz_rewind_t                         rewind;
  logic                               lpad_stall;
  gz_policy_t                         policy;
  gz_flush_req_t                      flush_req;
  gz_fetch_req_t                      fetch_req;
  logic                               fetch_ready;
  logic                               flush;
  gz_kill_t                           kill;
  logic                               trap_hold;
  gz_ftq_idx_t                        ftq_head;
  gz_inval_t                          inval;
  gz_pred_req_t                       pred_req;
  logic                               pred_flush;
  gz_btb_rsp_t                        btb_rsp;
  gz_tage_rsp_t                       tage_rsp;
  logic                               tage_ready;
  gz_hist_update_t                    hist_update;
  gz_btb_train_t                      btb_train;
  logic                               btb_train_ready;
  gz_ind_train_t                      ind_train;
  logic                               ind_train_ready;
  gz_tage_train_t                     tage_train;
  logic                               tage_train_ready;
  logic                               ras_clear;
  logic                               ras_repair;
  gz_priv_e                           ras_repair_priv;
  logic            [   RasPtrW-1:0]   ras_repair_top;
  logic            [ RasCountW-1:0]   ras_repair_count;
  gz_vaddr_t                          ras_repair_value;
  logic [RasEpochW-1:0]         ras_repair_epoch;
  gz_ras_op_e                         ras_repair_op;
  gz_vaddr_t                          ras_repair_link;
  gz_priv_e                           ras_priv;
  logic                               ras_op_valid;
  gz_ras_op_e                         ras_op;
  gz_vaddr_t                          ras_link;
  logic            [   RasPtrW-1:0]   ras_top;
  logic            [ RasCountW-1:0]   ras_count;
  gz_vaddr_t                          ras_value;
  logic [RasEpochW-1:0]         ras_epoch;

  gz_nextpc u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .trap_i            (trap),
      .resolve_i         (resolve),
      .mistaint_i        (mistaint),
      .commit_i          (commit),
      .dec_corr_i        (dec_corr),
      .uopc_corr_i       (uopc_corr),
      .rewind_i          (rewind),
      .lpad_stall_i      (lpad_stall),
      .policy_i          (policy),
      .flush_req_i       (flush_req),
      .fetch_req_o       (fetch_req),
      .fetch_req_ready_i (fetch_ready),
      .copy_valid_i      (1'b0),
      .copy_idx_i        ('0),
      .copy_lap_i        (1'b0),
      .pred_req_o        (pred_req),
      .pred_flush_o      (pred_flush),
      .btb_rsp_i         (btb_rsp),
      .tage_rsp_i        (tage_rsp),
      .tage_ready_i      (tage_ready),
      .hist_update_o     (hist_update),
      .btb_train_o       (btb_train),
      .btb_train_ready_i (btb_train_ready),
      .ind_train_o       (ind_train),
      .ind_train_ready_i (ind_train_ready),
      .tage_train_o      (tage_train),
      .tage_train_ready_i(tage_train_ready),
      .ras_clear_o       (ras_clear),
      .ras_repair_o      (ras_repair),
      .ras_repair_priv_o (ras_repair_priv),
      .ras_repair_top_o  (ras_repair_top),
      .ras_repair_count_o(ras_repair_count),
      .ras_repair_value_o(ras_repair_value),
      .ras_repair_epoch_o(ras_repair_epoch),
      .ras_repair_op_o   (ras_repair_op),
      .ras_repair_link_o (ras_repair_link),
      .ras_priv_o        (ras_priv),
      .ras_op_valid_o    (ras_op_valid),
      .ras_op_o          (ras_op),
      .ras_link_o        (ras_link),
      .ras_top_i         (ras_top),
      .ras_count_i       (ras_count),
      .ras_value_i       (ras_value),
      .ras_epoch_i(ras_epoch),
      .flush_o           (flush),
      .kill_o            (kill),
      .cut_o             (),
      .trap_hold_o       (trap_hold),
      .ftq_head_o        (ftq_head),
      .inval_o           (inval),
      .restart_o         ()
  );

  tb_gz_pred_stub u_pred (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (pred_flush),
      .req_i            (pred_req),
      .btb_rsp_o        (btb_rsp),
      .tage_rsp_o       (tage_rsp),
      .tage_ready_o     (tage_ready),
      .hist_update_i    (hist_update),
      .btb_train_i      (btb_train),
      .btb_train_ready_o(btb_train_ready),
      .ind_train_i      (ind_train),
      .ind_train_ready_o(ind_train_ready),
      .tage_train_i     (tage_train),
      .tage_train_ready_o(tage_train_ready)
  );

  gz_ras u_ras (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (ras_clear),
      .repair_i      (ras_repair),
      .repair_priv_i (ras_repair_priv),
      .repair_top_i  (ras_repair_top),
      .repair_count_i(ras_repair_count),
      .repair_value_i(ras_repair_value),
      .repair_epoch_i(ras_repair_epoch),
      .repair_op_i   (ras_repair_op),
      .repair_link_i (ras_repair_link),
      .priv_i        (ras_priv),
      .op_valid_i    (ras_op_valid),
      .op_i          (ras_op),
      .link_i        (ras_link),
      .top_o         (ras_top),
      .count_o       (ras_count),
      .value_o(ras_value),
      .epoch_o(ras_epoch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Program
  // ===========================================================================

  // Every instruction is 4 bytes. Addresses not in the program hold plain
  // instructions.
  typedef enum {
    InsCond,
    InsJump,
    InsCall,
    InsRet,
    InsInd,
    InsIndCall,
    InsEcall,
    InsSret,
    InsDomain
  } ins_kind_e;

  typedef struct {
    ins_kind_e kind;
    gz_vaddr_t target;
    logic      taken;
    logic      in_btb;
  } ins_t;

  typedef logic [VaddrW-1:LineOffW] line_t;

  ins_t       code      [gz_vaddr_t];
  gz_vaddr_t  btb_lines [line_t][$];
  logic [1:0] directions[gz_vaddr_t];
  gz_vaddr_t  handler_pc;
  int unsigned sret_skip;
  gz_priv_e   xret_priv;

  // Branches that the back end may first resolve to a wrong outcome and then
  // trap at before they commit, with the wrong target or direction of each.
  gz_vaddr_t  flip_target[gz_vaddr_t];
  logic       flip_armed [gz_vaddr_t];

  function automatic gz_cfi_e cfi_of(input ins_kind_e kind);
    case (kind)
      InsCond:    return CfiCond;
      InsJump:    return CfiJump;
      InsCall:    return CfiCall;
      InsRet:     return CfiRet;
      InsInd:     return CfiInd;
      InsIndCall: return CfiIndCall;
      default:    return CfiNone;
    endcase
  endfunction

  function automatic void add(input gz_vaddr_t pc, input ins_kind_e kind, input gz_vaddr_t target,
                              input logic taken, input logic in_btb);
    code[pc] = '{kind: kind, target: target, taken: taken, in_btb: in_btb};
    if (in_btb && cfi_of(kind) != CfiNone) begin
      btb_lines[pc[VaddrW-1:LineOffW]].push_back(pc);
      u_pred.add_branch(pc, cfi_of(kind), target);
    end
  endfunction

  int unsigned direction_change;

  function automatic void set_directions(input gz_vaddr_t block_pc, input logic [1:0] taken);
    if (started) direction_change = cycle;
    directions[block_pc] = taken;
    u_pred.set_directions(block_pc, taken);
  endfunction

  // ===========================================================================
  // Return stack model
  // ===========================================================================

  // A checkpoint holds the top pointer, the count and the top entry only, as
  // the stack rules define, so a repair overwrites the top entry alone.
  typedef struct {
    int unsigned top;
    int unsigned count;
    gz_vaddr_t   entry[Depth];
  } stack_t;

  typedef struct {
    gz_priv_e    priv;
    int unsigned top;
    int unsigned count;
    gz_vaddr_t   value;
  } ckpt_t;

  stack_t stacks[3];

  // a repair the back end asked for, applied in the cycle the design acts
  typedef struct {
    logic        valid;
    int unsigned act;
    gz_ftq_idx_t idx;
    gz_ras_op_e  op;
    gz_vaddr_t   link;
    logic        clear;
  } repair_t;

  repair_t repair;

  function automatic int stack_of(input gz_priv_e level);
    return (level == PrivU) ? 0 : (level == PrivS) ? 1 : 2;
  endfunction

  function automatic ckpt_t take_ckpt(input gz_priv_e level);
    ckpt_t ckpt;
    int    stack;
    stack      = stack_of(level);
    ckpt.priv  = level;
    ckpt.top   = stacks[stack].top;
    ckpt.count = stacks[stack].count;
    ckpt.value = stacks[stack].entry[stacks[stack].top];
    return ckpt;
  endfunction

  function automatic void stack_push(input gz_priv_e level, input gz_vaddr_t link);
    int stack;
    stack = stack_of(level);
    stacks[stack].top = (stacks[stack].top + 1) % Depth;
    stacks[stack].entry[stacks[stack].top] = link;
    if (stacks[stack].count < Depth) stacks[stack].count++;
  endfunction

  // a pop of an empty stack moves only the top pointer
  function automatic void stack_pop(input gz_priv_e level);
    int stack;
    stack = stack_of(level);
    stacks[stack].top = (stacks[stack].top + Depth - 1) % Depth;
    if (stacks[stack].count != 0) stacks[stack].count--;
  endfunction

  function automatic void stack_restore(input ckpt_t ckpt);
    int stack;
    stack                                  = stack_of(ckpt.priv);
    stacks[stack].top                      = ckpt.top;
    stacks[stack].count                    = ckpt.count;
    stacks[stack].entry[ckpt.top]          = ckpt.value;
  endfunction

  function automatic void stacks_clear();
    foreach (stacks[stack]) stacks[stack].count = 0;
  endfunction

  function automatic void stack_action(input gz_priv_e level, input gz_ras_op_e op,
                                       input gz_vaddr_t link);
    if (op == RasPop || op == RasPopPush) stack_pop(level);
    if (op == RasPush || op == RasPopPush) stack_push(level, link);
  endfunction

  // ===========================================================================
  // Block model
  // ===========================================================================

  typedef struct {
    gz_half_off_t end_offset;
    logic         taken;
    gz_cfi_e      cfi;
    gz_vaddr_t    next_pc;
  } shape_t;

  typedef struct {
    gz_ftq_idx_t  idx;
    gz_vaddr_t    start_pc;
    gz_half_off_t end_offset;
    logic         taken;
    gz_cfi_e      cfi;
    gz_vaddr_t    next_pc;
    gz_priv_e     priv;
    gz_domain_t   domain;
    logic         redirect;
    int unsigned  fetched_at;
    ckpt_t        ckpt;
    shape_t       want;
    logic         overridden;
    logic         kept;
    logic         unchecked;
    logic         fixed;
    logic         executed;
    logic         trapped;
    int           cursor;
  } block_t;


  block_t      blocks[$];
  logic        overridden_idx[Entries];
  logic        kept_idx[Entries];
  // a BTB answer that lost a bank reaching the block, and a P0 block ending
  // at a return on an empty stack, where the P0 prediction stands
  logic        lost_idx[Entries];
  logic        stop_idx[Entries];
  // blocks that the P2 model does not describe: a lost bank or a cut
  logic        unchecked_idx[Entries];
  ckpt_t       ckpt_of[Entries];

  // architectural state
  gz_vaddr_t   arch_pc;
  gz_priv_e    arch_priv;
  gz_vaddr_t   arch_stack[$];
  gz_vaddr_t   epc;
  int          exec_at;

  // what the next fetched block must be
  logic        expect_redirect;
  gz_vaddr_t   expect_pc;
  logic        expect_stall;
  logic        expect_mode;

  // events and counts
  int unsigned cycle;
  int unsigned errors;
  int unsigned last_event;
  int unsigned restart_sent;
  // cycles from sending a restart to the cycle it acts in, one more for a
  // trap, which waits in its register
  int unsigned restart_lag;
  int unsigned mispredicts;
  int unsigned ret_mispredicts;
  int unsigned corrections;
  int unsigned overrides;
  logic        ready_seen;
  int unsigned ready_cycle;
  int unsigned sweep_blocks;
  gz_vaddr_t   watch_pc;
  int unsigned watch_overrides;
  int unsigned kept_blocks;
  int unsigned first_underflows;
  int unsigned cuts;
  int unsigned lost_blocks;
  int unsigned late_overrides;
  int unsigned underflows;
  int unsigned transfers;
  int unsigned ubtb_writes;
  int unsigned rewinds;
  int unsigned rewind_kills;
  int unsigned p2_checked;
  int unsigned hist_restores;
  int unsigned trained;
  int unsigned halt_count;
  gz_vaddr_t   halt_pc;
  int unsigned late_cycle;
  logic        rewind_sent;
  logic        rewind_acting;
  gz_ftq_idx_t rewind_acting_idx;
  logic        rewind_acting_mode;
  gz_ftq_idx_t rewind_sent_idx;
  logic        rewind_sent_mode;

  // With collide set, a block runs only in a cycle in which P2 finds a cut
  // for the next cycle, or once it has waited CollideWait cycles, so that
  // its redirect or correction acts in the cycle of the cut.
  localparam int unsigned CollideWait = 24;

  bit          collide;
  int unsigned collide_last;
  int unsigned cut_redirects;
  int unsigned cut_corrections;

  // A trap the back end holds for a branch it has resolved: sent once the
  // branch's block is the oldest and trap_wait more cycles have passed. A
  // trap that does not survive removes the branch, and one that survives
  // keeps it and resumes at its resolved target.
  int unsigned  flip_percent;
  logic         trap_pending;
  gz_ftq_idx_t  trap_idx;
  gz_half_off_t trap_offset;
  logic         trap_survive;
  gz_vaddr_t    trap_resume;
  int unsigned  trap_wait;
  int unsigned  flips_removed;
  int unsigned  flips_kept;
  int unsigned  cut_trained;
  int unsigned  kept_ind_trained;
  int unsigned  ind_checked;
  int unsigned  tage_checked;

  // Blocks trained after a domain switch that left their domain, and writes
  // that carried a domain other than the current one. Such a write is taken
  // only when it waited for its port across a switch that did not flush.
  int unsigned  stale_trained;
  int unsigned  stale_writes;
  logic         switch_flushed;

  // a decode correction held for the cycle after a cache correction of the
  // block behind it
  int unsigned  pair_percent;
  int unsigned  pairs;
  logic         pair_pending;
  gz_ftq_idx_t  pair_idx;
  gz_half_off_t pair_offset;
  gz_cfi_e      pair_kind;
  gz_vaddr_t    pair_target;

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
  endfunction

  function automatic gz_ftq_idx_t idx_next(input gz_ftq_idx_t idx);
    return (32'(idx) == Entries - 1) ? '0 : idx + 1'b1;
  endfunction

  function automatic gz_vaddr_t line_next(input gz_vaddr_t pc);
    return {pc[VaddrW-1:LineOffW] + 1'b1, LineOffW'(0)};
  endfunction

  function automatic gz_vaddr_t pos_pc(input gz_vaddr_t pc, input gz_half_off_t offset);
    return {pc[VaddrW-1:LineOffW], offset, 1'b0};
  endfunction

  function automatic int find_block(input gz_ftq_idx_t idx);
    foreach (blocks[i]) if (blocks[i].idx == idx) return i;
    return -1;
  endfunction

  // P2 prediction of a block from the program's BTB view, written from the
  // block rules: the first predicted-taken branch, with only the first two
  // conditionals predicted, or the line end.
  function automatic shape_t expect_p2(input gz_vaddr_t start_pc, input ckpt_t ckpt);
    shape_t      shape;
    gz_vaddr_t   pcs[$];
    int          cond_rank;
    logic  [1:0] taken;
    shape = '{end_offset: HalfOffW'(LineHalfs - 1), taken: 1'b0, cfi: CfiNone,
              next_pc: line_next(start_pc)};
    taken = directions.exists(start_pc) ? directions[start_pc] : 2'b00;
    if (btb_lines.exists(start_pc[VaddrW-1:LineOffW])) pcs = btb_lines[start_pc[VaddrW-1:LineOffW]];
    pcs.sort();
    cond_rank = 0;
    foreach (pcs[i]) begin
      ins_t ins;
      logic ends;
      if (pcs[i] < start_pc) continue;
      ins  = code[pcs[i]];
      ends = 1'b1;
      if (ins.kind == InsCond) begin
        ends = (cond_rank < 2) && taken[cond_rank];
        // a block ends after its second conditional, taken or not, unless
        // that one sits in the last halfword of the line
        if (cond_rank == 1 && !taken[1] && pcs[i][LineOffW-1:1] != HalfOffW'(LineHalfs - 1)) begin
          shape.end_offset = pcs[i][LineOffW-1:1];
          shape.taken      = 1'b0;
          shape.cfi        = CfiCond;
          shape.next_pc    = pcs[i] + 4;
          return shape;
        end
        cond_rank++;
      end
      if (ends) begin
        shape.end_offset = pcs[i][LineOffW-1:1];
        shape.taken      = 1'b1;
        shape.cfi        = cfi_of(ins.kind);
        if (ins.kind == InsRet) begin
          shape.next_pc = (ckpt.count != 0) ? ckpt.value : pcs[i];
        end else begin
          shape.next_pc = ins.target;
        end
        return shape;
      end
    end
    return shape;
  endfunction

  function automatic void model_reset();
    blocks.delete();
    arch_stack.delete();
    foreach (stacks[stack]) begin
      stacks[stack].top   = 0;
      stacks[stack].count = 0;
      foreach (stacks[stack].entry[index]) stacks[stack].entry[index] = '0;
    end
    foreach (overridden_idx[index]) overridden_idx[index] = 1'b0;
    foreach (kept_idx[index]) kept_idx[index] = 1'b0;
    foreach (lost_idx[index]) lost_idx[index] = 1'b0;
    foreach (stop_idx[index]) stop_idx[index] = 1'b0;
    foreach (unchecked_idx[index]) unchecked_idx[index] = 1'b0;
    answer_queue.delete();
    repair          = '{valid: 1'b0, act: 0, idx: '0, op: RasNone, link: '0, clear: 1'b0};
    expect_redirect = 1'b0;
    expect_stall    = 1'b0;
    expect_mode     = 1'b0;
    exec_at         = 0;
    rewind_sent     = 1'b0;
    rewind_acting   = 1'b0;
  endfunction

  // ===========================================================================
  // Fetch side checks
  // ===========================================================================

  // A kill without all drops the block and every younger one, which come
  // back from the FTQ. The stack model goes back to the block's checkpoint.
  function automatic void on_kill();
    int at;
    if (rewind_acting && kill.ftq_idx == rewind_acting_idx) rewind_kills++;
    at = find_block(kill.ftq_idx);
    if (at >= 0) begin
      if (blocks[at].executed) fail($sformatf("kill of entry %0d, which executed", kill.ftq_idx));
      while (blocks.size() > at) void'(blocks.pop_back());
    end
    // a cut holds P0 behind its return
    if (!u_dut.cut) expect_stall = 1'b0;
  endfunction

  // A cut ends a block at a return that the program holds, on an empty stack
  // of the model, no later than the block fetch took. It keeps the block and
  // kills the younger ones.
  function automatic void on_cut();
    gz_fetch_req_t block;
    gz_vaddr_t     own;
    int            at;
    block = u_dut.u_stage.p3_q.block;
    own   = pos_pc(block.start_pc, block.end_offset);
    cuts++;
    if (!code.exists(own) || code[own].kind != InsRet) fail($sformatf("cut at %h, not a return", own));
    if (!(block.taken && block.cfi == CfiRet) || block.next_pc !== own) begin
      fail($sformatf("cut block at %h does not end at its return", block.start_pc));
    end
    if (ckpt_of[block.ftq_idx].count != 0) fail($sformatf("cut at %h on a stack that is not empty", own));
    // no kill when no younger entry is allocated
    if (kill.valid && (kill.all || kill.ftq_idx !== idx_next(block.ftq_idx))) begin
      fail($sformatf("cut of entry %0d kills from %0d", block.ftq_idx, kill.ftq_idx));
    end
    at = find_block(block.ftq_idx);
    if (at >= 0) begin
      if (blocks[at].end_offset < block.end_offset) fail("cut past the end of the fetched block");
      blocks[at].end_offset = block.end_offset;
      blocks[at].taken      = 1'b1;
      blocks[at].cfi        = CfiRet;
      blocks[at].next_pc    = own;
      // the P0 path stands up to the return, whatever P2 predicted for it
      blocks[at].overridden = 1'b1;
      blocks[at].unchecked  = 1'b1;
    end
    overridden_idx[block.ftq_idx] = 1'b1;
    unchecked_idx[block.ftq_idx]  = 1'b1;
  endfunction

  function automatic void on_fetch();
    block_t block;
    gz_ftq_idx_t want_idx;
    gz_vaddr_t   want_pc;
    transfers++;
    block.idx        = fetch_req.ftq_idx;
    block.start_pc   = fetch_req.start_pc;
    block.end_offset = fetch_req.end_offset;
    block.taken      = fetch_req.taken;
    block.cfi        = fetch_req.cfi;
    block.next_pc    = fetch_req.next_pc;
    block.priv       = fetch_req.priv;
    block.domain     = policy.domain;
    block.redirect   = fetch_req.redirect;
    block.fetched_at = cycle;
    block.overridden = 1'b0;
    block.kept       = 1'b0;
    block.unchecked  = 1'b0;
    block.fixed      = 1'b0;
    block.executed   = 1'b0;
    block.trapped    = 1'b0;
    block.cursor     = -1;

    // A block taken in the cycle the back end sent a restart lies behind it.
    if (cycle > restart_sent && cycle <= restart_sent + restart_lag) return;

    // chain: each block follows the youngest held one, or the redirect
    if (fetch_req.uopc_mode !== expect_mode) begin
      fail($sformatf("uopc_mode %b, model %b", fetch_req.uopc_mode, expect_mode));
    end
    if (expect_redirect) begin
      if (!fetch_req.redirect || fetch_req.start_pc !== expect_pc) begin
        fail($sformatf("redirect block pc %h flag %b, model pc %h", fetch_req.start_pc,
                       fetch_req.redirect, expect_pc));
      end
      expect_redirect = 1'b0;
    end else if (blocks.size() != 0) begin
      want_idx = idx_next(blocks[$].idx);
      want_pc  = blocks[$].next_pc;
      if (fetch_req.ftq_idx !== want_idx || fetch_req.start_pc !== want_pc) begin
        fail($sformatf("block idx %0d pc %h does not follow idx %0d next %h", fetch_req.ftq_idx,
                       fetch_req.start_pc, blocks[$].idx, want_pc));
      end
    end
    if (fetch_req.redirect && !block.redirect) fail("redirect flag lost");

    block.ckpt = ckpt_of[block.idx];
    block.want = expect_p2(block.start_pc, block.ckpt);
    block.overridden = overridden_idx[block.idx];
    block.kept       = kept_idx[block.idx];
    block.unchecked  = unchecked_idx[block.idx];
    blocks.push_back(block);
  endfunction

  // ===========================================================================
  // Stack model on P0 allocations
  // ===========================================================================

  // The model follows every block P0 allocates, since the stack changes at
  // allocation, and checks the return target each block was given.
  function automatic void check_return(input gz_fetch_req_t block, input ckpt_t ckpt,
                                       input string where);
    gz_vaddr_t own;
    if (!(block.taken && block.cfi == CfiRet)) return;
    own = pos_pc(block.start_pc, block.end_offset);
    if (ckpt.count == 0) begin
      if (block.next_pc !== own) begin
        fail($sformatf("%s: return on an empty stack predicts %h, not its own pc %h", where,
                       block.next_pc, own));
      end
    end else if (block.next_pc !== ckpt.value) begin
      fail($sformatf("%s: return at %h predicts %h, stack model top %h", where, own,
                     block.next_pc, ckpt.value));
    end
  endfunction

  function automatic gz_ras_op_e block_op(input gz_fetch_req_t block);
    if (!block.taken) return RasNone;
    if (block.cfi == CfiCall || block.cfi == CfiIndCall) return RasPush;
    if (block.cfi == CfiRet) return RasPop;
    return RasNone;
  endfunction

  // The stand-in BTB answers every lookup two cycles later, in order, and may
  // lose a bank. A lost bank that reaches the block's start offset leaves
  // the P0 prediction standing.
  typedef struct {
    gz_ftq_idx_t  idx;
    gz_half_off_t start;
  } lookup_t;

  lookup_t answer_queue[$];

  function automatic void track_lost();
    if (btb_rsp.valid && answer_queue.size() != 0) begin
      lookup_t lookup;
      logic    lost;
      lookup = answer_queue.pop_front();
      lost   = 1'b0;
      for (int bank = 0; bank < 2; bank++) begin
        if (btb_rsp.meta[BtbHits+4*bank+:4] != '0 && (bank + 1) * 16 - 1 >= int'(lookup.start))
          lost = 1'b1;
      end
      if (lost) begin
        lost_blocks++;
        lost_idx[lookup.idx]      = 1'b1;
        unchecked_idx[lookup.idx] = 1'b1;
        foreach (blocks[i]) if (blocks[i].idx == lookup.idx) blocks[i].unchecked = 1'b1;
      end
    end
    if (u_dut.alloc) begin
      answer_queue.push_back('{idx: u_dut.p0_block.ftq_idx,
                               start: u_dut.p0_block.start_pc[LineOffW-1:1]});
    end
  endfunction

  function automatic void track_stacks();
    // a back-end repair acts one cycle after it was sent
    if (repair.valid && repair.act == cycle) begin
      ckpt_t ckpt;
      ckpt = ckpt_of[repair.idx];
      stack_restore(ckpt);
      stack_action(ckpt.priv, repair.op, repair.link);
      if (repair.clear) stacks_clear();
      repair.valid = 1'b0;
      expect_stall = 1'b0;
    end

    // the override and the cut repair from their own block with its action
    if (u_dut.override || u_dut.cut) begin
      gz_fetch_req_t block;
      ckpt_t         ckpt;
      block = u_dut.u_stage.p3_q.block;
      ckpt  = ckpt_of[block.ftq_idx];
      check_return(block, ckpt, "override");
      stack_restore(ckpt);
      stack_action(ckpt.priv, block_op(block),
                   pos_pc(block.start_pc, block.end_offset) + 64'd4);
      expect_stall = block.taken && block.cfi == CfiRet && ckpt.count == 0;
      if (expect_stall) underflows++;
    end

    // Allocations in the cycle the back end sent a restart are on the old
    // path, but their pushes still write entries that the repair keeps.
    if (lpad_stall) lpad_cycles++;
    if (u_dut.alloc) begin
      gz_fetch_req_t block;
      ckpt_t         ckpt;
      block = u_dut.p0_block;
      if (lpad_stall) fail("P0 allocated during a landing-pad hold");
      // during the TAGE sweep every block is sequential
      if (!ready_seen) begin
        sweep_blocks++;
        if (block.taken || block.end_offset != HalfOffW'(LineHalfs - 1)) begin
          fail($sformatf("block at %h predicted during the TAGE sweep", block.start_pc));
        end
      end
      if (expect_stall) fail("P0 allocated behind a return on an empty stack");
      ckpt                          = take_ckpt(block.priv);
      ckpt_of[block.ftq_idx]        = ckpt;
      overridden_idx[block.ftq_idx] = 1'b0;
      kept_idx[block.ftq_idx]       = 1'b0;
      lost_idx[block.ftq_idx]       = 1'b0;
      stop_idx[block.ftq_idx]       = block.taken && block.cfi == CfiRet && ckpt.count == 0;
      unchecked_idx[block.ftq_idx]  = 1'b0;
      check_return(block, ckpt, "P0");
      // a return on an empty stack does not pop at P0
      if (block.taken && block.cfi == CfiRet && ckpt.count == 0) begin
        underflows++;
        expect_stall = 1'b1;
      end else begin
        stack_action(block.priv, block_op(block),
                     pos_pc(block.start_pc, block.end_offset) + 64'd4);
      end
    end
  endfunction

  // ===========================================================================
  // Back end
  // ===========================================================================

  // Truncate the model at a position: the block keeps or drops the
  // instruction and every younger block goes.
  function automatic void cut_at(input int at, input gz_vaddr_t target);
    while (blocks.size() > at + 1) void'(blocks.pop_back());
    blocks[at].next_pc = target;
    expect_stall       = 1'b0;
  endfunction

  function automatic void send_resolve(input int at, input gz_half_off_t offset, input gz_cfi_e kind,
                                       input logic taken, input gz_vaddr_t target,
                                       input logic mispredict);
    resolve[0].valid      = 1'b1;
    resolve[0].pos        = '{ftq_idx: blocks[at].idx, offset: offset};
    resolve[0].kind       = kind;
    resolve[0].len        = CfiLen4;
    resolve[0].taken      = taken;
    resolve[0].target     = target;
    resolve[0].mispredict = mispredict;
    last_event            = cycle;
    if (mispredict) begin
      blocks[at].fixed = 1'b1;
      mispredicts++;
      if (kind == CfiRet) ret_mispredicts++;
      repair = '{valid: 1'b1, act: cycle + 2, idx: blocks[at].idx,
                 op: (kind == CfiRet) ? RasPop : (kind == CfiIndCall) ? RasPush : RasNone,
                 link: pos_pc(blocks[at].start_pc, offset) + 4, clear: 1'b0};
      cut_at(at, target);
      restart_sent    = cycle;
      restart_lag     = 1;
      expect_redirect = 1'b1;
      expect_pc       = target;
      expect_mode     = 1'b0;
    end
  endfunction

  // A correction that could come from the aligner while the block behind it
  // is fetched may first see the micro-op cache correct that younger block.
  // The aligner's correction then follows in the next cycle and must win.
  function automatic bit send_pair(input int at, input gz_half_off_t offset, input gz_cfi_e kind,
                                   input gz_vaddr_t target);
    gz_dec_corr_t corr;
    if (pair_percent == 0 || $urandom_range(0, 99) >= pair_percent) return 0;
    // the younger block is fetched and not yet delivered to the back end
    if (at + 1 >= blocks.size() || blocks[at+1].fetched_at + 1 >= cycle ||
        blocks[at+1].fetched_at + DeliverDelay <= cycle + 1)
      return 0;
    corr         = '0;
    corr.valid   = 1'b1;
    corr.pos     = '{ftq_idx: blocks[at+1].idx, offset: blocks[at+1].end_offset};
    corr.next_pc = line_next(blocks[at+1].start_pc) + 64'h40;
    corr.cfi     = CfiJump;
    corr.ras_op  = RasNone;
    uopc_corr    = corr;
    pair_pending = 1'b1;
    pair_idx     = blocks[at].idx;
    pair_offset  = offset;
    pair_kind    = kind;
    pair_target  = target;
    restart_sent = cycle;
    restart_lag  = 1;
    last_event   = cycle;
    blocks[at].fixed = 1'b1;
    pairs++;
    return 1;
  endfunction

  function automatic void send_correction(input int at, input gz_half_off_t offset,
                                          input gz_cfi_e kind, input gz_vaddr_t target,
                                          input bit port_dec = 0);
    gz_vaddr_t    pc;
    gz_dec_corr_t corr;
    if (!port_dec && send_pair(at, offset, kind, target)) return;
    pc           = pos_pc(blocks[at].start_pc, offset);
    corr.valid   = 1'b1;
    corr.pos     = '{ftq_idx: blocks[at].idx, offset: offset};
    corr.next_pc = target;
    corr.cfi     = kind;
    corr.len     = CfiLen4;
    corr.ras_op  = (kind == CfiCall) ? RasPush : RasNone;
    corr.link    = pc + 4;
    // the aligner's and the micro-op cache's ports act alike
    if (port_dec || $urandom_range(0, 1) == 0) dec_corr = corr;
    else uopc_corr = corr;
    last_event   = cycle;
    blocks[at].fixed = 1'b1;
    corrections++;
    repair = '{valid: 1'b1, act: cycle + 2, idx: blocks[at].idx,
               op: (kind == CfiCall) ? RasPush : RasNone, link: pc + 4, clear: 1'b0};
    cut_at(at, target);
    restart_sent    = cycle;
    restart_lag     = 1;
    expect_redirect = 1'b1;
    expect_pc       = target;
    expect_mode     = 1'b0;
  endfunction

  function automatic void send_trap(input int at, input gz_half_off_t offset, input gz_trap_e kind,
                                    input logic survive, input gz_vaddr_t target,
                                    input gz_priv_e level);
    trap.valid   = 1'b1;
    trap.kind    = kind;
    trap.pos     = '{ftq_idx: blocks[at].idx, offset: offset};
    trap.survive = survive;
    trap.target  = target;
    trap.priv    = level;
    last_event   = cycle;
    repair = '{valid: 1'b1, act: cycle + 3, idx: blocks[at].idx, op: RasNone, link: '0,
               clear: flush_req.domain_switch};
    blocks[at].trapped = 1'b1;
    cut_at(at, target);
    restart_sent    = cycle;
    restart_lag     = 2;
    expect_redirect = 1'b1;
    expect_pc       = target;
    expect_mode     = 1'b0;
    arch_pc         = target;
    arch_priv       = level;
  endfunction

  // A flip branch that ran once since its last removal flips again at random.
  // A flip that survives resolves the branch correctly before the trap.
  function automatic logic flip_due(input gz_vaddr_t pc);
    if (!flip_target.exists(pc)) return 1'b0;
    if (!flip_armed[pc] || $urandom_range(0, 99) >= flip_percent) begin
      flip_armed[pc] = 1'b1;
      return 1'b0;
    end
    trap_survive = 1'($urandom);
    flip_armed[pc] = trap_survive;
    return 1'b1;
  endfunction

  function automatic void hold_trap(input int at, input gz_half_off_t offset);
    trap_pending = 1'b1;
    trap_idx     = blocks[at].idx;
    trap_offset  = offset;
    trap_wait    = $urandom_range(0, 15);
    blocks[at].executed = 1'b1;
    exec_at++;
  endfunction

  // The held trap goes once its block heads the FTQ, the restart of its
  // resolution has been fetched and the wait has run out. Nothing younger
  // runs meanwhile.
  function automatic void send_held_trap();
    int at;
    if (blocks.size() == 0 || blocks[0].idx != trap_idx) return;
    if (expect_redirect || last_event + 4 > cycle) return;
    if (trap_wait != 0) begin
      trap_wait--;
      return;
    end
    at = find_block(trap_idx);
    epc = trap_resume;
    send_trap(at, trap_offset, TrapInterrupt, trap_survive, handler_pc, PrivM);
    if (trap_survive) flips_kept++;
    else flips_removed++;
    trap_pending = 1'b0;
  endfunction

  // Runs the oldest block that is due, one reported instruction a cycle. A
  // wrong prediction is answered the way the back end or the aligner would.
  function automatic void execute();
    block_t       block;
    gz_half_off_t offset;
    if (exec_at >= blocks.size()) return;
    block = blocks[exec_at];
    if (block.fetched_at + DeliverDelay > cycle) return;
    if (last_event + 2 > cycle) return;

    if (block.cursor < 0) begin
      shape_t want;
      if (block.start_pc !== arch_pc) begin
        fail($sformatf("block %0d starts at %h, program at %h", block.idx, block.start_pc,
                       arch_pc));
      end
      if (block.priv !== arch_priv) fail("block privilege differs from the program's");
      // A block predicted around a change of the TAGE directions, or before
      // the end of the sweep, is not checked against P2.
      if (!block.kept && !block.unchecked && block.fetched_at > direction_change + 4 &&
          ready_seen && block.fetched_at > ready_cycle + 4) begin
        want = block.want;
        p2_checked++;
        if (block.end_offset !== want.end_offset || block.taken !== want.taken ||
            block.cfi !== want.cfi || block.next_pc !== want.next_pc) begin
          fail($sformatf(
               "block %0d at %h: end %0d taken %b cfi %0d next %h, P2 model end %0d taken %b cfi %0d next %h",
               block.idx, block.start_pc, block.end_offset, block.taken, block.cfi, block.next_pc,
               want.end_offset, want.taken, want.cfi, want.next_pc));
        end
      end
      blocks[exec_at].cursor = block.start_pc[LineOffW-1:1];
      block.cursor = blocks[exec_at].cursor;
    end

    for (int half = block.cursor; half <= int'(block.end_offset); half += 2) begin
      gz_vaddr_t pc;
      logic      here;
      offset = HalfOffW'(half);
      pc     = pos_pc(block.start_pc, offset);
      here   = block.taken && block.end_offset == offset;
      blocks[exec_at].cursor = half + 2;
      if (pc == halt_pc) halt_count++;
      if (!code.exists(pc)) begin
        if (here) begin
          send_correction(exec_at, offset, CfiNone, pc + 4);
          arch_pc = pc + 4;
          blocks[exec_at].executed = 1'b1;
          exec_at++;
          return;
        end
        continue;
      end
      begin
        ins_t ins;
        ins = code[pc];
        case (ins.kind)
          InsCond: begin
            gz_vaddr_t target;
            target = ins.taken ? ins.target : pc + 4;
            if (flip_due(pc)) begin
              if (trap_survive) begin
                send_resolve(exec_at, offset, CfiCond, ins.taken, target,
                             ins.taken != here || (here && block.next_pc !== ins.target));
                trap_resume = target;
              end else begin
                send_resolve(exec_at, offset, CfiCond, !ins.taken, flip_target[pc], 1'b1);
                trap_resume = pc;
              end
              hold_trap(exec_at, offset);
              return;
            end
            if (ins.taken != here || (here && block.next_pc !== ins.target)) begin
              send_resolve(exec_at, offset, CfiCond, ins.taken, target, 1'b1);
              arch_pc = target;
              blocks[exec_at].executed = 1'b1;
              exec_at++;
              return;
            end
            send_resolve(exec_at, offset, CfiCond, ins.taken, target, 1'b0);
            // a block may also end at a conditional it predicts not taken
            if (here || block.end_offset == offset) begin
              arch_pc = target;
              blocks[exec_at].executed = 1'b1;
              exec_at++;
            end
            return;
          end
          InsJump, InsCall: begin
            if (!here || block.next_pc !== ins.target || block.cfi !== cfi_of(ins.kind)) begin
              if (ins.kind == InsCall) arch_stack.push_back(pc + 4);
              send_correction(exec_at, offset, cfi_of(ins.kind), ins.target);
              arch_pc = ins.target;
              blocks[exec_at].executed = 1'b1;
              exec_at++;
              return;
            end
            if (ins.kind == InsCall) arch_stack.push_back(pc + 4);
            arch_pc = ins.target;
            blocks[exec_at].executed = 1'b1;
            exec_at++;
            return;
          end
          InsRet, InsInd, InsIndCall: begin
            gz_vaddr_t target;
            if (ins.kind == InsInd && flip_due(pc)) begin
              target = trap_survive ? ins.target : flip_target[pc];
              send_resolve(exec_at, offset, CfiInd, 1'b1, target,
                           !here || block.next_pc !== target);
              trap_resume = trap_survive ? target : pc;
              hold_trap(exec_at, offset);
              return;
            end
            if (ins.kind == InsRet) begin
              if (arch_stack.size() == 0) begin
                fail("program returns with an empty call stack");
                return;
              end
              target = arch_stack.pop_back();
            end else begin
              target = ins.target;
            end
            if (ins.kind == InsIndCall) arch_stack.push_back(pc + 4);
            if (here && block.cfi !== cfi_of(ins.kind)) fail("prediction of the wrong kind");
            send_resolve(exec_at, offset, cfi_of(ins.kind), 1'b1, target,
                         !here || block.next_pc !== target);
            arch_pc = target;
            blocks[exec_at].executed = 1'b1;
            exec_at++;
            return;
          end
          InsEcall: begin
            epc = pc;
            send_trap(exec_at, offset, TrapException, 1'b0, handler_pc, PrivS);
            blocks[exec_at].executed = 1'b1;
            exec_at++;
            return;
          end
          InsSret: begin
            send_trap(exec_at, offset, TrapXret, 1'b1, epc + 64'(sret_skip), xret_priv);
            blocks[exec_at].executed = 1'b1;
            exec_at++;
            return;
          end
          InsDomain: begin
            // The refetch repairs first and then clears every count.
            flush_req.domain_switch = 1'b1;
            policy.domain           = policy.domain + 1'b1;
            switch_flushed          = policy.flush_pred_on_switch;
            send_trap(exec_at, offset, TrapRefetch, 1'b1, pc + 4, arch_priv);
            blocks[exec_at].executed = 1'b1;
            exec_at++;
            return;
          end
          default: ;
        endcase
      end
    end

    // the block ran to its end without a taken branch
    if (block.taken || block.end_offset != HalfOffW'(LineHalfs - 1)) begin
      fail($sformatf("block %0d ends at %0d with no branch there", block.idx, block.end_offset));
    end
    arch_pc = line_next(block.start_pc);
    blocks[exec_at].executed = 1'b1;
    exec_at++;
  endfunction

  // ===========================================================================
  // Commit, training and probes
  // ===========================================================================

  int unsigned commit_percent;
  gz_ftq_idx_t commit_prev;

  // The oldest delivered block not executed, or the youngest executed one. A
  // block is delivered DeliverDelay cycles after fetch, so no kill reaches it.
  function automatic void advance_commit();
    if ($urandom_range(0, 99) >= commit_percent) return;
    if (blocks.size() == 0 || exec_at == 0) return;
    if (trap_pending) begin
      commit.ftq_idx = trap_idx;
      return;
    end
    if (exec_at < blocks.size() && blocks[exec_at].fetched_at + DeliverDelay <= cycle) begin
      commit.ftq_idx = blocks[exec_at].idx;
    end else begin
      commit.ftq_idx = blocks[exec_at-1].idx;
    end
  endfunction

  // The block ends not taken at the second conditional of its line that the
  // BTB holds from its start.
  function automatic logic second_cond_end(input gz_fetch_req_t block);
    gz_vaddr_t pcs[$];
    gz_vaddr_t end_pc;
    int        rank;
    if (block.taken || block.cfi != CfiCond) return 1'b0;
    end_pc = pos_pc(block.start_pc, block.end_offset);
    if (btb_lines.exists(block.start_pc[VaddrW-1:LineOffW])) begin
      pcs = btb_lines[block.start_pc[VaddrW-1:LineOffW]];
    end
    pcs.sort();
    rank = 0;
    foreach (pcs[i]) begin
      if (pcs[i] < block.start_pc || code[pcs[i]].kind != InsCond) continue;
      if (pcs[i] == end_pc) return rank == 1;
      rank++;
    end
    return 1'b0;
  endfunction

  // The training read frees the head, which the model drops. A micro-BTB
  // write must come with it and only for a block that P2 overrode.
  function automatic void check_train();
    logic want_write;
    if (u_dut.ubtb_write && !u_dut.u_ftq_if.train_valid) fail("micro-BTB write without a training read");
    if (!u_dut.u_ftq_if.train_valid) return;
    if (blocks.size() == 0 || exec_at == 0) begin
      fail("training read of a block that did not execute");
      return;
    end
    trained++;
    if (u_dut.u_ftq_if.train_block.start_pc !== blocks[0].start_pc ||
        u_dut.u_ftq_if.train_idx !== blocks[0].idx) begin
      fail($sformatf("training read idx %0d pc %h, model idx %0d pc %h", u_dut.u_ftq_if.train_idx,
                     u_dut.u_ftq_if.train_block.start_pc, blocks[0].idx, blocks[0].start_pc));
    end
    want_write = (blocks[0].overridden || (blocks[0].kept && blocks[0].fixed)) &&
        !blocks[0].trapped && blocks[0].domain == policy.domain &&
        (u_dut.u_ftq_if.train_block.taken || second_cond_end(u_dut.u_ftq_if.train_block) ||
         u_dut.u_ftq_if.train_block.end_offset == HalfOffW'(LineHalfs - 1));
    if (u_dut.ubtb_write && blocks[0].domain != policy.domain) begin
      stale_writes++;
      fail($sformatf("micro-BTB write for %h of domain %0d in domain %0d", blocks[0].start_pc,
                     blocks[0].domain, policy.domain));
    end
    if (blocks[0].domain != policy.domain) stale_trained++;
    if (u_dut.ubtb_write) begin
      ubtb_writes++;
      if (!blocks[0].overridden && !blocks[0].kept) begin
        fail($sformatf("micro-BTB write for %h, which P2 did not override", blocks[0].start_pc));
      end
    end
    if (u_dut.ubtb_write !== want_write && (blocks[0].overridden || blocks[0].kept) &&
        !blocks[0].trapped && u_pred.tage_ready_o) begin
      fail($sformatf("micro-BTB write %b for overridden block %h, model %b", u_dut.ubtb_write,
                     blocks[0].start_pc, want_write));
    end
    void'(blocks.pop_front());
    exec_at--;
  endfunction

  // A BTB write names a branch of the program with its kind and, for a direct
  // branch, its target, or removes an entry at an address that holds none. A
  // conditional is written only when it is taken.
  int unsigned btb_checked;

  // a write of a domain other than the current one, wrong after a flush
  function automatic void check_write_domain(input gz_domain_t domain, input string what);
    if (domain != policy.domain) begin
      stale_writes++;
      if (switch_flushed) fail($sformatf("%s of domain %0d in domain %0d", what, domain, policy.domain));
    end
  endfunction

  function automatic void check_btb_train();
    if (!(btb_train.valid && btb_train_ready)) return;
    btb_checked++;
    check_write_domain(btb_train.domain, $sformatf("BTB write at %h", btb_train.pc));
    if (btb_train.remove) begin
      if (code.exists(btb_train.pc) && cfi_of(code[btb_train.pc].kind) != CfiNone) begin
        fail($sformatf("BTB entry at branch %h removed", btb_train.pc));
      end
    end else if (!code.exists(btb_train.pc) || cfi_of(code[btb_train.pc].kind) != btb_train.kind) begin
      fail($sformatf("BTB write of kind %0d at %h, which holds no such branch", btb_train.kind,
                     btb_train.pc));
    end else if (btb_train.kind inside {CfiCond, CfiJump, CfiCall} &&
                 btb_train.target !== code[btb_train.pc].target) begin
      fail($sformatf("BTB write at %h with target %h, program %h", btb_train.pc,
                     btb_train.target, code[btb_train.pc].target));
    end else if (btb_train.kind == CfiCond && !code[btb_train.pc].taken) begin
      fail($sformatf("BTB write at %h, a conditional that the program never takes", btb_train.pc));
    end
  endfunction

  // An indirect write carries the target of an indirect jump of the program
  // in the block's line, and a TAGE slot the direction of its conditional, so
  // that an outcome the back end reported for a removed branch trains nothing.
  function automatic logic ind_target_ok(input gz_vaddr_t block_pc, input gz_vaddr_t target);
    foreach (code[pc]) begin
      if (pc[VaddrW-1:LineOffW] == block_pc[VaddrW-1:LineOffW] && pc >= block_pc &&
          code[pc].kind inside {InsInd, InsIndCall} && code[pc].target == target)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_pred_train();
    if (ind_train.valid && ind_train_ready) begin
      ind_checked++;
      check_write_domain(ind_train.domain, $sformatf("indirect write for block %h", ind_train.block_pc));
      if (!ind_target_ok(ind_train.block_pc, ind_train.target)) begin
        fail($sformatf("indirect write for block %h with target %h, which no jump of it takes",
                       ind_train.block_pc, ind_train.target));
      end
      if (u_dut.u_ftq_if.train_src == 2'(gz_nextpc_pkg::EndTrap) && !u_dut.u_ftq_if.train_cut)
        kept_ind_trained++;
    end
    if (tage_train.valid) begin
      for (int slot = 0; slot < CondSlots; slot++) begin
        gz_vaddr_t pc;
        if (!tage_train.slot_valid[slot]) continue;
        tage_checked++;
        pc = pos_pc(tage_train.pc, tage_train.slot_offset[slot]);
        if (!code.exists(pc) || code[pc].kind != InsCond) begin
          fail($sformatf("TAGE slot %0d trained at %h, which holds no conditional", slot, pc));
        end else if (tage_train.slot_taken[slot] !== code[pc].taken) begin
          fail($sformatf("TAGE slot %0d trained %s at %h, which the program never takes that way",
                         slot, tage_train.slot_taken[slot] ? "taken" : "not taken", pc));
        end
      end
    end
    if (u_dut.u_ftq_if.train_valid && u_dut.u_ftq_if.train_cut) cut_trained++;
  endfunction

  // histories restored on a restart are those given with the cut block
  function automatic void check_hist();
    if (!hist_update.valid || !hist_update.restore) return;
    hist_restores++;
    if (hist_update.hist.global_hist[31:0] !== 32'h600d) fail("history restore from no checkpoint");
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  int unsigned ready_percent;
  int unsigned rewind_percent;
  int unsigned lpad_percent;
  int unsigned lpad_cycles;
  logic        started;

  always @(posedge clk) begin
    if ($test$plusargs("trace") && started)
      $display("trace %0d: fetch v%b r%b idx %0d pc %h end %0d t%b next %h rd%b mode %b | kill %b/%b %0d | flush %b | rw %b %0d | commit %0d head %0d train %b | ov %b",
               cycle, fetch_req.valid, fetch_ready, fetch_req.ftq_idx, fetch_req.start_pc,
               fetch_req.end_offset, fetch_req.taken, fetch_req.next_pc, fetch_req.redirect,
               fetch_req.uopc_mode, kill.valid, kill.all, kill.ftq_idx, flush, rewind.valid,
               rewind.ftq_idx, commit.ftq_idx, ftq_head, u_dut.u_ftq_if.train_valid, u_dut.override);
    if ($test$plusargs("trace") && started)
      $display("trace %0d: ras priv %0d top %0d count %0d value %h | op %b %0d link %h | repair %b priv %0d top %0d count %0d value %h op %0d | clear %b | alloc %b pc %h",
               cycle, ras_priv, ras_top, ras_count, ras_value, ras_op_valid, ras_op, ras_link,
               ras_repair, ras_repair_priv, ras_repair_top, ras_repair_count, ras_repair_value,
               ras_repair_op, ras_clear, u_dut.alloc, u_dut.p0_pc);
    if (!rst_n) begin
      model_reset();
    end else if (started) begin
      cycle++;
      check_hist();
      check_btb_train();
      check_pred_train();
      check_train();

      track_lost();
      track_stacks();
      if (u_pred.tage_ready_o) begin
        if (!ready_seen) ready_cycle = cycle;
        ready_seen = 1'b1;
      end

      if (u_dut.cut) on_cut();

      // a cut that a redirect or a correction acting in its cycle drops
      if (u_dut.u_restart.p3_act_q && u_dut.u_restart.cut_q) begin
        if (u_dut.redirect_valid) cut_redirects++;
        else if (u_dut.correct) cut_corrections++;
      end

      // The override is an event of the design, which the model follows.
      if (u_dut.override) begin
        if (lost_idx[u_dut.u_stage.p3_q.block.ftq_idx] && !u_dut.u_stage.p3_q.underflow)
          fail("override from a BTB answer that lost a bank");
        if (stop_idx[u_dut.u_stage.p3_q.block.ftq_idx])
          fail("override of a P0 block that ends at a return on an empty stack");
        overrides++;
        if (cycle > late_cycle) late_overrides++;
        if (u_dut.u_stage.p3_q.block.start_pc == watch_pc) watch_overrides++;
        overridden_idx[u_dut.u_stage.p3_q.block.ftq_idx] = 1'b1;
        foreach (blocks[i]) if (blocks[i].idx == u_dut.u_stage.p3_q.block.ftq_idx) blocks[i].overridden = 1'b1;
      end

      // A first block after a redirect in which P2 finds a return on an
      // empty stack is overridden even when it could be kept.
      if (u_dut.override && u_dut.u_stage.p3_q.block.redirect && u_dut.u_stage.p3_q.underflow) first_underflows++;

      // a P2 difference on a fetched first block after a restart is kept
      if (u_dut.u_ftq_if.pred_write && u_dut.u_stage.p3_q.differ && !u_dut.override &&
          !u_dut.cut) begin
        kept_blocks++;
        begin
          shape_t want;
          int     at;
          at   = find_block(u_dut.u_stage.p3_q.block.ftq_idx);
          want = expect_p2(u_dut.u_stage.p3_q.block.start_pc, ckpt_of[u_dut.u_stage.p3_q.block.ftq_idx]);
          if (at >= 0 && want.taken && want.cfi == CfiRet &&
              !lost_idx[u_dut.u_stage.p3_q.block.ftq_idx] &&
              ckpt_of[u_dut.u_stage.p3_q.block.ftq_idx].count == 0 &&
              want.end_offset <= blocks[at].end_offset) begin
            fail("P2 difference kept on a block that holds a return on an empty stack");
          end
        end
        if (!u_dut.u_stage.p3_q.block.redirect && !lost_idx[u_dut.u_stage.p3_q.block.ftq_idx] &&
            !stop_idx[u_dut.u_stage.p3_q.block.ftq_idx]) begin
          fail("P2 difference kept on a block that is not first after a redirect");
        end
        kept_idx[u_dut.u_stage.p3_q.block.ftq_idx] = 1'b1;
        foreach (blocks[i]) if (blocks[i].idx == u_dut.u_stage.p3_q.block.ftq_idx) blocks[i].kept = 1'b1;
      end

      // a rewind is acted on in the cycle after it is sent, with its mode
      // a restart sent in the acting cycle clears the mode from the next cycle
      if (rewind_acting && !flush && !(kill.valid && kill.all) &&
          !(cycle > restart_sent && cycle <= restart_sent + restart_lag)) begin
        expect_mode = rewind_acting_mode;
      end
      if (kill.valid && !kill.all) on_kill();
      rewind_acting      = rewind_sent;
      rewind_acting_idx  = rewind_sent_idx;
      rewind_acting_mode = rewind_sent_mode;
      rewind_sent        = 1'b0;
      // a rewind whose block a kill removed on arrival is dropped
      if (rewind_acting && find_block(rewind_acting_idx) < 0) rewind_acting = 1'b0;
      if (fetch_req.valid && fetch_ready) on_fetch();
      commit_prev = commit.ftq_idx;
    end
  end

  task automatic next_cycle();
    @(negedge clk);
    trap      = '0;
    resolve   = '0;
    mistaint  = '0;
    dec_corr  = '0;
    uopc_corr = '0;
    rewind    = '0;
    flush_req = '0;
    lpad_stall = $urandom_range(0, 99) < lpad_percent;
    fetch_ready = $urandom_range(0, 99) < ready_percent;
    advance_commit();
    // Find the held block by its index, because a training read in between
    // drops the head of the model and moves every position.
    if (pair_pending) begin
      int at;
      pair_pending = 1'b0;
      at           = find_block(pair_idx);
      if (at < 0) fail($sformatf("held correction of block %0d, which has gone", pair_idx));
      else send_correction(at, pair_offset, pair_kind, pair_target, 1);
    end else if (trap_pending) begin
      send_held_trap();
    end else if (!collide || (u_dut.u_stage.p3_act_o && u_dut.u_stage.p3_cut_o) ||
                 cycle >= collide_last + CollideWait) begin
      collide_last = cycle;
      execute();
    end

    // a rewind of a recent block, away from other restarts
    if (rewind_percent != 0 && $urandom_range(0, 99) < rewind_percent && !trap.valid &&
        !resolve[0].valid && !dec_corr.valid && last_event + 3 < cycle && blocks.size() > 0) begin
      int at;
      at = $urandom_range(exec_at, blocks.size() - 1);
      if (at >= 0 && at < blocks.size() && !blocks[at].executed && blocks[at].cursor < 0 &&
          blocks[at].fetched_at + 1 < cycle && blocks[at].fetched_at + 5 > cycle) begin
        rewind.valid     = 1'b1;
        rewind.ftq_idx   = blocks[at].idx;
        rewind.uopc_mode = 1'($urandom);
        rewind_sent      = 1'b1;
        rewind_sent_idx  = rewind.ftq_idx;
        rewind_sent_mode = rewind.uopc_mode;
        rewinds++;
      end
    end
  endtask

  task automatic start(input gz_vaddr_t pc, input gz_priv_e level);
    @(negedge clk);
    rst_n   = 1'b1;
    started = 1'b1;
    trap.valid  = 1'b1;
    trap.kind   = TrapException;
    trap.target = pc;
    trap.priv   = level;
    arch_pc     = pc;
    arch_priv   = level;
    expect_redirect = 1'b1;
    expect_pc       = pc;
    last_event      = 0;
    restart_sent    = 0;
    restart_lag     = 1;
  endtask

  task automatic run_until_halt(input int unsigned limit);
    int unsigned count;
    count = 0;
    while (halt_count < 3 && count < limit) begin
      next_cycle();
      count++;
    end
    if (halt_count < 3) fail("program did not reach its end");
  endtask

  // ===========================================================================
  // Directed programs
  // ===========================================================================

  // Two lines that jump to each other, the first past two conditionals that
  // are not taken: the first pass is overridden at P2, and once both blocks
  // commit the micro-BTB predicts them at P0.
  task automatic test_override();
    gz_vaddr_t a;
    gz_vaddr_t b;
    a = 64'h0000_1000;
    b = 64'h0000_2040;
    add(a + 64'h8, InsCond, a + 64'h30, 1'b0, 1'b1);
    add(a + 64'h10, InsCond, a + 64'h38, 1'b0, 1'b1);
    add(a + 64'h14, InsJump, b, 1'b1, 1'b1);
    add(b + 64'h8, InsJump, a, 1'b1, 1'b1);
    set_directions(a, 2'b00);
    halt_pc  = '1;
    start(a, PrivU);
    repeat (200) next_cycle();
    late_cycle = cycle;
    repeat (400) next_cycle();
    if (overrides < 2) fail($sformatf("%0d overrides, expected the first pass of both", overrides));
    if (late_overrides != 0) fail($sformatf("%0d overrides once the micro-BTB was warm",
                                            late_overrides));
    if (ubtb_writes < 2) fail("micro-BTB was not written after the overridden blocks committed");
    // during a TAGE sweep every block is sequential and decode corrects it
    if (u_pred.ready_delay == 0 && (mispredicts != 0 || corrections != 0)) begin
      fail("a correctly predicted loop was redirected");
    end
  endtask

  // A call chain 40 deep overflows the U stack. A trap at the bottom runs an
  // S handler with a call of its own, and sret returns to U. The first 32
  // returns are predicted from the stack, and each later one finds it empty.
  // The path behind the trap spins on a jump, because a wrong path that pops
  // and then pushes overwrites entries that no checkpoint restores.
  task automatic test_ras_overflow_trap();
    localparam int Calls = 40;
    gz_vaddr_t root;
    gz_vaddr_t handler;
    gz_vaddr_t helper;
    root    = 64'h0001_0000;
    handler = 64'h0008_0000;
    helper  = 64'h0008_1000;
    halt_pc = root + 64'h4;
    add(root, InsCall, 64'h0002_0000, 1'b1, 1'b1);
    add(root + 64'h4, InsJump, root + 64'h4, 1'b1, 1'b1);
    for (int depth = 0; depth < Calls; depth++) begin
      gz_vaddr_t func;
      func = 64'h0002_0000 + 64'(depth) * 64'h40;
      if (depth < Calls - 1) begin
        add(func, InsCall, func + 64'h40, 1'b1, 1'b1);
        add(func + 64'h4, InsRet, '0, 1'b1, 1'b1);
      end else begin
        add(func, InsEcall, '0, 1'b0, 1'b0);
        add(func + 64'h4, InsJump, 64'h0003_0000, 1'b1, 1'b1);
        add(func + 64'h8, InsRet, '0, 1'b1, 1'b1);
      end
    end
    add(64'h0003_0000, InsJump, 64'h0003_0000, 1'b1, 1'b1);
    sret_skip = 8;
    handler_pc = handler;
    add(handler, InsCall, helper, 1'b1, 1'b1);
    add(handler + 64'h4, InsSret, '0, 1'b0, 1'b0);
    add(helper, InsRet, '0, 1'b1, 1'b1);
    start(root, PrivU);
    run_until_halt(20000);
    if (ret_mispredicts != Calls - Depth) begin
      fail($sformatf("%0d return mispredicts, expected %0d", ret_mispredicts, Calls - Depth));
    end
    if (underflows < Calls - Depth) fail($sformatf("%0d returns on an empty stack", underflows));
  endtask

  // The first return after reset finds every stack empty and holds P0 until
  // the back end redirects.
  task automatic test_underflow_stall();
    gz_vaddr_t entry;
    gz_vaddr_t site;
    entry   = 64'h0004_0000;
    site    = 64'h0004_0100;
    halt_pc = site;
    add(64'h0004_0080, InsRet, '0, 1'b1, 1'b1);
    add(entry + 64'h4, InsJump, site, 1'b1, 1'b1);
    add(site, InsJump, site, 1'b1, 1'b1);
    start(64'h0004_0080, PrivS);
    arch_stack.push_back(entry + 64'h4);
    repeat (40) next_cycle();
    if (underflows == 0) fail("the return did not find the stack empty");
    if (ret_mispredicts != 1) fail($sformatf("%0d return mispredicts, expected 1", ret_mispredicts));
    run_until_halt(4000);
  endtask

  // A call chain three deep, then a domain switch: each of the three returns
  // finds the stack empty, and the predictors are flushed.
  task automatic test_domain_switch();
    gz_vaddr_t root;
    int unsigned flushes_before;
    root = 64'h0010_0000;
    halt_pc = root + 64'h4;
    policy.flush_pred_on_switch = 1'b1;
    add(root, InsCall, 64'h0011_0000, 1'b1, 1'b1);
    add(root + 64'h4, InsJump, root + 64'h4, 1'b1, 1'b1);
    add(64'h0011_0000, InsCall, 64'h0012_0000, 1'b1, 1'b1);
    add(64'h0011_0004, InsRet, '0, 1'b1, 1'b1);
    add(64'h0012_0000, InsCall, 64'h0013_0000, 1'b1, 1'b1);
    add(64'h0012_0004, InsRet, '0, 1'b1, 1'b1);
    add(64'h0013_0000, InsDomain, '0, 1'b0, 1'b0);
    add(64'h0013_0004, InsRet, '0, 1'b1, 1'b1);
    flushes_before = u_pred.flushes;
    start(root, PrivU);
    run_until_halt(4000);
    if (ret_mispredicts != 3) fail($sformatf("%0d return mispredicts, expected 3", ret_mispredicts));
    if (u_pred.flushes != flushes_before + 1) fail("predictor flush not sent once");
  endtask

  // A conditional predicted taken leads to a block that P2 overrides; the
  // conditional then resolves not taken, so that block never commits and
  // must leave no micro-BTB entry.
  task automatic test_ubtb_wrong_path();
    gz_vaddr_t a;
    gz_vaddr_t wrong;
    a       = 64'h0020_0000;
    wrong   = 64'h0030_0000;
    halt_pc = a + 64'h40;
    add(a + 64'h10, InsCond, wrong, 1'b0, 1'b1);
    add(wrong + 64'h8, InsJump, 64'h0031_0000, 1'b1, 1'b1);
    add(a + 64'h40, InsJump, a + 64'h40, 1'b1, 1'b1);
    set_directions(a, 2'b01);
    watch_pc = wrong;
    start(a, PrivU);
    run_until_halt(4000);
    if (watch_overrides == 0) fail("the wrong-path block was not overridden");
    for (int entry = 0; entry < GzCfg.UbtbEntries; entry++) begin
      if (u_dut.u_p0.u_ubtb.valid_q[entry] && u_dut.u_p0.u_ubtb.key_q[entry].pc == wrong[VaddrW-1:1]) begin
        fail("micro-BTB holds a block of the squashed path");
      end
    end
  endtask

  // Straight code with random rewinds: each kills its block and younger,
  // fetches them again in order and sets the micro-op cache mode.
  task automatic test_rewind();
    gz_vaddr_t a;
    a       = 64'h0040_0000;
    halt_pc = 64'h0040_2000;
    add(64'h0040_1000, InsJump, halt_pc, 1'b1, 1'b1);
    add(halt_pc, InsJump, halt_pc, 1'b1, 1'b1);
    rewind_percent = 20;
    start(a, PrivM);
    run_until_halt(8000);
    rewind_percent = 0;
    if (rewind_kills < 10) fail($sformatf("only %0d rewinds acted on", rewind_kills));
  endtask

  // A loop whose head the micro-BTB knows as taken at its conditional. Once
  // TAGE turns to not taken, P2 disagrees with P0 on every pass. The pass
  // after a mispredict starts with the head as the first block after a
  // back-end redirect, and that block keeps its P0 prediction.
  task automatic test_keep_first_block();
    gz_vaddr_t head;
    head    = 64'h0050_0000;
    halt_pc = '1;
    add(head + 64'h8, InsCond, head, 1'b1, 1'b1);
    add(head + 64'hc, InsJump, head, 1'b1, 1'b1);
    set_directions(head, 2'b01);
    start(head, PrivU);
    repeat (150) next_cycle();
    if (ubtb_writes == 0) fail("the loop head did not reach the micro-BTB");
    set_directions(head, 2'b00);
    repeat (400) next_cycle();
    if (kept_blocks == 0) fail("no P2 difference was kept on a first block");
    if (overrides == 0) fail("no override on a later pass");
  endtask

  // The two-line loop with a reset in mid-traffic, after which the first
  // trap comes in the first cycle out of reset and the loop is learned again.
  task automatic test_reset_mid_traffic();
    gz_vaddr_t a;
    gz_vaddr_t b;
    a       = 64'h0060_1000;
    b       = 64'h0060_2040;
    halt_pc = '1;
    add(a + 64'h8, InsCond, a + 64'h30, 1'b0, 1'b1);
    add(a + 64'h14, InsCall, b, 1'b1, 1'b1);
    add(b + 64'h8, InsRet, '0, 1'b1, 1'b1);
    add(a + 64'h18, InsJump, a, 1'b1, 1'b1);
    rewind_percent = 5;
    repeat (3) begin
      start(a, PrivS);
      repeat ($urandom_range(60, 200)) next_cycle();
      @(negedge clk);
      rst_n          = 1'b0;
      commit.ftq_idx = '0;
      trap           = '0;
      resolve        = '0;
      dec_corr       = '0;
      rewind         = '0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    start(a, PrivS);
    repeat (400) next_cycle();
    rewind_percent = 0;
    if (overrides == 0 || ret_mispredicts != 0) fail("loop with a call not learned after reset");
  endtask

  // A loop of four lines that covers the block rules: three conditionals not
  // taken before a jump, a taken second conditional, a taken first one ahead
  // of a jump, and a branch below the start offset.
  task automatic test_p2_rules();
    gz_vaddr_t line1;
    gz_vaddr_t line2;
    gz_vaddr_t line3;
    gz_vaddr_t line4;
    line1   = 64'h0070_0000;
    line2   = 64'h0071_0000;
    line3   = 64'h0072_0000;
    line4   = 64'h0073_0020;
    halt_pc = '1;
    add(line1 + 64'h4, InsCond, line3, 1'b0, 1'b1);
    add(line1 + 64'h8, InsCond, line3, 1'b0, 1'b1);
    add(line1 + 64'hc, InsCond, line3, 1'b0, 1'b1);
    add(line1 + 64'h14, InsJump, line2, 1'b1, 1'b1);
    add(line2 + 64'h4, InsCond, line1, 1'b0, 1'b1);
    add(line2 + 64'h10, InsCond, line3, 1'b1, 1'b1);
    add(line2 + 64'h18, InsJump, line1, 1'b1, 1'b1);
    add(line3 + 64'h4, InsCond, line4, 1'b1, 1'b1);
    add(line3 + 64'h8, InsJump, line1, 1'b1, 1'b1);
    add(line4 - 64'h10, InsJump, line2, 1'b1, 1'b1);
    add(line4 + 64'h10, InsJump, line1, 1'b1, 1'b1);
    set_directions(line1, 2'b00);
    set_directions(line2, 2'b10);
    set_directions(line3, 2'b01);
    start(line1, PrivU);
    repeat (500) next_cycle();
    if (mispredicts != 0 || corrections != 0) fail("the block rules gave a wrong path");
    if (p2_checked < 100) fail("too few blocks checked against P2");
  endtask

  // A ring of 48 lines, more than the micro-BTB keeps, that nothing calls,
  // so every return meets an empty stack and is cut at P2 or ended at P0. A
  // conditional of random direction and a jump to the next line, missing
  // from the BTB in a third of the lines, precede each return by several
  // blocks. Blocks run only beside a cut, so mispredicts and corrections of
  // older blocks act in the cycle of a cut and must drop it: the blocks are
  // checked against the program, and a held stall would hang the run.
  task automatic test_cut_collide();
    localparam int Lines = 48;
    gz_vaddr_t base;
    base    = 64'h0060_0000;
    halt_pc = '1;
    for (int line = 0; line < Lines; line++) begin
      gz_vaddr_t start;
      start = base + 64'(line) * 64'h40;
      add(start + 64'h4, InsCond, base + 64'((line + 7) % Lines) * 64'h40 + 64'h8,
          $urandom_range(0, 3) == 0, 1'b1);
      if (line % 6 == 5) add(start + 64'h14, InsRet, '0, 1'b1, 1'b1);
      else add(start + 64'h14, InsJump, start + 64'h40, 1'b1, $urandom_range(0, 2) != 0);
      set_directions(start, 2'($urandom));
      set_directions(base + 64'(line) * 64'h40 + 64'h8, 2'($urandom));
    end
    add(base + 64'(Lines) * 64'h40 + 64'h14, InsJump, base, 1'b1, 1'b1);
    collide = 1;
    start(base, PrivU);
    for (int link = 0; link < 4000; link++)
      arch_stack.push_back(base + 64'($urandom_range(0, Lines - 1)) * 64'h40);
    repeat (20000) next_cycle();
    collide = 0;
    $display("FIGURE nextpc_pred cut_collide: %0d cuts dropped by a redirect, %0d by a correction",
             cut_redirects, cut_corrections);
    if (cuts < 100) fail($sformatf("%0d cuts, too few", cuts));
    if (cut_redirects < 20) fail($sformatf("%0d cuts with a redirect, too few", cut_redirects));
    if (cut_corrections < 20) fail($sformatf("%0d cuts with a correction, too few", cut_corrections));
  endtask

  // Sixteen lines of random conditionals and jumps, some missing from the BTB,
  // with random TAGE directions, rewinds, landing-pad holds and commit delay.
  // A ring of 48 lines, each left by a jump that the BTB never holds, so
  // that decode corrects every block, more lines than the micro-BTB keeps.
  task automatic test_corr_pair();
    localparam int Lines = 48;
    gz_vaddr_t base;
    base    = 64'h0040_0000;
    halt_pc = '1;
    for (int line = 0; line < Lines; line++) begin
      add(base + 64'(line) * 64'h40 + 64'h20, InsJump,
          base + 64'((line + 1) % Lines) * 64'h40 + 64'h8, 1'b1, 1'b0);
      set_directions(base + 64'(line) * 64'h40 + 64'h8, 2'b00);
    end
    start(base + 64'h8, PrivU);
    repeat (4000) next_cycle();
    if (corrections < 100) fail($sformatf("%0d corrections, too few for the pairs", corrections));
  endtask

  // An M-mode loop past a conditional that is never taken and an indirect
  // jump that the BTB holds. At random the back end
  // first resolves one of them to a wrong outcome, keeps it, and once its
  // block is the oldest raises an interrupt at it that removes it. The handler
  // returns to the branch, which then runs correctly, so no committed branch
  // ever has the wrong outcome and none may train a predictor. Other
  // interrupts survive and keep a correctly resolved branch, which must
  // still train.
  task automatic test_trap_flip();
    gz_vaddr_t head;
    gz_vaddr_t target;
    head       = 64'h0090_0000;
    target     = 64'h0091_0000;
    halt_pc    = '1;
    handler_pc = 64'h0098_0000;
    sret_skip  = 0;
    xret_priv  = PrivM;
    add(head + 64'h4, InsCond, head + 64'h30, 1'b0, 1'b1);
    add(head + 64'h8, InsInd, target, 1'b1, 1'b1);
    add(target + 64'h4, InsJump, head, 1'b1, 1'b1);
    add(handler_pc, InsSret, '0, 1'b0, 1'b0);
    flip_target[head + 64'h4] = head + 64'h30;
    flip_target[head + 64'h8] = 64'h0095_0000;
    set_directions(head, 2'b00);
    flip_percent = 50;
    start(head, PrivM);
    repeat (8000) next_cycle();
    flip_percent = 0;
    $display("FIGURE nextpc_pred trap_flip: %0d branches removed and %0d kept by an interrupt, %0d cut blocks trained",
             flips_removed, flips_kept, cut_trained);
    $display("FIGURE nextpc_pred trap_flip: %0d indirect writes and %0d TAGE slots checked, %0d indirect writes of kept branches",
             ind_checked, tage_checked, kept_ind_trained);
    if (flips_removed < 20 || flips_kept < 20) fail("too few interrupts at a resolved branch");
    if (cut_trained < 20) fail("too few cut blocks trained");
    if (kept_ind_trained < 5) fail("too few indirect writes of a branch that a trap kept");
  endtask

  // A ring of eight lines, each left by a jump that the BTB does not hold, so
  // that every block writes the BTB at commit, with an indirect jump and a
  // conditional on the way and a flushing domain switch once a pass. Commit
  // lags, so blocks older than a switch reach the FTQ head after its flush,
  // and none of them may write an entry of the old domain. With +keep the
  // switches do not flush, and a write that waits for its port across one
  // must still be taken.
  task automatic test_switch_train();
    localparam int Lines = 8;
    gz_vaddr_t base;
    base    = 64'h00a0_0000;
    halt_pc = '1;
    policy.flush_pred_on_switch = !$test$plusargs("keep");
    for (int line = 0; line < Lines; line++) begin
      gz_vaddr_t start;
      start = base + 64'(line) * 64'h40;
      add(start + 64'h20, InsJump, base + 64'((line + 1) % Lines) * 64'h40, 1'b1, 1'b0);
    end
    add(base + 64'h140 + 64'h4, InsCond, base + 64'h140 + 64'h10, 1'b1, 1'b1);
    add(base + 64'h180 + 64'h8, InsInd, base + 64'h1c0, 1'b1, 1'b1);
    add(base + 64'h1c0 + 64'h4, InsDomain, '0, 1'b0, 1'b0);
    start(base, PrivU);
    repeat (6000) next_cycle();
    $display("FIGURE nextpc_pred switch_train: %0d blocks trained after a switch left their domain, %0d predictor flushes",
             stale_trained, u_pred.flushes);
    $display("FIGURE nextpc_pred switch_train: %0d writes of such blocks taken after a switch without a flush",
             stale_writes);
    if (stale_trained < 20) fail($sformatf("%0d blocks trained after a switch, too few", stale_trained));
    if (!policy.flush_pred_on_switch && stale_writes == 0) begin
      fail("no write waited across a switch without a flush");
    end
  endtask

  task automatic test_soak();
    localparam int Lines = 16;
    gz_vaddr_t base;
    gz_vaddr_t starts[$];
    base    = 64'h0080_0000;
    halt_pc = '1;
    for (int line = 0; line < Lines; line++) starts.push_back(base + 64'(line) * 64'h40);
    for (int line = 0; line < Lines; line++) begin
      int count;
      count = $urandom_range(0, 3);
      for (int branch = 0; branch < count; branch++) begin
        gz_vaddr_t pc;
        gz_vaddr_t target;
        pc     = base + 64'(line) * 64'h40 + 64'($urandom_range(0, 15)) * 64'h4;
        target = base + 64'($urandom_range(0, Lines * 16 - 1)) * 64'h4;
        if (code.exists(pc)) continue;
        if ($urandom_range(0, 2) == 0) add(pc, InsJump, target, 1'b1, $urandom_range(0, 9) < 8);
        else add(pc, InsCond, target, 1'($urandom), $urandom_range(0, 9) < 8);
        starts.push_back(target);
      end
    end
    foreach (starts[index]) begin
      if (!directions.exists(starts[index])) set_directions(starts[index], 2'($urandom));
    end
    rewind_percent = 3;
    start(base, PrivU);
    repeat (6000) next_cycle();
    rewind_percent = 0;
    if (p2_checked < 500) fail("too few blocks checked against P2");
    if (overrides < 100 || mispredicts < 100) fail("the random program found too few events");
  endtask

  // ===========================================================================
  // Training rules of single blocks
  // ===========================================================================

  // These tests drive the ports without the program model. The bench stands
  // in for the aligner and the back end of a few blocks and checks the
  // writes of one FTQ entry against the training rules.
  typedef struct {
    logic      valid;
    logic      remove;
    gz_vaddr_t pc;
    gz_cfi_e   kind;
    gz_vaddr_t target;
  } btb_write_t;

  typedef struct {
    gz_ftq_idx_t   idx;
    gz_fetch_req_t block;
  } fetch_seen_t;

  fetch_seen_t    rule_fetches[$];
  gz_btb_train_t  rule_btb    [$];
  gz_tage_train_t rule_tage   [$];
  int unsigned    rule_ubtb;
  logic           rule_watch;
  gz_ftq_idx_t    rule_idx;
  logic           rule_trained;
  logic           rule_kept;

  // A correction that ends a block at a conditional or at an instruction
  // without a branch removes the entry that named an end inside that
  // instruction. Without such an entry a conditional writes nothing, and an
  // instruction without a branch removes the entry at its start. Other kinds
  // are written with the correction's next PC.
  function automatic btb_write_t correction_rule(input logic named, input gz_vaddr_t named_pc,
                                                 input gz_vaddr_t pc, input gz_cfi_len_e len,
                                                 input gz_cfi_e kind, input gz_vaddr_t next_pc);
    btb_write_t write;
    logic       covered;
    covered = named && named_pc >= pc && named_pc < pc + ((len == CfiLen2) ? 64'd2 : 64'd4);
    write  = '{valid: 1'b1, remove: 1'b0, pc: pc, kind: kind, target: next_pc};
    if (kind == CfiNone) begin
      write.remove = 1'b1;
      if (covered) write.pc = named_pc;
    end else if (kind == CfiCond) begin
      write.valid  = covered;
      write.remove = 1'b1;
      write.pc     = named_pc;
    end
    return write;
  endfunction

  // A conditional resolved taken at the block end is written with its
  // target unless a slot there predicted it not taken.
  function automatic btb_write_t taken_cond_rule(input logic slot_at_end, input logic slot_taken,
                                                 input gz_vaddr_t pc, input logic taken,
                                                 input gz_vaddr_t target);
    return '{valid: taken && (!slot_at_end || slot_taken), remove: 1'b0, pc: pc, kind: CfiCond,
             target: target};
  endfunction

  task automatic rule_step();
    @(negedge clk);
    trap        = '0;
    resolve     = '0;
    dec_corr    = '0;
    uopc_corr   = '0;
    fetch_ready = 1'b1;
  endtask

  task automatic rule_start(input gz_vaddr_t pc);
    @(negedge clk);
    rst_n       = 1'b1;
    fetch_ready = 1'b1;
    trap.valid  = 1'b1;
    trap.kind   = TrapException;
    trap.target = pc;
    trap.priv   = PrivU;
    rule_step();
  endtask

  // entry of a fetched block with that start and end
  task automatic rule_fetch(input gz_vaddr_t pc, input gz_half_off_t end_offset,
                            output gz_ftq_idx_t idx);
    for (int count = 0; count < 40; count++) begin
      foreach (rule_fetches[index]) begin
        if (rule_fetches[index].block.start_pc == pc &&
            rule_fetches[index].block.end_offset == end_offset) begin
          idx = rule_fetches[index].idx;
          return;
        end
      end
      rule_step();
    end
    idx = '0;
    fail($sformatf("no block at %h ending at %0d was fetched", pc, end_offset));
  endtask

  task automatic rule_correct(input gz_ftq_idx_t idx, input gz_vaddr_t pc, input gz_cfi_e kind,
                              input gz_cfi_len_e len);
    gz_vaddr_t next;
    next = pc + ((len == CfiLen2) ? 64'd2 : 64'd4);
    repeat (3) rule_step();
    dec_corr = '{valid: 1'b1, pos: '{ftq_idx: idx, offset: pc[LineOffW-1:1]}, next_pc: next,
                 cfi: kind, len: len, ras_op: RasNone, link: next};
    rule_step();
  endtask

  task automatic rule_resolve(input gz_ftq_idx_t idx, input gz_vaddr_t pc, input logic taken,
                              input gz_vaddr_t target, input logic mispredict);
    repeat (3) rule_step();
    resolve[0] = '{valid: 1'b1, pos: '{ftq_idx: idx, offset: pc[LineOffW-1:1]}, kind: CfiCond,
                   len: CfiLen4, taken: taken, target: target, mispredict: mispredict};
    rule_step();
  endtask

  // Commit up to the entry and keep its writes. The restart before has
  // allocated the next entry by then, which the commit index names.
  task automatic rule_train(input gz_ftq_idx_t idx);
    repeat (4) rule_step();
    rule_btb.delete();
    rule_tage.delete();
    rule_ubtb      = 0;
    rule_trained   = 1'b0;
    rule_kept      = 1'b0;
    rule_idx       = idx;
    rule_watch     = 1'b1;
    commit.ftq_idx = idx_next(idx);
    for (int count = 0; count < 100 && !rule_trained; count++) rule_step();
    rule_watch = 1'b0;
    if (!rule_trained) fail($sformatf("entry %0d was not trained", idx));
  endtask

  function automatic void rule_check(input string name, input btb_write_t want);
    foreach (rule_btb[index]) begin
      $display("nextpc_pred train %s: BTB %s at %h kind %0d target %h", name,
               rule_btb[index].remove ? "removal" : "write", rule_btb[index].pc,
               rule_btb[index].kind, rule_btb[index].target);
    end
    if (!want.valid) begin
      if (rule_btb.size() != 0) fail($sformatf("%s: %0d BTB writes, none expected", name,
                                               rule_btb.size()));
      return;
    end
    if (rule_btb.size() != 1) begin
      fail($sformatf("%s: %0d BTB writes, expected one %s at %h", name, rule_btb.size(),
                     want.remove ? "removal" : "write", want.pc));
      return;
    end
    if (rule_btb[0].remove !== want.remove || rule_btb[0].pc !== want.pc) begin
      fail($sformatf("%s: BTB %s at %h, expected %s at %h", name,
                     rule_btb[0].remove ? "removal" : "write", rule_btb[0].pc,
                     want.remove ? "removal" : "write", want.pc));
    end else if (!want.remove && (rule_btb[0].kind !== want.kind ||
                                  rule_btb[0].target !== want.target)) begin
      fail($sformatf("%s: BTB write at %h kind %0d target %h, expected kind %0d target %h", name,
                     want.pc, rule_btb[0].kind, rule_btb[0].target, want.kind, want.target));
    end
  endfunction

  // one TAGE training with the slot at the block end taken and mispredicted
  function automatic void rule_check_tage(input string name, input int slot,
                                          input gz_half_off_t offset);
    if (rule_tage.size() != 1) begin
      fail($sformatf("%s: %0d TAGE trainings, expected one", name, rule_tage.size()));
      return;
    end
    for (int index = 0; index < CondSlots; index++) begin
      if (index == slot) begin
        if (!rule_tage[0].slot_valid[index] || rule_tage[0].slot_offset[index] !== offset ||
            !rule_tage[0].slot_taken[index] || !rule_tage[0].slot_mispredict[index]) begin
          fail($sformatf("%s: TAGE slot %0d valid %b offset %0d taken %b mispredict %b", name,
                         index, rule_tage[0].slot_valid[index], rule_tage[0].slot_offset[index],
                         rule_tage[0].slot_taken[index], rule_tage[0].slot_mispredict[index]));
        end
      end else if (rule_tage[0].slot_valid[index]) begin
        fail($sformatf("%s: TAGE slot %0d trained at %0d", name, index,
                       rule_tage[0].slot_offset[index]));
      end
    end
  endfunction

  // Teach the micro-BTB a block at line that ends at a taken branch, and
  // clear the BTB. The block after it is at target.
  task automatic rule_learn(input gz_vaddr_t line, input gz_vaddr_t old_pc,
                            input gz_cfi_e old_kind, input gz_cfi_len_e old_len,
                            input gz_vaddr_t target, output gz_ftq_idx_t after);
    gz_ftq_idx_t first;
    u_pred.add_branch(old_pc, old_kind, target, old_len);
    u_pred.set_directions(line, 2'b01);
    rule_fetches.delete();
    rule_start(line);
    rule_fetch(line, old_pc[LineOffW-1:1], first);
    rule_fetch(target, HalfOffW'(LineHalfs - 1), after);
    rule_train(first);
    if (rule_ubtb != 1) fail("the micro-BTB did not learn the block");
    u_pred.clear_program();
  endtask

  // Return to the line through a mispredict in the block after it, so that
  // the micro-BTB block is kept at P2.
  task automatic rule_return(input gz_vaddr_t line, input gz_half_off_t end_offset,
                             input gz_vaddr_t target, input gz_ftq_idx_t after,
                             output gz_ftq_idx_t idx);
    rule_fetches.delete();
    rule_resolve(after, target, 1'b1, line, 1'b1);
    rule_fetch(line, end_offset, idx);
  endtask

  task automatic test_train();
    string       name;
    gz_vaddr_t   line;
    gz_vaddr_t   target;
    gz_ftq_idx_t idx;
    gz_ftq_idx_t after;
    if (!$value$plusargs("case=%s", name)) name = "cond_tail";
    line   = 64'h7000_1040;
    target = 64'h7000_0f40;
    rule_watch = 1'b0;
    case (name)
      // a 32-bit conditional at halfword 28 whose second half the BTB names
      "cond_tail": begin
        u_pred.add_branch(line + 64'h3a, CfiCond, target);
        u_pred.set_directions(line, 2'b01);
        rule_start(line);
        rule_fetch(line, 5'd29, idx);
        rule_correct(idx, line + 64'h38, CfiCond, CfiLen4);
        rule_train(idx);
        rule_check(name, correction_rule(1'b1, line + 64'h3a, line + 64'h38, CfiLen4, CfiCond,
                                         line + 64'h3c));
      end
      // a c.bnez where the BTB names a 4-byte jump at the same halfword
      "rvc_cond": begin
        u_pred.add_branch(line + 64'h38, CfiJump, target);
        rule_start(line);
        rule_fetch(line, 5'd28, idx);
        rule_correct(idx, line + 64'h38, CfiCond, CfiLen2);
        rule_train(idx);
        rule_check(name, correction_rule(1'b1, line + 64'h38, line + 64'h38, CfiLen2, CfiCond,
                                         line + 64'h3a));
      end
      // a 32-bit instruction without a branch whose second half the BTB names
      "none_tail": begin
        u_pred.add_branch(line + 64'h3a, CfiCond, target);
        u_pred.set_directions(line, 2'b01);
        rule_start(line);
        rule_fetch(line, 5'd29, idx);
        rule_correct(idx, line + 64'h38, CfiNone, CfiLen4);
        rule_train(idx);
        rule_check(name, correction_rule(1'b1, line + 64'h3a, line + 64'h38, CfiLen4, CfiNone,
                                         line + 64'h3c));
      end
      // the micro-BTB names halfword 29, the BTB no longer names anything
      "cond_unnamed": begin
        rule_learn(line, line + 64'h3a, CfiCond, CfiLen2, target, after);
        rule_return(line, 5'd29, target, after, idx);
        rule_correct(idx, line + 64'h38, CfiCond, CfiLen4);
        rule_train(idx);
        if (!rule_kept) fail("the block was not kept at P2");
        rule_check(name, correction_rule(1'b0, '0, line + 64'h38, CfiLen4, CfiCond,
                                         line + 64'h3c));
      end
      // The micro-BTB names a jump at halfword 0, and the BTB holds a
      // conditional there and a second one in the last halfword, which
      // does not end the block.
      "cond_last_slot": begin
        rule_learn(line, line, CfiJump, CfiLen4, target, after);
        u_pred.add_branch(line, CfiCond, line + 64'h200);
        u_pred.add_branch(line + 64'h3e, CfiCond, line + 64'h200, CfiLen2);
        rule_return(line, 5'd0, target, after, idx);
        rule_correct(idx, line, CfiCond, CfiLen4);
        rule_train(idx);
        if (!rule_kept) fail("the block was not kept at P2");
        rule_check(name, correction_rule(1'b0, '0, line, CfiLen4, CfiCond, line + 64'h4));
      end
      // The BTB names a conditional at halfword 0 of the next line, which
      // the 32-bit instruction in the last halfword of this line covers.
      "cross": begin
        u_pred.add_branch(line + 64'h40, CfiCond, 64'h7000_2000, CfiLen2);
        u_pred.set_directions(line + 64'h40, 2'b01);
        rule_start(line);
        rule_fetch(line, 5'd31, idx);
        rule_fetch(line + 64'h40, 5'd0, after);
        rule_correct(idx, line + 64'h3e, CfiNone, CfiLen4);
        rule_train(idx);
        rule_check(name, correction_rule(1'b1, line + 64'h40, line + 64'h3e, CfiLen4, CfiNone,
                                         line + 64'h42));
      end
      // a conditional predicted taken at the block end to an old target
      "res_target": begin
        u_pred.add_branch(line + 64'h38, CfiCond, target);
        u_pred.set_directions(line, 2'b01);
        rule_start(line);
        rule_fetch(line, 5'd28, idx);
        rule_resolve(idx, line + 64'h38, 1'b1, 64'h7000_0e00, 1'b1);
        rule_train(idx);
        rule_check(name, taken_cond_rule(1'b1, 1'b1, line + 64'h38, 1'b1, 64'h7000_0e00));
        rule_check_tage(name, 0, 5'd28);
      end
      // a second conditional at the block end predicted not taken
      "res_not_taken": begin
        u_pred.add_branch(line + 64'h08, CfiCond, target);
        u_pred.add_branch(line + 64'h38, CfiCond, target);
        u_pred.set_directions(line, 2'b00);
        rule_start(line);
        rule_fetch(line, 5'd28, idx);
        rule_resolve(idx, line + 64'h38, 1'b1, target, 1'b1);
        rule_train(idx);
        rule_check(name, taken_cond_rule(1'b1, 1'b0, line + 64'h38, 1'b1, target));
        rule_check_tage(name, 1, 5'd28);
      end
      default: fail($sformatf("unknown training case %s", name));
    endcase
    $display("FIGURE nextpc_pred train %s: %0d BTB writes, %0d TAGE trainings, kept %b", name,
             rule_btb.size(), rule_tage.size(), rule_kept);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string name;
    errors          = 0;
    cycle           = 0;
    mispredicts     = 0;
    ret_mispredicts = 0;
    corrections     = 0;
    overrides       = 0;
    ready_seen      = 1'b0;
    ready_cycle     = 0;
    sweep_blocks    = 0;
    watch_pc        = '1;
    watch_overrides = 0;
    kept_blocks     = 0;
    first_underflows = 0;
    cuts            = 0;
    lost_blocks     = 0;
    late_overrides  = 0;
    underflows      = 0;
    transfers       = 0;
    ubtb_writes     = 0;
    rewinds         = 0;
    rewind_kills    = 0;
    p2_checked      = 0;
    hist_restores   = 0;
    btb_checked     = 0;
    trained         = 0;
    halt_count      = 0;
    late_cycle      = '1;
    direction_change = 0;
    sret_skip       = 4;
    xret_priv       = PrivU;
    flip_percent    = 0;
    trap_pending    = 1'b0;
    flips_removed   = 0;
    flips_kept      = 0;
    cut_trained     = 0;
    kept_ind_trained = 0;
    ind_checked     = 0;
    tage_checked    = 0;
    stale_trained   = 0;
    stale_writes    = 0;
    switch_flushed  = 1'b0;
    started         = 1'b0;
    ready_percent   = 80;
    rewind_percent  = 0;
    pairs           = 0;
    pair_pending    = 1'b0;
    collide         = 0;
    collide_last    = 0;
    cut_redirects   = 0;
    cut_corrections = 0;
    commit          = '0;
    trap            = '0;
    resolve         = '0;
    mistaint        = '0;
    dec_corr        = '0;
    uopc_corr       = '0;
    rewind          = '0;
    lpad_stall      = 1'b0;
    policy          = '0;
    flush_req       = '0;
    fetch_ready     = 1'b0;
    rst_n           = 1'b0;
    model_reset();
    if (!$value$plusargs("test=%s", name)) name = "override";
    if (!$value$plusargs("commit=%d", commit_percent)) commit_percent = 60;
    if (!$value$plusargs("lpad=%d", lpad_percent)) lpad_percent = 0;
    if (!$value$plusargs("pair=%d", pair_percent)) pair_percent = 0;
    lpad_cycles = 0;
    repeat (3) @(negedge clk);

    case (name)
      "override":         test_override();
      "ras_overflow_trap": test_ras_overflow_trap();
      "underflow_stall":  test_underflow_stall();
      "domain_switch":    test_domain_switch();
      "ubtb_wrong_path":  test_ubtb_wrong_path();
      "rewind":           test_rewind();
      "keep_first_block": test_keep_first_block();
      "reset_mid_traffic": test_reset_mid_traffic();
      "p2_rules":         test_p2_rules();
      "soak":             test_soak();
      "corr_pair":        test_corr_pair();
      "cut_collide":      test_cut_collide();
      "trap_flip":        test_trap_flip();
      "switch_train":     test_switch_train();
      "train":            test_train();
      default:            fail($sformatf("unknown test %s", name));
    endcase
    repeat (4) next_cycle();

    $display("FIGURE nextpc_pred %s: %0d transfers, %0d overrides, %0d mispredicts (%0d returns)",
             name, transfers, overrides, mispredicts, ret_mispredicts);
    $display("FIGURE nextpc_pred %s: %0d corrections, %0d underflows, %0d micro-BTB writes", name,
             corrections, underflows, ubtb_writes);
    $display("FIGURE nextpc_pred %s: %0d rewinds sent, %0d acted, %0d blocks checked against P2",
             name, rewinds, rewind_kills, p2_checked);
    $display("FIGURE nextpc_pred %s: %0d first blocks overridden at a return on an empty stack",
             name, first_underflows);
    $display("FIGURE nextpc_pred %s: %0d cuts at a return on an empty stack, %0d lookups with a lost bank",
             name, cuts, lost_blocks);
    $display("FIGURE nextpc_pred %s: %0d blocks trained, %0d history restores, %0d kept", name,
             trained, hist_restores, kept_blocks);
    $display("FIGURE nextpc_pred %s: %0d blocks allocated during the TAGE sweep, %0d BTB writes",
             name, sweep_blocks, btb_checked);
    if (name != "train" && (transfers == 0 || p2_checked == 0 || trained == 0)) fail("no traffic");
    if (u_pred.ready_delay > 20 && sweep_blocks < 5) fail("too few blocks during the TAGE sweep");
    if (lpad_percent != 0 && lpad_cycles == 0) fail("no landing-pad hold");
    if (pair_percent != 0) begin
      $display("FIGURE nextpc_pred %s: %0d aligner corrections one cycle after a cache correction of a younger block",
               name, pairs);
      if (pairs == 0) fail("no correction pair was sent");
      else $display("COVER correction_pair_older_second %0d", pairs);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

  // Placed last, so the random streams of the processes above keep their seeds.
  always @(posedge clk) begin
    if (rst_n && !started) begin
      cycle++;
      if (fetch_req.valid && fetch_ready) begin
        rule_fetches.push_back('{idx: fetch_req.ftq_idx, block: fetch_req});
      end
      if (rule_watch && u_dut.u_ftq_if.train_pending && ftq_head == rule_idx) begin
        if (btb_train.valid && btb_train_ready) rule_btb.push_back(btb_train);
        if (tage_train.valid) rule_tage.push_back(tage_train);
        if (u_dut.ubtb_write) rule_ubtb++;
        if (u_dut.u_ftq_if.train_valid) begin
          rule_trained = 1'b1;
          rule_kept    = u_dut.u_ftq_if.train_pred.kept;
        end
      end
    end
  end

endmodule
