// =============================================================================
// gz_tb_predict_pkg.sv: prediction and micro-op cache figures
// =============================================================================

package gz_tb_predict_pkg;

  import gz_pkg::*;
  import gz_tb_pkg::*;
  import gz_ref_model_pkg::*;

  // ===========================================================================
  // Design probes
  // ===========================================================================

  // Set by the bound probe modules. A probe that is not bound leaves its
  // counters at zero, and every figure or cover point that needs it fails.
  bit              btb_probe_bound;
  longint unsigned btb_way_hits;
  longint unsigned btb_foreign_matches;
  longint unsigned btb_foreign_hits;

  bit              uopc_probe_bound;
  longint unsigned uopc_hits;
  longint unsigned uopc_lookups;
  longint unsigned uopc_writes;
  // lookups that left F2 without a hit, counted by the cycle account probe
  longint unsigned uopc_misses;
  longint unsigned uopc_last_hit;
  longint unsigned uopc_last_write;

  bit              ftq_probe_bound;
  longint unsigned ftq_full_cycles;

  // Positions of returns predicted on an empty return stack, by FTQ entry,
  // and the micro-ops queued past one before the next back-end redirect.
  bit              ret_probe_bound;
  bit              ret_past_probe_bound;
  gz_half_off_t    ret_marks        [gz_ftq_idx_t];
  bit              ret_past_open;
  longint unsigned ret_past_count;
  longint unsigned ret_seen;
  longint unsigned ret_marked_p0;
  longint unsigned ret_marked_p2;
  longint unsigned ret_first_overrides;
  longint unsigned ret_overrides;

  // cycles of P0 returns on an empty stack and of BTB training transfers
  bit              btb_train_probe_bound;
  bit              ret_p0_at        [longint unsigned];
  bit              btb_train_at     [longint unsigned];

  // FTQ indices taken by fetch, delivered from the micro-op cache, and
  // allocated again soon after the fetch of their last block
  bit              reuse_probe_bound;
  longint unsigned reuse_taken_at   [gz_ftq_idx_t];
  longint unsigned reuse_uopc_at    [gz_ftq_idx_t];
  longint unsigned reuse_in_flight;

  // blocks from the line of +block_end and how many ended at its branch
  bit              block_probe_bound;
  bit              block_check;
  longint unsigned block_checked;
  longint unsigned block_right;

  // ===========================================================================
  // Micro-op cache writes from committed code only
  // ===========================================================================

  // A line is written only from micro-ops that commit, so the 32-byte region
  // of every written address holds an instruction of the trace. An address
  // on a line boundary may name the whole line, so the line is searched
  // then. The trace holds virtual PCs, so tests that map code elsewhere turn
  // the check off with +uopc_write_check=0.
  bit          trace_regions[logic [58:0]];
  bit          trace_loaded;
  bit          write_check;

  function automatic void load_trace_regions();
    string prog;
    string text;
    string kind;
    int file;
    int priv;
    logic [63:0] pc;
    trace_loaded = 1;
    write_check = knob("uopc_write_check", 1) != 0;
    if (!write_check || !$value$plusargs("prog=%s", prog)) return;
    file = $fopen({prog, "/trace.txt"}, "r");
    if (file == 0) begin
      fail("uopc write check: the trace cannot be read");
      return;
    end
    while ($fgets(text, file) != 0)
      if ($sscanf(text, "%s %d %h", kind, priv, pc) == 3 && kind == "I") trace_regions[pc[63:5]] = 1;
    $fclose(file);
  endfunction

  function automatic void uopc_written(input logic [63:0] addr);
    bit found;
    uopc_last_write = cycle;
    if (!trace_loaded) load_trace_regions();
    if (!write_check) return;
    found = trace_regions.exists(addr[63:5]);
    if (addr[5:0] == 6'd0) found = found || trace_regions.exists({addr[63:6], 1'b1});
    if (!found) fail($sformatf("micro-op cache line written at %h, where no committed instruction lies", addr));
    else cover_hit("uopc_write_checked");
  endfunction

  // ===========================================================================
  // Branch outcomes of the correct path
  // ===========================================================================

  int unsigned cond_resolved;
  int unsigned cond_mispredicted;
  int unsigned ind_resolved;
  int unsigned ind_mispredicted;
  int unsigned ret_resolved;
  int unsigned ret_mispredicted;
  int unsigned ret_taken_right;

  function automatic void branch_resolved(input bit correct, input gz_uop_t uop, input gz_cfi_e kind,
                                          input bit mispredict);
    if (!correct) return;
    case (kind)
      CfiCond: begin
        cond_resolved++;
        if (mispredict) cond_mispredicted++;
        cond_by_slot(uop, mispredict);
      end
      CfiInd, CfiIndCall: begin
        ind_resolved++;
        if (mispredict) ind_mispredicted++;
      end
      CfiRet: begin
        ret_resolved++;
        if (mispredict) ret_mispredicted++;
        else if (uop.pred_taken) begin
          ret_taken_right++;
          cover_hit("ret_predicted");
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Returns with an empty return stack
  // ===========================================================================

  // A return in +ret_empty is reached with every return stack empty. Once
  // the BTB knows it (pred_taken set), it must not be predicted to its real
  // target, and fetch must stall behind it until it resolves, so no micro-op
  // may be accepted between it and the next micro-op of the correct path. A
  // return that the BTB does not know yet is fetched past, as any other
  // instruction, and is only counted.
  bit              ret_empty_loaded;
  bit              ret_empty_valid;
  logic [63:0]     ret_empty_low;
  logic [63:0]     ret_empty_high;
  bit              ret_empty_open;
  gz_uop_t         ret_empty_uop;
  longint unsigned ret_empty_id;

  function automatic bit is_return(input gz_uop_t uop);
    return uop.op == OpJalr && uop.rd.idx == 0 && uop.rs1.idx inside {5'd1, 5'd5};
  endfunction

  function automatic void check_empty_return(input gz_uop_t uop, input longint unsigned id);
    if (!ret_empty_loaded) begin
      ret_empty_loaded = 1;
      ret_empty_valid = knob_range("ret_empty", ret_empty_low, ret_empty_high);
    end
    if (!ret_empty_valid) return;

    if (ret_empty_open) begin
      ret_empty_open = 0;
      if (!ret_empty_uop.pred_taken) begin
        cover_hit("ret_empty_cold");
      end else begin
        if (ret_empty_uop.pred_target == uop.pc)
          fail($sformatf("return at %h predicted to %h with an empty return stack", ret_empty_uop.pc,
                         uop.pc));
        if (id != ret_empty_id + 1)
          fail($sformatf("%0d wrong-path micro-ops accepted after the return at %h with an empty return stack",
                         id - ret_empty_id - 1, ret_empty_uop.pc));
        cover_hit("ret_empty_checked");
      end
    end

    if (is_return(uop) && uop.pc >= ret_empty_low && uop.pc < ret_empty_high) begin
      ret_empty_open = 1;
      ret_empty_uop = uop;
      ret_empty_id = id;
    end
  endfunction

  // ===========================================================================
  // No foreign BTB match after flushing switches
  // ===========================================================================

  // Between the correct-path micro-ops at the two symbols of +flushed_range
  // every domain switch flushes the predictors, so the BTB holds entries of
  // the current domain only and no lookup may match a foreign one.
  bit              flushed_loaded;
  bit              flushed_valid;
  logic [63:0]     flushed_start;
  logic [63:0]     flushed_end;
  bit              flushed_open;
  longint unsigned flushed_matches;

  function automatic void check_flushed(input gz_uop_t uop);
    if (!flushed_loaded) begin
      flushed_loaded = 1;
      flushed_valid = knob_range("flushed_range", flushed_start, flushed_end);
    end
    if (!flushed_valid) return;
    if (uop.pc == flushed_start && !flushed_open) begin
      flushed_open = 1;
      flushed_matches = btb_foreign_matches;
    end
    if (uop.pc == flushed_end && flushed_open) begin
      flushed_open = 0;
      if (btb_foreign_matches != flushed_matches)
        fail($sformatf("%0d BTB lookups matched another domain's entry after a flushing switch",
                       btb_foreign_matches - flushed_matches));
      else if (btb_probe_bound) cover_hit("flushed_no_foreign");
    end
  endfunction

  // ===========================================================================
  // Hot-loop kernels
  // ===========================================================================

  // A kernel is a loop whose head carries the symbol gz_khead_NAME and whose
  // code ends at gz_ktail_NAME. Its bound is the architecture's budget: a
  // pass of N micro-ops that takes L fetch blocks delivers at most
  // min(8, N/L) micro-ops a cycle. N is counted in the reference model over
  // the first pass, and L is the number of 64-byte lines that the loop's
  // bytes touch, plus every further block that a line of the pass needs
  // because a block also ends at its second conditional branch and at a
  // taken branch.
  typedef struct {
    string           name;
    logic [63:0]     head;
    logic [63:0]     tail;
    bit              done;
    real             ipc;
    longint unsigned hits;
    longint unsigned misses;
    longint unsigned writes;
    longint unsigned ftq_full;
    int unsigned     iterations;
    int unsigned     uops;
    int unsigned     blocks;
    real             bound;
    int unsigned     reached;
    int unsigned     fallbacks;
    int unsigned     passes;
    int unsigned     cached_uops;
  } kernel_t;

  localparam int unsigned CacheDelayMax = 64;
  localparam int unsigned WindowLead = 4;
  localparam real         BoundShare = 0.95;

  gz_ref_model     model;
  kernel_t         kernels[$];
  bit              kernels_loaded;
  int              active;
  int unsigned     iteration;
  int unsigned     warm;
  bit              pass_cached;
  longint unsigned window_first;
  longint unsigned window_last;
  longint unsigned window_uops;
  longint unsigned window_hits;
  longint unsigned window_misses;
  longint unsigned window_writes;
  longint unsigned window_full;
  longint unsigned closed_last;
  longint unsigned closed_uops;
  longint unsigned closed_hits;
  longint unsigned closed_misses;
  longint unsigned closed_writes;
  longint unsigned closed_full;
  int unsigned     closed_iterations;

  // Second builds that flush the micro-op cache every pass take each pass
  // from its head to its last micro-op, so the refetch between passes is
  // left out.
  bit              flush_build;
  longint unsigned pass_first_at;
  longint unsigned pass_last_at;
  longint unsigned window_span;
  longint unsigned closed_span;

  function automatic void bind_model(input gz_ref_model handle);
    model = handle;
  endfunction

  function automatic void kernel_shape(inout kernel_t kernel);
    int first;
    int next;
    int lines;
    int started;
    int conds;
    bit open;
    logic [57:0] line;
    gz_ref_entry_t entry;

    if (model == null) return;
    first = -1;
    next = -1;
    for (int index = 0; index < model.entries.size(); index++)
      if (model.entries[index].uop.pc == kernel.head) begin
        if (first < 0) begin
          first = index;
        end else begin
          next = index;
          break;
        end
      end
    if (next < 0) return;

    // one block a line, and more where the pass ends one early
    kernel.blocks = 0;
    started = 0;
    open = 0;
    conds = 0;
    line = '1;
    for (int index = first; index < next; index++) begin
      entry = model.entries[index];
      if (!open || entry.uop.pc[63:6] != line) begin
        if (entry.uop.pc[63:6] != line) started++;
        kernel.blocks++;
        open = 1;
        conds = 0;
        line = entry.uop.pc[63:6];
      end
      if (op_is_cond(entry.uop.op)) conds++;
      if ((entry.next_known && entry.next_pc != entry.uop.pc + 64'(entry.uop.len)) || conds == 2) open = 0;
    end
    lines = int'(kernel.tail[63:6] - kernel.head[63:6]) + (kernel.tail[5:0] != 0 ? 1 : 0);
    kernel.blocks = lines + kernel.blocks - started;
    kernel.uops = next - first;
    kernel.bound = real'(kernel.uops) / real'(kernel.blocks);
    if (kernel.bound > 8.0) kernel.bound = 8.0;
  endfunction

  function automatic void load_kernels();
    string tail_name;
    kernel_t kernel;
    if (kernels_loaded) return;
    kernels_loaded = 1;
    active = -1;
    flush_build = knob("uopc_flush_build", 0) != 0;
    load_symbols();
    foreach (symbols[name]) begin
      if (name.len() <= 9 || name.substr(0, 8) != "gz_khead_") continue;
      tail_name = {"gz_ktail_", name.substr(9, name.len() - 1)};
      if (!symbols.exists(tail_name)) begin
        fail($sformatf("kernel %s has no %s", name, tail_name));
        continue;
      end
      kernel = '{name: name.substr(9, name.len() - 1), head: symbols[name], tail: symbols[tail_name],
                 done: 0, ipc: 0.0, hits: 0, misses: 0, writes: 0, ftq_full: 0, iterations: 0, uops: 0, blocks: 0,
                 bound: 0.0, reached: 0, fallbacks: 0, passes: 0, cached_uops: 0};
      kernel_shape(kernel);
      kernels.push_back(kernel);
    end
  endfunction

  // A pass is on the cache path when every one of its micro-ops came from
  // the micro-op cache. The last pass holds the exit mispredict and is not
  // judged.
  function automatic void close_pass();
    if (active < 0 || iteration == 0) return;
    kernels[active].passes = iteration;
    if (pass_cached) begin
      if (kernels[active].reached == 0) kernels[active].reached = iteration;
    end else if (kernels[active].reached != 0) begin
      kernels[active].fallbacks++;
    end
  endfunction

  // The last iteration holds the exit mispredict, so the window closes at
  // the end of the one before it.
  function automatic void close_kernel();
    if (active < 0) return;
    if (closed_iterations >= 2 && closed_last > window_first) begin
      kernels[active].done = 1;
      kernels[active].ipc = real'(closed_uops) / real'(flush_build ? closed_span : closed_last - window_first + 1);
      kernels[active].hits = closed_hits;
      kernels[active].misses = closed_misses;
      kernels[active].writes = closed_writes;
      kernels[active].ftq_full = closed_full;
      kernels[active].iterations = closed_iterations;
    end
    active = -1;
  endfunction

  function automatic void kernel_uop(input gz_uop_t uop);
    int found;

    // the flush stub after the tail belongs to the pass
    if (active >= 0 && flush_build && uop.pc > kernels[active].tail) return;
    if (active >= 0 && (uop.pc < kernels[active].head || uop.pc >= kernels[active].tail))
      close_kernel();

    if (active >= 0 && uop.pc == kernels[active].head) begin
      iteration++;
      close_pass();
      pass_cached = 1;
      if (iteration > warm) window_span += pass_last_at - pass_first_at + 1;
      pass_first_at = cycle;
      if (iteration == warm) begin
        window_span = 0;
        window_first = cycle;
        window_uops = 0;
        window_hits = uopc_hits;
        window_misses = uopc_misses;
        window_writes = uopc_writes;
        window_full = ftq_full_cycles;
      end
      if (iteration > warm) begin
        closed_last = window_last;
        closed_uops = window_uops;
        closed_hits = uopc_hits - window_hits;
        closed_misses = uopc_misses - window_misses;
        closed_writes = uopc_writes - window_writes;
        closed_full = ftq_full_cycles - window_full;
        closed_iterations = iteration - warm;
        closed_span = window_span;
      end
    end

    if (active < 0) begin
      found = -1;
      foreach (kernels[index]) if (kernels[index].head == uop.pc && !kernels[index].done) found = index;
      if (found < 0) return;
      active = found;
      warm = window_start(kernels[found]) - 1;
      iteration = 0;
      pass_first_at = cycle;
      pass_cached = 1;
      closed_iterations = 0;
      closed_uops = 0;
      window_uops = 0;
    end

    if (!served_from_cache(uop)) pass_cached = 0;
    else if (iteration >= warm) kernels[active].cached_uops++;
    pass_last_at = cycle;
    if (iteration >= warm) begin
      window_uops++;
      window_last = cycle;
    end
  endfunction

  // ===========================================================================
  // Conditionals by their place in the line
  // ===========================================================================

  // A conditional's slot is its place among the conditionals of its 64-byte
  // line that the trace runs, from 1. Every block ends at its second
  // conditional, so each one gets a direction of its own, and one that the
  // trace always takes, or never takes, must not be mispredicted after
  // +cond_warm runs (8 unless set). With +cond_slots set, more such
  // mispredicts than +cond_const_max (0 unless set) fail the run.
  localparam int unsigned SlotsShown = 5;

  bit              cond_prepared;
  int unsigned     cond_slot[logic [63:0]];
  bit              cond_constant[logic [63:0]];
  int unsigned     cond_runs[logic [63:0]];
  int unsigned     slot_resolved[SlotsShown];
  int unsigned     slot_mispredicted[SlotsShown];
  int unsigned     const_checked;
  int unsigned     const_mispredicted;

  function automatic void prepare_conds();
    bit taken_seen[logic [63:0]];
    bit fall_seen[logic [63:0]];
    logic [63:0] pc;
    cond_prepared = 1;
    if (model == null) return;
    foreach (model.entries[index]) begin
      if (model.entries[index].cfi != CfiCond || !model.entries[index].next_known) continue;
      pc = model.entries[index].uop.pc;
      if (model.entries[index].next_pc == pc + 64'(model.entries[index].uop.len)) fall_seen[pc] = 1;
      else taken_seen[pc] = 1;
    end
    foreach (taken_seen[branch]) cond_constant[branch] = !fall_seen.exists(branch);
    foreach (fall_seen[branch]) if (!taken_seen.exists(branch)) cond_constant[branch] = 1;
    foreach (cond_constant[branch]) begin
      int unsigned slot;
      slot = 1;
      foreach (cond_constant[other]) if (other[63:6] == branch[63:6] && other < branch) slot++;
      cond_slot[branch] = slot;
    end
  endfunction

  function automatic void cond_by_slot(input gz_uop_t uop, input bit mispredict);
    int unsigned slot;
    if (knob("cond_slots", 0) == 0) return;
    if (!cond_prepared) prepare_conds();
    if (!cond_slot.exists(uop.pc)) return;
    slot = cond_slot[uop.pc] < SlotsShown ? cond_slot[uop.pc] : SlotsShown - 1;
    slot_resolved[slot]++;
    if (mispredict) slot_mispredicted[slot]++;
    if (cond_runs.exists(uop.pc)) cond_runs[uop.pc]++;
    else cond_runs[uop.pc] = 1;
    if (!cond_constant[uop.pc] || cond_runs[uop.pc] <= knob("cond_warm", 8)) return;
    const_checked++;
    if (!mispredict) return;
    const_mispredicted++;
    if (const_mispredicted <= 8)
      fail($sformatf("conditional at %h, slot %0d of its line, mispredicted on run %0d, though it always goes one way",
                     uop.pc, cond_slot[uop.pc], cond_runs[uop.pc]));
  endfunction

  function automatic void report_slots();
    if (knob("cond_slots", 0) == 0) return;
    for (int slot = 1; slot < SlotsShown; slot++)
      if (slot_resolved[slot] != 0)
        $display("FIGURE cond_mispredict_rate_slot%0d%s %0.4f", slot, slot == SlotsShown - 1 ? string'("_on") : string'(""),
                 rate(slot_mispredicted[slot], slot_resolved[slot]));
    $display("FIGURE cond_constant_checked %0d", const_checked);
    $display("FIGURE cond_constant_mispredicts %0d", const_mispredicted);
    if (const_checked == 0) fail("cond_slots: no conditional of a constant direction ran past its warm-up");
    if (const_mispredicted > knob("cond_const_max", 0))
      fail($sformatf("%0d mispredicts of conditionals that always go one way, more than %0d", const_mispredicted,
                     knob("cond_const_max", 0)));
  endfunction

  // ===========================================================================
  // Mispredict latency by serving path
  // ===========================================================================

  // Each restart is filed by what served its first correct-path micro-op: the
  // micro-op cache, decode from a line present in the L1, or decode after an
  // L1 miss. The last has no limit, because the L2 latency alone exceeds both
  // limits of the specification.
  typedef enum int {
    ServedUopc,
    ServedDecode,
    ServedL1Miss
  } served_e;

  localparam int          ServedKinds = 3;
  localparam int unsigned LimitUopc   = 8;
  localparam int unsigned LimitDecode = 12;
  localparam int unsigned SamplesMin  = 16;

  typedef logic [$bits(gz_pos_t)+63:0] uop_key_t;

  bit              restart_open;
  longint unsigned restart_start;
  logic [63:0]     restart_branch;
  int unsigned     restarts_seen;
  int unsigned     restarts_over;
  int              restart_skip = -1;
  bit              restart_verbose;
  int unsigned     served_count[ServedKinds];
  int unsigned     served_min[ServedKinds];
  int unsigned     served_max[ServedKinds];
  int unsigned     served_histogram[ServedKinds][int unsigned];
  int unsigned     served_with_writes[ServedKinds];

  // last cycle in which gz_merge took a micro-op from the cache, by position
  // and PC
  longint unsigned uopc_taken[uop_key_t];

  // first cycle in which the last L2 request of a line can answer
  longint unsigned l2_ready_at[gz_pline_t];

  function automatic string served_name(input served_e served);
    case (served)
      ServedUopc:   return "uopc";
      ServedDecode: return "decode";
      default:      return "l1_miss";
    endcase
  endfunction

  function automatic int unsigned served_limit(input served_e served);
    case (served)
      ServedUopc:   return LimitUopc;
      ServedDecode: return LimitDecode;
      default:      return 0;
    endcase
  endfunction

  function automatic void uopc_delivered(input gz_uop_t uop);
    uopc_taken[{uop.pos, uop.pc}] = cycle;
    reuse_uopc_at[uop.pos.ftq_idx] = cycle;
  endfunction

  // whether gz_merge took an accepted micro-op from a cache packet, shortly
  // before, so that an older packet at a reused position is not taken for it
  function automatic bit served_from_cache(input gz_uop_t uop);
    uop_key_t key;
    key = {uop.pos, uop.pc};
    return uopc_taken.exists(key) && uopc_taken[key] + CacheDelayMax >= cycle;
  endfunction

  function automatic void l2_requested(input gz_pline_t line, input longint unsigned ready_at);
    l2_ready_at[line] = ready_at;
    if (restart_verbose)
      $display("cycle %0d: L2 request of line %h, answered from cycle %0d", cycle, {line, 6'd0}, ready_at);
  endfunction

  function automatic void restart_opened(input logic [63:0] branch_pc);
    if (restart_skip < 0) begin
      restart_skip = knob("latency_skip", 8);
      restart_verbose = knob("verbose", 0) != 0;
    end
    restart_open = 1;
    restart_start = cycle;
    restart_branch = branch_pc;
  endfunction

  // A line was missing from the L1 when its last L2 request was sent after
  // the restart began, or was still unanswered then. The address is taken
  // as physical.
  function automatic bit line_missed(input logic [63:0] addr);
    gz_pline_t line;
    line = addr[55:6];
    return l2_ready_at.exists(line) && l2_ready_at[line] > restart_start;
  endfunction

  function automatic served_e served_by(input gz_uop_t uop);
    uop_key_t key;
    key = {uop.pos, uop.pc};
    if (uopc_taken.exists(key) && uopc_taken[key] > restart_start) return ServedUopc;
    if (line_missed(uop.pc) || line_missed(uop.pc + 64'(uop.len) - 64'd1)) return ServedL1Miss;
    return ServedDecode;
  endfunction

  // first correct-path micro-op after a restart, fences included
  function automatic void restart_closed(input gz_uop_t uop);
    served_e     served;
    int unsigned latency;
    int unsigned limit;

    if (!restart_open) return;
    restart_open = 0;
    restarts_seen++;
    latency = int'(cycle - restart_start);
    served = served_by(uop);
    if (restart_verbose)
      $display("cycle %0d: restart from the branch at %h served by %s at %h after %0d cycles", cycle,
               restart_branch, served_name(served), uop.pc, latency);
    if (restarts_seen <= restart_skip) return;

    served_count[served]++;
    if (uopc_last_write > restart_start) served_with_writes[served]++;
    if (served_count[served] == 1 || latency < served_min[served]) served_min[served] = latency;
    if (latency > served_max[served]) served_max[served] = latency;
    if (served_histogram[served].exists(latency)) served_histogram[served][latency]++;
    else served_histogram[served][latency] = 1;

    limit = served_limit(served);
    if (limit != 0 && latency > limit) begin
      restarts_over++;
      $display("LATENCY_CASE resolved in cycle %0d, branch %h, first correct-path micro-op %h, %s, limit %0d, latency %0d",
               restart_start, restart_branch, uop.pc, served_name(served), limit, latency);
    end
  endfunction

  // ===========================================================================
  // Hooks from the back end
  // ===========================================================================

  // every micro-op of the correct path, fences excluded, at acceptance
  function automatic void uop_accepted(input gz_uop_t uop, input longint unsigned id);
    check_empty_return(uop, id);
    check_flushed(uop);
    load_kernels();
    kernel_uop(uop);
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report_branches();
    $display("FIGURE cond_mispredict_rate %0.4f", rate(cond_mispredicted, cond_resolved));
    $display("FIGURE ind_mispredict_rate %0.4f", rate(ind_mispredicted, ind_resolved));
    $display("FIGURE ret_mispredict_rate %0.4f", rate(ret_mispredicted, ret_resolved));
    $display("branches: %0d conditional (%0d mispredicted), %0d indirect (%0d), %0d returns (%0d)",
             cond_resolved, cond_mispredicted, ind_resolved, ind_mispredicted, ret_resolved,
             ret_mispredicted);
    if (cond_resolved + ind_resolved + ret_resolved == 0)
      fail("branch_accuracy: no branch resolved on the correct path");
    report_slots();
  endfunction

  // +ret_predicted_min sets how many returns must be predicted taken to
  // their real target, for programs whose call depth the return stack holds
  function automatic void report_returns();
    int unsigned minimum;
    minimum = knob("ret_predicted_min", 0);
    $display("FIGURE ret_predicted %0d", ret_taken_right);
    if (ret_taken_right < minimum)
      fail($sformatf("%0d returns predicted, fewer than %0d", ret_taken_right, minimum));
  endfunction

  function automatic real rate(input int unsigned part, input int unsigned whole);
    if (whole == 0) return 0.0;
    return real'(part) / real'(whole);
  endfunction

  // Figures of the same kernels from a second build that flushes the
  // micro-op cache every pass, read from the log of its passing run
  // (+uopc_floor=LOG). Every kernel must do at least as well from the cache.
  real floors[string];
  bit  floors_loaded;

  function automatic void load_floors();
    string path;
    string text;
    string name;
    int    file;
    int    count;
    bit    passed;
    real   value;

    if (!$value$plusargs("uopc_floor=%s", path)) return;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("uopc_floor: cannot read %s", path));
      return;
    end
    passed = 0;
    while ($fgets(text, file) > 0) begin
      if (text.len() >= 11 && text.substr(0, 10) == "TEST PASSED") passed = 1;
      if ($sscanf(text, "FIGURE uopc_ipc_%s %f", name, value) == 2 && name.substr(0, 2) != "min")
        floors[name] = value;
    end
    $fclose(file);
    count = floors.size();
    if (!passed) fail($sformatf("uopc_floor: %s is not the log of a passing run", path));
    else if (count == 0) fail($sformatf("uopc_floor: %s holds no kernel figure", path));
    else floors_loaded = 1;
  endfunction

  // Kernel figures. With a target, every kernel whose bound reaches it must
  // reach it too, and a kernel with a lower bound must reach 95 per cent of
  // its bound. A target of zero prints the figures without a limit. With
  // reach set, every kernel must run a whole pass from the micro-op cache by
  // the pass given by reach_limit, and after that pass at most
  // +uopc_fallback_max passes may leave the cache path. Every kernel must
  // have at least passes_min passes in its window.
  function automatic void report_kernels(input int unsigned target, input bit reach,
                                         input int unsigned passes_min);
    real lowest;
    real lowest_bounded;
    int measured;
    int bounded;
    int below;
    int unsigned limit;
    kernel_t kernel;

    close_kernel();
    load_floors();
    lowest = 1.0e9;
    lowest_bounded = 1.0e9;
    measured = 0;
    bounded = 0;
    below = 0;
    if (kernels.size() == 0) fail("uopc_ipc: the program has no gz_khead_ kernel");
    if (!uopc_probe_bound) fail("uopc_ipc: no micro-op cache probe is bound");
    foreach (kernels[index]) begin
      kernel = kernels[index];
      if (kernel.uops == 0) fail($sformatf("uopc_ipc: kernel %s has no second pass in the trace", kernel.name));
      if (!kernel.done) begin
        fail($sformatf("uopc_ipc: kernel %s ran fewer than 2 steady passes", kernel.name));
        continue;
      end
      measured++;
      if (kernel.iterations < passes_min)
        fail($sformatf("uopc_ipc: kernel %s has %0d passes in its window from pass %0d, fewer than %0d",
                       kernel.name, kernel.iterations, window_start(kernel), passes_min));
      $display("kernel %s: %0d micro-ops in %0d blocks a pass, %0d passes measured from pass %0d, %0d micro-op cache hits, %0d misses, %0d line writes, first whole pass from the cache %0d of %0d, %0d passes off it after that",
               kernel.name, kernel.uops, kernel.blocks, kernel.iterations, window_start(kernel), kernel.hits,
               kernel.misses, kernel.writes, kernel.reached, kernel.passes, kernel.fallbacks);
      $display("FIGURE uopc_ipc_%s %0.2f", kernel.name, kernel.ipc);
      $display("FIGURE uopc_bound_%s %0.2f", kernel.name, kernel.bound);
      if (flush_build && kernel.cached_uops != 0)
        fail($sformatf("uopc_ipc: kernel %s took %0d micro-ops from the micro-op cache with the cache flushed every pass",
                       kernel.name, kernel.cached_uops));
      else if (!flush_build && kernel.hits == 0)
        fail($sformatf("uopc_ipc: kernel %s saw no micro-op cache hit in its steady iterations", kernel.name));
      if (floors_loaded) begin
        if (!floors.exists(kernel.name)) begin
          fail($sformatf("uopc_ipc: kernel %s has no figure in the flushed build", kernel.name));
        end else begin
          $display("FIGURE uopc_ipc_flushed_%s %0.2f", kernel.name, floors[kernel.name]);
          if (kernel.ipc < floors[kernel.name])
            fail($sformatf("uopc_ipc: kernel %s gives %0.2f, below %0.2f with the micro-op cache flushed every pass",
                           kernel.name, kernel.ipc, floors[kernel.name]));
        end
      end
      if (kernel.ipc < lowest) lowest = kernel.ipc;
      if (target != 0 && kernel.bound * 100.0 >= real'(target)) begin
        bounded++;
        if (kernel.ipc < lowest_bounded) lowest_bounded = kernel.ipc;
        if (kernel.ipc * 100.0 < real'(target))
          fail($sformatf("uopc_ipc: kernel %s gives %0.2f against the target %0.2f, with a bound of %0.2f",
                         kernel.name, kernel.ipc, real'(target) / 100.0, kernel.bound));
      end else if (target != 0) begin
        below++;
        $display("kernel %s: bound %0.2f below the target %0.2f, figure %0.2f, held to %0.2f",
                 kernel.name, kernel.bound, real'(target) / 100.0, kernel.ipc, BoundShare * kernel.bound);
        if (kernel.ipc < BoundShare * kernel.bound)
          fail($sformatf("uopc_ipc: kernel %s gives %0.2f against %0.2f, 95 per cent of its bound of %0.2f",
                         kernel.name, kernel.ipc, BoundShare * kernel.bound, kernel.bound));
      end
      if (reach) begin
        limit = reach_limit(kernel);
        $display("FIGURE uopc_reach_%s %0d", kernel.name, kernel.reached);
        $display("FIGURE uopc_misses_%s %0d", kernel.name, kernel.misses);
        if (kernel.reached == 0 || kernel.reached > limit)
          fail($sformatf("uopc_reach: kernel %s ran its first whole pass from the micro-op cache %s, limit pass %0d",
                         kernel.name, kernel.reached == 0 ? string'("never") : $sformatf("in pass %0d", kernel.reached),
                         limit));
        if (kernel.fallbacks > knob("uopc_fallback_max", 0))
          fail($sformatf("uopc_reach: kernel %s left the micro-op cache path in %0d later passes, at most %0d allowed",
                         kernel.name, kernel.fallbacks, knob("uopc_fallback_max", 0)));
      end
    end
    if (measured == 0) return;
    $display("FIGURE uopc_ipc_min %0.2f", lowest);
    if (target != 0) begin
      $display("FIGURE uopc_kernels_held %0d", bounded);
      $display("FIGURE uopc_kernels_below_bound %0d", below);
      if (bounded != 0) $display("FIGURE uopc_ipc_min_held %0.2f", lowest_bounded);
    end
    cover_hit("uopc_kernels_measured");
  endfunction

  // A pass is fetched about FtqEntries / L passes ahead of its commit, and
  // its lines are written only after that, so the limit is that many passes
  // plus +uopc_reach_extra (4 unless set) for the writes and the return to
  // the cache path.
  function automatic int unsigned reach_limit(input kernel_t kernel);
    int unsigned blocks;
    blocks = kernel.blocks == 0 ? 1 : kernel.blocks;
    return (GzCfg.FtqEntries + blocks - 1) / blocks + knob("uopc_reach_extra", 4);
  endfunction

  // first pass of the throughput window, counted from 1
  function automatic int unsigned window_start(input kernel_t kernel);
    int unsigned blocks;
    blocks = kernel.blocks == 0 ? 1 : kernel.blocks;
    return (GzCfg.FtqEntries + blocks - 1) / blocks + WindowLead;
  endfunction

  function automatic void report_served(input served_e served);
    string       name;
    string       text;
    int unsigned histogram[int unsigned];

    name = {"mispredict_latency_", served_name(served)};
    $display("FIGURE %s_count %0d", name, served_count[served]);
    $display("FIGURE %s_with_cache_writes %0d", name, served_with_writes[served]);
    if (served_count[served] == 0) begin
      $display("FIGURE %s unavailable", name);
      return;
    end
    $display("FIGURE %s_min %0d", name, served_min[served]);
    $display("FIGURE %s %0d", name, served_max[served]);
    histogram = served_histogram[served];
    text = "";
    foreach (histogram[latency]) text = {text, $sformatf(" %0d:%0d", latency, histogram[latency])};
    $display("FIGURE %s_histogram%s", name, text);
  endfunction

  // One class is held to its limit, the others are printed for information.
  function automatic void report_restarts(input served_e checked);
    string       name;
    int unsigned limit;

    print_restarts();
    name = {"mispredict_latency_", served_name(checked)};
    limit = served_limit(checked);
    if (served_count[checked] < SamplesMin)
      fail($sformatf("%s: %0d restarts measured, fewer than %0d", name, served_count[checked], SamplesMin));
    else if (served_max[checked] > limit)
      fail($sformatf("%s %0d misses the limit %0d", name, served_max[checked], limit));
    if (served_with_writes[checked] < knob("pending_write_min", 0))
      fail($sformatf("%s: %0d restarts saw a micro-op cache write before their first micro-op, fewer than %0d",
                     name, served_with_writes[checked], knob("pending_write_min", 0)));
  endfunction

  // Both limited classes are held to their limits, with SamplesMin restarts
  // between them and +class_samples_min (0 unless set) in each.
  function automatic void report_restarts_both();
    int unsigned total;
    print_restarts();
    total = served_count[ServedDecode] + served_count[ServedUopc];
    if (total < SamplesMin)
      fail($sformatf("restart_latency: %0d restarts measured on decode and from the micro-op cache, fewer than %0d",
                     total, SamplesMin));
    for (int served = ServedUopc; served <= ServedDecode; served++)
      if (served_count[served] < knob("class_samples_min", 0))
        fail($sformatf("mispredict_latency_%s: %0d restarts measured, fewer than %0d", served_name(served_e'(served)),
                       served_count[served], knob("class_samples_min", 0)));
    for (int served = ServedUopc; served <= ServedDecode; served++)
      if (served_count[served] != 0 && served_max[served] > served_limit(served_e'(served)))
        fail($sformatf("mispredict_latency_%s %0d misses the limit %0d", served_name(served_e'(served)),
                       served_max[served], served_limit(served_e'(served))));
  endfunction

  function automatic void print_restarts();
    string       program_name;
    int unsigned seed;

    if (!$value$plusargs("prog=%s", program_name)) program_name = "";
    for (int index = program_name.len() - 1; index >= 0; index--)
      if (program_name[index] == "/") begin
        program_name = program_name.substr(index + 1, program_name.len() - 1);
        break;
      end
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("restarts: %0d correct-path mispredicts in %s with seed %0d, the first %0d skipped, %0d over their limit",
             restarts_seen, program_name, seed, restart_skip < 0 ? 0 : restart_skip, restarts_over);
    for (int served = 0; served < ServedKinds; served++) report_served(served_e'(served));
  endfunction

  // the whole run, and the steady passes of the kernels alone
  function automatic void report_ftq_full();
    longint unsigned steady;
    if (!ftq_probe_bound) begin
      $display("FIGURE ftq_full_stall_cycles unavailable");
      fail("ftq_full_stall: no probe of the full FTQ is bound");
      return;
    end
    close_kernel();
    steady = 0;
    foreach (kernels[index]) steady += kernels[index].ftq_full;
    $display("FIGURE ftq_full_stall_cycles %0d", ftq_full_cycles);
    $display("FIGURE ftq_full_stall_cycles_steady %0d", steady);
  endfunction

  // Not a single micro-op may be queued past a return on an empty stack.
  function automatic void report_ret_past();
    if (!ret_probe_bound && !ret_past_probe_bound) return;
    if (!ret_probe_bound || !ret_past_probe_bound) begin
      fail("empty-stack return probe: only one of its two parts is bound");
      return;
    end
    $display("probe: %0d empty-stack returns marked at P0 and %0d at P2, %0d overridden (%0d first after a redirect), %0d queued",
             ret_marked_p0, ret_marked_p2, ret_overrides, ret_first_overrides, ret_seen);
    $display("FIGURE ret_empty_queued_past %0d", ret_past_count);
    if (ret_seen != 0) cover_hit("ret_empty_queued");
    if (ret_first_overrides != 0) cover_hit("ret_empty_first_block");
    if (ret_past_count != 0)
      fail($sformatf("%0d micro-ops queued past a return on an empty stack", ret_past_count));
  endfunction

  // At least +block_min blocks of the line end at the branch. Cold passes
  // and fetches of the line on other paths, or after the program, are
  // counted but not required.
  function automatic void report_block_end();
    int unsigned minimum;
    if (!block_probe_bound || !block_check) return;
    minimum = knob("block_min", 100);
    $display("FIGURE block_end_right %0d of %0d", block_right, block_checked);
    if (block_right < minimum)
      fail($sformatf("%0d of %0d blocks of the line end at the second conditional, %0d needed",
                     block_right, block_checked, minimum));
    else cover_hit("block_end_checked");
  endfunction

  // called by the back end before its own report
  function automatic void report(input string figure);
    if (btb_probe_bound)
      $display("probe: %0d BTB way hits, %0d foreign matches, %0d foreign hits", btb_way_hits,
               btb_foreign_matches, btb_foreign_hits);
    if (uopc_probe_bound)
      $display("probe: %0d micro-op cache block hits of %0d lookups, %0d line writes", uopc_hits, uopc_lookups,
               uopc_writes);
    if (btb_foreign_matches != 0) cover_hit("btb_foreign_match");
    if (btb_way_hits != 0) cover_hit("btb_hit");
    if (uopc_hits != 0) cover_hit("uopc_hit_block");
    if (uopc_writes != 0) cover_hit("uopc_write");
    report_ret_past();
    report_block_end();
    if (btb_train_probe_bound && ret_probe_bound) begin
      int unsigned beside;
      beside = 0;
      foreach (ret_p0_at[at]) if (btb_train_at.exists(at)) beside++;
      $display("FIGURE ret_empty_beside_training %0d", beside);
      if (beside != 0) cover_hit("ret_empty_beside_training");
    end
    if (reuse_probe_bound) begin
      $display("FIGURE ftq_index_reused_in_flight %0d", reuse_in_flight);
      if (reuse_in_flight != 0) cover_hit("ftq_index_reused_in_flight");
    end

    case (figure)
      "branch_accuracy":    report_branches();
      "ret_predicted":      report_returns();
      "uopc_ipc":           report_kernels(knob("ipc_target", 720), 1, knob("uopc_passes_min", 32));
      "uopc_ipc_figures":   report_kernels(0, knob("uopc_reach_check", 0) != 0, knob("uopc_passes_min", 2));
      "uopc_reach":         report_kernels(0, 1, knob("uopc_passes_min", 2));
      "mispredict_latency": report_restarts(ServedDecode);
      "uopc_latency":       report_restarts(ServedUopc);
      "restart_latency":    report_restarts_both();
      "ftq_full_stall":     report_ftq_full();
      "foreign_match":      $display("FIGURE btb_foreign_matches %0d", btb_foreign_matches);
      default: ;
    endcase
  endfunction

endpackage
