// =============================================================================
// tb_gz_uopc.sv: micro-op cache and merge stage testbench
// =============================================================================

module tb_gz_uopc;

  import gz_pkg::*;
  import gz_uopc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam logic [63:0] Base = 64'h8000_0000;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned Entries = GzCfg.FtqEntries;
  localparam int unsigned Watchdog = 3000;
  localparam int unsigned DecodeDelay = 3;

  string       test;
  int unsigned blocks_wanted;
  int unsigned ready_pct;
  int unsigned fetch_ready_pct;
  int unsigned flush_permille;
  int unsigned kill_permille;
  int unsigned inval_permille;
  int unsigned remap_permille;
  int unsigned clear_permille;
  int unsigned stale_pct;
  int unsigned ghost_pct;
  int unsigned ghost_decode_min;
  int unsigned stop_pct;
  int unsigned fill_pct;
  int unsigned late_pct;
  int unsigned reset_count;
  bit          hot_loop;
  bit          trace;
  bit          decode_only;
  bit          write_check;
  bit          fast_commit;
  bit          page_cross;
  bit          cross_lines;
  int unsigned cross_hits;
  bit          draining;
  int unsigned commit_delay;
  string       hazard;
  int unsigned hazard_gap;
  int unsigned snoop_permille;
  int unsigned drop_permille;
  string       required;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic           clk;
  logic           rst_ni;
  logic           flush;
  gz_kill_t       kill;
  gz_ftq_idx_t    ftq_head;
  // lap of the head, as the units track it from the head's wraps
  gz_ftq_idx_t    head_last;
  logic           head_lap;
  gz_restart_t    restart;
  gz_inval_t      inval;
  gz_policy_t     policy;
  gz_flush_req_t  flush_req;
  gz_fetch_req_t  fetch_req;
  logic           fetch_ready;
  logic           uopc_ready;
  gz_fetch_info_t fetch_info;
  logic           icache_inval_valid;
  logic           icache_inval_all;
  logic [5:0]     icache_inval_set;
  logic [2:0]     icache_inval_way;
  logic           check_hit;
  logic [2:0]     check_way;
  logic           check_next_hit;
  logic [2:0]     check_next_way;
  logic           snoop;
  gz_dec_out_t    dec_out;
  logic           dec_ready;
  gz_dec_out_t    build;
  gz_uopc_order_t order;
  logic           order_ready;
  gz_uopc_pkt_t   pkt;
  logic           pkt_ready;
  gz_rewind_t     rewind;
  gz_dec_corr_t   corr;
  gz_bundle_t     bundle;
  logic           bundle_ready;

  gz_uopc u_uopc (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .kill_i              (kill),
      .ftq_head_i          (ftq_head),
      .restart_i           (restart),
      .inval_i             (inval),
      .policy_i            (policy),
      .flush_req_i         (flush_req),
      .fetch_req_i         (fetch_req),
      .fetch_req_ready_i   (fetch_ready && uopc_ready),
      .ready_o             (uopc_ready),
      .fetch_info_i        (fetch_info),
      .icache_inval_valid_i(icache_inval_valid),
      .icache_inval_all_i  (icache_inval_all),
      .icache_inval_set_i  (icache_inval_set),
      .icache_inval_way_i  (icache_inval_way),
      .check_line_o        (),
      .check_next_line_o   (),
      .check_hit_i         (check_hit),
      .check_way_i         (check_way),
      .check_next_hit_i    (check_next_hit),
      .check_next_way_i    (check_next_way),
      .snoop_valid_i       (snoop),
      .build_i             (build),
      .order_o             (order),
      .order_ready_i       (order_ready),
      .pkt_o               (pkt),
      .pkt_ready_i         (pkt_ready),
      .rewind_o            (rewind),
      .corr_o              (corr)
  );

  gz_merge u_merge (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .kill_i            (kill),
      .ftq_head_i        (ftq_head),
      .ftq_head_lap_i    (head_lap),
      .cut_i             ('0),
      .order_i           (order),
      .order_ready_o     (order_ready),
      .dec_bundle_i      (dec_out),
      .dec_bundle_ready_o(dec_ready),
      .pkt_i             (pkt),
      .pkt_ready_o       (pkt_ready),
      .build_o           (build),
      .bundle_o          (bundle),
      .bundle_ready_i    (bundle_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Program
  // ===========================================================================

  // One page of code. Each instruction start holds the micro-op that decode
  // would give, and branches have a fixed target and a loop count.
  gz_uop_t     prog      [logic [63:0]];
  logic [63:0] target    [logic [63:0]];
  int unsigned loop_len  [logic [63:0]];
  int unsigned loop_left [logic [63:0]];
  int unsigned errors;
  int unsigned cycle;

  function automatic logic [63:0] sext12(input logic [11:0] value);
    return {{52{value[11]}}, value};
  endfunction

  function automatic gz_reg_t any_reg();
    gz_reg_t value;
    value.valid = 1'b1;
    value.fp    = 1'b0;
    value.idx   = 5'($urandom_range(1, 31));
    return value;
  endfunction

  function automatic gz_uop_t make_uop(input logic [63:0] pc, input bit branch);
    gz_uop_t     uop;
    int unsigned kind;
    bit          rvc;
    uop = '0;
    uop.pc = pc;
    uop.pos.offset = pc[5:1];
    kind = $urandom_range(0, 99);
    rvc = !hot_loop && $urandom_range(0, 99) < 35;
    // fused pairs stay inside one 64-byte line
    if (!hot_loop && !branch && kind < 4 && pc[5:0] <= 6'd56) begin
      uop.instr = {$urandom(), 2'b11};
      uop.instr[6:0] = 7'b0110111;
      uop.fused = 1'b1;
      uop.len = $urandom_range(0, 1) ? 4'd8 : 4'd6;
      uop.op = OpLuiAddi;
      uop.rd = any_reg();
      uop.rs1 = uop.rd;
      uop.imm = {{32{uop.instr[31]}}, uop.instr[31:12], 12'b0} + sext12(12'($urandom()));
      return uop;
    end
    if (rvc && pc[11:0] != 12'hFFE) begin
      uop.instr = {16'b0, 14'($urandom()), 2'($urandom_range(0, 2))};
      uop.rvc   = 1'b1;
      uop.len   = 4'd2;
    end else begin
      uop.instr = {30'($urandom()), 2'b11};
      uop.len   = 4'd4;
    end
    // The last instruction of the page is compressed unless it is to cross
    // into the next page.
    if (pc[11:0] == 12'hFFE && !page_cross) begin
      uop.instr = {16'b0, 14'($urandom()), 2'b01};
      uop.rvc   = 1'b1;
      uop.len   = 4'd2;
    end
    if (branch) begin
      uop.op  = OpBeq;
      uop.rs1 = any_reg();
      uop.rs2 = any_reg();
      uop.imm = sext12(12'($urandom()));
    end else if (kind < 7 && !(page_cross && pc[11:6] == 6'h3F)) begin
      uop.op  = OpAddi;
      uop.rd  = any_reg();
      uop.rs1 = any_reg();
      // does not fit the compact form, so its lines are never built
      uop.imm = {$urandom(), $urandom()} | 64'h0100_0000_0000_0000;
    end else if (kind < 15 && !uop.rvc) begin
      uop.op  = OpLui;
      uop.rd  = any_reg();
      uop.imm = {{32{uop.instr[31]}}, uop.instr[31:12], 12'b0};
    end else if (kind < 40) begin
      uop.op  = OpLd;
      uop.rd  = any_reg();
      uop.rs1 = any_reg();
      uop.imm = sext12(12'($urandom()));
    end else if (kind < 55) begin
      uop.op  = OpSd;
      uop.rs1 = any_reg();
      uop.rs2 = any_reg();
      uop.imm = sext12(12'($urandom()));
    end else if (kind < 70) begin
      uop.op  = OpAdd;
      uop.rd  = any_reg();
      uop.rs1 = any_reg();
      uop.rs2 = any_reg();
      // a third source, as a fused multiply-add carries it
      if (!uop.rvc && kind >= 65) begin
        uop.op      = OpFmaddD;
        uop.rs3     = '{valid: 1'b1, fp: 1'b1, idx: uop.instr[31:27]};
        uop.rd.fp   = 1'b1;
        uop.rs1.fp  = 1'b1;
        uop.rs2.fp  = 1'b1;
      end
    end else begin
      logic [20:0] low;
      low     = 21'($urandom());
      uop.op  = OpAddi;
      uop.rd  = any_reg();
      uop.rs1 = any_reg();
      uop.imm = {{43{low[20]}}, low};
    end
    if (hot_loop && uop.op == OpAddi && uop.imm[63:32] != {32{uop.imm[31]}}) begin
      uop.imm = sext12(12'($urandom()));
    end
    return uop;
  endfunction

  logic [63:0] starts[$];

  task automatic make_program();
    logic [63:0] pc;
    prog.delete();
    target.delete();
    starts.delete();
    pc = Base;
    while (pc < Base + PageBytes) begin
      bit branch;
      branch = hot_loop ? (pc == Base + 64'h9C) : ($urandom_range(0, 99) < 12);
      if (pc == Base + PageBytes - 2) branch = 1'b1;
      if (page_cross && pc == Base) branch = 1'b1;
      prog[pc] = make_uop(pc, branch);
      // The page ends with an instruction at its last halfword, so no path
      // falls through past the page into code that the program does not hold.
      while (!hot_loop && pc < Base + PageBytes - 2 &&
             pc + 64'(prog[pc].len) > Base + PageBytes - 2) begin
        prog[pc] = make_uop(pc, branch);
      end
      // With cross_lines every line but the last ends with an instruction
      // that crosses into the next, so the path often enters a line behind
      // one.
      if (cross_lines && !hot_loop && pc < Base + PageBytes - 64 && pc[5:2] == 4'hF) begin
        while (prog[pc].len != (pc[1] ? 4'd4 : 4'd2)) prog[pc] = make_uop(pc, branch);
      end
      starts.push_back(pc);
      pc += 64'(prog[pc].len);
    end
    foreach (prog[start]) begin
      if (prog[start].op == OpBeq) begin
        logic [63:0] goal;
        bit          backward;
        backward = hot_loop || start == Base + PageBytes - 2 || $urandom_range(0, 99) < 70;
        goal = start;
        for (int tries = 0; tries < 50 && goal == start; tries++) begin
          logic [63:0] pick;
          pick = starts[$urandom_range(0, starts.size() - 1)];
          if (backward ? (pick < start && start - pick < 320) : (pick > start && pick - start < 400)) begin
            goal = pick;
          end
        end
        if (hot_loop) goal = Base;
        if (goal == start) goal = Base;
        // With page_cross the first instruction jumps near the end of the
        // page, so the path reaches the crossing instruction often.
        if (page_cross && start == Base) begin
          foreach (starts[k]) begin
            if (goal == Base && starts[k] >= Base + PageBytes - 256) goal = starts[k];
          end
          backward = 1'b0;
        end
        target[start]    = goal;
        loop_len[start]  = backward ? $urandom_range(2, 9) : 0;
        loop_left[start] = loop_len[start];
      end
    end
  endtask

  function automatic bit decide_taken(input logic [63:0] pc);
    if (hot_loop) return 1'b1;
    if (pc == Base + PageBytes - 2) return 1'b1;
    if (page_cross && pc == Base) return 1'b1;
    if (loop_len[pc] == 0) return $urandom_range(0, 99) < 30;
    if (loop_left[pc] == 0) begin
      loop_left[pc] = loop_len[pc];
      return 1'b0;
    end
    loop_left[pc]--;
    return 1'b1;
  endfunction

  // ===========================================================================
  // I-cache model
  // ===========================================================================

  // The way each 64-byte line sits in, and when the I-cache last dropped it.
  logic [2:0]  line_way       [logic [63:0]];
  int unsigned line_inval_at  [logic [66:0]];
  int unsigned all_inval_at;
  int unsigned line_remap_at  [logic [63:0]];

  function automatic logic [2:0] way_of(input logic [63:0] pc);
    logic [63:0] line;
    line = {pc[63:6], 6'b0};
    if (!line_way.exists(line)) line_way[line] = 3'($urandom());
    return line_way[line];
  endfunction

  // A line read from the deferred fill buffer is in the I-cache only from
  // its install. A drop of the line before it cancels the install, and the
  // next fetch of the line requests it again.
  localparam int unsigned NoInstall = 32'hFFFF_FFFF;

  int unsigned fill_install_at[logic [63:0]];

  // A remap gives the line a new physical page, whose number carries the
  // generation above the bits of the virtual page.
  logic [13:0] line_gen[logic [63:0]];
  bit          line_fetched[logic [63:0]];

  function automatic logic [43:0] ppn_of(input logic [63:0] pc);
    logic [63:0] line;
    line = {pc[63:6], 6'b0};
    if (!line_gen.exists(line)) line_gen[line] = '0;
    return {line_gen[line], pc[41:12]};
  endfunction

  function automatic void schedule_install(input logic [63:0] pc);
    logic [63:0] line;
    line = {pc[63:6], 6'b0};
    fill_install_at[line] = ($urandom_range(0, 99) < 10) ? NoInstall :
        cycle + 32'($urandom_range(5, 60));
  endfunction

  function automatic bit line_present(input logic [63:0] pc);
    logic [63:0] line;
    line = {pc[63:6], 6'b0};
    return !fill_install_at.exists(line) || fill_install_at[line] <= cycle;
  endfunction

  // the tag check of the build buffer head, against the model
  // A physical line of an older generation has left the I-cache.
  function automatic bit pline_present(input gz_pline_t pline, output logic [2:0] way);
    logic [63:0] line;
    way  = '0;
    line = {22'b0, pline[35:6], pline[5:0], 6'b0};
    if ($isunknown(pline) || !line_way.exists(line) || !line_gen.exists(line) ||
        line_gen[line] != pline[49:36]) begin
      return 1'b0;
    end
    way = line_way[line];
    return line_present(line);
  endfunction

  task automatic drive_check();
    check_hit      = pline_present(u_uopc.check_line_o, check_way);
    check_next_hit = pline_present(u_uopc.check_next_line_o, check_next_way);
  endtask

  // ===========================================================================
  // FTQ and path model
  // ===========================================================================

  typedef struct {
    bit          valid;
    int unsigned serial;
    logic [63:0] start;
    logic [4:0]  end_off;
    bit          taken;
    logic [63:0] next;
    bit          mode;
    bit          stale;
    bit          stop;
    bit          ghost;
    bit          corrected;
    gz_cfi_len_e len;
    bit          fetched;
    int unsigned made_at;
    int unsigned done_at;
    gz_uop_t     uops[$];
    int unsigned delivered;
    int unsigned fetched_at;
    logic [2:0]  way;
    logic [2:0]  next_way;
    bit          fill;
    int          cut_off;
    int unsigned taken_at;
  } entry_t;

  // what the build may still write for a committed block
  typedef struct {
    bit          valid;
    int unsigned made_at;
    int unsigned fetched_at;
    logic [2:0]  way;
    logic [2:0]  next_way;
    bit          fill;
    int          cut_off;
    int unsigned taken_at;
  } done_t;

  entry_t      ftq       [Entries];
  done_t       retired   [Entries];
  bit          retired_pc[Entries][logic [63:0]];
  // Committed blocks by serial number, for a line that waited in the build
  // buffer while its FTQ index was used again. The serial of each buffer
  // slot is taken at its push and that of the write stage at its load.
  int unsigned serial_next;
  done_t       done_by_serial   [int unsigned];
  bit          pc_by_serial     [int unsigned][logic [63:0]];
  int unsigned slot_serial      [16];
  int unsigned write_serial;
  int unsigned head;
  int unsigned tail;
  int unsigned fetch_ptr;
  int unsigned count;
  logic [63:0] path_pc;
  bit          mode;
  int unsigned blocks_done;
  int unsigned uops_done;
  int unsigned last_progress;
  int unsigned hits;
  int unsigned writes;
  int unsigned fill_writes;
  int unsigned corrections;
  int unsigned stop_corrections;
  int unsigned stop_short_corrections;
  int unsigned ghosts_cached;
  int unsigned ghost_corrections;
  int unsigned kill_takes;

  // write and kill checks
  localparam int unsigned WriteWait = 4;
  int unsigned lookup_cycles;
  int unsigned pushed_lines;
  int unsigned taken_lines;
  int unsigned dropped_lines;
  int unsigned refused_lines;
  int unsigned squashed_lines;
  int unsigned expired_lines;
  int unsigned writes_beside;
  int unsigned head_wait;
  int unsigned copy_checks;
  int unsigned copy_commits;
  bit          kill_pending[Entries];
  bit          hit_seen    [Entries];
  bit          kill_seen   [Entries];

  function automatic int unsigned next_idx(input int unsigned idx);
    return (idx + 1) % Entries;
  endfunction

  function automatic int unsigned age(input int unsigned idx);
    return (idx + Entries - head) % Entries;
  endfunction

  // the kill driven in this cycle covers the block
  function automatic bit killed_now(input int unsigned idx);
    int unsigned from_head;
    int unsigned kill_from_head;
    if (!kill.valid || (kill.all && idx == kill.ftq_idx)) return 1'b0;
    from_head      = (idx + Entries - ftq_head) % Entries;
    kill_from_head = (kill.ftq_idx + Entries - ftq_head) % Entries;
    return from_head >= kill_from_head;
  endfunction

  // A block may also end where a BTB entry learnt from other code ends it.
  // With ghost_pct a block behind an instruction that crosses into its line
  // may be predicted to end at offset 0, inside that instruction (a ghost
  // block, which holds no micro-op). With stop_pct a block may stop at a
  // branch predicted not taken, with the right length, with the other length
  // or at an instruction that is no branch; the next block starts where that
  // prediction falls through.
  // A ghost entry stays in the BTB, so a line chosen once is a ghost on
  // every pass.
  bit ghost_at[logic [63:0]];

  function automatic bit crossed_into(input logic [63:0] start);
    int unsigned prev;
    gz_uop_t     last;
    prev = (tail + Entries - 1) % Entries;
    if (count == 0 || !ftq[prev].valid || ftq[prev].uops.size() == 0) return 1'b0;
    last = ftq[prev].uops[$];
    return start[5:0] == 6'd0 && last.pc < start && last.pc + 64'(last.len) == start + 64'd2;
  endfunction

  // Builds the block that starts at start. A stale block predicts a taken
  // branch at an instruction that is not a branch, as a stale BTB entry would.
  function automatic entry_t make_block(input logic [63:0] start);
    entry_t      block;
    logic [63:0] line;
    logic [63:0] pc;
`ifdef VERILATOR
    // The queue member takes no default here, so it is named.
    block = '{uops: block.uops, default: '0};
`else
    block = '{default: '0};
`endif
    block.valid   = 1'b1;
    block.start   = start;
    block.end_off = 5'd31;
    block.cut_off = -1;
    line = {start[63:6], 6'b0};
    block.next = line + 64;
    block.len = CfiLen2;
    if (ghost_pct != 0 && !hot_loop && crossed_into(start) && !ghost_at.exists(start)) begin
      ghost_at[start] = $urandom_range(0, 99) < ghost_pct;
    end
    if (ghost_pct != 0 && !hot_loop && crossed_into(start) && ghost_at[start]) begin
      block.ghost   = 1'b1;
      block.end_off = '0;
      block.taken   = $urandom_range(0, 3) != 0;
      block.stop    = !block.taken;
      block.len     = ($urandom_range(0, 1) == 0) ? CfiLen2 : CfiLen4;
      block.next    = block.taken ? Base + 64'($urandom_range(0, 63) * 64) :
          start + ((block.len == CfiLen4) ? 64'd4 : 64'd2);
      return block;
    end
    pc = start;
    while (!prog.exists(pc) && pc < line + 64) pc += 2;
    while (pc < line + 64) begin
      gz_uop_t uop;
      uop = prog[pc];
      if (stop_pct != 0 && !hot_loop && !uop.fused && pc[5:1] != 5'd31 &&
          $urandom_range(0, 999) < stop_pct * ((uop.op == OpBeq) ? 10 : 2)) begin
        int unsigned own;
        own = (uop.len == 4'd2) ? 2 : 4;
        block.stop    = 1'b1;
        block.end_off = pc[5:1];
        block.len     = (own == 2) ? CfiLen2 : CfiLen4;
        if (uop.op != OpBeq || $urandom_range(0, 1) == 0) begin
          block.stale = 1'b1;
          if (uop.op == OpBeq || $urandom_range(0, 1) == 0) block.len = (own == 2) ? CfiLen4 : CfiLen2;
        end
        block.next = pc + ((block.len == CfiLen4) ? 64'd4 : 64'd2);
        block.uops.push_back(uop);
        return block;
      end
      if (!hot_loop && uop.op != OpBeq && !uop.fused && $urandom_range(0, 999) < stale_pct * 10 / 4) begin
        block.stale   = 1'b1;
        block.taken   = 1'b1;
        block.end_off = pc[5:1];
        block.next    = Base + 64'($urandom_range(0, 63) * 64);
        block.uops.push_back(uop);
        return block;
      end
      if (uop.op == OpBeq && decide_taken(pc)) begin
        uop.pred_taken  = 1'b1;
        uop.pred_target = target[pc];
        block.taken     = 1'b1;
        block.end_off   = pc[5:1];
        block.next      = target[pc];
        block.uops.push_back(uop);
        return block;
      end
      block.uops.push_back(uop);
      pc += 64'(uop.len);
    end
    return block;
  endfunction

  function automatic logic [63:0] after_block(input entry_t block);
    gz_uop_t last;
    last = block.uops[$];
    if (block.stale) return last.pc + 64'(last.len);
    return block.next;
  endfunction

  // ===========================================================================
  // Snoops and code changes
  // ===========================================================================

  // After a snoop or a drop of every I-cache line, the code of the named line
  // changes, as a snooped line may be refilled with new data. A block taken
  // in that cycle or earlier may hold the old code, so none of its lines may
  // be written after the change, and a block taken in that very cycle builds
  // no line at all.
  int unsigned code_at      [logic [63:0]];
  bit          hazard_serial[int unsigned];
  bit          change_pending;
  bit          change_snoop;
  logic [63:0] change_line;
  bit          report_pending;
  logic [5:0]  report_set;
  logic [2:0]  report_way;
  int unsigned last_hazard;
  int unsigned hazards;
  int unsigned covers       [string];

  function automatic void cover_hit(input string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
  endfunction

  task automatic change_code(input logic [63:0] line, input bit snooped);
    foreach (prog[pc]) begin
      if (pc[63:6] == line[63:6] && prog[pc].op != OpBeq && !prog[pc].fused &&
          prog[pc].op != OpLui) begin
        logic [24:0] flip;
        flip = 25'($urandom());
        if (prog[pc].rvc) flip[24:9] = '0;
        if (flip == '0) flip = 25'd1;
        prog[pc].instr[31:7] ^= flip;
        if (prog[pc].rd.valid) prog[pc].rd.idx = 5'($urandom_range(1, 31));
      end
    end
    code_at[line] = cycle + 1;

    // the block not yet taken fetches the new code
    for (int unsigned idx = fetch_ptr; idx != tail; idx = next_idx(idx)) begin
      foreach (ftq[idx].uops[i]) begin
        logic [63:0] pc;
        pc = ftq[idx].uops[i].pc;
        if (pc[63:6] == line[63:6]) begin
          ftq[idx].uops[i].instr = prog[pc].instr;
          ftq[idx].uops[i].rd    = prog[pc].rd;
        end
      end
    end

    // The I-cache reports the way of a snooped line one cycle later, and the
    // new code comes back through the fill buffer.
    if (snooped && line_present(line)) begin
      report_pending = 1'b1;
      report_set     = line[11:6];
      report_way     = way_of(line);
      line_inval_at[{line, report_way}] = cycle + 2;
    end
    void'(way_of(line));
    line_way[line] = line_way[line] + 3'd1;
    fill_install_at[line] = cycle + 32'($urandom_range(5, 20));
  endtask

  // Snoops and drops are driven late in the cycle, once it is known whether
  // a block is taken. Neither feeds back into a handshake.
  task automatic drive_late();
    bit          taking;
    bit          fire;
    bit          drop;
    logic [63:0] line;
    taking = fetch_req.valid && fetch_ready && uopc_ready;
    fire   = 1'b0;
    drop   = 1'b0;
    line   = {fetch_req.start_pc[63:6], 6'b0};
    if (hazard != "") begin
      fire = taking && !fetch_req.uopc_mode && !ftq[fetch_ptr].ghost && !icache_inval_valid &&
          cycle >= last_hazard + hazard_gap;
      drop = hazard == "drop";
    end else if (!icache_inval_valid) begin
      int unsigned draw;
      draw = $urandom_range(0, 999);
      fire = draw < snoop_permille + drop_permille;
      drop = draw >= snoop_permille;
      if (fire && !(taking && $urandom_range(0, 1) == 0)) begin
        line = Base + 64'($urandom_range(0, 63) * 64);
      end
    end
    if (!fire || !rst_ni) return;

    hazards++;
    last_hazard = cycle;
    if (drop) begin
      icache_inval_valid = 1'b1;
      icache_inval_all   = 1'b1;
      icache_inval_set   = line[11:6];
      icache_inval_way   = way_of(line);
      all_inval_at       = cycle + 1;
    end else begin
      snoop = 1'b1;
    end
    change_pending = 1'b1;
    change_snoop   = !drop;
    change_line    = line;
    if (taking && {fetch_req.start_pc[63:6], 6'b0} == line) begin
      hazard_serial[ftq[fetch_ptr].serial] = 1'b1;
      if (!fetch_req.uopc_mode) cover_hit(drop ? "uopc_drop_same_cycle" : "uopc_snoop_same_cycle");
    end
  endtask

  // ===========================================================================
  // Fetch and decode models
  // ===========================================================================

  typedef struct {
    int unsigned idx;
    int unsigned due;
  } info_t;

  typedef struct {
    gz_uop_t     uop;
    bit          last;
    int unsigned due;
  } dec_t;

  info_t       info_q[$];
  dec_t        dec_q [$];
  int unsigned info_hold;
  gz_dec_out_t dec_reg;

  task automatic drop_younger(input int unsigned idx, input bit keep_idx);
    info_t infos[$];
    dec_t  decs [$];
    foreach (info_q[i]) begin
      if (age(info_q[i].idx) < age(idx) || (keep_idx && info_q[i].idx == idx)) infos.push_back(info_q[i]);
    end
    foreach (dec_q[i]) begin
      int unsigned owner;
      owner = dec_q[i].uop.pos.ftq_idx;
      if (age(owner) < age(idx) || (keep_idx && owner == idx)) decs.push_back(dec_q[i]);
    end
    info_q = infos;
    dec_q  = decs;
  endtask

  // Only a back-end redirect may drop blocks that delivered micro-ops.
  task automatic cut_ftq(input int unsigned first_gone, input bit redirect = 1'b0);
    int unsigned idx;
    idx = first_gone;
    while (idx != tail) begin
      if (ftq[idx].delivered != 0 && !redirect) begin
        $display("ERROR cycle %0d: block %0d is dropped after %0d micro-ops were delivered", cycle,
                 idx, ftq[idx].delivered);
        errors++;
      end
      ftq[idx].valid = 1'b0;
      if (!redirect) kill_pending[idx] = 1'b1;
      count--;
      idx = next_idx(idx);
    end
    tail      = first_gone;
    fetch_ptr = first_gone;
  endtask

  // ===========================================================================
  // Shadow of the cache valid bits
  // ===========================================================================

  typedef struct {
    bit          valid;
    logic [63:0] addr;
    logic [2:0]  way;
    bit          crosses;
    logic [2:0]  next_way;
  } shadow_t;

  shadow_t shadow[2][32][8];

  task automatic shadow_clear();
    foreach (shadow[bank, set, way]) shadow[bank][set][way].valid = 1'b0;
  endtask

  task automatic shadow_inval(input logic [5:0] set6, input logic [2:0] way6, input bit all);
    foreach (shadow[bank, set, way]) begin
      logic [5:0] own;
      own = shadow[bank][set][way].addr[11:6];
      if (all || (own == set6 && shadow[bank][set][way].way == way6) ||
          (shadow[bank][set][way].crosses && own + 6'd1 == set6 &&
           shadow[bank][set][way].next_way == way6)) begin
        shadow[bank][set][way].valid = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  gz_rewind_t   rewind_q;
  gz_dec_corr_t corr_q;
  int unsigned  legacy_corr_idx;
  bit           legacy_corr;
  logic [63:0]  legacy_corr_next;
  int unsigned  resets_left;
  int unsigned  first_uop_cycle;
  int unsigned  last_uop_cycle;
  int unsigned  measured_uops;

  task automatic reset_models();
    foreach (ftq[i]) ftq[i].valid = 1'b0;
    foreach (retired[i]) retired[i].valid = 1'b0;
    foreach (retired_pc[i]) retired_pc[i].delete();
    done_by_serial.delete();
    pc_by_serial.delete();
    head      = 0;
    tail      = 0;
    fetch_ptr = 0;
    count     = 0;
    mode      = 1'b0;
    info_q.delete();
    dec_q.delete();
    fill_install_at.delete();
    line_gen.delete();
    line_fetched.delete();
    dec_reg     = '0;
    rewind_q    = '0;
    corr_q      = '0;
    legacy_corr = 1'b0;
    head_wait   = 0;
    foreach (kill_seen[idx]) begin
      kill_seen[idx]    = 1'b0;
      kill_pending[idx] = 1'b0;
      hit_seen[idx]     = 1'b0;
    end
    shadow_clear();
  endtask

  // Compares a delivered micro-op with the next one of its block.
  task automatic check_uop(input gz_uop_t seen);
    int unsigned idx;
    gz_uop_t     want;
    bit          found;
    found = 1'b0;
    idx   = head;
    for (int unsigned step = 0; step < count && !found; step++) begin
      if (ftq[idx].valid && ftq[idx].delivered < ftq[idx].uops.size()) found = 1'b1;
      else idx = next_idx(idx);
    end
    if (!found) begin
      $display("ERROR cycle %0d: micro-op at %h delivered with no block waiting", cycle, seen.pc);
      errors++;
      return;
    end
    want             = ftq[idx].uops[ftq[idx].delivered];
    want.pos.ftq_idx = gz_ftq_idx_t'(idx);
    if (seen.pos != want.pos || seen.pc != want.pc || seen.instr != want.instr ||
        seen.rvc != want.rvc || seen.fused != want.fused || seen.len != want.len ||
        seen.op != want.op || seen.rd != want.rd || seen.rs1 != want.rs1 ||
        seen.rs2 != want.rs2 || seen.rs3 != want.rs3 || seen.imm != want.imm ||
        seen.rm != want.rm || seen.aq != want.aq || seen.rl != want.rl ||
        seen.pred_taken != want.pred_taken || seen.pred_target != want.pred_target ||
        seen.taint != want.taint || seen.exc_valid) begin
      $display("ERROR cycle %0d: block %0d micro-op %0d differs", cycle, idx, ftq[idx].delivered);
      $display("  expected: pc=%h pos=%0d/%0d instr=%h op=%s len=%0d imm=%h pred=%0d/%h", want.pc,
               want.pos.ftq_idx, want.pos.offset, want.instr, want.op.name(), want.len, want.imm,
               want.pred_taken, want.pred_target);
      $display("  seen:     pc=%h pos=%0d/%0d instr=%h op=%s len=%0d imm=%h pred=%0d/%h", seen.pc,
               seen.pos.ftq_idx, seen.pos.offset, seen.instr, seen.op.name(), seen.len, seen.imm,
               seen.pred_taken, seen.pred_target);
      errors++;
    end
    ftq[idx].delivered++;
    if (ftq[idx].delivered == ftq[idx].uops.size()) begin
      ftq[idx].done_at = cycle + (fast_commit ? 1 : commit_delay + $urandom_range(1, 8));
    end
    uops_done++;
    last_progress = cycle;
    if (first_uop_cycle == 0 && blocks_done >= blocks_wanted / 2) first_uop_cycle = cycle;
    if (first_uop_cycle != 0) begin
      measured_uops++;
      last_uop_cycle = cycle;
    end
  endtask

  // Checks a line written into the cache against the program and the
  // history of its block.
  task automatic check_write();
    gz_uopc_line_t line;
    logic [63:0]   addr;
    logic [63:0]   pc;
    done_t         block;
    shadow_t       entry;
    bit            stale;
    line = u_uopc.wr_line_q;
    addr = u_uopc.uopc_write_addr;
    block = done_by_serial.exists(write_serial) ? done_by_serial[write_serial] : '{default: 0};
    writes++;
    // The index may be in use again, so the line must start at an
    // instruction of the block that last committed under it.
    if (!block.valid || !pc_by_serial[write_serial].exists(addr)) begin
      $display("ERROR cycle %0d: line %h written for block %0d before it committed", cycle, addr,
               line.ftq_idx);
      errors++;
      return;
    end
    if (code_at.exists({addr[63:6], 6'b0}) && code_at[{addr[63:6], 6'b0}] > block.taken_at) begin
      $display("ERROR cycle %0d: line %h written from old code, its block taken in cycle %0d and the code changed in cycle %0d",
               cycle, addr, block.taken_at, code_at[{addr[63:6], 6'b0}] - 1);
      errors++;
    end
    // A line read from the fill buffer takes its way from the tag check, so
    // it must be in the I-cache and in that way at its write.
    if (block.fill && line.ppn == ppn_of(addr) &&
        (!line_present(addr) || line.tag.way != way_of(addr))) begin
      $display("ERROR cycle %0d: line %h from the fill buffer written with way %0d, I-cache %s way %0d",
               cycle, addr, line.tag.way, line_present(addr) ? "has it in" : "has not installed it,",
               way_of(addr));
      errors++;
    end
    if (block.fill) fill_writes++;
    if (block.cut_off >= 0 && int'(line.last_off) > block.cut_off) begin
      $display("ERROR cycle %0d: line %h holds micro-ops behind the cut at %0d", cycle, addr,
               block.cut_off);
      errors++;
    end
    if ((!block.fill && line_inval_at.exists({addr[63:6], 6'b0, block.way}) &&
         line_inval_at[{addr[63:6], 6'b0, block.way}] > block.fetched_at) ||
        all_inval_at > block.fetched_at) begin
      $display("ERROR cycle %0d: line %h written after the I-cache dropped its line", cycle, addr);
      errors++;
    end
    if (line.tag.count == 0 || line.tag.count > 8) begin
      $display("ERROR cycle %0d: line %h holds %0d micro-ops", cycle, addr, line.tag.count);
      errors++;
    end
    // A line built from code that was remapped since is stale but harmless,
    // because its recorded way no longer matches.
    stale = line_remap_at.exists({addr[63:6], 6'b0}) &&
        line_remap_at[{addr[63:6], 6'b0}] > block.made_at;
    pc = addr;
    entry.crosses = 1'b0;
    for (int unsigned lane = 0; lane < line.tag.count; lane++) begin
      gz_cuop_t cuop;
      cuop = line.data[lane];
      if (!prog.exists(pc) || pc[63:5] != addr[63:5] || cuop.offset != pc[5:1] ||
          (!stale && (cuop.instr != prog[pc].instr || cuop.op != prog[pc].op ||
                      cuop.rd != prog[pc].rd || cuop.rs1 != prog[pc].rs1 ||
                      cuop.rs2 != prog[pc].rs2))) begin
        $display("ERROR cycle %0d: line %h micro-op %0d does not match the program at %h", cycle,
                 addr, lane, pc);
        errors++;
        break;
      end
      entry.crosses = int'(pc[5:0]) + int'(prog[pc].len) > 64;
      pc += 64'(prog[pc].len);
    end
    entry.valid    = 1'b1;
    entry.addr     = addr;
    entry.way      = line.tag.way;
    entry.next_way = block.next_way;
    shadow[u_uopc.uopc_write_bank][u_uopc.uopc_write_set][u_uopc.uopc_write_way] = entry;
  endtask

  task automatic check_valid_bits();
    for (int bank = 0; bank < 2; bank++) begin
      for (int set = 0; set < 32; set++) begin
        for (int way = 0; way < 8; way++) begin
          if (u_uopc.valid_q[bank][set][way] !== shadow[bank][set][way].valid) begin
            $display("ERROR cycle %0d: line valid %0d expected %0d at bank %0d set %0d way %0d",
                     cycle, u_uopc.valid_q[bank][set][way], shadow[bank][set][way].valid, bank, set,
                     way);
            errors++;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks_wanted)) blocks_wanted = 3000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("fetch_ready_pct=%d", fetch_ready_pct)) fetch_ready_pct = 90;
    if (!$value$plusargs("flush_permille=%d", flush_permille)) flush_permille = 0;
    if (!$value$plusargs("kill_permille=%d", kill_permille)) kill_permille = 0;
    if (!$value$plusargs("inval_permille=%d", inval_permille)) inval_permille = 0;
    if (!$value$plusargs("remap_permille=%d", remap_permille)) remap_permille = 0;
    if (!$value$plusargs("clear_permille=%d", clear_permille)) clear_permille = 0;
    if (!$value$plusargs("stale_pct=%d", stale_pct)) stale_pct = 0;
    if (!$value$plusargs("ghost_pct=%d", ghost_pct)) ghost_pct = 0;
    if (!$value$plusargs("ghost_decode_min=%d", ghost_decode_min)) ghost_decode_min = 5;
    if (!$value$plusargs("stop_pct=%d", stop_pct)) stop_pct = 0;
    if (!$value$plusargs("fill_pct=%d", fill_pct)) fill_pct = 0;
    if (!$value$plusargs("late_pct=%d", late_pct)) late_pct = 0;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 0;
    hot_loop    = $test$plusargs("hot_loop");
    trace       = $test$plusargs("trace");
    decode_only = $test$plusargs("decode_only");
    write_check = $test$plusargs("write_check");
    fast_commit = $test$plusargs("fast_commit");
    page_cross  = $test$plusargs("page_cross");
    cross_lines = $test$plusargs("cross_lines");
    draining    = 1'b0;
    if (!$value$plusargs("commit_delay=%d", commit_delay)) commit_delay = 0;
    if (!$value$plusargs("hazard=%s", hazard)) hazard = "";
    if (!$value$plusargs("hazard_gap=%d", hazard_gap)) hazard_gap = 50;
    if (!$value$plusargs("snoop_permille=%d", snoop_permille)) snoop_permille = 0;
    if (!$value$plusargs("drop_permille=%d", drop_permille)) drop_permille = 0;
    if (!$value$plusargs("require=%s", required)) required = "";
    void'($urandom(seed));
    $display("tb_gz_uopc: test %s seed %0d", test, seed);

    make_program();
    errors        = 0;
    cycle         = 0;
    blocks_done   = 0;
    uops_done     = 0;
    hits          = 0;
    writes        = 0;
    corrections   = 0;
    kill_takes    = 0;
    resets_left   = reset_count;
    path_pc       = Base;
    first_uop_cycle = 0;
    measured_uops = 0;
    all_inval_at  = 0;
    reset_models();

    rst_ni       = 1'b0;
    flush        = 1'b0;
    kill         = '0;
    restart      = '0;
    inval        = '0;
    policy       = '0;
    flush_req    = '0;
    fetch_req    = '0;
    fetch_ready  = 1'b0;
    fetch_info   = '0;
    dec_out      = '0;
    bundle_ready = 1'b0;
    icache_inval_valid = 1'b0;
    icache_inval_all   = 1'b0;
    icache_inval_set   = '0;
    icache_inval_way   = '0;
    snoop              = 1'b0;
    change_pending     = 1'b0;
    report_pending     = 1'b0;
    last_hazard        = 0;
    hazards            = 0;
    ftq_head     = '0;
    head_last    = '0;
    head_lap     = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_ni = 1'b1;
    last_progress = 0;

    while (blocks_done < blocks_wanted && cycle - last_progress < Watchdog && errors < 10) begin
      drive_cycle();
      if (hazard != "" || snoop_permille != 0 || drop_permille != 0) begin
        #1;
        drive_late();
      end
      @(posedge clk);
      #1;
      cycle++;
    end

    // The blocks in flight commit and the build buffer drains.
    if (write_check) begin
      draining = 1'b1;
      for (int unsigned extra = 0; extra < 500 && (u_uopc.u_build.count_q != 0 ||
                                                   u_uopc.wr_valid_q || count != 0); extra++) begin
        drive_cycle();
        @(posedge clk);
        #1;
        cycle++;
      end
    end

    if (cycle - last_progress >= Watchdog) begin
      $display("ERROR cycle %0d: no micro-op for %0d cycles", cycle, Watchdog);
      $display("  FTQ head %0d fetch %0d tail %0d count %0d, head block %h with %0d of %0d delivered",
               head, fetch_ptr, tail, count, ftq[head].start, ftq[head].delivered,
               ftq[head].uops.size());
      errors++;
    end
    $display("tb_gz_uopc: %0d blocks, %0d micro-ops, %0d cache blocks, %0d line writes, %0d corrections",
             blocks_done, uops_done, hits, writes, corrections);
    $display("tb_gz_uopc: %0d kill cycles with micro-ops taken by the merge stage", kill_takes);
    $display("tb_gz_uopc: %0d lines from the fill buffer written, %0d discarded after the check wait",
             fill_writes, expired_lines);
    if (fill_pct != 0 && (fill_writes == 0 || expired_lines == 0)) begin
      $display("ERROR: no line from the fill buffer was written, or none was discarded unchecked");
      errors++;
    end
    if (hot_loop) begin
      real rate;
      rate = (last_uop_cycle > first_uop_cycle) ?
          real'(measured_uops) / real'(last_uop_cycle - first_uop_cycle + 1) : 0.0;
      $display("FIGURE uopc_hot_loop_uops_per_cycle %0.2f", rate);
      if (rate < 7.2) begin
        $display("ERROR: %0.2f micro-ops a cycle on the hot loop, below 7.2", rate);
        errors++;
      end
    end
    if (test != "reset" && hits == 0) begin
      $display("ERROR: no block was delivered from the micro-op cache");
      errors++;
    end
    if (write_check) begin
      $display("tb_gz_uopc: %0d lines pushed, %0d taken for writing, %0d already valid, %0d squashed, %0d refused",
               pushed_lines, taken_lines, dropped_lines, squashed_lines, refused_lines);
      $display("FIGURE uopc_write_lookup_pct %0d", lookup_cycles * 100 / (cycle == 0 ? 1 : cycle));
      $display("FIGURE uopc_write_beside_lookup %0d", writes_beside);
      if (u_uopc.u_build.count_q != 0 || u_uopc.wr_valid_q) begin
        $display("ERROR: %0d lines left in the build buffer after the drain", u_uopc.u_build.count_q);
        errors++;
      end
      if (pushed_lines != taken_lines + dropped_lines + squashed_lines) begin
        $display("ERROR: %0d lines pushed, but %0d written, %0d found valid and %0d squashed",
                 pushed_lines, taken_lines, dropped_lines, squashed_lines);
        errors++;
      end
      if (refused_lines == 0 || taken_lines == 0) begin
        $display("ERROR: the buffer never refused a line or wrote none");
        errors++;
      end
      if (writes_beside == 0) begin
        $display("ERROR: no line was written in a cycle that took a new block");
        errors++;
      end
    end
    if (fast_commit && copy_checks == 0) begin
      $display("ERROR: no block committed from the cache while decode built it too");
      errors++;
    end
    $display("tb_gz_uopc: %0d blocks committed while decode still held their copy", copy_commits);
    if (fast_commit && copy_commits == 0) begin
      $display("ERROR: no block committed while decode still held its copy");
      errors++;
    end
    if (kill_permille != 0 && kill_takes == 0) begin
      $display("ERROR: the merge stage took no micro-op in a kill cycle");
      errors++;
    end
    if (ghost_pct != 0 || stop_pct != 0) begin
      int unsigned ghost_lines;
      ghost_lines = 0;
      foreach (ghost_at[start]) ghost_lines += ghost_at[start];
      $display("tb_gz_uopc: %0d corrections of a stop at a branch predicted not taken (%0d of a compressed branch called 4 bytes long), %0d ghost blocks in cache mode, %0d corrected by decode, %0d of %0d lines entered behind a crossing instruction are ghosts",
               stop_corrections, stop_short_corrections, ghosts_cached, ghost_corrections,
               ghost_lines, ghost_at.size());
      if (stop_pct != 0 && (stop_corrections < 10 || stop_short_corrections < 3)) begin
        $display("ERROR: too few corrected stops at a branch predicted not taken");
        errors++;
      end
      if (ghost_pct != 0 && (ghosts_cached < 5 || ghost_corrections < ghost_decode_min)) begin
        $display("ERROR: too few ghost blocks looked up in cache mode or corrected by decode");
        errors++;
      end
    end
    if (stale_pct != 0 && corrections == 0) begin
      $display("ERROR: no correction was raised by the micro-op cache");
      errors++;
    end
    if (page_cross) begin
      $display("FIGURE uopc_page_cross_hits %0d", cross_hits);
      if (cross_hits == 0) begin
        $display("ERROR: the instruction that crosses the page never came from the cache");
        errors++;
      end
    end
    if (hazard != "" || snoop_permille != 0 || drop_permille != 0) begin
      $display("tb_gz_uopc: %0d snoops and drops, %0d lines written", hazards, writes);
    end
    foreach (covers[name]) $display("COVER %s %0d", name, covers[name]);
    begin
      int unsigned from;
      from = 0;
      for (int unsigned at = 0; at <= required.len(); at++) begin
        if (at == required.len() || required[at] == ",") begin
          string name;
          name = required.substr(from, at - 1);
          if (at > from && !covers.exists(name)) begin
            $display("ERROR: cover point %s was not hit", name);
            errors++;
          end
          from = at + 1;
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Drives the inputs of one cycle, after the edge, from the state that
  // edge left.
  task automatic drive_cycle();
    flush        = 1'b0;
    kill         = '0;
    restart      = '0;
    inval        = '0;
    flush_req    = '0;
    fetch_info   = '0;
    icache_inval_valid = 1'b0;
    icache_inval_all   = 1'b0;
    snoop        = 1'b0;
    bundle_ready = $urandom_range(0, 99) < ready_pct;
    fetch_ready  = $urandom_range(0, 99) < fetch_ready_pct;
    ftq_head     = gz_ftq_idx_t'(head);
    if (ftq_head < head_last) head_lap = !head_lap;
    head_last = ftq_head;

    // reset in traffic
    if (resets_left != 0 && cycle > 500 && $urandom_range(0, 999) < 2) begin
      resets_left--;
      rst_ni = 1'b0;
      reset_models();
      path_pc = Base + 64'($urandom_range(0, 63) * 64);
      fetch_req = '0;
      dec_out = '0;
      repeat (2) @(posedge clk);
      #1 rst_ni = 1'b1;
      ftq_head  = '0;
      head_last = '0;
      head_lap  = 1'b0;
    end

    // Rewind and correction requests of the last cycle. One whose block a
    // kill has removed since is dropped, as the next-PC unit does.
    if (rewind_q.valid && !ftq[rewind_q.ftq_idx].valid) rewind_q = '0;
    if (corr_q.valid && !ftq[corr_q.pos.ftq_idx].valid) corr_q = '0;
    if (rewind_q.valid) begin
      kill = '{valid: 1'b1, all: 1'b0, ftq_idx: rewind_q.ftq_idx};
      path_pc = ftq[rewind_q.ftq_idx].start;
      drop_younger(rewind_q.ftq_idx, 1'b0);
      cut_ftq(rewind_q.ftq_idx);
      mode = rewind_q.uopc_mode && !decode_only;
    end else if (corr_q.valid) begin
      int unsigned idx;
      idx = corr_q.pos.ftq_idx;
      corrections++;
      if (ftq[idx].stop) stop_corrections++;
      if (ftq[idx].stop && ftq[idx].uops[$].len == 4'd2 && ftq[idx].len == CfiLen4 &&
          ftq[idx].uops[$].op == OpBeq) begin
        stop_short_corrections++;
      end
      if (!ftq[idx].stale || ftq[idx].uops[$].pos.offset != corr_q.pos.offset ||
          corr_q.next_pc != after_block(ftq[idx]) || corr_q.cfi != CfiNone ||
          corr_q.ras_op != RasNone ||
          corr_q.len != ((ftq[idx].uops[$].len == 2) ? CfiLen2 :
                         (ftq[idx].uops[$].len == 8) ? CfiLen8 :
                         (ftq[idx].uops[$].len == 6) ? CfiLen6 : CfiLen4)) begin
        $display("ERROR cycle %0d: unexpected correction of block %0d at %0d to %h", cycle, idx,
                 corr_q.pos.offset, corr_q.next_pc);
        errors++;
      end
      kill = '{valid: 1'b1, all: 1'b1, ftq_idx: corr_q.pos.ftq_idx};
      ftq[idx].corrected = 1'b1;
      drop_younger(idx, 1'b1);
      cut_ftq(next_idx(idx));
      path_pc = after_block(ftq[idx]);
    end else if (legacy_corr) begin
      if (!ftq[legacy_corr_idx].valid) begin
        $display("ERROR cycle %0d: correction of block %0d, which has committed", cycle,
                 legacy_corr_idx);
        errors++;
      end
      kill = '{valid: 1'b1, all: 1'b1, ftq_idx: gz_ftq_idx_t'(legacy_corr_idx)};
      ftq[legacy_corr_idx].corrected = 1'b1;
      drop_younger(legacy_corr_idx, 1'b1);
      cut_ftq(next_idx(legacy_corr_idx));
      path_pc = legacy_corr_next;
    end else if (count != 0 && $urandom_range(0, 999) < flush_permille) begin
      do_flush();
    end else if (fetch_ptr != head && $urandom_range(0, 999) < kill_permille) begin
      // the youngest block fetched, or the next one to be delivered
      int unsigned idx;
      idx = (fetch_ptr + Entries - 1) % Entries;
      if ($urandom_range(0, 1) == 0) begin
        idx = head;
        while (idx != fetch_ptr && ftq[idx].delivered != 0) idx = next_idx(idx);
        if (idx == fetch_ptr) idx = head;
      end
      if (ftq[idx].delivered == 0 && idx != head) begin
        kill = '{valid: 1'b1, all: 1'b0, ftq_idx: gz_ftq_idx_t'(idx)};
        path_pc = ftq[idx].start;
        drop_younger(idx, 1'b0);
        cut_ftq(idx);
      end
    end
    rewind_q    = '0;
    corr_q      = '0;
    legacy_corr = 1'b0;

    // cache maintenance
    if ($urandom_range(0, 999) < clear_permille) flush_req.uopc = 1'b1;
    if (report_pending) begin
      report_pending     = 1'b0;
      icache_inval_valid = 1'b1;
      icache_inval_set   = report_set;
      icache_inval_way   = report_way;
    end else if ($urandom_range(0, 999) < inval_permille) begin
      logic [63:0] line;
      line = Base + 64'($urandom_range(0, 63) * 64);
      void'(way_of(line));
      icache_inval_valid = 1'b1;
      icache_inval_all   = $urandom_range(0, 99) < 3;
      icache_inval_set   = line[11:6];
      icache_inval_way   = way_of(line);
      line_inval_at[{line, icache_inval_way}] = cycle + 1;
      if (icache_inval_all) all_inval_at = cycle + 1;
      line_way[line] = line_way[line] + 3'd1;
      // The dropped line is fetched again through the fill buffer, and one
      // dropped from the fill buffer is never installed.
      if (fill_install_at.exists(line) && fill_install_at[line] > cycle) begin
        fill_install_at[line] = NoInstall;
      end else if (fill_pct != 0 && $urandom_range(0, 99) < 50) begin
        schedule_install(line);
      end
    end
    // A remap changes the code under a virtual address, which software
    // follows with a redirect, so it comes with a flush here.
    if ($urandom_range(0, 999) < remap_permille && count != 0 && !flush && !kill.valid &&
        !icache_inval_valid) begin
      do_flush();
      if (flush) remap_line({path_pc[63:6], 6'b0});
    end

    drive_check();
    drive_fetch();
    drive_decode();
    drive_commit();
  endtask

  // A back-end redirect at a delivered micro-op that survives.
  task automatic do_flush();
    int unsigned idx;
    int unsigned keep;
    idx = head;
    for (int unsigned step = 0; step < count; step++) begin
      if (ftq[idx].delivered != 0 && $urandom_range(0, 2) == 0) break;
      if (step + 1 < count) idx = next_idx(idx);
    end
    if (ftq[idx].delivered == 0) return;
    keep = $urandom_range(1, ftq[idx].delivered);
    flush = 1'b1;
    restart.valid   = 1'b1;
    restart.pos     = ftq[idx].uops[keep-1].pos;
    restart.pos.ftq_idx = gz_ftq_idx_t'(idx);
    restart.survive = 1'b1;
    inval.fence_i   = $urandom_range(0, 99) < 5;
    if (keep < ftq[idx].uops.size()) ftq[idx].cut_off = ftq[idx].uops[keep-1].pos.offset;
    ftq[idx].delivered = keep;
    ftq[idx].done_at = cycle + 1;
    ftq[idx].stale = 1'b0;
    ftq[idx].next = ftq[idx].uops[keep-1].pc + 64'(ftq[idx].uops[keep-1].len);
    // No code follows the page, so a restart behind its last branch goes to
    // the branch target.
    if (ftq[idx].next >= Base + PageBytes) ftq[idx].next = target[ftq[idx].uops[keep-1].pc];
    while (ftq[idx].uops.size() > keep) void'(ftq[idx].uops.pop_back());
    path_pc = ftq[idx].next;
    info_q.delete();
    dec_q.delete();
    dec_reg = '0;
    cut_ftq(next_idx(idx), 1'b1);
    fetch_ptr = tail;
  endtask

  // The code of one line changes under the same address, as after a remap,
  // and the I-cache reports the new way without an invalidation.
  task automatic remap_line(input logic [63:0] line);
    if (trace) $display("cycle %0d: remap line %h", cycle, line);
    foreach (prog[pc]) begin
      if (pc[63:6] == line[63:6] && prog[pc].op != OpBeq && !prog[pc].fused &&
          prog[pc].op != OpLui) begin
        prog[pc].instr[31:7] = 25'($urandom());
        if (prog[pc].rvc) prog[pc].instr[31:16] = '0;
        if (prog[pc].rd.valid) prog[pc].rd.idx = 5'($urandom_range(1, 31));
      end
    end
    // The new code is installed in another way, whose old line is evicted.
    void'(way_of(line));
    void'(ppn_of(line));
    line_gen[line] = line_gen[line] + 1'b1;
    if (fill_pct != 0 && $urandom_range(0, 99) < 50) schedule_install(line);
    line_way[line] = line_way[line] + 3'd3;
    line_remap_at[line] = cycle + 1;
    icache_inval_valid = 1'b1;
    icache_inval_all   = 1'b0;
    icache_inval_set   = line[11:6];
    icache_inval_way   = line_way[line];
    line_inval_at[{line, line_way[line]}] = cycle + 1;
  endtask

  task automatic drive_fetch();
    // present the next block
    fetch_req = '0;
    if (!kill.valid && rst_ni && !draining) begin
      // Nothing follows a ghost block until its correction, so a micro-op
      // delivered past it is an error.
      if (fetch_ptr == tail && count < Entries &&
          !(count != 0 && ftq[(tail+Entries-1)%Entries].ghost)) begin
        ftq[tail] = make_block(path_pc);
        ftq[tail].made_at = cycle;
        ftq[tail].serial = serial_next++;
        ftq[tail].mode = mode;
        path_pc = after_block(ftq[tail]);
        tail = next_idx(tail);
        count++;
      end
      if (fetch_ptr != tail) begin
        fetch_req.valid      = 1'b1;
        fetch_req.ftq_idx    = gz_ftq_idx_t'(fetch_ptr);
        fetch_req.lap        = gz_ftq_lap_of(gz_ftq_idx_t'(fetch_ptr), ftq_head, head_lap);
        fetch_req.start_pc   = ftq[fetch_ptr].start;
        fetch_req.end_offset = ftq[fetch_ptr].end_off;
        fetch_req.taken      = ftq[fetch_ptr].taken;
        fetch_req.cfi        = (ftq[fetch_ptr].taken || ftq[fetch_ptr].stop) ? CfiCond : CfiNone;
        fetch_req.len        = ftq[fetch_ptr].len;
        if (ftq[fetch_ptr].ghost && mode) ghosts_cached++;
        fetch_req.next_pc    = ftq[fetch_ptr].next;
        fetch_req.priv       = PrivU;
        fetch_req.redirect   = 1'b1;
        fetch_req.uopc_mode  = mode;
        ftq[fetch_ptr].mode  = mode;
        if (fetch_ptr != head) begin
          int unsigned older;
          older = (fetch_ptr + Entries - 1) % Entries;
          fetch_req.redirect = ftq[older].taken || ftq[older].stale ||
              ftq[older].next != ftq[fetch_ptr].start;
        end
      end
    end

    // fetch results, two cycles after the block was taken
    if (info_hold != 0) info_hold--;
    else if (info_q.size() != 0 && info_q[0].due <= cycle) begin
      info_t  info;
      entry_t block;
      bit     first_touch;
      info = info_q.pop_front();
      block = ftq[info.idx];
      first_touch = !line_fetched.exists({block.start[63:6], 6'b0});
      line_fetched[{block.start[63:6], 6'b0}] = 1'b1;
      fetch_info.valid       = 1'b1;
      fetch_info.ftq_idx     = gz_ftq_idx_t'(info.idx);
      fetch_info.itlb_ok     = 1'b1;
      fetch_info.hit         = 1'b1;
      fetch_info.way         = way_of(block.start);
      fetch_info.next_hit    = 1'b1;
      fetch_info.next_way    = way_of(block.start + 64);
      fetch_info.ppn         = ppn_of(block.start);
      fetch_info.next_ppn    = ppn_of(block.start);
      // A line fetched for the first time may come through the fill buffer,
      // and one not yet installed does, and is requested again if dropped.
      if (first_touch && fill_pct != 0 && $urandom_range(0, 99) < fill_pct) begin
        schedule_install(block.start);
      end
      fetch_info.fill_buffer = !block.mode && !line_present(block.start);
      if (!line_present(block.start) && fill_install_at[{block.start[63:6], 6'b0}] == NoInstall) begin
        schedule_install(block.start);
      end
      if (fetch_info.fill_buffer) begin
        fetch_info.hit = 1'b0;
        fetch_info.way = 3'($urandom());
      end
      ftq[info.idx].fetched_at = cycle;
      ftq[info.idx].way        = fetch_info.way;
      ftq[info.idx].next_way   = fetch_info.next_way;
      ftq[info.idx].fill       = fetch_info.fill_buffer;
      if (!block.mode) begin
        foreach (block.uops[i]) begin
          dec_t item;
          item.uop             = block.uops[i];
          item.uop.pos.ftq_idx = gz_ftq_idx_t'(info.idx);
          item.uop.lap         = gz_ftq_lap_of(gz_ftq_idx_t'(info.idx), ftq_head, head_lap);
          item.last            = i == block.uops.size() - 1;
          item.due             = cycle + DecodeDelay;
          dec_q.push_back(item);
        end
        // The aligner corrects the instruction that crosses into a ghost
        // block. A block before it that has committed is an error, because
        // no correction could then restart fetch behind that instruction.
        if (block.ghost) begin
          int unsigned prev;
          prev = (info.idx + Entries - 1) % Entries;
          if (!ftq[prev].valid || ftq[prev].uops.size() == 0 ||
              ftq[prev].uops[$].pc + 64'(ftq[prev].uops[$].len) != block.start + 64'd2) begin
            $display("ERROR cycle %0d: block %0d ends inside the instruction of a block that left",
                     cycle, info.idx);
            errors++;
          end else begin
            legacy_corr      = 1'b1;
            legacy_corr_idx  = prev;
            legacy_corr_next = block.start + 64'd2;
            ghost_corrections++;
          end
        end
        // the aligner corrects a stale prediction on the decode path
        if (block.stale) begin
          legacy_corr      = 1'b1;
          legacy_corr_idx  = info.idx;
          legacy_corr_next = after_block(block);
        end
      end
      if ($urandom_range(0, 99) < late_pct) info_hold = $urandom_range(1, 4);
    end
  endtask

  task automatic drive_decode();
    int unsigned lane;
    if (dec_reg.valid != '0) begin
      dec_out = dec_reg;
      return;
    end
    dec_out = '0;
    if ($urandom_range(0, 99) < 10) return;
    lane = 0;
    while (lane < DecodeLanes && dec_q.size() != 0 && dec_q[0].due <= cycle) begin
      dec_t item;
      item = dec_q.pop_front();
      dec_out.valid[lane]     = 1'b1;
      dec_out.block_end[lane] = item.last;
      dec_out.uop[lane]       = item.uop;
      lane++;
    end
    dec_reg = dec_out;
  endtask

  // The FTQ keeps its head while the oldest copy on the decode path has
  // been passed and lags the head by 16 entries or more, as gz_ftq does with
  // the oldest window of the fetch unit, so no copy lags by a whole lap.
  localparam int unsigned LapMargin = 8;

  function automatic bit lap_hold();
    int unsigned idx;
    bit          lap;
    bit          found;
    int unsigned lag;
    found = 1'b0;
    for (int lane = 0; lane < DecodeLanes && !found; lane++) begin
      if (dec_reg.valid[lane] && !u_merge.dec_used_q[lane]) begin
        idx   = dec_reg.uop[lane].pos.ftq_idx;
        lap   = dec_reg.uop[lane].lap;
        found = 1'b1;
      end
    end
    if (!found && dec_q.size() != 0) begin
      idx   = dec_q[0].uop.pos.ftq_idx;
      lap   = dec_q[0].uop.lap;
      found = 1'b1;
    end
    if (!found) return 1'b0;
    lag = (int'(ftq_head) + Entries - idx) % Entries;
    return gz_ftq_passed(gz_ftq_idx_t'(idx), lap, ftq_head, head_lap) &&
        (lag == 0 || lag + LapMargin >= Entries);
  endfunction

  // The commit pointer of the back end names the entry of the youngest
  // committed micro-op until a micro-op of a younger entry arrives, so the
  // head stays at a block that ends with a crossing instruction until the
  // next block has delivered one. A correction of that instruction, for a
  // ghost block behind it, therefore never names a passed block. The last
  // block of a drain is let go.
  function automatic bit cross_hold();
    gz_uop_t     last;
    int unsigned next;
    if (ftq[head].uops.size() == 0 || (draining && count == 1)) return 1'b0;
    last = ftq[head].uops[$];
    if (last.pc + 64'(last.len) <= {ftq[head].start[63:6], 6'd0} + 64'd64) return 1'b0;
    next = next_idx(head);
    return !(count > 1 && ftq[next].valid && ftq[next].delivered != 0);
  endfunction

  task automatic drive_commit();
    // The back end retires a block a few cycles after its last micro-op.
    // A ghost block never commits: a correction or a rewind removes it.
    if (count != 0 && ftq[head].fetched && ftq[head].delivered == ftq[head].uops.size() &&
        !ftq[head].ghost && !lap_hold() && !cross_hold()) begin
      if (cycle >= ftq[head].done_at) begin
        // A block may commit while decode still holds its copy, which the
        // merge stage then drops by its lap. The stream check finds a copy
        // that is delivered.
        bit on_decode;
        on_decode = 1'b0;
        foreach (dec_q[i]) if (dec_q[i].uop.pos.ftq_idx == gz_ftq_idx_t'(head)) on_decode = 1'b1;
        for (int lane = 0; lane < DecodeLanes; lane++) begin
          if (dec_reg.valid[lane] && !u_merge.dec_used_q[lane] &&
              dec_reg.uop[lane].pos.ftq_idx == gz_ftq_idx_t'(head)) begin
            on_decode = 1'b1;
          end
        end
        if (on_decode) copy_commits++;
        // A stale block that the cache delivered must have been corrected.
        if (ftq[head].stale && ftq[head].mode && hit_seen[head] && !ftq[head].corrected) begin
          $display("ERROR cycle %0d: block %0d at %h came from the cache with a stale end and no correction",
                   cycle, head, ftq[head].start);
          errors++;
        end
        if (ftq[head].mode == 1'b0 && hit_seen[head]) copy_checks++;
        retired[head].valid      = 1'b1;
        retired[head].fetched_at = ftq[head].fetched_at;
        retired[head].made_at    = ftq[head].made_at;
        retired[head].way        = ftq[head].way;
        retired[head].next_way   = ftq[head].next_way;
        retired[head].fill       = ftq[head].fill;
        retired[head].cut_off    = ftq[head].cut_off;
        retired[head].taken_at   = ftq[head].taken_at;
        retired_pc[head].delete();
        foreach (ftq[head].uops[i]) retired_pc[head][ftq[head].uops[i].pc] = 1'b1;
        done_by_serial[ftq[head].serial] = retired[head];
        foreach (ftq[head].uops[i]) pc_by_serial[ftq[head].serial][ftq[head].uops[i].pc] = 1'b1;
        ftq[head].valid = 1'b0;
        head = next_idx(head);
        count--;
        blocks_done++;
      end
    end
  endtask

  // ===========================================================================
  // Sampling at the edge
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_ni) begin
      // transfers of this cycle
      if (fetch_req.valid && fetch_ready && uopc_ready) begin
        info_q.push_back('{idx: fetch_req.ftq_idx, due: cycle + 2});
        ftq[fetch_req.ftq_idx].fetched  = 1'b1;
        ftq[fetch_req.ftq_idx].taken_at = cycle;
        fetch_ptr = next_idx(fetch_ptr);
        if (flush) begin
          info_q.delete();
          info_q.push_back('{idx: fetch_req.ftq_idx, due: cycle + 2});
        end
      end
      if (dec_ready && !flush) dec_reg = '0;
      // The taint stage drops the lanes that a kill of this cycle covers.
      if (bundle_ready && !flush) begin
        for (int lane = 0; lane < BundleLanes; lane++) begin
          if (bundle.valid[lane] && !killed_now(bundle.uop[lane].pos.ftq_idx))
            check_uop(bundle.uop[lane]);
        end
      end
      if (u_uopc.uopc_hit_block) hits++;
      if (u_uopc.pkt_o.valid && pkt_ready) begin
        for (int lane = 0; lane < PktLanes; lane++) begin
          if (u_uopc.pkt_o.lane_valid[lane] && u_uopc.pkt_o.uop[lane].pc == Base + PageBytes - 2 &&
              u_uopc.pkt_o.uop[lane].len == 4'd4) begin
            cross_hits++;
          end
        end
      end
      // the merge stage keeps taking micro-ops in a kill cycle
      if (kill.valid && !flush && (u_merge.dec_take != '0 || u_merge.take_pkt)) kill_takes++;
      if (icache_inval_valid) shadow_inval(icache_inval_set, icache_inval_way, icache_inval_all);
      if (u_uopc.uopc_write_valid) check_write();
      if (u_uopc.uopc_hit_block) hit_seen[u_uopc.f2_q.req.ftq_idx] = 1'b1;
      // A ghost block holds no micro-op, so the cache never delivers it.
      if (u_uopc.uopc_hit_block && ftq[u_uopc.f2_q.req.ftq_idx].ghost) begin
        $display("ERROR cycle %0d: ghost block %0d at %h hit in the cache", cycle,
                 u_uopc.f2_q.req.ftq_idx, ftq[u_uopc.f2_q.req.ftq_idx].start);
        errors++;
      end
      if (fetch_req.valid && fetch_ready && uopc_ready) hit_seen[fetch_req.ftq_idx] = 1'b0;
      if (u_uopc.read_any) lookup_cycles++;
      check_build();
      check_kill_out();
      // a write whose line is dropped in its cycle leaves the way invalid
      if (u_uopc.wr_go && !u_uopc.wr_keep) begin
        shadow[u_uopc.uopc_write_bank][u_uopc.uopc_write_set][u_uopc.uopc_write_way].valid = 1'b0;
      end
      if (flush_req.uopc || inval.fence_i) shadow_clear();
      // a flush in the same cycle supersedes both
      if (rewind.valid && !flush) rewind_q = rewind;
      if (corr.valid && !flush) corr_q = corr;
      if (trace && fetch_req.valid && fetch_ready && uopc_ready) begin
        $display("cycle %0d: block %0d at %h end %0d mode %0d", cycle, fetch_req.ftq_idx,
                 fetch_req.start_pc, fetch_req.end_offset, fetch_req.uopc_mode);
      end
      if (change_pending) begin
        if (trace) $display("cycle %0d: %s, code of line %h changed", cycle,
                            change_snoop ? "snoop" : "drop", change_line);
        change_pending = 1'b0;
        change_code(change_line, change_snoop);
      end
    end
  end

  // A line is refused only when the buffer has no room for it, and the
  // oldest committed line is taken for writing within the stated bound.
  task automatic check_build();
    for (int emit = 0; emit < 2; emit++) begin
      if (u_uopc.u_build.push[emit]) begin
        gz_ftq_idx_t owner;
        owner = u_uopc.u_build.emit_line[emit].ftq_idx;
        pushed_lines++;
        if (hazard_serial.exists(ftq[owner].serial)) begin
          $display("ERROR cycle %0d: line of block %0d at %h, taken in the cycle of a snoop or drop of its line, is built",
                   cycle, owner, ftq[owner].start);
          errors++;
        end
        slot_serial[4'(u_uopc.u_build.head_q + u_uopc.u_build.count_q[3:0] + emit)] =
            ftq[u_uopc.u_build.emit_line[emit].ftq_idx].serial;
      end
      if (u_uopc.u_build.emit_valid[emit] && !u_uopc.u_build.push[emit] &&
          !u_uopc.u_build.drop_open) begin
        refused_lines++;
        if (u_uopc.u_build.room > emit) begin
          $display("ERROR cycle %0d: line refused with %0d entries free", cycle, u_uopc.u_build.room);
          errors++;
        end
      end
    end
    if (u_uopc.wr_load) begin
      taken_lines++;
      write_serial = slot_serial[u_uopc.u_build.head_q];
    end
    if (u_uopc.wr_drop) dropped_lines++;
    // lines squashed or dropped with their I-cache line before their write
    if (u_uopc.u_build.drop_all) squashed_lines += u_uopc.u_build.count_q;
    else if (u_uopc.u_build.pop && !u_uopc.u_build.live_q[u_uopc.u_build.head_q]) squashed_lines++;
    // lines whose I-cache lines were not installed within the check wait
    else if (u_uopc.u_build.pop && u_uopc.u_build.head_expired) begin
      squashed_lines++;
      expired_lines++;
    end
    // A line dropped in the write stage was counted as taken at its load.
    if ((u_uopc.wr_valid_q && !u_uopc.wr_go && (u_uopc.clear || u_uopc.wr_included)) ||
        (u_uopc.wr_go && !u_uopc.wr_keep)) begin
      taken_lines--;
      squashed_lines++;
    end
    if (u_uopc.wr_go && u_uopc.accept) writes_beside++;
    if (u_uopc.wr_valid_q && !u_uopc.wr_go && !flush && !u_uopc.again && !u_uopc.replay_q) begin
      $display("ERROR cycle %0d: line write waits in a cycle without a redirect or replay", cycle);
      errors++;
    end
    if (u_uopc.commit_valid && !u_uopc.commit_take && !flush) head_wait++;
    else if (!u_uopc.commit_valid || u_uopc.commit_take) head_wait = 0;
    if (head_wait > WriteWait) begin
      $display("ERROR cycle %0d: committed line waits %0d cycles for the write", cycle, head_wait);
      errors++;
    end
    // a lookup that missed beside a write is read again, never completed
    if (u_uopc.f2_complete && u_uopc.f2_q.masked && !u_uopc.f2_q.ctl.covered) begin
      $display("ERROR cycle %0d: block %0d missed beside a write and was not looked up again",
               cycle, u_uopc.f2_q.req.ftq_idx);
      errors++;
    end
  endtask

  // No micro-op of a block that an earlier front-end kill removed leaves the
  // merge stage. The mark of an index ends when a new block there is taken.
  task automatic check_kill_out();
    if (!flush) begin
      for (int lane = 0; lane < BundleLanes; lane++) begin
        if (bundle.valid[lane] && kill_seen[bundle.uop[lane].pos.ftq_idx]) begin
          $display("ERROR cycle %0d: micro-op at %h of killed block %0d leaves the merge stage",
                   cycle, bundle.uop[lane].pc, bundle.uop[lane].pos.ftq_idx);
          errors++;
        end
      end
    end
    if (fetch_req.valid && fetch_ready && uopc_ready) kill_seen[fetch_req.ftq_idx] = 1'b0;
    foreach (kill_pending[idx]) begin
      if (kill_pending[idx]) kill_seen[idx] = 1'b1;
      kill_pending[idx] = 1'b0;
    end
    if (flush) foreach (kill_seen[idx]) kill_seen[idx] = 1'b0;
  endtask

  // valid bits after the edge
  always @(negedge clk) begin
    if (rst_ni && cycle > 0) check_valid_bits();
  end

endmodule
