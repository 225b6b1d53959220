// =============================================================================
// gz_tb_review_pkg.sv: checks of the release-blocker review cases
// =============================================================================

package gz_tb_review_pkg;

  import gz_pkg::*;
  import gz_tb_pkg::*;
  import gz_ref_model_pkg::*;

  localparam int unsigned ShowCases = 8;

  gz_ref_model model;
  bit          verbose;
  bit          knobs_read;

  function automatic void bind_model(input gz_ref_model handle);
    model = handle;
  endfunction

  function automatic bit link_reg(input gz_reg_t register);
    return register.valid && !register.fp && register.idx inside {5'd1, 5'd5};
  endfunction

  function automatic bit is_call(input gz_uop_t uop);
    return uop.op inside {OpJal, OpJalr, OpAuipcJalr} && link_reg(uop.rd) && !uop.exc_valid;
  endfunction

  function automatic bit is_return(input gz_uop_t uop);
    return uop.op == OpJalr && uop.rd.idx == 0 && link_reg(uop.rs1) && !uop.exc_valid;
  endfunction

  // ===========================================================================
  // Returns after a domain switch
  // ===========================================================================

  // A write of gzdomain that changes the domain empties every return stack,
  // so a return on the correct path after it may only be predicted to a
  // link that a call after the switch pushed. Links pushed before the switch
  // and not pushed again since are taken from the trace.
  bit              switches_prepared;
  int              switch_at[$];
  bit              pushed_before[int][logic [63:0]];
  longint unsigned switch_returns;
  longint unsigned switch_returns_empty;
  longint unsigned switch_returns_checked;
  longint unsigned switch_returns_foreign;

  function automatic void prepare_switches();
    logic [3:0] current;
    bit pushed[logic [63:0]];
    switches_prepared = 1;
    if (model == null) return;
    current = '0;
    foreach (model.entries[index]) begin
      gz_ref_entry_t entry;
      entry = model.entries[index];
      for (int c = entry.csr_first; c < entry.csr_first + entry.csr_count; c++)
        if (model.csr_writes[c].csr == CsrDomain && model.csr_writes[c].value[3:0] != current) begin
          current = model.csr_writes[c].value[3:0];
          pushed_before[switch_at.size()] = pushed;
          switch_at.push_back(index);
        end
      if (is_call(entry.uop)) pushed[entry.uop.pc+64'(entry.uop.len)] = 1;
    end
  endfunction

  function automatic bit pushed_between(input int first, input int last, input logic [63:0] link);
    for (int index = first; index < last; index++)
      if (is_call(model.entries[index].uop) &&
          model.entries[index].uop.pc + 64'(model.entries[index].uop.len) == link)
        return 1;
    return 0;
  endfunction

  function automatic void check_switch_return(input gz_uop_t uop, input int exp);
    int last;
    if (!switches_prepared) prepare_switches();
    last = -1;
    foreach (switch_at[index]) if (switch_at[index] < exp) last = index;
    if (last < 0) return;
    switch_returns++;
    cover_hit("ret_after_switch");
    if (!uop.pred_taken) return;
    if (uop.pred_target == uop.pc) begin
      switch_returns_empty++;
      cover_hit("ret_after_switch_empty");
      return;
    end
    switch_returns_checked++;
    cover_hit("ret_after_switch_checked");
    if (pushed_before[last].exists(uop.pred_target) &&
        !pushed_between(switch_at[last] + 1, exp, uop.pred_target)) begin
      switch_returns_foreign++;
      if (switch_returns_foreign <= ShowCases)
        fail($sformatf("return at %h after the domain switch at trace line %0d predicted to %h, pushed before the switch",
                       uop.pc, model.entries[switch_at[last]].line, uop.pred_target));
    end
  endfunction

  // ===========================================================================
  // Constant conditionals of one region
  // ===========================================================================

  // +learn=FIRST:SECOND names two conditionals that always go one way. After
  // +learn_warm runs (8 unless set) neither may be mispredicted, and each
  // must run at least +learn_runs times (32 unless set).
  bit              learn_valid;
  logic [63:0]     learn_pc      [2];
  int unsigned     learn_runs    [2];
  int unsigned     learn_wrong   [2];
  int unsigned     learn_warm;

  function automatic void read_knobs();
    logic [63:0] first;
    logic [63:0] second;
    knobs_read = 1;
    verbose = knob("verbose", 0) != 0;
    learn_valid = knob_range("learn", first, second);
    learn_pc[0] = first;
    learn_pc[1] = second;
    learn_warm = knob("learn_warm", 8);
  endfunction

  function automatic void branch_resolved(input bit correct, input gz_uop_t uop, input bit mispredict);
    if (!knobs_read) read_knobs();
    if (!correct || !learn_valid) return;
    for (int which = 0; which < 2; which++) begin
      if (uop.pc != learn_pc[which]) continue;
      learn_runs[which]++;
      if (mispredict && learn_runs[which] > learn_warm) begin
        learn_wrong[which]++;
        if (learn_wrong[which] <= ShowCases)
          fail($sformatf("constant conditional at %h mispredicted on run %0d, after its warm-up of %0d",
                         uop.pc, learn_runs[which], learn_warm));
      end
    end
  endfunction

  function automatic void report_learn();
    if (!learn_valid) return;
    for (int which = 0; which < 2; which++) begin
      $display("FIGURE learn_runs_%0d %0d", which, learn_runs[which]);
      $display("FIGURE learn_mispredicts_%0d %0d", which, learn_wrong[which]);
      if (learn_runs[which] < knob("learn_runs", 32))
        fail($sformatf("conditional at %h resolved %0d times on the correct path, %0d needed", learn_pc[which],
                       learn_runs[which], knob("learn_runs", 32)));
    end
    if (learn_runs[0] > learn_warm && learn_runs[1] > learn_warm && learn_wrong[0] == 0 && learn_wrong[1] == 0)
      cover_hit("region_pair_learned");
  endfunction

  // ===========================================================================
  // Blocks taken by fetch, and their decoded copies
  // ===========================================================================

  // Every block that fetch takes, or that a redirect or correction opens,
  // is recorded by FTQ index with the commit count at that time. A copy on
  // the decode path names its block by index and PC, so a copy whose PC lies
  // only in an older block of that index belongs to a passed block.
  typedef struct {
    logic [63:0]     start_pc;
    longint unsigned cycle;
    longint unsigned commits;
    bit              cached;
  } take_t;

  localparam int unsigned TakesKept = 4;

  bit              takes_bound;
  take_t           takes         [gz_ftq_idx_t][$];
  longint unsigned commits;
  gz_ftq_idx_t     commit_last;
  bit              commit_seen;

  function automatic bit in_block(input take_t take, input logic [63:0] pc);
    return pc[63:6] == take.start_pc[63:6] && pc >= take.start_pc;
  endfunction

  function automatic void block_taken(input gz_ftq_idx_t index, input logic [63:0] start_pc);
    take_t take;
    take = '{start_pc: start_pc, cycle: cycle, commits: commits, cached: 0};
    takes[index].push_back(take);
    while (takes[index].size() > TakesKept) void'(takes[index].pop_front());
  endfunction

  function automatic void commit_moved(input gz_ftq_idx_t index);
    if (commit_seen) commits += longint'((int'(index) + GzCfg.FtqEntries - int'(commit_last)) % GzCfg.FtqEntries);
    commit_seen = 1;
    commit_last = index;
  endfunction

  // index of the latest take of the entry that holds pc, -1 for none
  function automatic int take_of(input gz_ftq_idx_t index, input logic [63:0] pc);
    if (!takes.exists(index)) return -1;
    for (int which = takes[index].size() - 1; which >= 0; which--)
      if (in_block(takes[index][which], pc)) return which;
    return -1;
  endfunction

  // a copy whose PC is not in the latest block of its index but in an older
  // one that the micro-op cache delivered, more than a lap of commits ago
  function automatic bit passed_copy(input gz_ftq_idx_t index, input logic [63:0] pc);
    int which;
    which = take_of(index, pc);
    if (which < 0 || which == takes[index].size() - 1) return 0;
    return takes[index][which].cached && commits - takes[index][which].commits > GzCfg.FtqEntries;
  endfunction

  function automatic void cache_delivered(input gz_uop_t uop);
    int which;
    which = take_of(uop.pos.ftq_idx, uop.pc);
    if (which >= 0 && which == takes[uop.pos.ftq_idx].size() - 1) takes[uop.pos.ftq_idx][which].cached = 1;
  endfunction

  // ===========================================================================
  // Passed copies at the aligner and the build port
  // ===========================================================================

  longint unsigned passed_windows;
  longint unsigned passed_corrections;
  longint unsigned passed_built;
  longint unsigned cut_built;
  longint unsigned past_cut_built;
  logic [63:0]     last_window_start  [gz_ftq_idx_t];
  logic            last_window_lap    [gz_ftq_idx_t];
  longint unsigned passed_block_corrections;
  longint unsigned head_holds;
  longint unsigned cached_windows;
  longint unsigned cached_window_lag_max;

  // The last window that the aligner took, whose block may since have come
  // from the micro-op cache. When the next window comes more than a lap of
  // commits later, the decode path sat on a copy of a passed block.
  bit              window_seen;
  gz_ftq_idx_t     window_index;
  logic [63:0]     window_pc;
  longint unsigned window_commits;
  longint unsigned idle_over_lap;
  longint unsigned idle_commits_max;

  // A window is named by the start of its block, since its own address is
  // that of its 32-byte window.
  function automatic void window_taken(input gz_ftq_idx_t index, input logic lap, input logic [63:0] pc);
    int which;
    if (window_seen) begin
      which = take_of(window_index, window_pc);
      if (which >= 0 && takes[window_index][which].cached) begin
        if (commits - window_commits > idle_commits_max) idle_commits_max = commits - window_commits;
        if (commits - window_commits > GzCfg.FtqEntries) begin
          idle_over_lap++;
          cover_hit("decode_idle_over_lap");
        end
      end
    end
    window_seen    = 1;
    window_index   = index;
    window_pc      = pc;
    window_commits = commits;

    which = take_of(index, pc);
    if (which >= 0 && takes[index][which].cached) begin
      cached_windows++;
      if (commits - takes[index][which].commits > cached_window_lag_max)
        cached_window_lag_max = commits - takes[index][which].commits;
    end
    last_window_start[index] = pc;
    last_window_lap[index]   = lap;
    if (passed_copy(index, pc)) begin
      passed_windows++;
      cover_hit("passed_copy_window");
      if (verbose)
        $display("cycle %0d: window of the block at %h in entry %0d taken by the aligner, %0d commits after its take",
                 cycle, pc, index, commits - takes[index][which].commits);
    end
  endfunction

  // decoded micro-ops that the merge stage takes from the decode path
  longint unsigned cached_decoded;
  longint unsigned cached_decoded_lag_max;
  longint unsigned passed_decoded;

  function automatic void decoded_taken(input gz_uop_t uop);
    int which;
    which = take_of(uop.pos.ftq_idx, uop.pc);
    if (which >= 0 && takes[uop.pos.ftq_idx][which].cached) begin
      cached_decoded++;
      if (commits - takes[uop.pos.ftq_idx][which].commits > cached_decoded_lag_max)
        cached_decoded_lag_max = commits - takes[uop.pos.ftq_idx][which].commits;
    end
    if (passed_copy(uop.pos.ftq_idx, uop.pc)) begin
      passed_decoded++;
      cover_hit("passed_copy_at_merge");
    end
  endfunction

  // An aligner correction for an entry whose last window belongs to a block
  // that has since passed must not act. Whether it did shows in the
  // delivered micro-ops.
  function automatic void align_corrected(input gz_pos_t pos, input gz_ftq_idx_t head, input logic head_lap);
    if (last_window_start.exists(pos.ftq_idx) && passed_copy(pos.ftq_idx, last_window_start[pos.ftq_idx])) begin
      passed_corrections++;
      cover_hit("correction_from_passed_copy");
    end

    // The same by the laps: the block of the last window of the entry has
    // been passed by the head when the correction leaves the aligner.
    if (last_window_lap.exists(pos.ftq_idx) &&
        gz_ftq_passed(pos.ftq_idx, last_window_lap[pos.ftq_idx], head, head_lap)) begin
      passed_block_corrections++;
      cover_hit("correction_names_passed_block");
      if (verbose)
        $display("cycle %0d: aligner correction at %0d/%0d of a block the head %0d has passed", cycle,
                 pos.ftq_idx, pos.offset, head);
    end
  endfunction

  // cycles in which gz_ftq holds its head for a passed window at the fetch
  // unit that lags by 16 entries or more
  function automatic void head_held();
    head_holds++;
    cover_hit("ftq_head_held_for_copy");
  endfunction

  // decoded micro-ops that the merge stage hands to the build buffer
  function automatic void built(input gz_uop_t uop, input bit marked, input gz_half_off_t mark);
    if (passed_copy(uop.pos.ftq_idx, uop.pc)) begin
      passed_built++;
      if (passed_built <= ShowCases)
        fail($sformatf("micro-op at %h of a passed copy at %0d/%0d reached the build port", uop.pc,
                       uop.pos.ftq_idx, uop.pos.offset));
    end
    if (!marked) return;
    if (uop.pos.offset > mark) begin
      past_cut_built++;
      if (past_cut_built <= ShowCases)
        fail($sformatf("micro-op at %h (%0d/%0d) past the return on an empty stack at offset %0d reached the build port",
                       uop.pc, uop.pos.ftq_idx, uop.pos.offset, mark));
    end else begin
      cut_built++;
      cover_hit("cut_block_built");
    end
  endfunction

  // ===========================================================================
  // Cut corners at gz_nextpc
  // ===========================================================================

  longint unsigned cut_rewinds;
  longint unsigned cut_rewind_pairs;
  longint unsigned cut_corrections;
  longint unsigned cut_redirects;
  longint unsigned stale_slots;

  // published cuts, and those in the cycle of a rewind, correction or
  // back-end redirect
  longint unsigned cuts_published;
  longint unsigned published_rewinds;
  longint unsigned published_corrections;
  longint unsigned published_redirects;

  // ===========================================================================
  // Fill-buffer pressure
  // ===========================================================================

  // Lines requested from the L2 that no committed micro-op has used yet can
  // only wait in the fill buffer with deferred fill on. More of them than
  // the buffer holds means that it dropped its oldest entry.
  bit              pending_lines [gz_pline_t];
  longint unsigned pending_max;

  function automatic void line_requested(input gz_pline_t line);
    gz_pline_t done[$];
    if (!deferred_fill_held || committed_lines.exists(line)) return;
    pending_lines[line] = 1;
    foreach (pending_lines[other]) if (committed_lines.exists(other)) done.push_back(other);
    foreach (done[index]) pending_lines.delete(done[index]);
    if (pending_lines.size() > pending_max) pending_max = pending_lines.size();
    if (pending_lines.size() > GzCfg.FillBufLines) cover_hit("fill_lines_over_buffer");
  endfunction

  function automatic void redirected();
    pending_lines.delete();
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report();
    if (!knobs_read) read_knobs();
    if (switches_prepared)
      $display("review: %0d returns after a domain switch, %0d on the empty stack, %0d predicted and checked, %0d to a link from before",
               switch_returns, switch_returns_empty, switch_returns_checked, switch_returns_foreign);
    if (takes_bound) begin
      $display("FIGURE decode_idle_over_lap %0d", idle_over_lap);
      $display("FIGURE decode_idle_commits_max %0d", idle_commits_max);
      $display("review: %0d windows of blocks already delivered from the micro-op cache taken by the aligner, at most %0d commits after fetch took the block",
               cached_windows, cached_window_lag_max);
      $display("review: %0d decoded micro-ops of blocks already delivered from the micro-op cache taken by the merge stage, at most %0d commits after fetch took the block, %0d of passed copies",
               cached_decoded, cached_decoded_lag_max, passed_decoded);
      $display("review: %0d passed-copy windows taken by the aligner, %0d corrections from them, %0d micro-ops built from them",
               passed_windows, passed_corrections, passed_built);
      $display("review: %0d aligner corrections of blocks the head has passed, %0d cycles of the FTQ head held for a passed window",
               passed_block_corrections, head_holds);
      $display("review: %0d built micro-ops of blocks cut at a return, %0d past the return", cut_built,
               past_cut_built);
      $display("review: cuts with a rewind %0d (then another rewind %0d), with a correction %0d, with a back-end redirect %0d",
               cut_rewinds, cut_rewind_pairs, cut_corrections, cut_redirects);
      $display("review: %0d cuts published, with a rewind %0d, with a correction %0d, with a back-end redirect %0d",
               cuts_published, published_rewinds, published_corrections, published_redirects);
      $display("review: %0d blocks ending at a return whose BTB length is 4 over a compressed instruction", stale_slots);
      $display("FIGURE fill_lines_pending_max %0d", pending_max);
    end
    if (gz_tb_predict_pkg::ftq_full_cycles != 0) cover_hit("ftq_full");
    report_learn();
  endfunction

endpackage
