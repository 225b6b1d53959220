// =============================================================================
// gz_tb_weak_pkg.sv: return, fused-pair and correction checks
// =============================================================================

package gz_tb_weak_pkg;

  import gz_pkg::*;
  import gz_tb_pkg::*;
  import gz_ref_model_pkg::*;

  localparam int unsigned RasDepth  = 32;
  localparam int unsigned PrivCount = 4;
  localparam int unsigned ShowCases = 8;

  // ===========================================================================
  // Correction pairs, from the probe bound into gz_nextpc
  // ===========================================================================

  bit              corr_probe_bound;
  longint unsigned dec_corrections;
  longint unsigned uopc_corrections;
  longint unsigned corr_pairs;
  longint unsigned corr_pairs_older_second;
  longint unsigned corr_same_cycle;
  longint unsigned rewinds_to_uopc;
  longint unsigned rewinds_to_decode;

  // ===========================================================================
  // Expected return targets
  // ===========================================================================

  // A stack of links for each privilege is run over the trace in program
  // order, as the return-stack hints of the ISA define calls and returns,
  // with the oldest link dropped past 32. A return whose stack holds the
  // address it really goes to must be predicted there once the BTB knows it.
  gz_ref_model     model;
  bit              prepared;
  bit              ret_check;
  bit              ret_known[int];
  bit              ret_after_rvc[int];
  logic [63:0]     ret_link[int];

  longint unsigned ret_checked;
  longint unsigned ret_right;
  longint unsigned ret_wrong;
  longint unsigned ret_unpredicted;
  longint unsigned rvc_ret_checked;
  longint unsigned rvc_ret_right;
  longint unsigned repair_ret_checked;
  longint unsigned repair_ret_wrong;
  longint unsigned jumps_checked;

  function automatic void bind_model(input gz_ref_model handle);
    model = handle;
  endfunction

  function automatic bit link_reg(input gz_reg_t register);
    return register.valid && !register.fp && register.idx inside {5'd1, 5'd5};
  endfunction

  function automatic bit is_call(input gz_uop_t uop);
    if (uop.exc_valid) return 0;
    return uop.op inside {OpJal, OpJalr, OpAuipcJalr} && link_reg(uop.rd);
  endfunction

  function automatic bit is_ret(input gz_uop_t uop);
    if (uop.exc_valid || uop.op != OpJalr) return 0;
    return link_reg(uop.rs1) && !link_reg(uop.rd);
  endfunction

  // a call through one link register that names the other pops first
  function automatic bit pops_then_pushes(input gz_uop_t uop);
    return uop.op == OpJalr && link_reg(uop.rd) && link_reg(uop.rs1) && uop.rd.idx != uop.rs1.idx;
  endfunction

  function automatic void prepare();
    logic [63:0] links[PrivCount][$];
    bit          rvc_links[PrivCount][$];
    gz_ref_entry_t entry;
    int priv;

    prepared = 1;
    ret_check = knob("ret_check", 0) != 0;
    if (model == null) return;
    for (int index = 0; index < model.entries.size(); index++) begin
      entry = model.entries[index];
      priv = int'(entry.priv);

      // a domain switch empties every stack
      for (int c = entry.csr_first; c < entry.csr_first + entry.csr_count; c++)
        if (model.csr_writes[c].csr == 12'h5C1)
          for (int p = 0; p < PrivCount; p++) begin
            links[p].delete();
            rvc_links[p].delete();
          end

      if (is_ret(entry.uop) || pops_then_pushes(entry.uop)) begin
        if (links[priv].size() > 0) begin
          if (is_ret(entry.uop) && entry.next_known && links[priv][$] == entry.next_pc) begin
            ret_known[index] = 1;
            ret_link[index] = entry.next_pc;
            ret_after_rvc[index] = rvc_links[priv][$];
          end
          void'(links[priv].pop_back());
          void'(rvc_links[priv].pop_back());
        end
      end
      if (is_call(entry.uop)) begin
        links[priv].push_back(entry.uop.pc + 64'(entry.uop.len));
        rvc_links[priv].push_back(entry.uop.rvc);
        if (links[priv].size() > RasDepth) begin
          void'(links[priv].pop_front());
          void'(rvc_links[priv].pop_front());
        end
      end
    end
  endfunction

  // ===========================================================================
  // Wrong paths that pop twice and then push
  // ===========================================================================

  // Counted on the wrong-path micro-ops delivered after a correct-path
  // mispredict. The next two returns of the correct path after such a path
  // are counted apart, because they read the repaired stack.
  int unsigned     wrong_pops;
  bit              wrong_pop_pop_push;
  int unsigned     repair_returns_left;

  function automatic void wrong_uop(input gz_uop_t uop);
    if (!uop.pred_taken) return;
    if (is_ret(uop)) wrong_pops++;
    else if (is_call(uop) && wrong_pops >= 2 && !wrong_pop_pop_push) begin
      wrong_pop_pop_push = 1;
      cover_hit("wrong_path_pop_pop_push");
    end
  endfunction

  // ===========================================================================
  // Fused pairs split at a block boundary
  // ===========================================================================

  // A pair inside one line is split only when a stale prediction names its
  // first instruction as a taken branch. The BTB learns from committed
  // branches only, so in a program whose pairs never held a branch, every
  // split of such a pair is an error (after +split_warm runs of it, 0 by
  // default).
  int unsigned     pair_runs[logic [63:0]];
  longint unsigned pairs_split;
  longint unsigned pairs_split_warm;

  function automatic void pair_split(input gz_uop_t uop, input int exp);
    gz_ref_entry_t entry;
    if (model == null) return;
    entry = model.entries[exp];
    if (entry.uop.pc[5:0] + 64'(entry.uop.len) > 64) return;
    pairs_split++;
    if (pair_runs.exists(entry.uop.pc) && pair_runs[entry.uop.pc] >= knob("split_warm", 0)) begin
      pairs_split_warm++;
      if (knob("split_check", 0) != 0 && pairs_split_warm <= ShowCases)
        fail($sformatf("fused pair at %h delivered split in two blocks on its run %0d", entry.uop.pc,
                       pair_runs[entry.uop.pc]));
    end
  endfunction

  function automatic void pair_seen(input gz_uop_t uop, input int exp);
    logic [63:0] pc;
    if (model == null || exp < 0 || !model.entries[exp].uop.fused) return;
    pc = model.entries[exp].uop.pc;
    if (pair_runs.exists(pc)) pair_runs[pc]++;
    else pair_runs[pc] = 1;
  endfunction

  // ===========================================================================
  // Correct-path micro-ops
  // ===========================================================================

  function automatic void correct_uop(input gz_uop_t uop, input int exp, input int half);
    bit after_repair;
    if (!prepared) prepare();
    if (wrong_pop_pop_push) repair_returns_left = 2;
    wrong_pops = 0;
    wrong_pop_pop_push = 0;

    if (half != 2) pair_seen(uop, exp);
    if (half == 1) pair_split(uop, exp);

    if (uop.op == OpJal && !uop.exc_valid) begin
      jumps_checked++;
      cover_hit("direct_jump_checked");
    end

    if (!ret_check || half != 0 || !is_ret(uop) || !ret_known.exists(exp)) return;
    ret_checked++;
    if (!uop.pred_taken) begin
      ret_unpredicted++;
      return;
    end
    after_repair = repair_returns_left > 0;
    if (after_repair) begin
      repair_returns_left--;
      repair_ret_checked++;
      cover_hit("ret_after_repair_checked");
    end
    if (ret_after_rvc[exp]) rvc_ret_checked++;
    if (uop.pred_target == ret_link[exp]) begin
      ret_right++;
      if (ret_after_rvc[exp]) begin
        rvc_ret_right++;
        cover_hit("ret_after_rvc_call");
      end
      return;
    end
    ret_wrong++;
    if (after_repair) repair_ret_wrong++;
    if (ret_wrong <= ShowCases)
      fail($sformatf("return at %h predicted to %h, the link of its call is %h%s", uop.pc,
                     uop.pred_target, ret_link[exp], ret_after_rvc[exp] ? " (compressed call)" : ""));
    else errors++;
  endfunction

  // ===========================================================================
  // Fused jumps
  // ===========================================================================

  // A fused auipc and jalr has a fixed target, so once it has run
  // +fused_warm times every later instance must be predicted right.
  int unsigned     fused_runs[logic [63:0]];
  longint unsigned fused_resolved;
  longint unsigned fused_warm_resolved;
  longint unsigned fused_warm_mispredicts;

  function automatic void branch_resolved(input bit correct, input gz_uop_t uop, input bit mispredict);
    int unsigned warm;
    if (!correct || uop.op != OpAuipcJalr) return;
    warm = knob("fused_warm", 16);
    fused_resolved++;
    if (fused_runs.exists(uop.pc)) fused_runs[uop.pc]++;
    else fused_runs[uop.pc] = 1;
    if (fused_runs[uop.pc] <= warm) return;
    fused_warm_resolved++;
    cover_hit("fused_jump_warm");
    if (!mispredict) return;
    fused_warm_mispredicts++;
    if (knob("fused_check", 0) != 0 && fused_warm_mispredicts <= ShowCases)
      $display("cycle %0d: fused jump at %h mispredicted on pass %0d (pred %0d/%h)", cycle, uop.pc,
               fused_runs[uop.pc], uop.pred_taken, uop.pred_target);
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report();
    if (!prepared) prepare();
    if (ret_check && model == null) fail("ret_check: no trace was loaded");
    if (corr_probe_bound) begin
      $display("probe: %0d aligner and %0d micro-op cache corrections, %0d in one cycle", dec_corrections,
               uopc_corrections, corr_same_cycle);
      $display("probe: %0d rewinds to the micro-op cache, %0d to decode", rewinds_to_uopc, rewinds_to_decode);
      $display("FIGURE correction_pairs %0d", corr_pairs);
      $display("FIGURE correction_pairs_older_second %0d", corr_pairs_older_second);
      if (corr_pairs_older_second != 0) cover_hit("correction_pair_older_second");
      $display("FIGURE direct_jumps_checked %0d", jumps_checked);
    end

    if (ret_check) begin
      $display("returns: %0d checked, %0d right, %0d wrong, %0d not predicted taken", ret_checked, ret_right,
               ret_wrong, ret_unpredicted);
      $display("FIGURE ret_wrong_target %0d", ret_wrong);
      $display("FIGURE rvc_ret_checked %0d", rvc_ret_checked);
      $display("FIGURE rvc_ret_right %0d", rvc_ret_right);
      $display("FIGURE repair_ret_checked %0d", repair_ret_checked);
      $display("FIGURE repair_ret_wrong %0d", repair_ret_wrong);
      if (ret_wrong > ShowCases)
        $display("%0d further returns to a wrong target are not shown", ret_wrong - ShowCases);
      if (rvc_ret_right < knob("rvc_ret_min", 0))
        fail($sformatf("%0d returns after compressed calls predicted right, fewer than %0d", rvc_ret_right,
                       knob("rvc_ret_min", 0)));
      if (ret_right < knob("ret_right_min", 0))
        fail($sformatf("%0d returns predicted right, fewer than %0d", ret_right, knob("ret_right_min", 0)));
    end

    if (knob("split_check", 0) != 0) begin
      if (model == null) fail("split_check: no trace was loaded");
      $display("fused pairs: %0d delivered split inside a line, %0d of them after warm-up", pairs_split,
               pairs_split_warm);
      $display("FIGURE pairs_split_warm %0d", pairs_split_warm);
      if (pairs_split_warm > ShowCases)
        fail($sformatf("%0d warm fused pairs delivered split in all", pairs_split_warm));
    end
    if (knob("fused_check", 0) != 0) begin
      $display("fused jumps: %0d resolved, %0d after warm-up, %0d of them mispredicted", fused_resolved,
               fused_warm_resolved, fused_warm_mispredicts);
      $display("FIGURE fused_warm_mispredicts %0d", fused_warm_mispredicts);
      if (fused_warm_resolved == 0) fail("fused_check: no fused jump ran past its warm-up");
      else if (fused_warm_mispredicts > knob("fused_mispredict_max", 0))
        fail($sformatf("%0d of %0d warm fused jumps mispredicted, more than %0d", fused_warm_mispredicts,
                       fused_warm_resolved, knob("fused_mispredict_max", 0)));
    end
  endfunction

endpackage
