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
  int unsigned     ret_call_len[int];
  bit              ret_on_empty[int];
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
    int unsigned call_lens[PrivCount][$];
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
            call_lens[p].delete();
          end

      if (is_ret(entry.uop) && links[priv].size() == 0) ret_on_empty[index] = 1;
      if (is_ret(entry.uop) || pops_then_pushes(entry.uop)) begin
        if (links[priv].size() > 0) begin
          if (is_ret(entry.uop) && entry.next_known && links[priv][$] == entry.next_pc) begin
            ret_known[index] = 1;
            ret_link[index] = entry.next_pc;
            ret_after_rvc[index] = rvc_links[priv][$];
            ret_call_len[index] = call_lens[priv][$];
          end
          void'(links[priv].pop_back());
          void'(rvc_links[priv].pop_back());
          void'(call_lens[priv].pop_back());
        end
      end
      if (is_call(entry.uop)) begin
        links[priv].push_back(entry.uop.pc + 64'(entry.uop.len));
        rvc_links[priv].push_back(entry.uop.rvc);
        call_lens[priv].push_back(entry.uop.len);
        if (links[priv].size() > RasDepth) begin
          void'(links[priv].pop_front());
          void'(rvc_links[priv].pop_front());
          void'(call_lens[priv].pop_front());
        end
      end
    end
  endfunction

  // ===========================================================================
  // Return mispredicts with the link on the stack
  // ===========================================================================

  // Counted at resolution on the correct path: a return delivered with
  // pred_taken set that the back end reports as a mispredict although the
  // program-order stack held its real target, by the length of the call
  // that pushed it (2, 4, 6 or 8). The first +link_warm runs of each return
  // (2 unless set) may still miss in the BTB, and a return delivered without
  // pred_taken is counted apart, as it shows no link. With +link_check set,
  // more than +link_mispredict_max (0 unless set) fails the run.
  localparam int unsigned LinkLens = 9;

  int unsigned     ret_runs[logic [63:0]];
  longint unsigned link_rets[LinkLens];
  longint unsigned link_mispredicts[LinkLens];
  longint unsigned link_unpredicted[LinkLens];
  longint unsigned link_cold;

  function automatic void return_resolved(input gz_uop_t uop, input int exp, input bit mispredict);
    int unsigned len;
    if (!ret_known.exists(exp)) return;
    if (ret_runs.exists(uop.pc)) ret_runs[uop.pc]++;
    else ret_runs[uop.pc] = 1;
    if (ret_runs[uop.pc] <= knob("link_warm", 2)) begin
      link_cold++;
      return;
    end
    len = ret_call_len.exists(exp) && ret_call_len[exp] < LinkLens ? ret_call_len[exp] : 0;
    if (!uop.pred_taken) begin
      link_unpredicted[len]++;
      return;
    end
    link_rets[len]++;
    if (!mispredict) return;
    link_mispredicts[len]++;
    if (knob("link_check", 0) != 0 && link_mispredicts[len] <= ShowCases)
      fail($sformatf("return at %h predicted to %h on run %0d while the stack held its link %h, pushed by a call of %0d bytes",
                     uop.pc, uop.pred_target, ret_runs[uop.pc], ret_link[exp], len));
  endfunction

  // ===========================================================================
  // Returns on an empty stack
  // ===========================================================================

  // With +empty_check set, a return that the program-order model reaches
  // with an empty stack, and that has run +empty_warm times before (4
  // unless set), must come with pred_taken set and its own PC as
  // pred_target, and no wrong-path micro-op may be accepted between it and
  // the next correct-path micro-op. The checked returns are counted by the
  // restart before them, where the program marks its sections with the
  // symbols gz_empty_KIND_start and gz_empty_KIND_end.
  localparam int unsigned EmptyKinds = 4;

  int unsigned     empty_runs[logic [63:0]];
  bit              empty_open;
  gz_uop_t         empty_uop;
  int unsigned     empty_wrong;
  longint unsigned empty_checked;
  longint unsigned empty_cold;
  longint unsigned empty_unpredicted;
  longint unsigned empty_wrong_target;
  longint unsigned empty_fetched_past;
  longint unsigned empty_by_kind[EmptyKinds];
  longint unsigned empty_missed_by_kind[EmptyKinds];
  int              empty_open_kind;
  bit              empty_open_failed;

  function automatic string empty_kind_name(input int kind);
    case (kind)
      0:       return "mispredict";
      1:       return "trap";
      2:       return "correction";
      default: return "override";
    endcase
  endfunction

  function automatic int empty_kind(input logic [63:0] pc);
    string name;
    for (int kind = 0; kind < EmptyKinds; kind++) begin
      name = {"gz_empty_", empty_kind_name(kind)};
      if (symbols.exists({name, "_start"}) && symbols.exists({name, "_end"}) &&
          pc >= symbols[{name, "_start"}] && pc < symbols[{name, "_end"}])
        return kind;
    end
    return -1;
  endfunction

  function automatic void empty_fail(input string message);
    if (empty_unpredicted + empty_wrong_target + empty_fetched_past <= ShowCases) fail(message);
    else errors++;
  endfunction

  function automatic void check_empty(input gz_uop_t uop, input int exp, input int half);
    int kind;
    if (knob("empty_check", 0) == 0) return;
    if (empty_open) begin
      empty_open = 0;
      if (empty_wrong != 0) begin
        empty_fetched_past++;
        if (empty_open_kind >= 0 && !empty_open_failed) empty_missed_by_kind[empty_open_kind]++;
        empty_fail($sformatf("%0d wrong-path micro-ops accepted after the return at %h on an empty stack",
                             empty_wrong, empty_uop.pc));
      end
    end
    if (half != 0 || !ret_on_empty.exists(exp)) return;
    if (empty_runs.exists(uop.pc)) empty_runs[uop.pc]++;
    else empty_runs[uop.pc] = 1;
    if (empty_runs[uop.pc] <= knob("empty_warm", 4)) begin
      empty_cold++;
      return;
    end
    load_symbols();
    empty_checked++;
    kind = empty_kind(uop.pc);
    if (kind >= 0) empty_by_kind[kind]++;
    if (kind >= 0 && !(uop.pred_taken && uop.pred_target == uop.pc)) empty_missed_by_kind[kind]++;
    if (!uop.pred_taken) begin
      empty_unpredicted++;
      empty_fail($sformatf("return at %h on an empty stack, run %0d, delivered without pred_taken", uop.pc,
                           empty_runs[uop.pc]));
    end else if (uop.pred_target != uop.pc) begin
      empty_wrong_target++;
      empty_fail($sformatf("return at %h on an empty stack predicted to %h", uop.pc, uop.pred_target));
    end
    empty_open = 1;
    empty_open_kind = kind;
    empty_open_failed = !(uop.pred_taken && uop.pred_target == uop.pc);
    empty_uop = uop;
    empty_wrong = 0;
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
    if (empty_open) empty_wrong++;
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
    check_empty(uop, exp, half);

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

  function automatic void branch_resolved(input bit correct, input gz_uop_t uop, input bit mispredict,
                                          input int exp, input int half);
    int unsigned warm;
    if (!prepared) prepare();
    if (correct && half == 0 && is_ret(uop)) return_resolved(uop, exp, mispredict);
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

    if (knob("link_check", 0) != 0) begin
      longint unsigned total;
      total = 0;
      $display("returns with their link on the stack: %0d cold runs left out", link_cold);
      foreach (link_rets[len])
        if (link_rets[len] != 0 || link_unpredicted[len] != 0) begin
          $display("FIGURE link_ret_predicted_len%0d %0d", len, link_rets[len]);
          $display("FIGURE link_ret_mispredicts_len%0d %0d", len, link_mispredicts[len]);
          $display("FIGURE link_ret_unpredicted_len%0d %0d", len, link_unpredicted[len]);
          total += link_mispredicts[len];
        end
      $display("FIGURE link_ret_mispredicts %0d", total);
      if (total > knob("link_mispredict_max", 0))
        fail($sformatf("%0d returns mispredicted while the stack held their link, more than %0d", total,
                       knob("link_mispredict_max", 0)));
      for (int len = 2; len <= 8; len += 2)
        if (link_rets[len] < knob($sformatf("link_min_len%0d", len), 0))
          fail($sformatf("%0d returns after calls of %0d bytes predicted taken, fewer than %0d", link_rets[len], len,
                         knob($sformatf("link_min_len%0d", len), 0)));
    end
    if (knob("empty_check", 0) != 0) begin
      $display("returns on an empty stack: %0d checked, %0d cold runs left out", empty_checked, empty_cold);
      $display("FIGURE empty_ret_checked %0d", empty_checked);
      for (int kind = 0; kind < EmptyKinds; kind++)
        if (symbols.exists({"gz_empty_", empty_kind_name(kind), "_start"})) begin
          $display("FIGURE empty_ret_checked_after_%s %0d", empty_kind_name(kind), empty_by_kind[kind]);
          $display("FIGURE empty_ret_failed_after_%s %0d", empty_kind_name(kind), empty_missed_by_kind[kind]);
        end
      $display("FIGURE empty_ret_unpredicted %0d", empty_unpredicted);
      $display("FIGURE empty_ret_wrong_target %0d", empty_wrong_target);
      $display("FIGURE empty_ret_fetched_past %0d", empty_fetched_past);
      if (empty_checked < knob("empty_min", 1))
        fail($sformatf("%0d returns on an empty stack checked, fewer than %0d", empty_checked,
                       knob("empty_min", 1)));
      for (int kind = 0; kind < EmptyKinds; kind++)
        if (symbols.exists({"gz_empty_", empty_kind_name(kind), "_start"}) && empty_by_kind[kind] == 0)
          fail($sformatf("no return on an empty stack checked after a restart of kind %s", empty_kind_name(kind)));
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
