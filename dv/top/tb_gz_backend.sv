// =============================================================================
// tb_gz_backend.sv: back-end model, matcher and commit
// =============================================================================

module tb_gz_backend
  import gz_pkg::*;
  import gz_tb_pkg::*;
  import gz_ref_model_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  gz_bundle_t                 uop_i,
    output logic                       uop_ready_o,
    output gz_resolve_t [ResolveW-1:0] resolve_o,
    output gz_mistaint_t               mistaint_o,
    output gz_commit_t                 commit_o,
    output gz_trap_t                   trap_o,
    output gz_csr_req_t                csr_req_o,
    input  logic                       csr_req_ready_i,
    input  gz_csr_rsp_t                csr_rsp_i,
    output gz_state_t                  state_o,
    output logic                       redirect_o,
    output logic                       started_o,
    output logic                       done_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  // slli x0, x0, 1 and slli x0, x0, 2 bracket a measured region
  localparam logic [31:0] MarkStart = 32'h0010_1013;
  localparam logic [31:0] MarkStop  = 32'h0020_1013;

  // software-check exception, raised for a missing landing pad
  localparam logic [63:0] CauseSwCheck = 64'd18;

  // path state before or after one micro-op
  typedef struct {
    bit            correct;
    bit            after_exception;
    int            exp;
    gz_ref_state_t state;
    logic [63:0]   seen_taint;
    bit            split;
    gz_ftq_idx_t   split_ftq;
    bit            fence_pending;
    gz_pos_t       fence_pos;
    bit            pad_jump;
    longint unsigned pad_jump_id;
    bit            side;
    logic [63:0]   side_pc;
  } path_t;

  typedef enum int {
    RetireNone,
    RetireTrace,
    RetryFault
  } retire_e;

  typedef struct {
    longint unsigned id;
    gz_uop_t         uop;
    bit              correct;
    bit              is_fence;
    int              exp;
    retire_e         special;
    bit              branch;
    bit              resolved;
    bit              resolve_presented;
    longint unsigned resolve_at;
    gz_cfi_e         resolve_kind;
    gz_cfi_len_e     resolve_len;
    bit              resolve_taken;
    logic [63:0]     resolve_target;
    bit              resolve_mispredict;
    bit              mistaint_plan;
    bit              mistaint_presented;
    longint unsigned mistaint_at;
    longint unsigned commit_at;
    longint unsigned draw_key;
    longint unsigned accepted_at;
    bit              csr_sent;
    bit              refetch_checked;
    bit              refetch_injected;
    int              half;
    bit              no_alloc;
    bit              steered;
    bit              slow;
    bit              replayed;
    bit              removal_plan;
    bit              side;
    longint unsigned resolved_at;
    path_t           path_before;
    path_t           path_after;
  } rob_entry_t;

  typedef struct {
    bit          valid;
    logic [63:0] rdata;
    bit          error;
    bit          check_data;
  } csr_expect_t;

  // ===========================================================================
  // State
  // ===========================================================================

  gz_ref_model     ref_model;
  rob_entry_t      rob[$];
  path_t           path;
  longint unsigned next_id;
  gz_priv_e        priv;
  logic [63:0]     policy;
  logic [63:0]     domain;
  logic [63:0]     taint_args;
  gz_ftq_idx_t     commit_ptr;
  int              committed;
  bit              started;
  bit              finished;
  bit              reported;
  bit              run_loaded;
  longint unsigned last_progress;
  longint unsigned start_cycle;
  int unsigned     resets_done;

  // presented reports, by entry id
  bit              trap_pending;
  longint unsigned trap_id;
  bit              trap_is_start;
  bit              trap_is_interrupt;
  bit              last_valid;
  int              interrupt_commits;
  gz_pos_t         last_pos;
  bit              resolve_valid[ResolveW];
  longint unsigned resolve_id[ResolveW];
  bit              mistaint_valid;
  longint unsigned mistaint_id;

  gz_csr_req_t     csr_queue[$];

  // replay of the last mistaint, due as the first micro-op of the entry
  // that its redirect opened
  bit              replay_due;
  logic [63:0]     replay_pc;
  gz_ftq_idx_t     replay_ftq;
  bit              replay_correct;
  int unsigned     replays_delivered;
  int unsigned     replays_removed;
  int unsigned     reports_again;
  int unsigned     replays_x0;
  int unsigned     replay_x0_min;
  int unsigned     mistaint_pairs;
  int unsigned     mistaint_pairs_min;
  int unsigned     trap_with_bundle;

  // correct-path loads reported and not yet committed
  bit              reported_exp[int];

  // trap sent in the previous cycle, and whether a full bundle met it
  bit              trap_last_cycle;
  bit              trap_met_bundle;

  // second redirect after a mistaint
  string           second_kind;
  int unsigned     second_gap;
  int unsigned     second_min;
  bit              second_due;
  longint unsigned second_at;
  longint unsigned second_until;
  int              second_exp;
  logic [63:0]     second_pc;
  longint unsigned second_load_id;
  bit              second_replayed;
  bit              second_sent[int];
  longint unsigned second_marked_id;
  int unsigned     seconds_early;
  int unsigned     seconds_late;
  int unsigned     retries_at_head;
  bit              trap_is_retry;

  // trap at a younger micro-op ahead of an older interrupt
  bit              order_valid;
  logic [63:0]     order_low;
  logic [63:0]     order_high;
  int unsigned     order_min;
  int              order_stage;
  longint unsigned order_head_id;
  longint unsigned order_since;
  longint unsigned order_at;
  bit              order_check_due;
  int unsigned     orders_done;
  int unsigned     orders_missed;
  bit              trap_is_young;
  bit              trap_is_older;

  // jump resolved to a target that no commit reaches, then removed
  bit              removal_valid;
  logic [63:0]     removal_pc;
  logic [63:0]     removal_target;
  logic [63:0]     removal_handler;
  gz_priv_e        removal_priv;
  logic [63:0]     removal_return;
  int unsigned     removal_min;
  bit              removal_done[int];
  bit              removal_armed;
  longint unsigned removal_id;
  longint unsigned removal_at;
  int unsigned     removals;
  int unsigned     removal_checked;
  int unsigned     removal_trained;
  bit              trap_is_removal;

  // satp written ahead of its refetch
  int unsigned     satp_lead;
  int unsigned     satp_walk_min;
  bit              satp_wait;
  longint unsigned satp_wait_id;
  bit              satp_applied;
  longint unsigned satp_deadline;
  longint unsigned satp_trap_at;
  int unsigned     satp_early_walks;

  // outputs for the next cycle
  logic            ready_reg;
  gz_resolve_t     resolve_reg[ResolveW];
  gz_mistaint_t    mistaint_reg;
  gz_commit_t      commit_reg;
  gz_trap_t        trap_reg;
  gz_csr_req_t     csr_reg;
  gz_state_t       state_reg;
  csr_expect_t     csr_rsp_due;
  int              csr_outstanding;

  // Keyed draws. With +keyed_draws set, every delay and choice of a micro-op
  // comes from a hash of the seed and the micro-op's key, and every choice of
  // a cycle from a hash of the cycle, so a run with extra fences sees the
  // timing of a run without them. A correct-path key is its commit-order
  // index, a fence's that of the micro-op it stands before, and a wrong-path
  // key counts from the correct-path index where that path began.
  localparam int unsigned DrawCommit      = 1;
  localparam int unsigned DrawResolve     = 2;
  localparam int unsigned DrawMistaint    = 3;
  localparam int unsigned DrawWrongTaken  = 4;
  localparam int unsigned DrawWrongTarget = 5;
  localparam int unsigned DrawWrongJump   = 6;
  localparam int unsigned DrawPick        = 7;
  localparam int unsigned DrawSwap        = 8;
  localparam int unsigned DrawReady       = 9;

  bit              keyed_draws;
  longint unsigned draw_seed;
  longint unsigned wrong_serial;

  // knobs
  int unsigned     ready_percent;
  int unsigned     resolve_max;
  int unsigned     commit_min;
  int unsigned     commit_max;
  int unsigned     watchdog;
  longint unsigned max_cycles;
  logic [63:0]     untrusted_low;
  logic [63:0]     untrusted_high;
  bit              pair_resolve;
  bit              pair_mistaint;
  longint unsigned stall_from;
  longint unsigned stall_length;
  int unsigned     start_delay;
  bit              first_cycle;
  int unsigned     interrupt_rate;
  int unsigned     csr_rate;
  int unsigned     switch_rate;
  bit              switch_keep_taint;
  bit              switch_mispredict;
  bit              verbose;
  longint unsigned last_redirect;
  longint unsigned last_flush;
  bit              sfence_addr_known;
  logic [63:0]     sfence_addr;
  int unsigned     sfence_asid;
  logic [63:0]     snoop_low;
  logic [63:0]     snoop_high;
  logic [63:0]     stall_pc;
  bit              stall_at_pc;
  string           required;
  string           figure;
  logic [63:0]     measure_low;
  logic [63:0]     measure_high;
  int unsigned     ipc_target;
  bit              init_policy_valid;
  logic [63:0]     init_policy;
  bit              init_taint_args_valid;
  logic [63:0]     init_taint_args;
  logic [2:0]      lpad_enable;
  bit              slow_valid;
  logic [63:0]     slow_low;
  logic [63:0]     slow_high;
  int unsigned     slow_length;
  bit              steer_valid;
  logic [63:0]     steer_low;
  logic [63:0]     steer_high;
  logic [63:0]     secret_target;
  bit              stale_valid;
  logic [63:0]     stale_low;
  logic [63:0]     stale_high;
  bit              pad_fault_due;
  bit              watch_valid;
  logic [63:0]     watch_addr;
  int              rewrite_floor;

  // figures
  int              region_pass;
  bit              region_inside;
  longint unsigned pass_first;
  longint unsigned pass_last;
  int unsigned     pass_instrs;
  bit              latency_open;
  int unsigned     mispredicts;

  // ===========================================================================
  // Set-up
  // ===========================================================================

  initial begin
    string prog;
    string trace_path;
    string image_path;
    int unsigned seed;
    logic [63:0] range_low;
    logic [63:0] range_high;

    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    keyed_draws    = knob("keyed_draws", 0) != 0;
    draw_seed      = 64'(seed);
    ready_percent  = knob("uop_ready", 80);
    resolve_max    = knob("resolve_max", 30);
    commit_min     = knob("commit_min", 2);
    commit_max     = knob("commit_max", 40);
    watchdog       = knob("watchdog", 20000);
    max_cycles     = knob("max_cycles", 2000000);
    untrusted_low  = knob_hex("untrusted_lo", 64'd0);
    untrusted_high = knob_hex("untrusted_hi", 64'd0);
    pair_resolve   = knob("pair_resolve", 0) != 0;
    pair_mistaint  = knob("pair_mistaint", 0) != 0;
    if (!$value$plusargs("replay_redirect=%s", second_kind)) second_kind = "";
    second_gap     = knob("replay_gap", 6);
    second_min     = knob("replay_min", 1);
    replay_x0_min  = knob("replay_x0_min", 0);
    mistaint_pairs_min = knob("pair_mistaint_min", 0);
    satp_lead      = knob("satp_lead", 0);
    satp_walk_min  = knob("satp_walk_min", 0);
    if (second_kind != "" && second_kind != "interrupt" && second_kind != "retry" && second_kind != "refetch" &&
        second_kind != "mispredict" && second_kind != "mistaint")
      fail($sformatf("+replay_redirect=%s is not a redirect kind", second_kind));
    stall_from     = knob("stall_from", 0);
    if (stall_from == 0) stall_from = 64'hFFFF_FFFF_FFFF_0000;
    stall_length   = knob("stall_len", 0);
    start_delay    = knob("start_delay", 0);
    first_cycle    = knob("first_cycle", 0) != 0;
    interrupt_rate = knob("interrupt_rate", 0);
    csr_rate       = knob("csr_rate", 0);
    switch_rate    = knob("switch_rate", 0);
    switch_keep_taint = knob("switch_keep_taint", 0) != 0;
    switch_mispredict = knob("switch_mispredict", 0) != 0;
    verbose        = knob("verbose", 0) != 0;
    sfence_addr_known = knob_address("sfence_addr", sfence_addr);
    sfence_asid    = knob("sfence_asid", 0);
    void'(knob_range("snoop_range", snoop_low, snoop_high));
    stall_at_pc    = knob_address("stall_at", stall_pc);
    measure_low    = knob_hex("measure_lo", 64'd0);
    measure_high   = knob_hex("measure_hi", 64'd0);
    ipc_target     = knob("ipc_target", 350);
    init_policy_valid = $value$plusargs("policy=%h", init_policy);
    init_taint_args_valid = $value$plusargs("taintarg=%h", init_taint_args);
    lpad_enable    = 3'(knob("lpad", 0));
    if (knob_range("untrusted", range_low, range_high)) begin
      untrusted_low  = range_low;
      untrusted_high = range_high;
    end
    slow_valid     = knob_range("slow_resolve", slow_low, slow_high);
    stale_valid    = knob_range("stale_ok", stale_low, stale_high);
    watch_valid    = knob_address("watch_line", watch_addr);
    slow_length    = knob("slow_len", 200);
    steer_valid    = knob_range("steer", steer_low, steer_high);
    if (steer_valid && !knob_address("secret", secret_target)) begin
      fail("+steer needs +secret");
      steer_valid = 0;
    end
    order_valid    = knob_range("trap_order", order_low, order_high);
    order_min      = knob("trap_order_min", 0);
    removal_valid  = knob_address("removed_jump", removal_pc);
    if (removal_valid && (!knob_address("removed_target", removal_target) ||
                          !knob_address("removed_handler", removal_handler))) begin
      fail("+removed_jump needs +removed_target and +removed_handler");
      removal_valid = 0;
    end
    removal_min    = knob("removed_min", 0);
    if (!$value$plusargs("require=%s", required)) required = "";
    if (!$value$plusargs("figure=%s", figure)) figure = "";

    ref_model = new();
    run_loaded = 0;
    if (!$value$plusargs("prog=%s", prog)) begin
      fail("no program given (+prog=DIR)");
    end else begin
      image_path = {prog, "/image.hex"};
      trace_path = {prog, "/trace.txt"};
      $readmemh(image_path, memory);
      run_loaded = ref_model.load(trace_path);
      gz_tb_weak_pkg::bind_model(ref_model);
      gz_tb_predict_pkg::bind_model(ref_model);
      gz_tb_review_pkg::bind_model(ref_model);
      if (run_loaded && ref_model.entries.size() == 0) begin
        fail("trace holds no instruction");
        run_loaded = 0;
      end
      $display("back end: %0d expected micro-ops from %s", ref_model.entries.size(), trace_path);
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int find(input longint unsigned id);
    foreach (rob[index]) if (rob[index].id == id) return index;
    return -1;
  endfunction

  function automatic logic [63:0] predicted_next(input gz_uop_t uop);
    return uop.pred_taken ? uop.pred_target : uop.pc + 64'(uop.len);
  endfunction

  function automatic bit untrusted(input logic [63:0] addr);
    return addr >= untrusted_low && addr < untrusted_high;
  endfunction

  function automatic logic seen_taint(input logic [63:0] map, input gz_reg_t register);
    if (!register.valid) return 1'b0;
    if (register.fp) return map[32+register.idx];
    return register.idx != 0 && map[register.idx];
  endfunction

  function automatic void policy_write(input logic [11:0] addr, input logic [63:0] data);
    case (addr)
      CsrPolicy: begin
        for (int field = 0; field < 3; field++)
          if (data[2*field+:2] != 2'd3) policy[2*field+:2] = data[2*field+:2];
        policy[8]  = data[8];
        policy[9]  = data[9];
        policy[16] = data[16];
        if (!data[16]) deferred_fill_held = 0;
        policy[24] = data[24];
        policy[25] = data[25];
      end
      CsrDomain:   domain = {60'd0, data[3:0]};
      CsrTaintArg: taint_args = {32'd0, data[31:1], 1'b0};
      default:     ;
    endcase
  endfunction

  function automatic csr_expect_t policy_read(input logic [11:0] addr);
    csr_expect_t wanted;
    wanted = '{valid: 1, rdata: 64'd0, error: 0, check_data: 1};
    case (addr)
      CsrPolicy:   wanted.rdata = policy;
      CsrDomain:   wanted.rdata = domain;
      CsrTaintArg: wanted.rdata = taint_args;
      CsrFlush:    wanted.rdata = 64'd0;
      default:     wanted.error = 1;
    endcase
    return wanted;
  endfunction

  // The report runs once, at the end of the cycle that finished the run,
  // because the simulator copies a function into every caller and the report
  // is large.
  function automatic void finish_run(input string reason);
    if (finished) return;
    finished = 1;
    if (reason != "") fail(reason);
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  function automatic void reset_model();
    rob.delete();
    csr_queue.delete();
    csr_rsp_due = '{valid: 0, rdata: 0, error: 0, check_data: 0};
    csr_outstanding = 0;
    path = '{correct: 1, after_exception: 0, exp: 0, state: '0, seen_taint: '0,
             split: 0, split_ftq: '0, fence_pending: 0, fence_pos: '0, pad_jump: 0, pad_jump_id: 0,
             side: 0, side_pc: '0};
    priv = PrivM;
    policy = 64'h0001_0000;
    domain = 64'd0;
    taint_args = 64'h0003_FC00;
    commit_ptr = '0;
    committed = 0;
    started = 0;
    trap_pending = 0;
    trap_is_start = 0;
    trap_is_interrupt = 0;
    last_valid = 0;
    interrupt_commits = -1;
    mistaint_valid = 0;
    replay_due = 0;
    reported_exp.delete();
    second_sent.delete();
    trap_last_cycle = 0;
    trap_met_bundle = 0;
    second_due = 0;
    trap_is_retry = 0;
    satp_wait = 0;
    order_stage = 0;
    order_check_due = 0;
    trap_is_young = 0;
    trap_is_older = 0;
    removal_done.delete();
    removal_armed = 0;
    trap_is_removal = 0;
    last_redirect = 0;
    last_flush = 0;
    rewrite_floor = 0;
    for (int lane = 0; lane < ResolveW; lane++) resolve_valid[lane] = 0;
    region_pass = 0;
    region_inside = 0;
    pass_instrs = 0;
    latency_open = 0;
    mem_restore();
    snoop_queue.delete();
    l2_immune.delete();
    committed_lines.delete();
    committed_pcs.delete();
    deferred_fill_held = 1;
    gz_tb_cond_pkg::reset();
  endfunction

  // ===========================================================================
  // Matching
  // ===========================================================================

  function automatic bit same_fields(input gz_uop_t seen, input gz_uop_t wanted,
                                     input bit check_rvc, input bit check_taint);
    return seen.pc == wanted.pc && seen.instr == wanted.instr && (!check_rvc || seen.rvc == wanted.rvc) &&
        seen.fused == wanted.fused && seen.len == wanted.len && seen.op == wanted.op &&
        seen.rd == wanted.rd && seen.rs1 == wanted.rs1 && seen.rs2 == wanted.rs2 &&
        seen.rs3 == wanted.rs3 && seen.imm == wanted.imm && seen.rm == wanted.rm &&
        seen.aq == wanted.aq && seen.rl == wanted.rl && (!check_taint || seen.taint == wanted.taint) &&
        seen.exc_valid == wanted.exc_valid && seen.exc_cause == wanted.exc_cause &&
        seen.exc_tval == wanted.exc_tval;
  endfunction

  function automatic void mismatch(input gz_uop_t seen, input gz_uop_t wanted, input string what,
                                   input int exp);
    fail($sformatf("%s at expected micro-op %0d (trace line %0d)", what, exp,
                   ref_model.entries[exp].line));
    $display("  expected: %s", uop_text(wanted));
    $display("  seen:     %s pos=%0d/%0d pred=%0d/%h", uop_text(seen), seen.pos.ftq_idx,
             seen.pos.offset, seen.pred_taken, seen.pred_target);
    $display("  L2 errors on the line of pc %h: %0d, on the next line: %0d",
               ref_model.entries[exp].paddr, l2_errors.exists(ref_model.entries[exp].paddr[55:6]),
               l2_errors.exists(ref_model.entries[exp].paddr[55:6] + 1));
    finish_run("");
  endfunction

  // physical address of the part of an instruction in the next 32-byte window
  function automatic bit second_part(input gz_ref_entry_t entry, output logic [55:0] paddr);
    logic [63:0] second;
    second = entry.uop.pc + 2;
    paddr  = '0;
    if (entry.uop.len < 4 || second[4:0] != 5'd0) return 0;
    if (entry.crosses_line) begin
      paddr = entry.paddr_second;
      return entry.paddr_second_ok;
    end
    paddr = entry.paddr + 2;
    return entry.paddr_ok;
  endfunction

  // L2 error on a window of an expected instruction, seen as an access fault:
  // the trap value is the instruction when its first window failed, and the
  // second part when only the window holding that part failed
  function automatic bit retry_fault(input gz_uop_t seen, input gz_ref_entry_t entry);
    logic [55:0] second;
    if (!seen.exc_valid || seen.exc_cause != CauseFetchAccess || seen.op != OpException ||
        seen.pc != entry.uop.pc || seen.instr != 0 || seen.len != 0)
      return 0;
    if (entry.uop.exc_valid && entry.uop.exc_cause == CauseFetchAccess) return 0;
    if (entry.paddr_ok && seen.exc_tval == entry.uop.pc && l2_window_failed(entry.paddr)) return 1;
    if (second_part(entry, second) && seen.exc_tval == entry.uop.pc + 2 && l2_window_failed(second))
      return 1;
    return 0;
  endfunction

  // Every micro-op accepted after a back-end redirect was looked up after
  // it, because all older ones were delivered before the redirect named a
  // position. A line snooped before that redirect must then miss and be
  // requested again before it is used.
  function automatic bit snooped_line_used(input logic [49:0] line);
    return snoop_time.exists(line) && last_redirect > snoop_time[line];
  endfunction

  // The newest version of the rewritten code whose snoop came before the
  // last back-end redirect, which every later lookup must see or pass.
  function automatic int rewrite_redirect_floor();
    for (int version = rewrite_snooped.size() - 1; version >= 1; version--)
      if (rewrite_snooped[version] != 0 && last_redirect > rewrite_snooped[version]) return version;
    return 0;
  endfunction

  // A correct-path micro-op at the rewritten address may carry any version
  // written so far, but never one older than a version delivered before it
  // or than the redirect floor. The expected micro-op is decoded from the
  // version it carries.
  function automatic bit rewrite_check(input gz_uop_t seen, inout gz_ref_entry_t expect_entry);
    int version;
    int floor;
    if (expect_entry.uop.fused) begin
      finish_run($sformatf("testbench: the rewritten instruction at %h is part of a fused pair", rewrite_site));
      return 0;
    end
    version = rewrite_version_of(seen.instr);
    if (version < 0) begin
      mismatch(seen, expect_entry.uop, $sformatf("micro-op at the rewritten address carries none of the %0d versions written there",
               rewrite_codes.size()), path.exp);
      return 0;
    end
    floor = rewrite_redirect_floor();
    if (version < rewrite_floor) begin
      mismatch(seen, decode(seen.pc, rewrite_codes[rewrite_floor]),
               $sformatf("rewritten code went back from version %0d to version %0d, whose line was snooped in cycle %0d%s",
                         rewrite_floor, version, rewrite_snooped[version+1],
                         gz_tb_predict_pkg::served_from_cache(seen) ? ", from the micro-op cache" : ""), path.exp);
      return 0;
    end
    if (version < floor) begin
      mismatch(seen, decode(seen.pc, rewrite_codes[floor]),
               $sformatf("version %0d of the rewritten code after a redirect in cycle %0d, which followed the snoop of version %0d in cycle %0d",
                         version, last_redirect, floor, rewrite_snooped[floor]), path.exp);
      return 0;
    end
    expect_entry.uop = decode(seen.pc, rewrite_codes[version]);
    if (verbose)
      $display("cycle %0d: version %0d of the rewritten code at pos %0d/%0d%s", cycle, version, seen.pos.ftq_idx,
               seen.pos.offset, gz_tb_predict_pkg::served_from_cache(seen) ? " from the micro-op cache" : "");
    if (gz_tb_predict_pkg::served_from_cache(seen)) cover_hit("rewrite_checked_cache");
    if (version > rewrite_floor) cover_hit("rewrite_new_delivered");
    rewrite_floor = version;
    cover_hit("rewrite_checked");
    return 1;
  endfunction

  // after fence.i or sfence.vma every line is fetched from the L2 again
  function automatic bit flushed_line_used(input logic [49:0] line);
    return last_flush != 0 && (!request_time.exists(line) || request_time[line] <= last_flush);
  endfunction

  function automatic longint unsigned draw_mix(input longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  function automatic int unsigned keyed_range(input int unsigned low, input int unsigned high,
                                              input int unsigned salt, input longint unsigned key);
    longint unsigned value;
    if (high <= low) return low;
    value = draw_mix(draw_mix(draw_seed + 64'(salt) * 64'h9E37_79B9_7F4A_7C15) ^ key);
    return low + int'(value % 64'(high - low + 1));
  endfunction

  // a delay or choice of one micro-op, from the shared stream unless keyed
  function automatic int unsigned entry_range(input rob_entry_t entry, input int unsigned low,
                                              input int unsigned high, input int unsigned salt);
    if (!keyed_draws) return range(low, high);
    return keyed_range(low, high, salt, entry.draw_key);
  endfunction

  function automatic bit entry_chance(input rob_entry_t entry, input int unsigned percent,
                                      input int unsigned salt);
    if (!keyed_draws) return chance(percent);
    return keyed_range(0, 99, salt, entry.draw_key) < percent;
  endfunction

  // The length of a correct-path branch comes from the reference model, and
  // that of a wrong-path one from the delivered micro-op.
  function automatic void schedule_resolve(inout rob_entry_t entry, input bit taken,
                                           input logic [63:0] target, input gz_cfi_e kind,
                                           input gz_cfi_len_e len);
    entry.branch = 1;
    entry.resolve_kind = kind;
    entry.resolve_len = len;
    entry.resolve_taken = taken;
    entry.resolve_target = target;
    entry.resolve_mispredict = target != predicted_next(entry.uop);
    entry.resolve_at = cycle + entry_range(entry, 1, resolve_max, DrawResolve);
    if (slow_valid && entry.resolve_mispredict && entry.uop.pc >= slow_low && entry.uop.pc < slow_high) begin
      entry.resolve_at = cycle + slow_length;
      entry.slow = 1;
      cover_hit("slow_resolve");
    end
  endfunction

  // A serializing fence holds every younger micro-op, so a branch or load
  // behind one does not execute while a branch older than the fence is open.
  function automatic bit held_by_fence(input int index);
    bit fence_seen;
    fence_seen = 0;
    for (int older = index - 1; older >= 0; older--) begin
      if (rob[older].uop.op == OpFenceSerial) fence_seen = 1;
      else if (fence_seen && rob[older].branch && !rob[older].resolved) return 1;
    end
    return 0;
  endfunction

  // A load found untrusted does not survive its mistaint, so nothing younger
  // resolves with its value before that report.
  function automatic bit behind_mistaint(input int index);
    for (int older = index - 1; older >= 0; older--)
      if (rob[older].mistaint_plan && !rob[older].mistaint_presented) return 1;
    return 0;
  endfunction

  // a load behind a no-allocate fence with an open branch before the fence
  function automatic bit behind_no_alloc();
    bit fence_seen;
    fence_seen = 0;
    for (int older = rob.size() - 1; older >= 0; older--) begin
      if (rob[older].uop.op == OpFenceNoAlloc) fence_seen = 1;
      else if (fence_seen && rob[older].branch && !rob[older].resolved) return 1;
    end
    return 0;
  endfunction

  function automatic int lines_requested_since(input longint unsigned from);
    int count;
    count = 0;
    foreach (request_time[line]) if (request_time[line] >= from) count++;
    return count;
  endfunction

  function automatic bit lpad_enabled(input gz_priv_e at_priv);
    case (at_priv)
      PrivU:   return lpad_enable[0];
      PrivS:   return lpad_enable[1];
      default: return lpad_enable[2];
    endcase
  endfunction

  // Zicfilp exempts jumps through x1, x5 and x7
  function automatic bit needs_pad(input gz_uop_t uop);
    if (uop.exc_valid) return 0;
    if (uop.op == OpJalr) return !(uop.rs1.idx inside {5'd1, 5'd5, 5'd7});
    if (uop.op == OpAuipcJalr) return !(uop.rd.idx inside {5'd1, 5'd5, 5'd7});
    return 0;
  endfunction

  function automatic string priv_name(input gz_priv_e at_priv);
    case (at_priv)
      PrivU:   return "u";
      PrivS:   return "s";
      default: return "m";
    endcase
  endfunction

  // one half of a fused pair that a block boundary split
  function automatic gz_ref_entry_t half_entry(input gz_ref_entry_t whole, input int half);
    gz_ref_entry_t part;
    part = whole;
    part.action = ActNone;
    if (half == 1) begin
      part.uop = whole.first_half;
      part.next_known = 1;
      part.next_pc = whole.second_half.pc;
      part.crosses_line = 0;
      part.store_count = 0;
    end else begin
      part.uop = whole.second_half;
      part.paddr = whole.paddr + 56'(whole.first_half.len);
    end
    part.is_branch = op_is_cond(part.uop.op) || op_is_reg_jump(part.uop.op);
    part.cfi = op_is_cond(part.uop.op) ? CfiCond : op_is_reg_jump(part.uop.op) ? jump_kind(part.uop) : CfiNone;
    part.is_load = 0;
    return part;
  endfunction

  // address of the instruction a ROB entry stands for
  function automatic logic [63:0] entry_pc(input rob_entry_t entry);
    if (entry.half == 2) return ref_model.entries[entry.exp].second_half.pc;
    return ref_model.entries[entry.exp].uop.pc;
  endfunction

  function automatic void accept_wrong(inout rob_entry_t entry);
    gz_uop_t uop;
    uop = entry.uop;
    entry.correct = 0;
    entry.exp = -1;
    entry.draw_key = {1'b1, 31'(path.exp), 32'(wrong_serial)};
    wrong_serial++;
    if (uop.exc_valid) begin
      path.after_exception = 1;
      return;
    end
    // The data address of a wrong-path load is not known, so every one with a
    // clear taint is taken as untrusted while a range is set.
    if (op_is_load(uop.op) && !uop.taint && untrusted_high > untrusted_low) begin
      entry.mistaint_plan = 1;
      entry.mistaint_at = cycle + entry_range(entry, 1, resolve_max, DrawMistaint);
    end
    if (op_is_cond(uop.op)) begin
      bit taken;
      taken = entry_chance(entry, 50, DrawWrongTaken);
      schedule_resolve(entry, taken, taken ? uop.pc + uop.imm : uop.pc + 64'(uop.len), CfiCond, cfi_len(uop));
    end else if (op_is_reg_jump(uop.op)) begin
      logic [63:0] target;
      target = entry_chance(entry, 50, DrawWrongJump) ? predicted_next(uop) :
          {uop.pc[63:7], 7'd0} + 64'(2 * entry_range(entry, 0, 63, DrawWrongTarget));
      if (steer_valid && uop.op == OpJalr && uop.pc >= steer_low && uop.pc < steer_high) begin
        target = secret_target;
        entry.steered = 1;
        cover_hit("secret_jump_seen");
      end
      schedule_resolve(entry, 1, target, jump_kind(uop), cfi_len(uop));
    end
  endfunction

  function automatic void accept_correct(inout rob_entry_t entry);
    gz_ref_entry_t expect_entry;
    gz_ref_state_t state;
    gz_fence_e fence;
    logic taint;
    gz_uop_t wanted;
    bit replay;
    bit check_rvc;
    bit check_taint;
    int half;

    // A pair is delivered as two micro-ops only when a block boundary
    // splits it, which the FTQ index of the second half shows.
    expect_entry = ref_model.entries[path.exp];
    half = 0;
    if (path.split) begin
      half = 2;
      expect_entry = half_entry(expect_entry, 2);
    end else if (expect_entry.uop.fused && !entry.uop.fused &&
                 !(entry.uop.op inside {OpFenceNoAlloc, OpFenceSerial})) begin
      half = 1;
      expect_entry = half_entry(expect_entry, 1);
    end
    if (half == 0 && rewrite_codes.size() > 1 && expect_entry.uop.pc == rewrite_site &&
        !(entry.uop.op inside {OpFenceNoAlloc, OpFenceSerial}) && !entry.uop.exc_valid)
      if (!rewrite_check(entry.uop, expect_entry)) return;
    replay = entry.replayed && half == 0;
    state = path.state;
    ref_model.step(expect_entry.uop, expect_entry.priv, policy, replay, state, fence, taint);
    entry.exp = path.exp;
    entry.correct = 1;
    entry.half = half;
    entry.draw_key = {30'd0, 32'(path.exp), 2'(half)};

    // fence before a tainted load or jump
    if (fence != FenceOff) begin
      wanted = '0;
      wanted.pc = expect_entry.uop.pc;
      wanted.op = (fence == FenceSerial) ? OpFenceSerial : OpFenceNoAlloc;
      if (!same_fields(entry.uop, wanted, 0, 0)) begin
        mismatch(entry.uop, wanted, "fence expected", path.exp);
        return;
      end
      entry.is_fence = 1;
      entry.half = 0;
      entry.draw_key = {30'd0, 32'(path.exp), 2'd0};
      path.state.block_fence = fence;
      path.fence_pending = 1;
      path.fence_pos = entry.uop.pos;
      cover_hit("fence_matched");
      cover_hit($sformatf("fence_%s_%s", fence == FenceSerial ? string'("serial") : string'("noalloc"),
                          priv_name(expect_entry.priv)));
      return;
    end

    // the fence takes the position of the micro-op it guards
    if (path.fence_pending) begin
      path.fence_pending = 0;
      if (entry.uop.pos != path.fence_pos) begin
        mismatch(entry.uop, expect_entry.uop,
                 $sformatf("fence at position %0d/%0d, its micro-op at %0d/%0d", path.fence_pos.ftq_idx,
                           path.fence_pos.offset, entry.uop.pos.ftq_idx, entry.uop.pos.offset), path.exp);
        return;
      end
    end

    // access fault from an injected L2 error, retried at its own PC
    if (retry_fault(entry.uop, expect_entry)) begin
      entry.special = RetryFault;
      path.correct = 0;
      path.after_exception = 1;
      cover_hit("l2_error_fault");
      return;
    end

    wanted = expect_entry.uop;
    wanted.taint = taint;

    // The unit raises the landing-pad fault of the trace itself when the
    // block came through a predicted jump, and the back end does otherwise.
    if (pad_fault_due && expect_entry.action == ActException && expect_entry.trap_cause == CauseSwCheck) begin
      wanted = fetch_fault(expect_entry.uop.pc, CauseSwCheck[CauseW-1:0], 64'd2);
      cover_hit("lpad_fault_matched");
    end
    check_rvc = !(wanted.exc_valid && wanted.exc_cause inside {CauseFetchAccess, CauseFetchPage});
    check_taint = !wanted.exc_valid;
    if (!same_fields(entry.uop, wanted, check_rvc, check_taint)) begin
      mismatch(entry.uop, wanted, replay ? "replayed load differs" :
               half == 1 ? "micro-op differs (fused pair expected, or its first half)" :
               half == 2 ? "second half of a split pair differs" : "micro-op differs", path.exp);
      return;
    end
    // A redirect at the second half puts it in a later block again, so only
    // a shared block is an error.
    if (half == 2 && entry.uop.pos.ftq_idx == path.split_ftq) begin
      mismatch(entry.uop, wanted, "pair delivered unfused within one fetch block", path.exp);
      return;
    end
    if (!entry.uop.pred_taken && entry.uop.pred_target != 0) begin
      mismatch(entry.uop, wanted, "pred_target not zero without pred_taken", path.exp);
      return;
    end
    // A snooped or flushed line is fetched again before it is used. Code in
    // +stale_ok may come through a mapping that the program changed without
    // a fence for it, so its physical line is not known.
    if (stale_valid && entry.uop.pc >= stale_low && entry.uop.pc < stale_high) cover_hit("stale_mapping_code");
    else if (!expect_entry.uop.exc_valid && expect_entry.paddr_ok) begin
      if (snooped_line_used(expect_entry.paddr[55:6]) ||
          (expect_entry.crosses_line && expect_entry.paddr_second_ok &&
           snooped_line_used(expect_entry.paddr_second[55:6]))) begin
        mismatch(entry.uop, wanted, "micro-op from a snooped line that was not requested again", path.exp);
        return;
      end
      if (flushed_line_used(expect_entry.paddr[55:6]) ||
          (expect_entry.crosses_line && expect_entry.paddr_second_ok &&
           flushed_line_used(expect_entry.paddr_second[55:6]))) begin
        mismatch(entry.uop, wanted, "micro-op from a line not requested again after fence.i or sfence.vma",
                 path.exp);
        return;
      end
    end

    // nothing from a failed window of the failing line may be delivered before its retry
    if (l2_poison_valid && !l2_immune.exists(l2_poison_line) && !expect_entry.uop.exc_valid) begin
      logic [55:0] second;
      if ((expect_entry.paddr_ok && expect_entry.paddr[55:6] == l2_poison_line &&
           l2_window_failed(expect_entry.paddr)) ||
          (second_part(expect_entry, second) && second[55:6] == l2_poison_line &&
           l2_window_failed(second))) begin
        mismatch(entry.uop, wanted, "micro-op delivered from a window whose L2 response failed",
                 path.exp);
        return;
      end
    end
    path.state = state;
    if (half == 1) begin
      path.split = 1;
      path.split_ftq = entry.uop.pos.ftq_idx;
      cover_hit("pair_split_at_block");
    end else begin
      path.split = 0;
      path.exp++;
    end
    entry.special = RetireTrace;
    if (wanted.taint && !wanted.exc_valid) cover_hit("taint_matched");

    // outcome from the trace
    if (expect_entry.is_branch) begin
      logic [63:0] target;
      target = expect_entry.next_known ? expect_entry.next_pc : predicted_next(entry.uop);

      // With +removed_jump, the first instance of the jump at each trace
      // step resolves to +removed_target. The path behind it is then wrong
      // until the interrupt of commit_head removes the jump.
      if (removal_valid && half == 0 && entry.uop.pc == removal_pc && !removal_done.exists(entry.exp)) begin
        target = removal_target;
        entry.removal_plan = 1;
        path.correct = 0;
      end
      schedule_resolve(entry, expect_entry.cfi != CfiCond ||
                       target != entry.uop.pc + 64'(entry.uop.len), target, expect_entry.cfi,
                       cfi_len(expect_entry.uop));
      if (entry.resolve_mispredict) begin
        path.correct = 0;
        snoop_around(2);
      end
      if (op_is_cond(entry.uop.op) && entry.resolve_taken) cover_hit("branch_taken");
    end else if (expect_entry.action == ActNone && expect_entry.next_known &&
                 !wanted.exc_valid && predicted_next(entry.uop) != expect_entry.next_pc) begin
      mismatch(entry.uop, wanted, $sformatf("predicted next PC %h, trace goes to %h",
               predicted_next(entry.uop), expect_entry.next_pc), entry.exp);
      return;
    end

    // untrusted load with a clear taint, by its data address where the trace
    // gives one
    if (expect_entry.is_load && !entry.uop.taint &&
        untrusted(expect_entry.load_addr_valid ? expect_entry.load_addr : entry.uop.pc)) begin
      entry.mistaint_plan = 1;
      entry.mistaint_at = cycle + entry_range(entry, 1, resolve_max, DrawMistaint);
      path.correct = 0;
    end
    if (replay) begin
      cover_hit("replayed_load");
      cover_hit($sformatf("replayed_load_%s", priv_name(expect_entry.priv)));
    end
    if (stall_at_pc && entry.uop.pc == stall_pc && !stalled()) begin
      stall_from = cycle;
      cover_hit("commit_stall");
    end

    if (expect_entry.action != ActNone || wanted.exc_valid) path.correct = 0;
    if (wanted.exc_valid) path.after_exception = 1;
    if (expect_entry.crosses_line && expect_entry.uop.pc[11:0] >= 12'hFFE &&
        expect_entry.priv != PrivM)
      cover_hit("page_cross_translated");
    if (expect_entry.crosses_line) cover_hit("line_cross");
    if (entry.uop.fused) cover_hit("fused");
    if (entry.uop.rvc) cover_hit("compressed");
  endfunction

  // A micro-op of the removal handler, which no trace holds, is expected
  // from the program image. The handler is straight-line code that ends in
  // mret, and nothing after the mret is expected until its redirect.
  function automatic void accept_side(inout rob_entry_t entry);
    logic [31:0] instr;
    gz_uop_t wanted;
    gz_ref_state_t state;
    gz_fence_e fence;
    logic taint;

    instr = mem_read32(path.side_pc);
    if (instr[1:0] != 2'b11) instr[31:16] = '0;
    wanted = decode(path.side_pc, instr);
    state = path.state;
    ref_model.step(wanted, PrivM, policy, 0, state, fence, taint);
    wanted.taint = taint;
    if (fence != FenceOff || wanted.exc_valid || op_is_control(wanted.op)) begin
      finish_run($sformatf("testbench: the handler instruction at %h is not straight-line code without a fence",
                           path.side_pc));
      return;
    end
    if (!same_fields(entry.uop, wanted, 1, 1)) begin
      fail($sformatf("handler micro-op differs after the removal of the jump at %h", removal_pc));
      $display("  expected: %s", uop_text(wanted));
      $display("  seen:     %s pos=%0d/%0d pred=%0d/%h", uop_text(entry.uop), entry.uop.pos.ftq_idx,
               entry.uop.pos.offset, entry.uop.pred_taken, entry.uop.pred_target);
      finish_run("");
      return;
    end
    path.state = state;
    entry.correct = 1;
    entry.side = 1;
    entry.exp = path.exp;
    entry.draw_key = {30'd0, 32'(path.exp), 2'd3};
    if (wanted.op == OpMret) path.correct = 0;
    else path.side_pc += 64'(wanted.len);
    cover_hit("removal_handler_matched");
  endfunction

  function automatic void accept(input gz_uop_t uop);
    rob_entry_t entry;

    gz_tb_cond_pkg::uop_seen(uop);
    if (path.after_exception) begin
      fail($sformatf("micro-op after an exception micro-op without a redirect: %s pos=%0d/%0d",
                     uop_text(uop), uop.pos.ftq_idx, uop.pos.offset));
      if (rob.size() > 0)
        $display("  previous: %s pos=%0d/%0d accepted in cycle %0d", uop_text(rob[$].uop),
                 rob[$].uop.pos.ftq_idx, rob[$].uop.pos.offset, rob[$].accepted_at);
      finish_run("");
      return;
    end
    // No instance of the removed jump may be predicted to the target of its
    // removed resolution, because only committed jumps train.
    if (removal_valid && removals != 0 && uop.pc == removal_pc && !uop.exc_valid &&
        !(uop.op inside {OpFenceNoAlloc, OpFenceSerial})) begin
      removal_checked++;
      cover_hit("jump_after_removal_checked");
      if (uop.pred_taken && uop.pred_target == removal_target) begin
        removal_trained++;
        if (removal_trained <= 4)
          fail($sformatf("jump at %h delivered at pos %0d/%0d predicted to %h, which only a removed resolution named (%0d removals before it)",
                         uop.pc, uop.pos.ftq_idx, uop.pos.offset, uop.pred_target, removals));
      end
    end

    entry = '{id: next_id++, uop: uop, correct: 0, is_fence: 0, exp: -1, special: RetireNone,
              branch: 0, resolved: 0, resolve_presented: 0, resolve_at: 0, resolve_kind: CfiNone,
              resolve_len: CfiLen4,
              resolve_taken: 0, resolve_target: 0, resolve_mispredict: 0, mistaint_plan: 0,
              mistaint_presented: 0, mistaint_at: 0,
              commit_at: keyed_draws ? 0 : cycle + range(commit_min, commit_max), draw_key: 0,
              accepted_at: cycle, csr_sent: 0, refetch_checked: 0, refetch_injected: 0, half: 0,
              no_alloc: 0, steered: 0, slow: 0, replayed: 0, removal_plan: 0, side: 0, resolved_at: 0,
              path_before: path, path_after: path};
    if (replay_due && !(uop.op inside {OpFenceNoAlloc, OpFenceSerial})) begin
      check_replay(uop);
      entry.replayed = !uop.exc_valid;
    end

    // Landing pads: a block entered through a predicted jump that needs a
    // pad, and that does not start with one or with a fetch fault, waits for
    // the jump to resolve and is then delivered as a landing-pad fault.
    pad_fault_due = path.pad_jump && lpad_enabled(priv);
    if (pad_fault_due) begin
      int jump;
      jump = find(path.pad_jump_id);
      if (uop.op == OpLpad && !uop.exc_valid) begin
        cover_hit("lpad_present");
      end else if (uop.exc_valid && uop.exc_cause inside {CauseFetchAccess, CauseFetchPage}) begin
        cover_hit("lpad_fetch_fault");
      end else if (jump >= 0 && !(rob[jump].resolved && rob[jump].resolved_at < cycle)) begin
        fail($sformatf("micro-op at %h after the jump at %h is not a landing pad and came before the jump resolved",
                       uop.pc, rob[jump].uop.pc));
      end else begin
        cover_hit("lpad_missing_released");
        if (verbose && jump >= 0)
          $display("cycle %0d: micro-op at %h released %0d cycles after its jump resolved", cycle, uop.pc,
                   cycle - rob[jump].resolved_at);
        if (jump >= 0 && cycle - rob[jump].resolved_at >= 20) cover_hit("lpad_released_late");
      end
    end
    path.pad_jump = 0;

    // loads behind a no-allocate fence
    if (op_is_load(uop.op) && !uop.exc_valid && behind_no_alloc()) begin
      entry.no_alloc = 1;
      cover_hit("no_alloc_load");
    end

    // fence invariant, on every path
    if (op_is_load(uop.op) && !uop.exc_valid && seen_taint(path.seen_taint, uop.rs1) &&
        fence_kind(policy, priv) != FenceOff) begin
      bit fenced;
      fenced = 0;
      for (int index = rob.size() - 1; index >= 0; index--) begin
        if (rob[index].uop.op inside {OpFenceNoAlloc, OpFenceSerial}) fenced = 1;
        if (rob[index].branch && !rob[index].resolved && !fenced) begin
          fail($sformatf("load at %h with a tainted address has no fence after the unresolved branch at %h",
                         uop.pc, rob[index].uop.pc));
          break;
        end
      end
    end

    if (path.correct && path.side) begin
      accept_side(entry);
      if (finished) return;
    end else if (path.correct && path.exp < ref_model.entries.size()) begin
      accept_correct(entry);
      if (finished) return;
      if (order_check_due && entry.correct && !entry.is_fence) begin
        order_check_due = 0;
        if (entry.special == RetireTrace) cover_hit("trap_order_handler_checked");
      end
      if (latency_open && entry.correct) begin
        latency_open = 0;
        gz_tb_predict_pkg::restart_closed(entry.uop);
      end
      if (!entry.is_fence) begin
        measure(entry.uop);
        gz_tb_predict_pkg::uop_accepted(entry.uop, entry.id);
        gz_tb_weak_pkg::correct_uop(entry.uop, entry.exp, entry.half);
        if (entry.half == 0) gz_tb_cond_pkg::delivered(entry.uop, ref_model.entries[entry.exp].uop.instr);
        if (entry.half != 1 && gz_tb_review_pkg::is_return(entry.uop))
          gz_tb_review_pkg::check_switch_return(entry.uop, entry.exp);
      end
    end else begin
      accept_wrong(entry);
      gz_tb_weak_pkg::wrong_uop(uop);
    end

    if (uop.rd.valid) begin
      if (uop.rd.fp) path.seen_taint[32+uop.rd.idx] = uop.taint;
      else if (uop.rd.idx != 0) path.seen_taint[uop.rd.idx] = uop.taint;
    end
    if (uop.pred_taken && needs_pad(uop)) begin
      path.pad_jump = 1;
      path.pad_jump_id = entry.id;
    end
    if (keyed_draws) entry.commit_at = cycle + entry_range(entry, commit_min, commit_max, DrawCommit);
    if (entry.correct && !entry.is_fence) wrong_serial = 0;
    entry.path_after = path;
    if (entry.correct && !entry.is_fence && entry.special == RetireTrace && !entry.removal_plan) begin
      entry.path_after.correct = 1;
      entry.path_after.after_exception = 0;
    end
    rob.push_back(entry);
  endfunction

  // ===========================================================================
  // Figures
  // ===========================================================================

  // The measured region is bracketed by the start and stop marks, or given
  // by address, in which case its second pass is taken.
  function automatic void measure(input gz_uop_t uop);
    bit inside_region;
    if (measure_high == 0) begin
      if (uop.instr == MarkStart && region_pass == 0) begin
        region_pass = 1;
        return;
      end
      if (uop.instr == MarkStop && region_pass == 1) region_pass = 3;
      if (region_pass != 1) return;
      if (pass_instrs == 0) pass_first = cycle;
      pass_last = cycle;
      pass_instrs += uop.fused ? 2 : 1;
      return;
    end
    inside_region = uop.pc >= measure_low && uop.pc < measure_high;
    if (inside_region && !region_inside) begin
      region_pass++;
      if (region_pass == 2) begin
        pass_first = cycle;
        pass_instrs = 0;
      end
    end
    region_inside = inside_region;
    if (inside_region && region_pass == 2) begin
      pass_last = cycle;
      pass_instrs += uop.fused ? 2 : 1;
    end
  endfunction

  // ===========================================================================
  // Redirects
  // ===========================================================================

  // Cuts the ROB at the oldest redirect presented at this edge.
  function automatic void take_redirect(input int index, input bit survive, input bit is_mistaint,
                                        input bit is_interrupt);
    rob_entry_t entry;
    int first;

    entry = rob[index];
    if (survive) begin
      while (rob.size() > index + 1) void'(rob.pop_back());
      path = entry.path_after;
      if (entry.side) begin
        path.side = 0;
        path.correct = 1;
        path.after_exception = 0;
      end else if (entry.correct && !entry.removal_plan) begin
        path.correct = 1;
        path.after_exception = 0;
        path.exp = entry.exp + 1;
      end
      path.state.block_fence = FenceOff;
      path.pad_jump = 0;
      path.fence_pending = 0;
      return;
    end

    // the fences placed before it go with it
    first = index;
    while (first > 0 && rob[first-1].is_fence && rob[first-1].uop.pos == entry.uop.pos) first--;
    path = rob[first].path_before;
    while (rob.size() > first) void'(rob.pop_back());
    path.after_exception = 0;
    path.state.block_fence = FenceOff;
    path.pad_jump = 0;
    path.fence_pending = 0;
    if (!entry.correct) return;
    path.correct = 1;
    if (is_mistaint) begin
      path.exp = entry.exp;
    end else if (entry.special == RetryFault || is_interrupt) begin
      path.exp = entry.exp;
    end else begin
      gz_ref_entry_t expect_entry;
      logic [31:0] taint_before;
      expect_entry = ref_model.entries[entry.exp];
      path.exp = entry.exp + 1;
      taint_before = path.state.int_taint;
      gz_ref_model::trap_taint(path.state, expect_entry.priv, expect_entry.trap_priv, policy,
                               taint_args);
      if (path.state.int_taint != taint_before)
        cover_hit($sformatf("trap_arg_taint_%s", priv_name(expect_entry.trap_priv)));
    end
  endfunction

  // ===========================================================================
  // Commit
  // ===========================================================================

  function automatic void apply_stores(input gz_ref_entry_t expect_entry);
    for (int s = expect_entry.store_first; s < expect_entry.store_first + expect_entry.store_count; s++) begin
      gz_ref_store_t store;
      store = ref_model.stores[s];
      for (int b = 0; b < store.bytes && b < 8; b++)
        mem_write8(64'(store.paddr) + b, store.data[8*b+:8]);
      snoop_queue.push_back(store.paddr[55:6]);
      if (store.paddr[5:0] + store.bytes > 64) snoop_queue.push_back(store.paddr[55:6] + 1);
    end
  endfunction

  function automatic void mark_committed(input gz_ref_entry_t expect_entry);
    committed_pcs[expect_entry.uop.pc] = 1;
    if (expect_entry.uop.fused) committed_pcs[expect_entry.second_half.pc] = 1;
    if (expect_entry.paddr_ok) committed_lines[expect_entry.paddr[55:6]] = 1;
    if (expect_entry.crosses_line && expect_entry.paddr_second_ok)
      committed_lines[expect_entry.paddr_second[55:6]] = 1;
  endfunction

  function automatic void move_commit_ptr(input gz_ftq_idx_t ftq_idx);
    commit_ptr = ftq_idx;
  endfunction

  function automatic void retire(input rob_entry_t entry);
    move_commit_ptr(entry.uop.pos.ftq_idx);
    last_valid = 1;
    last_pos = entry.uop.pos;
    last_progress = cycle;
    if (entry.is_fence) return;

    // handler code commits without a trace line
    if (entry.side) begin
      committed_pcs[entry.uop.pc] = 1;
      committed_lines[entry.uop.pc[55:6]] = 1;
      gz_tb_predict_pkg::trace_regions[entry.uop.pc[63:5]] = 1;
      return;
    end
    reported_exp.delete(entry.exp);
    second_sent.delete(entry.exp);
    mark_committed(ref_model.entries[entry.exp]);
    if (entry.half == 1) return;
    gz_tb_cond_pkg::committed_entry(ref_model, ref_model.entries[entry.exp], entry.resolve_taken);
    apply_stores(ref_model.entries[entry.exp]);
    committed++;
    if (entry.exp == ref_model.entries.size() - 1) done();
  endfunction

  // snoops of random lines of the snoop range, sent around a redirect
  function automatic void snoop_around(input int count);
    int lines;
    if (snoop_high <= snoop_low) return;
    lines = int'((snoop_high - snoop_low) >> 6);
    if (lines == 0) lines = 1;
    for (int index = 0; index < count; index++)
      snoop_queue.push_back(snoop_low[55:6] + 50'($urandom % lines));
  endfunction

  function automatic bit stalled();
    return stall_length != 0 && cycle >= stall_from && cycle < stall_from + stall_length;
  endfunction

  // Commits from the head, and prepares the trap of an entry that needs one.
  function automatic void commit_head();
    for (int count = 0; count < 8 && rob.size() > 0 && !trap_pending && !finished; count++) begin
      rob_entry_t head;
      gz_ref_entry_t expect_entry;
      head = rob[0];
      if (!head.correct) begin
        finish_run($sformatf("testbench: wrong-path micro-op at %h reached the head", head.uop.pc));
        return;
      end

      // handler of the removal, whose mret returns to the jump
      if (head.side) begin
        if (cycle < head.commit_at) return;
        if (head.uop.op == OpMret) begin
          present_removal(head, 1);
          return;
        end
        retire(head);
        void'(rob.pop_front());
        continue;
      end

      // A jump resolved to +removed_target stays uncommitted, and 0 to 15
      // cycles after it is the oldest an interrupt that restarts it removes
      // it.
      if (head.removal_plan) begin
        if (!removal_armed || removal_id != head.id) begin
          removal_armed = 1;
          removal_id = head.id;
          removal_at = cycle + range(0, 15);
        end
        if (!head.resolved || cycle < removal_at || csr_queue.size() != 0 || csr_outstanding != 0) return;
        present_removal(head, 0);
        return;
      end

      if (cycle < head.commit_at || (head.branch && !head.resolved) || head.mistaint_plan ||
          stalled())
        return;
      expect_entry = ref_model.entries[head.exp];
      if (head.is_fence ||
          (head.special == RetireTrace && expect_entry.action == ActNone && !head.uop.exc_valid)) begin
        // a domain switch or flush write, then a refetch after this micro-op
        if (!head.refetch_checked) begin
          rob[0].refetch_checked = 1;
          if (switch_rate != 0 && ($urandom % 1000) < switch_rate && !head.is_fence &&
              head.half == 0 && expect_entry.next_known) begin
            rob[0].refetch_injected = 1;
            case ($urandom % 4)
              0: csr_queue.push_back('{valid: 1, write: 1, addr: CsrDomain, wdata: 64'($urandom % 16)});
              1: csr_queue.push_back('{valid: 1, write: 1, addr: CsrFlush, wdata: 64'(range(1, 7))});
              2: csr_queue.push_back('{valid: 1, write: 1, addr: CsrTaintArg, wdata: {$urandom, $urandom}});
              default: begin
                // fence fields stay off (or unchanged) and taint sources
                // stay clear (or unchanged with +switch_keep_taint), so the
                // expected micro-ops do not change
                logic [63:0] value;
                value = {$urandom, $urandom};
                for (int field = 0; field < 3; field++) value[2*field+:2] = chance(50) ? 2'd3 : 2'd0;
                value[9:8] = switch_keep_taint ? policy[9:8] : 2'd0;
                csr_queue.push_back('{valid: 1, write: 1, addr: CsrPolicy, wdata: value});
              end
            endcase
          end
        end
        if (rob[0].refetch_injected) begin
          gz_ref_entry_t refetch;
          if (csr_queue.size() != 0 || csr_outstanding != 0) return;
          refetch = expect_entry;
          refetch.action = ActRefetch;
          refetch.trap_target = expect_entry.next_pc;
          refetch.trap_priv = expect_entry.priv;
          refetch.csr_count = 0;
          start_trap(head, refetch);
          cover_hit("policy_switch_refetch");
          return;
        end
        retire(head);
        void'(rob.pop_front());
        continue;
      end

      // policy CSR accesses go out ahead of the refetch
      if (!head.csr_sent) begin
        rob[0].csr_sent = 1;
        if (head.special == RetireTrace) queue_csr(expect_entry);
      end
      if (csr_queue.size() != 0 || csr_outstanding != 0) return;
      if (!satp_written(head, expect_entry)) return;
      if (order_case(head, expect_entry)) begin
        present_order(head, expect_entry);
        return;
      end
      start_trap(head, expect_entry);
      return;
    end
  endfunction

  // ===========================================================================
  // Trap order and removed jumps
  // ===========================================================================

  // With +trap_order, an exception in the range from a lower privilege into
  // a higher one is taken in two steps. An exception at the next younger
  // micro-op goes out first, and 1 to 7 cycles later an interrupt at the
  // excepting micro-op, both into its handler at the handler's privilege.
  // The interrupt is older, so it decides the path, and the handler runs
  // with the taint of a trap from the old privilege. The head waits up to
  // 200 cycles for a younger micro-op and is otherwise taken as usual, which
  // +trap_order_min then reports.
  function automatic bit order_case(input rob_entry_t head, input gz_ref_entry_t expect_entry);
    return order_valid && head.special == RetireTrace && head.half == 0 &&
        expect_entry.action == ActException && !head.uop.exc_valid && head.uop.pc >= order_low &&
        head.uop.pc < order_high && expect_entry.trap_priv > expect_entry.priv;
  endfunction

  function automatic void present_order(input rob_entry_t head, input gz_ref_entry_t expect_entry);
    gz_trap_t trap;
    int young;

    if (order_stage == 0 || order_head_id != head.id) begin
      order_stage = 1;
      order_head_id = head.id;
      order_since = cycle;
    end
    case (order_stage)
      1: begin
        young = -1;
        for (int index = 1; index < rob.size() && young < 0; index++)
          if (!rob[index].is_fence && rob[index].uop.pos != head.uop.pos) young = index;
        if (young < 0) begin
          if (cycle - order_since < 200) return;
          orders_missed++;
          order_stage = 3;
          start_trap(head, expect_entry);
          return;
        end
        trap = trap_at(TrapException, rob[young].uop.pos, expect_entry.trap_target, expect_entry.trap_priv);
        post_trap(trap, rob[young].id, 0);
        trap_is_young = 1;
        order_stage = 2;
        order_at = cycle + range(1, 7);
        $display("cycle %0d: exception at pos %0d/%0d pc %h, then the interrupt at pos %0d/%0d pc %h %0d cycles later",
                 cycle + 1, trap.pos.ftq_idx, trap.pos.offset, rob[young].uop.pc, head.uop.pos.ftq_idx,
                 head.uop.pos.offset, head.uop.pc, order_at - cycle);
      end
      2: begin
        if (cycle < order_at) return;
        start_trap(head, expect_entry);
        trap_reg.kind = TrapInterrupt;
        trap_is_older = 1;
        order_stage = 3;
      end
      default: start_trap(head, expect_entry);
    endcase
  endfunction

  // an interrupt at the removed jump into the M handler +removed_handler,
  // or the handler's mret back to the jump at its own privilege
  function automatic void present_removal(input rob_entry_t head, input bit returning);
    gz_trap_t trap;
    if (returning) begin
      trap = trap_at(TrapXret, head.uop.pos, removal_return, removal_priv);
      trap.survive = 1;
    end else begin
      removal_priv = ref_model.entries[head.exp].priv;
      removal_return = head.uop.pc;
      trap = trap_at(TrapInterrupt, head.uop.pos, removal_handler, PrivM);
      trap_is_removal = 1;
    end
    post_trap(trap, head.id, !returning);
  endfunction

  // With +satp_lead, a satp write at the head changes state_o first, once the
  // walk of the page after the write's own page is outstanding or after 150
  // cycles, and its refetch follows 1 to satp_lead cycles later. Blocks
  // fetched in between are younger than the write and are removed by the
  // refetch.
  function automatic bit next_page_walked(input rob_entry_t head);
    return walk_outstanding && walk_vpn == head.uop.pc[47:12] + 36'd1;
  endfunction

  function automatic bit satp_written(input rob_entry_t head, input gz_ref_entry_t expect_entry);
    int write;
    write = -1;
    if (head.special != RetireTrace || expect_entry.action != ActRefetch) return 1;
    for (int c = expect_entry.csr_first; c < expect_entry.csr_first + expect_entry.csr_count; c++)
      if (ref_model.csr_writes[c].csr == 12'h180) write = c;
    if (satp_lead == 0 || write < 0) return 1;
    if (!satp_wait || satp_wait_id != head.id) begin
      satp_wait = 1;
      satp_wait_id = head.id;
      satp_applied = 0;
      satp_deadline = cycle + 150;
    end
    if (!satp_applied) begin
      if (!next_page_walked(head) && cycle < satp_deadline) return 0;
      state_reg.satp = ref_model.csr_writes[write].value;
      satp_applied = 1;
      satp_trap_at = cycle + range(1, satp_lead);
      if (next_page_walked(head)) begin
        satp_early_walks++;
        if (verbose)
          $display("cycle %0d: satp %h written with a walk outstanding for vpn %h", cycle, state_reg.satp,
                   walk_vpn);
      end
      return 0;
    end
    if (cycle < satp_trap_at) return 0;
    satp_wait = 0;
    return 1;
  endfunction

  function automatic void queue_csr(input gz_ref_entry_t expect_entry);
    bit written;
    logic [11:0] addr;
    written = 0;
    for (int c = expect_entry.csr_first; c < expect_entry.csr_first + expect_entry.csr_count; c++) begin
      gz_ref_csr_t write;
      write = ref_model.csr_writes[c];
      if (write.csr inside {[12'h5C0 : 12'h5C3]}) begin
        csr_queue.push_back('{valid: 1, write: 1, addr: write.csr, wdata: write.value});
        written = 1;
      end
    end
    addr = expect_entry.uop.imm[11:0];
    if (!written && op_is_csr(expect_entry.uop.op) && addr inside {[12'h5C0 : 12'h5C3]})
      csr_queue.push_back('{valid: 1, write: 0, addr: addr, wdata: 64'd0});
  endfunction

  function automatic void start_trap(input rob_entry_t head, input gz_ref_entry_t expect_entry);
    gz_trap_t trap;
    trap = '0;
    trap.valid = 1;
    trap.pos = head.uop.pos;
    trap.priv = expect_entry.trap_priv;
    trap.target = expect_entry.trap_target;
    if (head.special == RetryFault) begin
      gz_ref_entry_t fault_entry;

      // A fault at the second half of a split pair retries that half, since
      // the first half has committed.
      fault_entry = head.half != 0 ? half_entry(expect_entry, head.half) : expect_entry;
      trap.kind = TrapException;
      trap.target = fault_entry.uop.pc;
      trap.priv = fault_entry.priv;
      if (fault_entry.paddr_ok) l2_immune[fault_entry.paddr[55:6]] = 1;
      if (fault_entry.crosses_line && fault_entry.paddr_second_ok)
        l2_immune[fault_entry.paddr_second[55:6]] = 1;
      cover_hit("l2_error_retry");
    end else begin
      case (expect_entry.action)
        ActInterrupt: trap.kind = TrapInterrupt;
        ActXret: begin
          trap.kind = TrapXret;
          trap.survive = 1;
        end
        ActFenceI: begin
          trap.kind = TrapFenceI;
          trap.survive = 1;
          cover_hit("fence_i");
        end
        ActSfence: begin
          trap.kind = TrapSfenceVma;
          trap.survive = 1;
          cover_hit("sfence_vma");

          // The trace holds no register values, so operands are sent only
          // where a knob names them, and a full flush otherwise.
          if (sfence_addr_known && expect_entry.uop.rs1.idx != 0) begin
            trap.sfence_addr_valid = 1;
            trap.sfence_addr = sfence_addr;
            cover_hit("sfence_vma_addr");
          end
          if (sfence_addr_known && expect_entry.uop.rs2.idx != 0) begin
            trap.sfence_asid_valid = 1;
            trap.sfence_asid = 16'(sfence_asid);
          end
        end
        ActRefetch: begin
          trap.kind = TrapRefetch;
          trap.survive = 1;
          trap.priv = expect_entry.priv;
          for (int c = expect_entry.csr_first; c < expect_entry.csr_first + expect_entry.csr_count; c++)
            if (ref_model.csr_writes[c].csr == 12'h180) begin
              state_reg.satp = ref_model.csr_writes[c].value;
              cover_hit("satp_write");
            end
        end
        default: begin
          trap.kind = TrapException;
          if (expect_entry.uop.exc_valid) cover_hit($sformatf("fetch_exception_%0d", expect_entry.uop.exc_cause));
        end
      endcase
    end
    post_trap(trap, head.id, 0);
  endfunction

  function automatic gz_trap_t trap_at(input gz_trap_e kind, input gz_pos_t pos, input gz_vaddr_t target,
                                       input gz_priv_e to_priv);
    gz_trap_t trap;
    trap = '0;
    trap.valid = 1;
    trap.kind = kind;
    trap.pos = pos;
    trap.target = target;
    trap.priv = to_priv;
    return trap;
  endfunction

  // a trap at micro-op id, for the next edge
  function automatic void post_trap(input gz_trap_t trap, input longint unsigned id, input bit interrupt);
    trap_reg = trap;
    trap_pending = 1;
    trap_id = id;
    trap_is_start = 0;
    trap_is_interrupt = interrupt;
    trap_is_retry = 0;
  endfunction

  function automatic void done();
    $display("back end: program complete at cycle %0d, %0d micro-ops committed", cycle, committed);
    finish_run("");
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report();
    string name;
    string rest;
    int position;

    gz_tb_predict_pkg::report(figure);
    gz_tb_weak_pkg::report();
    gz_tb_review_pkg::report();
    gz_tb_cond_pkg::report();
    // a line that only squashed micro-ops used
    if (watch_valid && request_time.exists(watch_addr[55:6])) cover_hit("watched_line_requested");

    $display("back end: %0d replayed loads delivered, %0d of them into x0, %0d removed before delivery, %0d loads reported again",
             replays_delivered, replays_x0, replays_removed, reports_again);
    if (pair_mistaint) $display("back end: %0d mistaints with a younger mispredict in the same cycle", mistaint_pairs);
    if (mistaint_pairs < mistaint_pairs_min)
      fail($sformatf("%0d mistaints with a younger mispredict in the same cycle, %0d needed", mistaint_pairs,
                     mistaint_pairs_min));
    if (replays_x0 < replay_x0_min)
      fail($sformatf("%0d replayed loads into x0 delivered, %0d needed", replays_x0, replay_x0_min));
    $display("back end: %0d traps met a full bundle with the back end ready in both cycles", trap_with_bundle);
    if (trap_with_bundle != 0) cover_hit("trap_with_full_bundle");
    if (order_valid) begin
      $display("back end: %0d exceptions at a younger micro-op before an older interrupt, %0d traps taken as usual",
               orders_done, orders_missed);
      if (orders_done < order_min)
        fail($sformatf("%0d exceptions before an older interrupt, %0d needed", orders_done, order_min));
    end
    if (removal_valid) begin
      $display("back end: %0d jumps at %h removed after a resolution to %h, %0d later deliveries checked, %0d predicted to it",
               removals, removal_pc, removal_target, removal_checked, removal_trained);
      if (removals < removal_min) fail($sformatf("%0d jumps removed, %0d needed", removals, removal_min));
      if (removal_trained != 0)
        fail($sformatf("%0d deliveries of the jump at %h predicted to %h after a removal", removal_trained, removal_pc,
                       removal_target));
    end
    foreach (covers[key]) $display("COVER %s %0d", key, covers[key]);
    $display("back end: %0d mispredicts, %0d resets", mispredicts, resets_done);
    if (satp_lead != 0) begin
      $display("back end: %0d satp writes ahead of their refetch with the next page walked", satp_early_walks);
      if (satp_early_walks < satp_walk_min)
        fail($sformatf("%0d satp writes with the next page walked, %0d needed", satp_early_walks, satp_walk_min));
    end
    if (second_kind != "") begin
      $display("back end: %0d %s redirects after a mistaint before its replay, %0d after it, %0d retries at the head",
               seconds_early, second_kind, seconds_late, retries_at_head);
      if (seconds_early < second_min)
        fail($sformatf("%0d %s redirects before a replay, %0d needed", seconds_early, second_kind, second_min));
    end

    // figures
    if (figure == "legacy_ipc") begin
      real ipc;
      if (region_pass < 2 || pass_instrs == 0) fail("legacy_ipc: the measured region was not run");
      else begin
        ipc = real'(pass_instrs) / real'(pass_last - pass_first + 1);
        $display("FIGURE legacy_ipc %0.2f", ipc);
        $display("back end: measured %0d instructions in %0d cycles", pass_instrs,
                 pass_last - pass_first + 1);
        if (ipc * 100.0 < real'(ipc_target))
          fail($sformatf("legacy_ipc %0.2f misses the target %0.2f", ipc, real'(ipc_target) / 100.0));
      end
    end

    // required cover points
    rest = required;
    while (rest.len() > 0) begin
      position = 0;
      while (position < rest.len() && rest[position] != ",") position++;
      name = rest.substr(0, position - 1);
      rest = (position < rest.len()) ? rest.substr(position + 1, rest.len() - 1) : "";
      if (name.len() > 0 && !covers.exists(name)) fail($sformatf("cover point %s not hit", name));
    end

    if (errors == 0 && run_loaded) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  task automatic step();
    int redirect_index;
    int redirect_rank;
    bit redirect_survive;
    bit redirect_trap;
    bit redirect_mistaint;
    bit any_redirect;
    bit correct_mispredict;

    if (finished) return;

    // CSR port
    if (csr_rsp_due.valid) begin
      if (!csr_rsp_i.valid) fail("CSR response missing one cycle after the request");
      else if (csr_rsp_i.error != csr_rsp_due.error ||
               (csr_rsp_due.check_data && csr_rsp_i.rdata != csr_rsp_due.rdata))
        fail($sformatf("CSR response error=%0d rdata=%h, expected error=%0d rdata=%h",
                       csr_rsp_i.error, csr_rsp_i.rdata, csr_rsp_due.error, csr_rsp_due.rdata));
      csr_outstanding--;
    end else if (csr_rsp_i.valid) begin
      fail("CSR response without a request");
    end
    csr_rsp_due = '{valid: 0, rdata: 0, error: 0, check_data: 0};
    if (csr_req_o.valid && csr_req_ready_i) begin
      csr_rsp_due = policy_read(csr_req_o.addr);
      if (csr_req_o.write) begin
        csr_rsp_due.check_data = 0;
        if (csr_req_o.addr == CsrDomain && l2_outstanding != 0) cover_hit("domain_switch_fills_pending");
        if (csr_req_o.addr == CsrDomain && csr_req_o.wdata[3:0] != domain[3:0] && switch_mispredict)
          mispredict_at_switch();
        if (!csr_rsp_due.error) policy_write(csr_req_o.addr, csr_req_o.wdata);
      end
      csr_outstanding++;
      void'(csr_queue.pop_front());
      if (cycle == start_cycle) cover_hit("csr_first_cycle");
      cover_hit(csr_req_o.write ? "csr_write" : "csr_read");
    end

    // The unit may take a trap a cycle late, and the micro-ops it presents
    // then would look like the first ones of the new path.
    if (trap_last_cycle && uop_i.valid != 0) begin
      fail($sformatf("micro-ops presented in the cycle after a trap: valid %b, lane 0 at %h pos %0d/%0d",
                     uop_i.valid, uop_i.uop[0].pc, uop_i.uop[0].pos.ftq_idx, uop_i.uop[0].pos.offset));
    end else if (trap_last_cycle && trap_met_bundle && uop_ready_o) begin
      trap_with_bundle++;
    end
    trap_last_cycle = trap_pending;
    trap_met_bundle = trap_pending && uop_ready_o && uop_i.valid == '1;

    // redirects presented at this edge, oldest first
    any_redirect = 0;
    redirect_index = -1;
    redirect_rank = 0;
    redirect_survive = 0;
    redirect_trap = 0;
    redirect_mistaint = 0;
    correct_mispredict = 0;
    if (trap_pending) begin
      any_redirect = 1;
      if (trap_is_interrupt && trap_o.survive) begin
        if (verbose)
          $display("cycle %0d: redirect TrapInterrupt after the last commit at pos %0d/%0d to %h", cycle,
                   trap_o.pos.ftq_idx, trap_o.pos.offset, trap_o.target);
        path.state.block_fence = FenceOff;
        path.pad_jump = 0;
        path.after_exception = 0;
        cover_hit("interrupt_after_commit");
      end else if (trap_is_start) begin
        started = 1;
        last_progress = cycle;
        cover_hit(cycle == start_cycle ? "start_trap_first_cycle" : "start_trap");
      end else begin
        redirect_index = find(trap_id);
        redirect_rank = 0;
        redirect_survive = trap_o.survive;
        redirect_trap = 1;
      end
    end
    if (mistaint_valid) begin
      int index;
      index = find(mistaint_id);
      any_redirect = 1;
      if (index >= 0 && (redirect_index < 0 || index < redirect_index)) begin
        redirect_index = index;
        redirect_rank = 1;
        redirect_survive = 0;
        redirect_trap = 0;
        redirect_mistaint = 1;
      end
      if (index >= 0) begin
        rob[index].mistaint_presented = 1;
        check_report(rob[index]);
      end
      cover_hit("mistaint");
    end
    for (int lane = 0; lane < ResolveW; lane++) begin
      int index;
      if (!resolve_valid[lane]) continue;
      index = find(resolve_id[lane]);
      if (index < 0) continue;
      rob[index].resolved = 1;
      rob[index].resolved_at = cycle;
      gz_tb_predict_pkg::branch_resolved(rob[index].correct, rob[index].uop, resolve_o[lane].kind,
                                         resolve_o[lane].mispredict);
      gz_tb_weak_pkg::branch_resolved(rob[index].correct, rob[index].uop, resolve_o[lane].mispredict,
                                      rob[index].exp, rob[index].half);
      gz_tb_review_pkg::branch_resolved(rob[index].correct, rob[index].uop, resolve_o[lane].mispredict);
      if (!resolve_o[lane].mispredict) continue;
      any_redirect = 1;
      if (redirect_index < 0 || index < redirect_index) begin
        redirect_index = index;
        redirect_rank = 2 + lane;
        redirect_survive = 1;
        redirect_trap = 0;
        redirect_mistaint = 0;
        correct_mispredict = rob[index].correct && !rob[index].removal_plan;
      end else begin
        correct_mispredict = 0;
      end
    end
    if (resolve_valid[0] && resolve_valid[1]) begin
      cover_hit("two_lanes");
      if (resolve_o[0].mispredict && resolve_o[1].mispredict) cover_hit("two_lanes_mispredict");
    end
    if (mistaint_valid && redirect_mistaint)
      for (int lane = 0; lane < ResolveW; lane++)
        if (resolve_valid[lane] && resolve_o[lane].mispredict) begin
          cover_hit("mistaint_with_younger_mispredict");
          mistaint_pairs++;
        end
    // Everything held is older than a replay still to come, so any redirect
    // removes it.
    if (any_redirect && replay_due) begin
      replay_due = 0;
      replays_removed++;
      if (verbose) $display("cycle %0d: replay of the load at %h removed before delivery", cycle, replay_pc);
    end
    if (any_redirect && l2_outstanding != 0 && snoop_waiting) cover_hit("redirect_fills_snoops");
    if (any_redirect && l2_outstanding != 0) cover_hit("redirect_fills");
    if (any_redirect) last_redirect = cycle;

    // micro-ops of this edge
    if (uop_ready_o && uop_i.valid != 0) begin
      if (any_redirect) begin
        cover_hit("dropped_in_redirect_cycle");
      end else if (started) begin
        for (int lane = 0; lane < BundleLanes && !finished; lane++)
          if (uop_i.valid[lane]) accept(uop_i.uop[lane]);
        if (uop_i.valid == '1) cover_hit("full_bundle");
      end else begin
        fail("micro-op delivered before the first trap");
      end
    end
    if (finished) return;

    // take the oldest redirect
    if (redirect_index >= 0) begin
      rob_entry_t entry;
      entry = rob[redirect_index];
      if (verbose)
        $display("cycle %0d: redirect %s at pos %0d/%0d pc %h, %s path, expected %0d",
                 cycle, redirect_trap ? trap_o.kind.name() : redirect_mistaint ? "mistaint" : "mispredict",
                 entry.uop.pos.ftq_idx, entry.uop.pos.offset, entry.uop.pc,
                 entry.correct ? "correct" : "wrong", entry.exp);
      if (redirect_trap && !entry.correct && !trap_is_young) begin
        finish_run("testbench: trap on a wrong-path entry");
        return;
      end
      if (redirect_rank >= 2) begin
        mispredicts++;
        if (entry.correct) cover_hit("mispredict_correct_path");
        else cover_hit("mispredict_wrong_path");
        if (check_full_ftq(entry)) cover_hit("redirect_full_ftq");
      end
      take_redirect(redirect_index, redirect_survive, redirect_mistaint,
                    redirect_trap && (trap_is_interrupt || trap_is_retry));
      if (redirect_trap && trap_is_interrupt) begin
        cover_hit("interrupt_at_head");
        if (trap_is_removal) begin
          path.side = 1;
          path.side_pc = removal_handler;
          priv = PrivM;
          gz_ref_model::trap_taint(path.state, removal_priv, PrivM, policy, taint_args);
          removal_done[entry.exp] = 1;
          removals++;
          cover_hit("jump_removed_by_trap");
          if (verbose)
            $display("cycle %0d: jump at %h pos %0d/%0d removed after its resolution to %h", cycle, entry.uop.pc,
                     entry.uop.pos.ftq_idx, entry.uop.pos.offset, removal_target);
        end
      end else if (redirect_trap && trap_is_retry) begin
        retries_at_head++;
      end else if (redirect_trap) begin
        priv = trap_o.priv;
        if (trap_is_older) begin
          orders_done++;
          order_check_due = 1;
          cover_hit("trap_older_after_younger");
        end
        if (trap_o.kind inside {TrapFenceI, TrapSfenceVma}) last_flush = cycle;
        if (redirect_survive) begin
          retire(rob[0]);
          void'(rob.pop_front());
        end else begin
          last_progress = cycle;
          if (entry.special == RetireTrace) mark_committed(ref_model.entries[entry.exp]);
          if (entry.special == RetireTrace && entry.exp == ref_model.entries.size() - 1) done();
        end
      end
      if (redirect_rank >= 2) snoop_around(2);
      if (correct_mispredict) begin
        latency_open = 1;
        gz_tb_predict_pkg::restart_opened(entry.uop.pc);
      end
      if (redirect_mistaint) begin
        replay_due = 1;
        replay_pc = entry.uop.pc;
        replay_ftq = gz_ftq_idx_t'((int'(entry.uop.pos.ftq_idx) + 1) % GzCfg.FtqEntries);
        replay_correct = entry.correct;
        plan_second(entry);
      end
    end
    trap_pending = 0;
    trap_reg = '0;
    trap_is_young = 0;
    trap_is_older = 0;
    trap_is_removal = 0;
    mistaint_valid = 0;
    for (int lane = 0; lane < ResolveW; lane++) resolve_valid[lane] = 0;
    if (finished) return;

    // first trap after reset
    if (!started && !trap_pending && cycle >= start_cycle + start_delay && csr_queue.size() == 0 &&
        csr_outstanding == 0)
      present_start();

    if (started) commit_head();
    if (finished) return;
    if (started && !trap_pending) second_redirect();
    if (started && !trap_pending) interrupt();
    if (started && csr_rate != 0 && csr_queue.size() == 0 && ($urandom % 1000) < csr_rate) begin
      logic [11:0] addresses[6] = '{12'h5C0, 12'h5C1, 12'h5C2, 12'h5C3, 12'h5C4, 12'h000};
      csr_queue.push_back('{valid: 1, write: 0, addr: addresses[$urandom%6], wdata: 64'd0});
    end
    if (rob.size() > 0 && rob[0].correct) commit_ptr_from_head();
    commit_reg.ftq_idx = commit_ptr;

    present_reports();
    present_csr();
    ready_reg = keyed_draws ? keyed_range(0, 99, DrawReady, cycle) < ready_percent : chance(ready_percent);

    if (started && cycle - last_progress > watchdog)
      finish_run($sformatf("watchdog: no commit for %0d cycles", watchdog));
    if (cycle > max_cycles) finish_run("cycle limit reached");
  endtask

  function automatic void commit_ptr_from_head();
    move_commit_ptr(rob[0].uop.pos.ftq_idx);
  endfunction

  // With +switch_mispredict, the oldest open branch behind a write that
  // changes gzdomain resolves as a mispredict in the cycle after the unit
  // takes the write, ahead of the write's refetch. The branch was predicted
  // before the switch, so its redirect repairs from an older checkpoint.
  // Such branches are on the squashed path, so any outcome is theirs.
  function automatic void mispredict_at_switch();
    for (int index = 1; index < rob.size(); index++) begin
      if (rob[index].correct || !rob[index].branch || rob[index].resolve_presented) continue;
      if (!rob[index].resolve_mispredict) begin
        if (rob[index].resolve_kind == CfiCond) begin
          rob[index].resolve_taken = !rob[index].uop.pred_taken;
          rob[index].resolve_target = rob[index].uop.pred_taken ? rob[index].uop.pc + 64'(rob[index].uop.len) :
              rob[index].uop.pc + rob[index].uop.imm;
        end else begin
          rob[index].resolve_target = predicted_next(rob[index].uop) + 64'd64;
        end
        rob[index].resolve_mispredict = 1;
      end
      rob[index].resolve_at = cycle;
      rob[index].slow = 0;
      cover_hit("switch_mispredict_before_refetch");
      return;
    end
  endfunction

  // the FTQ is taken as full when the micro-ops held span all its entries
  function automatic bit check_full_ftq(input rob_entry_t entry);
    bit held[GzCfg.FtqEntries];
    int count;
    count = 0;
    foreach (rob[index])
      if (!held[rob[index].uop.pos.ftq_idx]) begin
        held[rob[index].uop.pos.ftq_idx] = 1;
        count++;
      end
    return count >= GzCfg.FtqEntries && rob.size() > 0 &&
        entry.uop.pos.ftq_idx == rob[rob.size()-1].uop.pos.ftq_idx;
  endfunction

  // An interrupt whose handler returns at once: at the head it does not
  // survive and restarts the head, and with nothing held it follows the
  // youngest committed micro-op.
  function automatic void interrupt();
    if (interrupt_rate == 0 || ($urandom % 1000) >= interrupt_rate) return;

    // one interrupt per commit at most, so the program still progresses
    if (committed == interrupt_commits) return;
    if (present_interrupt()) interrupt_commits = committed;
  endfunction

  function automatic bit present_interrupt();
    gz_trap_t trap;
    longint unsigned id;
    if (csr_queue.size() != 0 || csr_outstanding != 0) return 0;
    trap = '0;
    trap.valid = 1;
    trap.kind = TrapInterrupt;
    trap.priv = priv;
    if (rob.size() == 0) begin
      if (!last_valid || !path.correct || path.side || path.exp >= ref_model.entries.size() ||
          commit_ptr != last_pos.ftq_idx)
        return 0;
      trap.survive = 1;
      trap.pos = last_pos;
      trap.target = path.split ? ref_model.entries[path.exp].second_half.pc : ref_model.entries[path.exp].uop.pc;
      id = 0;
    end else begin
      if (!rob[0].correct || rob[0].side || rob[0].mistaint_plan || rob[0].special == RetryFault ||
          rob[0].uop.exc_valid)
        return 0;
      trap.pos = rob[0].uop.pos;
      trap.target = entry_pc(rob[0]);
      trap.priv = ref_model.entries[rob[0].exp].priv;
      id = rob[0].id;
    end
    post_trap(trap, id, 1);
    return 1;
  endfunction

  // ===========================================================================
  // Second redirect after a mistaint
  // ===========================================================================

  // A load comes back tainted from its replay, so a second report of it
  // needs a redirect that removed the replay first (check_replay).
  function automatic void check_report(input rob_entry_t entry);
    if (entry.replayed)
      fail($sformatf("replayed load at %h reported untrusted at position %0d/%0d", entry.uop.pc,
                     entry.uop.pos.ftq_idx, entry.uop.pos.offset));
    if (entry.correct && reported_exp.exists(entry.exp)) begin
      reports_again++;
    end
    if (entry.correct) reported_exp[entry.exp] = 1;
    if (verbose)
      $display("cycle %0d: mistaint report of the load at %h, position %0d/%0d, commit pointer %0d", cycle,
               entry.uop.pc, entry.uop.pos.ftq_idx, entry.uop.pos.offset, commit_ptr);
  endfunction

  // The redirect of a mistaint opens the entry after the load's own, and its
  // first micro-op is the load again, tainted whatever its destination.
  function automatic void check_replay(input gz_uop_t uop);
    replay_due = 0;
    if (uop.pc != replay_pc || uop.pos.ftq_idx != replay_ftq) begin
      fail($sformatf("first micro-op after the mistaint of the load at %h is at %h, position %0d/%0d, expected entry %0d",
                     replay_pc, uop.pc, uop.pos.ftq_idx, uop.pos.offset, replay_ftq));
      return;
    end
    if (uop.exc_valid) return;
    if (!op_is_load(uop.op) || !uop.taint) begin
      fail($sformatf("replayed load at %h, position %0d/%0d, delivered with its taint clear (%s path)", uop.pc,
                     uop.pos.ftq_idx, uop.pos.offset, replay_correct ? string'("correct") : string'("wrong")));
      return;
    end
    replays_delivered++;
    if (second_due) second_replayed = 1;
    if (!uop.rd.valid || uop.rd.idx == 0) replays_x0++;
  endfunction

  // Times the redirect of +replay_redirect between a mistaint and the
  // delivery of its replayed load. A mispredict follows a wrong-path
  // mistaint, every other kind a correct-path one. A load gets one such
  // redirect until it commits, because a redirect older than the load drops
  // its replay, and one after every report would never let it commit.
  function automatic void plan_second(input rob_entry_t load);
    if (second_kind == "" || second_due || (second_kind == "mistaint" && load.id == second_marked_id)) return;
    if ((second_kind == "mispredict") == load.correct) return;
    if (load.correct && second_sent.exists(load.exp)) return;
    second_due = 1;
    second_at = cycle + range(1, second_gap);
    second_until = cycle + 200;
    second_exp = load.exp;
    second_pc = load.uop.pc;
    second_load_id = load.id;
    second_replayed = 0;
  endfunction

  function automatic void second_redirect();
    bit sent;
    if (!second_due || cycle < second_at) return;
    if (cycle > second_until) begin
      second_due = 0;
      return;
    end
    sent = 0;
    case (second_kind)
      "interrupt": sent = present_interrupt();
      "retry":     sent = present_retry();
      "refetch":   sent = present_refetch();
      "mistaint":  sent = mark_older_load();
      default:     sent = resolve_older_branch();
    endcase
    if (!sent) return;
    second_due = 0;
    if (second_exp >= 0) second_sent[second_exp] = 1;
    if (second_replayed) seconds_late++;
    else seconds_early++;
    if (verbose)
      $display("cycle %0d: %s after the mistaint of the load at %h, %s its replay", cycle, second_kind,
               second_pc, second_replayed ? string'("after") : string'("before"));
  endfunction

  // an exception at the head that retries the instruction, as an L2 error does
  function automatic bit present_retry();
    gz_trap_t trap;
    if (rob.size() == 0 || csr_queue.size() != 0 || csr_outstanding != 0) return 0;
    if (!rob[0].correct || rob[0].is_fence || rob[0].mistaint_plan || rob[0].special != RetireTrace ||
        rob[0].uop.exc_valid || rob[0].half != 0)
      return 0;
    trap = trap_at(TrapException, rob[0].uop.pos, rob[0].uop.pc, ref_model.entries[rob[0].exp].priv);
    post_trap(trap, rob[0].id, 0);
    trap_is_retry = 1;
    return 1;
  endfunction

  // a refetch after the head, which commits with it
  function automatic bit present_refetch();
    gz_ref_entry_t refetch;
    if (rob.size() == 0 || csr_queue.size() != 0 || csr_outstanding != 0) return 0;
    if (!rob[0].correct || rob[0].is_fence || rob[0].mistaint_plan || rob[0].special != RetireTrace ||
        rob[0].uop.exc_valid || rob[0].half != 0 || (rob[0].branch && !rob[0].resolved))
      return 0;
    refetch = ref_model.entries[rob[0].exp];
    if (refetch.action != ActNone || !refetch.next_known) return 0;
    refetch.action = ActRefetch;
    refetch.trap_target = refetch.next_pc;
    refetch.trap_priv = refetch.priv;
    refetch.csr_count = 0;
    start_trap(rob[0], refetch);
    return 1;
  endfunction

  // an older load held with a clear taint is found untrusted as well
  function automatic bit mark_older_load();
    for (int index = rob.size() - 1; index >= 0; index--) begin
      if (!rob[index].correct || rob[index].is_fence || rob[index].mistaint_plan ||
          rob[index].exp >= second_exp || rob[index].uop.exc_valid || !op_is_load(rob[index].uop.op) ||
          rob[index].uop.taint)
        continue;
      rob[index].mistaint_plan = 1;
      rob[index].mistaint_at = cycle;
      second_marked_id = rob[index].id;
      return 1;
    end
    return 0;
  endfunction

  // the older mispredicted branch that the load's path hangs on resolves now
  function automatic bit resolve_older_branch();
    for (int index = rob.size() - 1; index >= 0; index--) begin
      if (!rob[index].branch || rob[index].resolve_presented || !rob[index].resolve_mispredict ||
          !rob[index].correct)
        continue;
      rob[index].resolve_at = cycle;
      rob[index].slow = 0;
      return 1;
    end
    return 0;
  endfunction

  function automatic void present_start();
    gz_trap_t trap;
    trap = trap_at(TrapException, '0, ref_model.entries[0].uop.pc, ref_model.entries[0].priv);
    trap_reg = trap;
    trap_pending = 1;
    trap_is_start = 1;
    trap_is_interrupt = 0;
    trap_is_retry = 0;
  endfunction

  // Picks the resolutions and the mistaint due at the next edge.
  function automatic void present_reports();
    int due[$];
    int pick;
    gz_resolve_t lanes[ResolveW];
    bit hold;

    for (int lane = 0; lane < ResolveW; lane++) lanes[lane] = '0;
    foreach (rob[index]) begin
      if (!rob[index].branch || rob[index].resolve_presented || rob[index].resolve_at > cycle)
        continue;
      // During a commit stall only the youngest block resolves, so that a
      // redirect lands in a full FTQ.
      if (stalled() && rob[index].uop.pos.ftq_idx != rob[rob.size()-1].uop.pos.ftq_idx) continue;
      if (held_by_fence(index)) begin
        cover_hit("serial_fence_hold");
        if (rob[index].steered) cover_hit("secret_jump_held");
        continue;
      end
      if (behind_mistaint(index)) continue;
      due.push_back(index);
    end
    hold = pair_resolve && due.size() == 1 && cycle < rob[due[0]].resolve_at + 8;
    if (!hold) begin
      for (int lane = 0; lane < ResolveW && due.size() > 0; lane++) begin
        int index;
        pick = keyed_draws ? int'(keyed_range(0, due.size() - 1, DrawPick, {cycle[60:0], 3'(lane)})) :
            $urandom % due.size();
        index = due[pick];
        due.delete(pick);
        lanes[lane] = '{valid: 1, pos: rob[index].uop.pos, kind: rob[index].resolve_kind,
                        len: rob[index].resolve_len, taken: rob[index].resolve_taken,
                        target: rob[index].resolve_target, mispredict: rob[index].resolve_mispredict};
        if (rob[index].slow && lines_requested_since(rob[index].accepted_at) > GzCfg.FillBufLines)
          cover_hit("wrong_path_over_fill_buffer");
        resolve_valid[lane] = 1;
        resolve_id[lane] = rob[index].id;
        rob[index].resolve_presented = 1;
      end
      // any order of age across the lanes
      if (resolve_valid[0] && resolve_valid[1] &&
          (keyed_draws ? keyed_range(0, 1, DrawSwap, cycle) == 1 : chance(50))) begin
        gz_resolve_t swap_lane;
        longint unsigned swap_id;
        swap_lane = lanes[0];
        lanes[0] = lanes[1];
        lanes[1] = swap_lane;
        swap_id = resolve_id[0];
        resolve_id[0] = resolve_id[1];
        resolve_id[1] = swap_id;
      end
    end

    // mistaint, with a younger mispredict beside it when asked
    mistaint_reg = '0;
    foreach (rob[index]) begin
      if (!rob[index].mistaint_plan || rob[index].mistaint_presented || rob[index].mistaint_at > cycle)
        continue;
      if (held_by_fence(index)) continue;
      mistaint_reg = '{valid: 1, pos: rob[index].uop.pos};
      mistaint_valid = 1;
      mistaint_id = rob[index].id;
      rob[index].mistaint_presented = 1;
      if (pair_mistaint && !resolve_valid[1]) begin
        for (int young = index + 1; young < rob.size(); young++) begin
          if (!rob[young].branch || rob[young].resolve_presented || rob[young].correct) continue;
          rob[young].resolve_target = predicted_next(rob[young].uop) + 64'd64;
          rob[young].resolve_taken = 1;
          rob[young].resolve_mispredict = 1;
          lanes[1] = '{valid: 1, pos: rob[young].uop.pos, kind: rob[young].resolve_kind,
                       len: rob[young].resolve_len, taken: 1, target: rob[young].resolve_target, mispredict: 1};
          resolve_valid[1] = 1;
          resolve_id[1] = rob[young].id;
          rob[young].resolve_presented = 1;
          break;
        end
      end
      break;
    end
    for (int lane = 0; lane < ResolveW; lane++) resolve_reg[lane] = lanes[lane];
  endfunction

  function automatic void present_csr();
    if (csr_queue.size() > 0) csr_reg = csr_queue[0];
    else csr_reg = '0;
  endfunction

  // ===========================================================================
  // Process
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (started) begin
        resets_done++;
        cover_hit("reset_in_traffic");
      end
      reset_model();
      start_cycle = cycle + 1;
      last_progress = cycle;
      ready_reg = 1'b0;
      resolve_reg = '{default: '0};
      mistaint_reg = '0;
      commit_reg = '0;
      trap_reg = '0;
      csr_reg = '0;
      state_reg = '0;
      state_reg.lpad_en_u = lpad_enable[0];
      state_reg.lpad_en_s = lpad_enable[1];
      state_reg.lpad_en_m = lpad_enable[2];

      // Policy set by knob goes out on the CSR port before the start trap,
      // so nothing is fetched under the reset policy.
      if (init_policy_valid)
        csr_queue.push_back('{valid: 1, write: 1, addr: CsrPolicy, wdata: init_policy});
      if (init_taint_args_valid)
        csr_queue.push_back('{valid: 1, write: 1, addr: CsrTaintArg, wdata: init_taint_args});
      if (csr_queue.size() != 0) csr_reg = csr_queue[0];

      // transfers in the first cycle after reset
      if (run_loaded && start_delay == 0 && csr_queue.size() == 0) begin
        present_start();
        if (first_cycle) begin
          csr_queue.push_back('{valid: 1, write: 0, addr: CsrPolicy, wdata: 64'd0});
          csr_queue.push_back('{valid: 1, write: 0, addr: 12'h5C4, wdata: 64'd0});
          csr_reg = csr_queue[0];
        end
        ready_reg = 1'b1;
      end
    end else if (run_loaded) begin
      step();
    end else if (!finished) begin
      finish_run("");
    end
    if (finished && !reported) begin
      reported = 1;
      report();
    end

    uop_ready_o <= ready_reg;
    for (int lane = 0; lane < ResolveW; lane++) resolve_o[lane] <= resolve_reg[lane];
    mistaint_o <= mistaint_reg;
    commit_o <= commit_reg;
    trap_o <= trap_reg;
    csr_req_o <= csr_reg;
    state_o <= state_reg;
  end

  assign redirect_o = trap_o.valid || mistaint_o.valid ||
      (resolve_o[0].valid && resolve_o[0].mispredict) || (resolve_o[1].valid && resolve_o[1].mispredict);
  assign started_o = started;
  assign done_o = finished;

endmodule
