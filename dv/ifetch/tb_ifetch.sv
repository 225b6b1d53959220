// =============================================================================
// tb_ifetch.sv: gz_ifetch unit testbench
// =============================================================================

module tb_ifetch #(
    parameter int unsigned FtqSize = gz_pkg::GzCfg.FtqEntries
);

  import gz_pkg::*;
  import ifetch_mem_pkg::*;

  // the unit at the product size, or with fewer FTQ entries
  function automatic gz_cfg_t bench_cfg();
    gz_cfg_t cfg;
    cfg            = GzCfg;
    cfg.FtqEntries = FtqSize;
    return cfg;
  endfunction

  localparam gz_cfg_t Cfg = bench_cfg();
  localparam int unsigned FtqEntries = Cfg.FtqEntries;
  localparam int unsigned Watchdog = 4000;
  localparam int unsigned Sets = Cfg.IcacheSets;
  localparam int unsigned Ways = Cfg.IcacheWays;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = !clk;

  logic                flush;
  gz_restart_t         restart;
  gz_fetch_info_t      fetch_info;
  gz_kill_t            kill;
  gz_ftq_idx_t         ftq_head;
  logic                ftq_head_lap;
  gz_ftq_idx_t         head_last_q;
  logic                head_lap_q;
  gz_fetch_req_t       fetch_req;
  logic                fetch_req_ready;
  gz_window_t          window;
  logic                window_ready;
  gz_inval_t           inval;
  gz_state_t           state;
  gz_policy_t          policy;
  gz_flush_req_t       flush_req;
  gz_l2_req_t          l2_req;
  logic                l2_req_ready;
  gz_l2_rsp_t          l2_rsp;
  gz_snoop_t           snoop;
  logic                snoop_ready;
  gz_walk_req_t        walk_req;
  logic                walk_req_ready;
  gz_walk_rsp_t        walk_rsp;
  logic                icache_inval_valid;
  logic                icache_inval_all;
  logic          [5:0] icache_inval_set;
  logic          [2:0] icache_inval_way;
  logic                l2_failed;
  logic                walk_failed;

  // The head moves by less than a lap at a time, so its lap flips when its
  // index falls.
  assign ftq_head_lap = head_lap_q ^ (ftq_head < head_last_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_last_q <= '0;
      head_lap_q  <= 1'b0;
    end else begin
      head_last_q <= ftq_head;
      head_lap_q  <= ftq_head_lap;
    end
  end

  gz_ifetch #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .restart_i           (restart),
      .kill_i              (kill),
      .ftq_head_i          (ftq_head),
      .ftq_head_lap_i      (ftq_head_lap),
      .fetch_req_i         (fetch_req),
      .fetch_req_ready_o   (fetch_req_ready),
      .window_o            (window),
      .window_ready_i      (window_ready),
      .fetch_info_o        (fetch_info),
      .inval_i             (inval),
      .state_i             (state),
      .policy_i            (policy),
      .flush_req_i         (flush_req),
      .l2_req_o            (l2_req),
      .l2_req_ready_i      (l2_req_ready),
      .l2_rsp_i            (l2_rsp),
      .snoop_i             (snoop),
      .snoop_ready_o       (snoop_ready),
      .walk_req_o          (walk_req),
      .walk_req_ready_i    (walk_req_ready),
      .walk_rsp_i          (walk_rsp),
      .icache_inval_valid_o(icache_inval_valid),
      .icache_inval_all_o  (icache_inval_all),
      .icache_inval_set_o  (icache_inval_set),
      .icache_inval_way_o  (icache_inval_way)
  );

  ifetch_l2_model #(
      .Cfg(Cfg)
  ) u_l2 (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .l2_req_i      (l2_req),
      .l2_req_ready_o(l2_req_ready),
      .l2_rsp_o      (l2_rsp),
      .snoop_o       (snoop),
      .snoop_ready_i (snoop_ready),
      .failed_o      (l2_failed)
  );

  ifetch_walk_model u_walk (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .walk_req_i      (walk_req),
      .walk_req_ready_o(walk_req_ready),
      .walk_rsp_o      (walk_rsp),
      .failed_o        (walk_failed)
  );

  // ===========================================================================
  // Settings
  // ===========================================================================

  string       test_name;
  int unsigned seed;
  longint      run_cycles;
  int unsigned errors;

  // per mille of cycles
  int unsigned flush_pm;
  int unsigned kill_all_pm;
  int unsigned kill_part_pm;
  int unsigned fencei_pm;
  int unsigned sfence_pm;
  int unsigned domain_pm;
  int unsigned itlb_flush_pm;
  int unsigned reset_pm;
  int unsigned jump_pct;
  int unsigned window_ready_pct;
  bit          random_mode;
  bit          trace;
  bit          deferred_on;
  bit          deferred_strict;
  bit          uopc_random;
  bit          info_strict;

  function automatic void fail(input string message);
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // ===========================================================================
  // ITLB model of the directed sfence test
  // ===========================================================================

  // 4 KiB pages only, and never full, so an entry leaves only by sfence.vma
  typedef struct {
    logic [15:0] asid;
    logic [35:0] vpn;
    bit          global_page;
    logic [43:0] ppn;
  } tlb_entry_t;

  bit          itlb_model_on;
  tlb_entry_t  itlb_model     [$];
  int unsigned walks_seen     [logic [51:0]];
  int unsigned walks_expected [logic [51:0]];

  // a hit gives the entry's frame, which may be older than the tables
  function automatic translation_t itlb_translate(input logic [63:0] va, input gz_priv_e level,
                                                  input logic [63:0] satp_now,
                                                  input translation_t fresh);
    translation_t        result;
    walk_t               leaf;
    logic         [15:0] asid;
    result = fresh;
    if (level == PrivM || fresh.fault != FaultNone) return result;
    asid = satp_now[59:44];
    foreach (itlb_model[i]) begin
      if (itlb_model[i].vpn == va[47:12] &&
          (itlb_model[i].global_page || itlb_model[i].asid == asid)) begin
        result.pa = {itlb_model[i].ppn, va[11:0]};
        return result;
      end
    end
    leaf = walk(gz_satp_mode_e'(satp_now[63:60]), satp_now[43:0], va[47:12]);
    itlb_model.push_back('{asid: asid, vpn: va[47:12], global_page: leaf.pte[5],
                           ppn: leaf.pte[53:10]});
    if (walks_expected.exists({asid, va[47:12]})) walks_expected[{asid, va[47:12]}]++;
    else walks_expected[{asid, va[47:12]}] = 1;
    return result;
  endfunction

  function automatic void itlb_sfence(input bit addr_valid, input logic [63:0] addr,
                                      input bit asid_valid, input logic [15:0] asid);
    tlb_entry_t kept[$];
    foreach (itlb_model[i]) begin
      bit named;
      named = (!addr_valid || itlb_model[i].vpn == addr[47:12]) &&
          (!asid_valid || (!itlb_model[i].global_page && itlb_model[i].asid == asid));
      if (!named) kept.push_back(itlb_model[i]);
    end
    itlb_model = kept;
  endfunction

  // ===========================================================================
  // Expected windows
  // ===========================================================================

  typedef struct {
    gz_window_t  window;
    gz_fault_e   fault;
    gz_pline_t   line;
    bit          has_alt;
    gz_pline_t   alt_line;
    int unsigned version_low;
    longint      accepted;
  } expect_t;

  expect_t expected[$];

  // a page left with a stale translation may give either frame
  logic [43:0] alt_frame[logic [51:0]];

  // one report to the micro-op cache for each block
  typedef struct {
    gz_ftq_idx_t ftq_idx;
    bit          uopc;
    gz_fault_e   fault;
    gz_pline_t   line;
    bit          has_alt;
    gz_pline_t   alt_line;
    bit          next_valid;
    gz_pline_t   next_line;
    bit          next_has_alt;
    gz_pline_t   next_alt_line;
  } info_expect_t;

  info_expect_t info_expected[$];

  // blocks in flight and the lines they use, for the deferred fill checks
  bit          block_live [FtqEntries];
  bit          block_open [FtqEntries];
  gz_pline_t   block_lines[FtqEntries][$];
  longint      line_committed[gz_pline_t];
  longint      line_requested[gz_pline_t];
  gz_ftq_idx_t head_before;
  int unsigned buffer_writes;
  int unsigned deferred_installs;
  int unsigned blocks_committed;
  int unsigned blocks_squashed;

  function automatic int unsigned age(input gz_ftq_idx_t idx, input gz_ftq_idx_t head);
    return (int'(idx) >= int'(head)) ? int'(idx) - int'(head) : FtqEntries - int'(head) + int'(idx);
  endfunction

  // The line after the last of a page lies in the next page, which the unit
  // translates without a walk, so only a page the ITLB model holds can hit.
  function automatic void next_page_info(inout info_expect_t info, input logic [63:0] va,
                                         input gz_priv_e priv, input logic [63:0] satp);
    logic         [63:0] next_va;
    translation_t        next;
    next_va = {va[63:12] + 52'd1, 12'h0};
    next = translate(next_va, priv, satp);
    info.next_valid = next.fault == FaultNone;
    info.next_line = next.pa[55:6];
    if (itlb_model_on && priv != PrivM && info.next_valid) begin
      info.next_valid = 0;
      foreach (itlb_model[i]) begin
        if (itlb_model[i].vpn == next_va[47:12] &&
            (itlb_model[i].global_page || itlb_model[i].asid == satp[59:44])) begin
          info.next_valid = 1;
          info.next_line  = {itlb_model[i].ppn, next_va[11:6]};
        end
      end
    end
    info.next_has_alt = alt_frame.exists(next_va[63:12]);
    info.next_alt_line = info.next_has_alt ? {alt_frame[next_va[63:12]], next_va[11:6]} : '0;
  endfunction

  // windows of a block, worked out from the block alone
  function automatic void expect_block(input gz_fetch_req_t request, input logic [63:0] satp);
    int unsigned last;
    int unsigned first_window;
    int unsigned last_window;
    int unsigned count;
    last         = (request.end_offset == 31) ? 31 : int'(request.end_offset) + 1;
    first_window = int'(request.start_pc[5]);
    last_window  = last / 16;
    count        = last_window - first_window + 1 + (request.crosses ? 1 : 0);
    // a block for the micro-op cache is only translated and its tags checked
    if (request.uopc_mode) count = 1;
    if (block_open[request.ftq_idx]) begin
      fail($sformatf("block %0d accepted before the head passed its entry", request.ftq_idx));
    end
    block_live[request.ftq_idx] = !request.uopc_mode;
    block_open[request.ftq_idx] = 1;
    block_lines[request.ftq_idx].delete();
    for (int k = 0; k < int'(count); k++) begin
      expect_t      item;
      translation_t translation;
      bit           is_cross;
      int unsigned  index;
      is_cross = request.crosses && k == int'(count) - 1 && !request.uopc_mode;
      index = first_window + k;
      item.window = '0;
      item.window.valid = 1'b1;
      item.window.ftq_idx = request.ftq_idx;
      item.window.pc            = is_cross ? {request.start_pc[63:6], 6'h0} + 64'd64 :
          {request.start_pc[63:6], 1'(index), 5'h0};
      item.window.first_half = (!is_cross && index == first_window) ? request.start_pc[4:1] : 4'h0;
      item.window.last_half = is_cross ? 4'h0 : (index == last_window) ? 4'(last % 16) : 4'hf;
      item.window.block_first = !is_cross && index == first_window;
      item.window.block_last = !is_cross && index == last_window;
      item.window.cross_extra = is_cross;
      item.window.start_pc = request.start_pc;
      item.window.end_offset = request.end_offset;
      item.window.taken = request.taken;
      item.window.cfi = request.cfi;
      item.window.len = request.len;
      item.window.crosses = request.crosses;
      item.window.next_pc = request.next_pc;
      item.window.priv = request.priv;
      item.window.lap = request.lap;
      translation = translate(item.window.pc, request.priv, satp);
      if (itlb_model_on) begin
        translation = itlb_translate(item.window.pc, request.priv, satp, translation);
      end
      item.fault = translation.fault;
      item.line = translation.pa[55:6];
      item.has_alt = alt_frame.exists(item.window.pc[63:12]);
      item.alt_line = item.has_alt ? {alt_frame[item.window.pc[63:12]], item.window.pc[11:6]} : '0;
      item.version_low = version_of(item.line);
      item.accepted = cycle;
      if (k == 0) begin
        info_expect_t info;
        info = '{ftq_idx: request.ftq_idx, uopc: request.uopc_mode, fault: item.fault,
                 line: item.line, has_alt: item.has_alt, alt_line: item.alt_line, next_valid: 0,
                 next_line: '0, next_has_alt: 0, next_alt_line: '0};
        if (item.window.pc[11:6] == 6'h3f) next_page_info(info, item.window.pc, request.priv, satp);
        info_expected.push_back(info);
      end
      if (!request.uopc_mode) expected.push_back(item);
      if (!request.uopc_mode && item.fault == FaultNone) begin
        block_lines[request.ftq_idx].push_back(item.line);
      end
    end
  endfunction

  int unsigned windows_checked;
  int unsigned windows_with_data;
  int unsigned access_faults_seen;
  int unsigned page_faults_seen;
  logic [63:0] access_fault_pcs  [$];

  // An error belongs to the beat that carried it. A failed low beat can still
  // serve a window accepted after it while the high beat of its response is
  // due, since the entry stays until then.
  function automatic bit half_failed(input gz_pline_t line, input logic half,
                                     input longint accepted);
    if (!error_half_last.exists({line, half})) return 0;
    if (error_half_last[{line, half}] >= accepted) return 1;
    return !half && error_low_open.exists(line) && error_low_open[line] != 0;
  endfunction

  function automatic void check_window(input gz_window_t got);
    expect_t    item;
    gz_window_t masked;
    bit         found;
    if (expected.size() == 0) begin
      fail($sformatf("window %h delivered with none expected", got.pc));
      return;
    end
    item         = expected.pop_front();
    masked       = got;
    masked.data  = '0;
    masked.fault = FaultNone;
    windows_checked++;
    if (masked != item.window) begin
      fail($sformatf(
           "window fields differ: got pc %h idx %0d first %0d last %0d bf %0d bl %0d x %0d, expected pc %h idx %0d first %0d last %0d bf %0d bl %0d x %0d",
           got.pc,
           got.ftq_idx,
           got.first_half,
           got.last_half,
           got.block_first,
           got.block_last,
           got.cross_extra,
           item.window.pc,
           item.window.ftq_idx,
           item.window.first_half,
           item.window.last_half,
           item.window.block_first,
           item.window.block_last,
           item.window.cross_extra
           ));
      return;
    end
    if (item.fault != FaultNone) begin
      if (got.fault != item.fault) begin
        fail($sformatf("window %h fault %0d, expected %0d", got.pc, got.fault, item.fault));
      end
      if (item.fault == FaultPage) page_faults_seen++;
      else access_faults_seen++;
      return;
    end
    if (got.fault == FaultAccess) begin
      if (!error_last_beat.exists(
              item.line
          ) || (error_last_beat[item.line] < item.accepted && error_pending[item.line] == 0)) begin
        fail($sformatf(
             "window %h access fault with no L2 error on line %h in its lifetime", got.pc, item.line
             ));
      end else if (!half_failed(item.line, got.pc[5], item.accepted)) begin
        fail($sformatf(
             "window %h access fault with no error on beat %0d of line %h in its lifetime", got.pc,
             got.pc[5], item.line));
      end
      access_faults_seen++;
      access_fault_pcs.push_back(got.pc);
      return;
    end
    if (got.fault != FaultNone) begin
      fail($sformatf("window %h fault %0d, expected none", got.pc, got.fault));
      return;
    end
    found = 0;
    for (int unsigned v = item.version_low; v <= version_of(item.line); v++) begin
      if (got.data == beat_data(item.line, got.pc[5], v)) found = 1;
    end
    if (item.has_alt) begin
      for (int unsigned v = 0; v <= version_of(item.alt_line); v++) begin
        if (got.data == beat_data(item.alt_line, got.pc[5], v)) found = 1;
      end
    end
    if (!found) begin
      fail($sformatf(
           "window %h (line %h) data matches no version from %0d to %0d",
           got.pc,
           item.line,
           item.version_low,
           version_of(
               item.line
           )
           ));
    end
    windows_with_data++;
  endfunction

  // ===========================================================================
  // Fetch requests
  // ===========================================================================

  typedef struct {
    logic [63:0] pc;
    gz_priv_e    priv;
    bit          jump;
  } script_t;

  script_t            script                [$];
  bit                 fetching;
  int unsigned        blocks_left;
  logic        [63:0] pc;
  gz_priv_e           priv;
  gz_ftq_idx_t        next_idx;
  logic        [63:0] satp;
  bit                 cmd_redirect;
  logic        [63:0] cmd_pc;
  gz_priv_e           cmd_priv;
  bit                 cmd_fence_i;
  bit                 cmd_sfence;
  logic        [63:0] cmd_sfence_addr;
  bit                 cmd_sfence_addr_valid;
  logic        [15:0] cmd_sfence_asid;
  bit                 cmd_sfence_asid_valid;
  bit                 just_reset;
  longint             last_progress;
  longint             last_flush;
  int unsigned        redirect_latency;
  int unsigned        redirect_trials;
  int unsigned        redirect_with_fill;
  bit                 measure_redirect;
  bit                 cmd_measure;
  bit                 cmd_alone;
  int unsigned        block_end = 31;
  gz_ftq_idx_t        measure_idx;
  longint             redirect_cycle;
  bit                 redirect_fill_seen;
  bit                 head_hold;
  gz_ftq_idx_t        head_hold_idx;
  bit                 cmd_pos_valid;
  gz_ftq_idx_t        cmd_pos;
  bit                 cmd_policy_off;
  bit                 cmd_uopc;
  bit                 cmd_cross;
  bit                 cross_each;
  int unsigned        uopc_pct = 15;
  int unsigned        max_blocks = 16;

  function automatic gz_ftq_idx_t next_of(input gz_ftq_idx_t idx);
    return (int'(idx) == FtqEntries - 1) ? '0 : idx + 1'b1;
  endfunction

  function automatic logic [63:0] random_target(output gz_priv_e target_priv);
    region_t            region;
    logic        [63:0] target;
    int unsigned        pick;
    pick = $urandom_range(99);
    if (pick < 12) begin
      target_priv = PrivM;
      target = (pick < 2) ? 64'h0100_0000_0000_0000 : 64'h1000_0000 + 64'($urandom_range(63)) * 64;
    end else begin
      region      = regions[$urandom_range(regions.size()-1)];
      target      = region.va + 64'($urandom_range((region.bytes / 64) - 1)) * 64;
      target_priv = region.user ? PrivU : PrivS;
      if ($urandom_range(19) == 0) target_priv = region.user ? PrivS : PrivU;
    end
    return target + 64'($urandom_range(31)) * 2;
  endfunction

  // one block from pc, usually to its line end
  function automatic gz_fetch_req_t make_block(input logic [63:0] start, input gz_priv_e level,
                                               input bit redirect, output logic [63:0] next);
    gz_fetch_req_t request;
    request             = '0;
    request.valid       = 1'b1;
    request.ftq_idx     = next_idx;
    request.start_pc    = start;
    request.end_offset  = 5'(block_end);
    request.priv        = level;
    request.redirect    = redirect;
    request.lap         = gz_ftq_lap_of(next_idx, ftq_head, ftq_head_lap);
    request.uopc_mode   = cmd_uopc || (random_mode && uopc_random && $urandom_range(99) < uopc_pct);
    request.next_pc     = {start[63:6], 6'h0} + 64'd64;
    next                = request.next_pc;
    if (random_mode && $urandom_range(99) < jump_pct) begin
      gz_priv_e unused_priv;
      request.taken = 1'b1;
      request.cfi   = CfiJump;
      if ($urandom_range(3) == 0) begin
        request.end_offset = 5'(int'(start[5:1]) + $urandom_range(31 - int'(start[5:1])));
      end
      request.crosses = request.end_offset == 31 && $urandom_range(1) == 1;
      request.next_pc = random_target(unused_priv);
      next            = request.next_pc;
    end
    // every block crosses into the next line and jumps past it
    if (cross_each) begin
      request.taken      = 1'b1;
      request.cfi        = CfiJump;
      request.end_offset = 5'd31;
      request.crosses    = 1'b1;
      request.next_pc    = {start[63:6], 6'h0} + 64'd128;
      next               = request.next_pc;
    end
    // one taken jump in the last halfword, into the next line
    if (cmd_cross) begin
      cmd_cross          = 0;
      request.taken      = 1'b1;
      request.cfi        = CfiJump;
      request.end_offset = 5'd31;
      request.crosses    = 1'b1;
      request.next_pc    = {start[63:12], 12'h0};
      next               = request.next_pc;
    end
    return request;
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (!rst_ni) begin
      if (fetch_req_ready || snoop_ready) fail("ready asserted in reset");
      expected.delete();
      flush        <= 1'b0;
      kill         <= '0;
      fetch_req    <= '0;
      inval        <= '0;
      flush_req    <= '0;
      restart      <= '0;
      window_ready <= 1'b0;
      info_expected.delete();
      for (int b = 0; b < int'(FtqEntries); b++) squash_block(b);
      head_before = '0;
      last_progress = cycle;
      // the first request after reset is presented while reset is still low
      if (cmd_redirect) begin
        logic [63:0] next_after;
        gz_fetch_req_t first;
        cmd_redirect = 0;
        pc           = cmd_pc;
        priv         = cmd_priv;
        fetching     = 1;
        first        = make_block(pc, priv, 1'b1, next_after);
        fetch_req <= first;
        flush     <= 1'b1;
        ftq_head  <= next_idx;
        pc = next_after;
      end
    end else begin
      bit                   transfer;
      bit                   event_flush;
      bit                   event_kill_all;
      bit                   event_kill_part;
      gz_ftq_idx_t          kill_idx;
      gz_fetch_req_t        request;
      logic          [63:0] next;
      int unsigned          in_flight;

      // ----- what happened in the cycle that ended -----
      if (l2_failed || walk_failed) errors++;
      if (just_reset && fetch_req.valid && !fetch_req_ready) begin
        fail("request in the first cycle after reset not accepted");
      end
      just_reset = 0;

      transfer   = window.valid && window_ready;
      if (transfer) last_progress = cycle;
      if (transfer && !flush && !(kill.valid && kill.all)) begin
        if (!(kill.valid && age(window.ftq_idx, ftq_head) >= age(kill.ftq_idx, ftq_head))) begin
          check_window(window);
        end
      end
      if (measure_redirect && window.valid && window.ftq_idx == measure_idx && !flush) begin
        measure_redirect = 0;
        redirect_trials++;
        if (redirect_fill_seen) redirect_with_fill++;
        if (cycle - redirect_cycle != 3) begin
          fail($sformatf("first window %0d cycles after the redirect", cycle - redirect_cycle));
        end
        if (cycle - redirect_cycle > redirect_latency) begin
          redirect_latency = int'(cycle - redirect_cycle);
        end
      end
      if (flush && measure_redirect && dut.fill_req) redirect_fill_seen = 1;

      if (trace && (flush || kill.valid)) begin
        $display("trace %0d: flush %0d kill %0d all %0d idx %0d head %0d", cycle, flush,
                 kill.valid, kill.all, kill.ftq_idx, ftq_head);
      end
      if (trace && fetch_req.valid && fetch_req_ready) begin
        $display("trace %0d: accept idx %0d pc %h end %0d crosses %0d", cycle, fetch_req.ftq_idx,
                 fetch_req.start_pc, fetch_req.end_offset, fetch_req.crosses);
      end
      if (trace && l2_req.valid && l2_req_ready) begin
        $display("trace %0d: l2 req id %0d line %h pf %0d", cycle, l2_req.id, l2_req.line,
                 l2_req.prefetch);
      end
      if (trace && l2_rsp.valid) begin
        $display("trace %0d: l2 rsp id %0d beat %0d err %0d", cycle, l2_rsp.id, l2_rsp.beat,
                 l2_rsp.error);
      end
      if (trace && snoop.valid && snoop_ready) begin
        $display("trace %0d: snoop line %h", cycle, snoop.line);
      end
      if (trace && dut.lookup) begin
        $display("trace %0d: lookup line %h half %0d done %0d id %0d ready %0d err %0d", cycle,
                 dut.lookup_line, dut.lookup_half, dut.lookup_done, dut.lookup_id,
                 dut.lookup_ready, dut.lookup_error);
      end
      if (trace && dut.fill_buffer_write_valid) begin
        $display("trace %0d: buffer write line %h users %h commit %0d", cycle,
                 dut.fill_buffer_write_line, dut.move_users, dut.move_commit);
      end
      if (trace && dut.icache_install_valid) begin
        $display("trace %0d: install line %h way %0d", cycle, dut.icache_install_line,
                 dut.icache_install_way);
      end
      if (trace && dut.commit_q != 0) $display("trace %0d: commit %h", cycle, dut.commit_q);
      if (trace && fetch_info.valid) begin
        $display("trace %0d: info idx %0d hit %0d way %0d expected %0d", cycle, fetch_info.ftq_idx,
                 fetch_info.hit, fetch_info.way,
                 info_expected.size() != 0 ? int'(info_expected[0].ftq_idx) : -1);
      end
      if (trace && transfer) begin
        $display("trace %0d: window idx %0d pc %h fault %0d", cycle, window.ftq_idx, window.pc,
                 window.fault);
      end
      if (flush || (kill.valid && kill.all)) begin
        expected.delete();
        info_expected.delete();
      end else if (kill.valid) begin
        expect_t      kept[$];
        info_expect_t kept_info[$];
        kept.delete();
        kept_info.delete();
        foreach (expected[i]) begin
          if (age(expected[i].window.ftq_idx, ftq_head) < age(kill.ftq_idx, ftq_head)) begin
            kept.push_back(expected[i]);
          end
        end
        expected = kept;
        foreach (info_expected[i]) begin
          if (age(info_expected[i].ftq_idx, ftq_head) < age(kill.ftq_idx, ftq_head)) begin
            kept_info.push_back(info_expected[i]);
          end
        end
        info_expected = kept_info;
      end
      track_users();
      if (fetch_req.valid && fetch_req_ready) begin
        expect_block(fetch_req, state.satp);
        next_idx = next_of(fetch_req.ftq_idx);
      end
      if (expected.size() == 0) last_progress = cycle;
      if (expected.size() != 0 && cycle - last_progress >= Watchdog) begin
        fail("no window delivered for the watchdog period");
        last_progress = cycle;
      end

      // ----- inputs of the next cycle -----
      event_flush     = 0;
      event_kill_all  = 0;
      event_kill_part = 0;
      kill_idx        = '0;
      inval     <= '0;
      flush_req <= '0;
      kill      <= '0;
      restart   <= '0;

      if (cmd_redirect) begin
        cmd_redirect = 0;
        event_flush  = 1;
        if (cmd_measure) begin
          cmd_measure        = 0;
          measure_redirect   = 1;
          measure_idx        = next_idx;
          redirect_cycle     = cycle + 1;
          redirect_fill_seen = 0;
        end
        pc        = cmd_pc;
        priv      = cmd_priv;
        fetching  = !cmd_alone;
        cmd_alone = 0;
      end else if (random_mode) begin
        int unsigned roll;
        roll = $urandom_range(999);
        if (roll < flush_pm) event_flush = 1;
        else if (roll < flush_pm + kill_all_pm) event_kill_all = 1;
        else if (roll < flush_pm + kill_all_pm + kill_part_pm && expected.size() != 0) begin
          event_kill_part = 1;
          kill_idx = expected[$urandom_range(expected.size()-1)].window.ftq_idx;
        end
        if (event_flush || event_kill_all) pc = random_target(priv);
      end

      if (event_flush) begin
        last_flush = cycle;
        if (cmd_fence_i || (random_mode && $urandom_range(999) < fencei_pm * 10)) begin
          // code written before the fence: lines of the image change
          cmd_fence_i = 0;
          inval.fence_i <= 1'b1;
          foreach (request_count[line]) if ($urandom_range(3) == 0) bump(line);
        end else if (cmd_sfence || (random_mode && $urandom_range(999) < sfence_pm * 10)) begin
          gz_inval_t sfence;
          sfence            = '0;
          sfence.sfence_vma = 1'b1;
          if (cmd_sfence) begin
            sfence.addr_valid = cmd_sfence_addr_valid;
            sfence.addr       = cmd_sfence_addr;
            sfence.asid_valid = cmd_sfence_asid_valid;
            sfence.asid       = cmd_sfence_asid;
          end else begin
            sfence.addr_valid = $urandom_range(1) == 1;
            sfence.addr       = pc;
            sfence.asid_valid = $urandom_range(1) == 1;
            sfence.asid       = satp[59:44];
            // a mode change always comes with a full sfence
            if (!sfence.addr_valid && !sfence.asid_valid && $urandom_range(1) == 1) begin
              satp[63:60] = (satp[63:60] == 4'd8) ? 4'd9 : 4'd8;
            end
          end
          cmd_sfence = 0;
          inval <= sfence;
        end else if (random_mode && $urandom_range(9) == 0) begin
          // an ASID change needs no sfence
          satp[59:44] = 16'($urandom_range(3));
        end
        state.satp <= satp;
      end
      if (random_mode && $urandom_range(999) < domain_pm) flush_req.domain_switch <= 1'b1;
      if (random_mode && $urandom_range(999) < itlb_flush_pm) flush_req.itlb <= 1'b1;

      // A flush or decode correction keeps the head block, which stays in
      // the FTQ, and the new path takes the entry after it.
      if (event_flush || event_kill_all) begin
        gz_ftq_idx_t pos;
        pos = cmd_pos_valid ? cmd_pos : ftq_head;
        cmd_pos_valid = 0;
        next_idx = next_of(pos);
        if (measure_redirect && redirect_cycle == cycle + 1) measure_idx = next_idx;
        if (event_flush) restart <= '{valid: 1'b1, pos: '{ftq_idx: pos, offset: '0}, default: '0};
        if (event_kill_all) kill <= '{valid: 1'b1, all: 1'b1, ftq_idx: pos};
        if (event_flush && cmd_policy_off) begin
          cmd_policy_off = 0;
          policy.deferred_fill <= 1'b0;
        end
        // a policy write is followed by a refetch
        if (event_flush && random_mode && deferred_on && !deferred_strict &&
            $urandom_range(9) == 0) begin
          policy.deferred_fill <= !policy.deferred_fill;
        end
      end
      flush <= event_flush;
      if (event_kill_part) kill <= '{valid: 1'b1, all: 1'b0, ftq_idx: kill_idx};

      // next request: a new path after a redirect, else the held or next one
      // An entry that the head has not passed is never allocated again, so
      // a full FTQ, whose next index equals the head, reads as full.
      in_flight = block_open[next_idx] ? FtqEntries : age(next_idx, ftq_head);
      if (event_flush || event_kill_all || event_kill_part) begin
        if (event_kill_part) begin
          next_idx = kill_idx;
          pc       = expected[0].window.start_pc;
          foreach (expected[i])
          if (expected[i].window.ftq_idx == kill_idx) pc = expected[i].window.start_pc;
        end
        request = make_block(pc, priv, 1'b1, next);
        request.ftq_idx = next_idx;
        fetch_req <= request;
        pc = next;
      end else if (fetch_req.valid && !fetch_req_ready) begin
        fetch_req <= fetch_req;
      end else if (fetching && in_flight < max_blocks && in_flight < FtqEntries) begin
        if (script.size() != 0) begin
          script_t step;
          step = script.pop_front();
          pc   = step.pc;
          priv = step.priv;
        end
        request = make_block(pc, priv, 1'b0, next);
        fetch_req <= request;
        pc = next;
        if (!random_mode) begin
          if (blocks_left <= 1) fetching = 0;
          else blocks_left--;
        end
      end else begin
        fetch_req <= '0;
      end

      window_ready <= $urandom_range(99) < window_ready_pct;

      // oldest block still in this unit, held in place by a flush
      if (expected.size() != 0) ftq_head <= expected[0].window.ftq_idx;
      else ftq_head <= next_idx;
      if (event_flush || event_kill_all) ftq_head <= ftq_head;
      if (event_kill_part)
        ftq_head <= (expected.size() != 0) ? expected[0].window.ftq_idx : next_idx;
      if (head_hold) ftq_head <= head_hold_idx;
    end
  end

  // ===========================================================================
  // I-cache contents and the invalidation report
  // ===========================================================================

  // Lines enter the model at the install write, seen inside the unit, and
  // leave it only through a report. The report itself is worked out here.
  bit          held_valid     [Sets][Ways];
  gz_pline_t   held_line      [Sets][Ways];
  bit          install_open;
  int unsigned install_set;
  int unsigned install_way;
  int unsigned reports_all;
  int unsigned reports_snoop;
  int unsigned reports_evict;
  int unsigned installs_seen;

  function automatic void held_clear();
    foreach (held_valid[set, way]) held_valid[set][way] = 0;
    install_open = 0;
  endfunction

  function automatic int held_way(input gz_pline_t line);
    int unsigned set;
    set = int'(line[5:0]);
    for (int way = 0; way < int'(Ways); way++) begin
      if (held_valid[set][way] && held_line[set][way] == line) return way;
    end
    return -1;
  endfunction

  // a valid bit that differs from the model was set or cleared unreported
  function automatic void compare_held();
    for (int set = 0; set < int'(Sets); set++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        if (dut.u_tags.valid_q[set][way] !== held_valid[set][way]) begin
          fail($sformatf("I-cache set %0d way %0d valid %b, model %b (line %h)", set, way,
                         dut.u_tags.valid_q[set][way], held_valid[set][way],
                         held_line[set][way]));
          held_valid[set][way] = dut.u_tags.valid_q[set][way];
        end else if (held_valid[set][way] &&
                     dut.u_tags.tag_q[set][way] !== held_line[set][way][49:6]) begin
          fail($sformatf("I-cache set %0d way %0d holds tag %h, model line %h", set, way,
                         dut.u_tags.tag_q[set][way], held_line[set][way]));
        end
      end
    end
  endfunction

  // A reported hit must name a way that holds the line until this cycle's
  // report, so the micro-op cache can match every later invalidation.
  int unsigned infos_checked;
  int unsigned info_hits;
  int unsigned info_next_hits;
  int unsigned info_next_pages;
  int unsigned info_uopc;
  int unsigned info_fill_buffer;

  function automatic bit holds(input gz_pline_t line, input logic [2:0] way);
    return held_valid[line[5:0]][way] && held_line[line[5:0]][way] == line;
  endfunction

  function automatic void check_info(input gz_fetch_info_t got);
    info_expect_t item;
    gz_pline_t    line;
    bit           same_page;
    if (info_expected.size() == 0) begin
      fail($sformatf("report for block %0d with none expected", got.ftq_idx));
      return;
    end
    item = info_expected.pop_front();
    infos_checked++;
    if (got.ftq_idx != item.ftq_idx) begin
      fail($sformatf("report for block %0d, expected block %0d", got.ftq_idx, item.ftq_idx));
      return;
    end
    if (item.uopc) info_uopc++;
    if (got.itlb_ok != (item.fault == FaultNone)) begin
      fail($sformatf("block %0d itlb_ok %0d, expected fault %0d", got.ftq_idx, got.itlb_ok,
                     item.fault));
      return;
    end
    if (!got.itlb_ok) return;
    line = item.line;
    if (item.has_alt && got.hit && holds(item.alt_line, got.way)) line = item.alt_line;
    same_page = line[5:0] != 6'h3f;
    if (got.hit) begin
      info_hits++;
      if (!holds(line, got.way)) begin
        fail($sformatf("block %0d reports line %h in way %0d, which does not hold it",
                       got.ftq_idx, line, got.way));
      end
    end else if (info_strict && held_way(line) >= 0) begin
      fail($sformatf("block %0d reports a miss on line %h held in way %0d", got.ftq_idx, line,
                     held_way(line)));
    end
    if (got.next_hit && !same_page) begin
      info_next_hits++;
      info_next_pages++;
      if (!item.next_valid || !(holds(item.next_line, got.next_way) ||
                                (item.next_has_alt && holds(item.next_alt_line, got.next_way)))) begin
        fail($sformatf("block %0d reports the line after its page, %h, in way %0d, which does not hold it",
                       got.ftq_idx, item.next_line, got.next_way));
      end
    end else if (got.next_hit) begin
      info_next_hits++;
      if (!holds(line + 1, got.next_way)) begin
        fail($sformatf("block %0d reports next line %h in way %0d, which does not hold it",
                       got.ftq_idx, line + 1, got.next_way));
      end
    end else if (info_strict && same_page && held_way(line + 1) >= 0) begin
      fail($sformatf("block %0d reports a miss on next line %h held in way %0d", got.ftq_idx,
                     line + 1, held_way(line + 1)));
    end
    if (got.fill_buffer) begin
      info_fill_buffer++;
      if (got.hit) fail($sformatf("block %0d reports both a cache and a buffer hit", got.ftq_idx));
    end
  endfunction

  // the unit matches a snoop in the cycle after it takes it
  bit        snoop_taken;
  gz_pline_t snoop_taken_line;

  always @(posedge clk) begin
    if (!rst_ni) begin
      held_clear();
      snoop_taken = 0;
    end else begin
      bit          all_now;
      bit          snoop_now;
      gz_pline_t   snoop_now_line;
      int          snoop_way;
      bit          want_valid;
      bit          want_all;
      int unsigned want_set;
      int unsigned want_way;

      compare_held();
      if (fetch_info.valid) check_info(fetch_info);

      // report of this cycle
      all_now          = inval.fence_i || inval.sfence_vma;
      snoop_now        = snoop_taken;
      snoop_now_line   = snoop_taken_line;
      snoop_way        = snoop_now ? held_way(snoop_now_line) : -1;
      snoop_taken      = snoop.valid && snoop_ready;
      snoop_taken_line = snoop.line;
      want_valid = 0;
      want_all   = 0;
      want_set   = 0;
      want_way   = 0;
      if (dut.evict && snoop_now) fail("eviction started in a snoop cycle");
      if (all_now) begin
        want_valid = 1;
        want_all   = 1;
      end else if (snoop_way >= 0) begin
        want_valid = 1;
        want_set   = int'(snoop_now_line[5:0]);
        want_way   = snoop_way;
      end else if (dut.evict && held_valid[dut.evict_set][dut.evict_way]) begin
        want_valid = 1;
        want_set   = int'(dut.evict_set);
        want_way   = int'(dut.evict_way);
      end
      if (icache_inval_valid !== want_valid ||
          (want_valid && icache_inval_all !== want_all) ||
          (want_valid && !want_all &&
           (int'(icache_inval_set) != want_set || int'(icache_inval_way) != want_way))) begin
        fail($sformatf(
             "I-cache report %b all %b set %0d way %0d, model %b all %b set %0d way %0d",
             icache_inval_valid,
             icache_inval_all,
             icache_inval_set,
             icache_inval_way,
             want_valid,
             want_all,
             want_set,
             want_way
             ));
      end
      if (want_all) reports_all++;
      else if (snoop_way >= 0) reports_snoop++;
      else if (want_valid) reports_evict++;

      // contents after the edge
      if (all_now) begin
        held_clear();
      end else begin
        if (snoop_way >= 0) held_valid[snoop_now_line[5:0]][snoop_way] = 0;
        if (dut.evict) begin
          int lowest;
          lowest = -1;
          for (int way = int'(Ways) - 1; way >= 0; way--) begin
            if (!held_valid[dut.evict_set][way]) lowest = way;
          end
          if (lowest >= 0 && int'(dut.evict_way) != lowest) begin
            fail($sformatf("victim way %0d in set %0d, lowest invalid way is %0d", dut.evict_way,
                           dut.evict_set, lowest));
          end
          held_valid[dut.evict_set][dut.evict_way] = 0;
          install_open = 1;
          install_set  = int'(dut.evict_set);
          install_way  = int'(dut.evict_way);
        end
        if (dut.install) begin
          gz_pline_t line;
          line = dut.install_line;
          installs_seen++;
          if (!install_open || install_set != int'(line[5:0]) ||
              install_way != int'(dut.install_way)) begin
            fail($sformatf("line %h installed in way %0d without its eviction", line,
                           dut.install_way));
          end
          if (held_way(line) >= 0) fail($sformatf("line %h installed twice", line));
          if (!request_count.exists(line)) fail($sformatf("line %h never requested", line));
          held_valid[line[5:0]][dut.install_way] = 1;
          held_line[line[5:0]][dut.install_way]  = line;
          install_open                           = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Deferred fill: users of each line
  // ===========================================================================

  // A block uses the lines of its windows from its acceptance until it is
  // squashed or the head passes it. A line may enter the fill buffer only
  // while a live block uses it, and with deferred fill on it may enter the
  // cache only after a block that used it has committed.

  function automatic bit line_in_use(input gz_pline_t line);
    for (int b = 0; b < int'(FtqEntries); b++) begin
      if (block_live[b]) begin
        foreach (block_lines[b][k]) if (block_lines[b][k] == line) return 1;
      end
    end
    return 0;
  endfunction

  function automatic void squash_block(input int b);
    if (trace && block_live[b]) $display("trace %0d: tb squash %0d", cycle, b);
    if (block_live[b]) blocks_squashed++;
    block_live[b] = 0;
    block_open[b] = 0;
    block_lines[b].delete();
  endfunction

  function automatic bit committed_since_request(input gz_pline_t line);
    return line_committed.exists(line) &&
        (!line_requested.exists(line) || line_committed[line] >= line_requested[line]);
  endfunction

  // The unit applies a squash or a commit one cycle after it is presented,
  // so the writes of a cycle are checked against the users before its own
  // events, and the block accepted in it is added after them.
  function automatic void track_users();
    // The first miss entry of the line allocated for a fetch since its last
    // install. A prefetch has no user and is not counted, and a later entry
    // is not either, because the copy already buffered may be the one that
    // is installed.
    if (dut.u_miss.allocate && !line_requested.exists(dut.lookup_line)) begin
      line_requested[dut.lookup_line] = cycle;
    end

    if (dut.fill_buffer_write_valid) begin
      buffer_writes++;
      if (!line_in_use(dut.fill_buffer_write_line) &&
          !committed_since_request(dut.fill_buffer_write_line)) begin
        fail($sformatf("line %h written into the fill buffer with no live or committed user",
                       dut.fill_buffer_write_line));
      end
    end
    if (deferred_strict && dut.icache_install_valid) begin
      deferred_installs++;
      if (!committed_since_request(dut.icache_install_line)) begin
        fail($sformatf("line %h installed with no user committed since it was requested",
                       dut.icache_install_line));
      end
    end
    if (dut.icache_install_valid) line_requested.delete(dut.icache_install_line);
    for (gz_ftq_idx_t idx = head_before; idx != ftq_head; idx = next_of(idx)) begin
      if (trace) begin
        $display("trace %0d: tb commit %0d live %0d lines %p", cycle, idx, block_live[idx],
                 block_lines[idx]);
      end
      if (block_live[idx]) begin
        blocks_committed++;
        foreach (block_lines[idx][k]) line_committed[block_lines[idx][k]] = cycle;
      end
      block_live[idx] = 0;
      block_open[idx] = 0;
      block_lines[idx].delete();
    end
    for (int b = 0; b < int'(FtqEntries); b++) begin
      gz_ftq_idx_t idx;
      idx = gz_ftq_idx_t'(b);
      if (flush && (!restart.valid ||
                    age(idx, ftq_head) > age(restart.pos.ftq_idx, ftq_head))) begin
        squash_block(b);
      end
      if (kill.valid && (kill.all ? age(idx, ftq_head) > age(kill.ftq_idx, ftq_head) :
                                    age(idx, ftq_head) >= age(kill.ftq_idx, ftq_head))) begin
        squash_block(b);
      end
    end
    head_before = ftq_head;
  endfunction

  // ===========================================================================
  // Directed steps
  // ===========================================================================

  task automatic redirect(input logic [63:0] target, input gz_priv_e level, input int blocks);
    @(negedge clk);
    cmd_redirect = 1;
    cmd_pc       = target;
    cmd_priv     = level;
    blocks_left  = blocks;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((fetching || expected.size() != 0 || info_expected.size() != 0 || fetch_req.valid) &&
               waited < 5000);
    if (waited >= 5000) fail("fetch did not drain");
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_requests(input gz_pline_t line, input int unsigned count);
    int unsigned seen;
    seen = request_count.exists(line) ? request_count[line] : 0;
    if (seen != count)
      fail($sformatf("line %h requested %0d times, expected %0d", line, seen, count));
  endtask

  task automatic wait_request(input gz_pline_t line, input int unsigned count);
    int unsigned waited;
    waited = 0;
    while ((!request_count.exists(
        line
    ) || request_count[line] < count) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 2000) fail($sformatf("line %h never requested", line));
  endtask

  // a plain 4 KiB page from the start of the map
  function automatic region_t plain_page();
    for (int i = 0; i < 11; i++) begin
      if (i % 5 != 0) return regions[i];
    end
    return regions[1];
  endfunction

  task automatic test_dr5();
    gz_pline_t line;
    gz_pline_t wrong;
    // error on a prefetch, then a demand fetch of that line
    line = 50'h1000_0000 >> 6;
    error_next[line+1] = 1;
    redirect(64'h1000_0000, PrivM, 1);
    drain();
    wait_request(line + 1, 1);
    idle(120);
    if (!error_last_beat.exists(line + 1)) fail("prefetch of the next line was not errored");
    redirect(64'h1000_0040, PrivM, 1);
    drain();
    expect_requests(line + 1, 2);

    // error on a wrong-path demand miss, then the correct path
    wrong = 50'h1000_4000 >> 6;
    error_next[wrong] = 1;
    redirect(64'h1000_4000, PrivM, 1);
    idle(6);
    redirect(64'h1000_8000, PrivM, 1);
    drain();
    idle(120);
    if (!error_last_beat.exists(wrong)) fail("wrong-path line was not errored");
    redirect(64'h1000_4000, PrivM, 1);
    drain();
    expect_requests(wrong, 2);
    redirect(64'h1000_4000, PrivM, 1);
    drain();
    expect_requests(wrong, 2);
  endtask

  task automatic test_dr11();
    // warm four lines, then redirect to them while a cold stream fills
    redirect(64'h1000_0000, PrivM, 4);
    drain();
    idle(100);
    for (int trial = 0; trial < 24; trial++) begin
      int unsigned waited;
      // snoops start once the warm lines have left the L2 model's recent list
      if (trial == 2) snoop_pct = 200;
      redirect(64'h2000_0800 + 64'(trial) * 64'h1000, PrivM, 12);
      // the measured redirect must not be taken for this one
      @(negedge clk);
      waited = 0;
      while (!(l2_rsp.valid && l2_rsp.beat) && waited < 500) begin
        @(negedge clk);
        waited++;
      end
      cmd_measure = 1;
      redirect(64'h1000_0000 + 64'(trial % 4) * 64, PrivM, 1);
      drain();
      idle(60);
    end
    snoop_pct = 0;
    if (redirect_with_fill == 0) fail("no redirect met a pending fill");
    $display("FIGURE redirect_to_window_cycles %0d", redirect_latency);
    $display("FIGURE redirect_trials_with_fill_pending %0d of %0d", redirect_with_fill,
             redirect_trials);
  endtask

  task automatic test_snoop_pending();
    gz_pline_t line;
    line = 50'h1000_c000 >> 6;
    // the first block waits on the miss, the second starts after the snoop
    redirect(64'h1000_c000, PrivM, 1);
    wait_request(line, 1);
    snoop_now.push_back(line);
    idle(3);
    script.push_back('{pc: 64'h1000_c000, priv: PrivM, jump: 1});
    blocks_left = 1;
    fetching    = 1;
    drain();
    expect_requests(line, 2);
    idle(100);
    redirect(64'h1000_c000, PrivM, 1);
    drain();
    expect_requests(line, 2);
    if (version_of(line) != 1) fail("snoop did not reach the line");
  endtask

  task automatic test_fencei_pending();
    gz_pline_t line;
    line = 50'h1001_0000 >> 6;
    redirect(64'h1001_0000, PrivM, 1);
    wait_request(line, 1);
    idle(2);
    cmd_fence_i = 1;
    redirect(64'h1001_0000, PrivM, 1);
    @(negedge clk);
    if (version_of(line) != 1) bump(line);
    drain();
    expect_requests(line, 2);
    idle(100);
    redirect(64'h1001_0000, PrivM, 1);
    drain();
    expect_requests(line, 2);
  endtask

  task automatic test_sfence_walk();
    region_t         page;
    logic     [55:0] table_addr;
    logic     [63:0] pte;
    gz_priv_e        level;
    page = plain_page();
    level = page.user ? PrivU : PrivS;
    walk_lat_min = 60;
    walk_lat_max = 80;
    redirect(page.va, level, 1);
    while (!(walk_req.valid && walk_req_ready)) @(negedge clk);
    idle(2);
    // remap the page to a new frame while the walk is out
    table_addr = leaf_table(satp[63:60] == 4'd9 ? root_sv48 : root_sv39,
                            satp[63:60] == 4'd9 ? 4 : 3, page.va, 0);
    table_addr = table_addr + 56'(page.va[20:12]) * 8;
    pte = read_word(table_addr);
    words[table_addr] = {pte[63:54], frame(0), pte[9:0]};
    cmd_sfence = 1;
    cmd_sfence_addr_valid = 1;
    cmd_sfence_addr = page.va;
    redirect(page.va, level, 1);
    drain();
    walk_lat_min          = 0;
    walk_lat_max          = 20;
    // and now unmapped
    words[table_addr]     = 64'h0;
    cmd_sfence            = 1;
    cmd_sfence_addr_valid = 0;
    redirect(page.va, level, 1);
    drain();
    if (page_faults_seen == 0) fail("unmapped page gave no page fault");
  endtask

  // ===========================================================================
  // sfence.vma after a remap
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_ni && walk_req.valid && walk_req_ready) begin
      if (walks_seen.exists({walk_req.asid, walk_req.vpn})) begin
        walks_seen[{walk_req.asid, walk_req.vpn}]++;
      end else begin
        walks_seen[{walk_req.asid, walk_req.vpn}] = 1;
      end
    end
  end

  // gives a 4 KiB page a new frame in both table sets
  function automatic void remap(input region_t page);
    logic [43:0] ppn;
    logic [55:0] pte_addr;
    logic [63:0] pte;
    ppn = frame(0);
    for (int sv48 = 0; sv48 < 2; sv48++) begin
      pte_addr = leaf_table(sv48 ? root_sv48 : root_sv39, sv48 ? 4 : 3, page.va, 0) +
          56'(page.va[20:12]) * 8;
      pte = read_word(pte_addr);
      words[pte_addr] = {pte[63:54], ppn, pte[9:0]};
    end
  endfunction

  task automatic visit(input region_t page, input logic [15:0] asid, input string step);
    satp[59:44] = asid;
    redirect(page.va, page.user ? PrivU : PrivS, 1);
    drain();
    foreach (walks_seen[key]) begin
      if (!walks_expected.exists(key) || walks_expected[key] != walks_seen[key]) begin
        fail($sformatf("%s: ASID %0d page %h walked %0d times, expected %0d", step, key[51:36],
                       {key[35:0], 12'h0}, walks_seen[key],
                       walks_expected.exists(key) ? walks_expected[key] : 0));
        walks_seen[key] = walks_expected.exists(key) ? walks_expected[key] : 0;
      end
    end
    foreach (walks_expected[key]) begin
      if (!walks_seen.exists(key)) begin
        fail($sformatf("%s: ASID %0d page %h never walked", step, key[51:36], {key[35:0], 12'h0}));
        walks_seen[key] = walks_expected[key];
      end
    end
  endtask

  // the pulse goes out with the next visit's redirect
  task automatic sfence(input bit by_addr, input region_t page, input bit by_asid,
                        input logic [15:0] asid);
    cmd_sfence            = 1;
    cmd_sfence_addr_valid = by_addr;
    cmd_sfence_addr       = page.va;
    cmd_sfence_asid_valid = by_asid;
    cmd_sfence_asid       = asid;
    itlb_sfence(by_addr, page.va, by_asid, asid);
  endtask

  task automatic test_sfence_remap();
    region_t     a;
    region_t     b;
    region_t     c;
    region_t     g;
    logic [15:0] x;
    logic [15:0] y;
    a = regions[1];
    b = regions[2];
    c = regions[3];
    g = regions[5];
    x = satp[59:44];
    y = x + 16'd1;
    itlb_model_on = 1;

    // entries under two ASIDs and one global entry
    visit(a, x, "warm");
    visit(b, x, "warm");
    visit(g, x, "warm");
    visit(b, y, "warm");
    visit(c, y, "warm");
    visit(g, y, "warm");

    // address only
    remap(a);
    sfence(1, a, 0, 0);
    visit(a, x, "address");
    visit(b, x, "address");
    visit(g, x, "address");
    visit(b, y, "address");

    // ASID only
    remap(c);
    sfence(0, a, 1, y);
    visit(c, y, "asid");
    visit(b, y, "asid");
    visit(g, y, "asid");
    visit(b, x, "asid");
    visit(a, x, "asid");

    // address and ASID: the other ASID keeps its stale entry
    remap(b);
    sfence(1, b, 1, y);
    visit(b, y, "both");
    visit(c, y, "both");
    visit(b, x, "both");
    visit(a, x, "both");

    // global entry: kept unless the address alone is named
    remap(g);
    sfence(0, a, 1, x);
    visit(g, x, "global");
    visit(a, x, "global");
    sfence(1, g, 1, y);
    visit(g, y, "global");
    sfence(1, g, 0, 0);
    visit(g, x, "global");
    visit(c, y, "global");

    // no operands
    sfence(0, a, 0, 0);
    visit(c, y, "all");
    visit(b, x, "all");
    visit(g, y, "all");
    itlb_model_on = 0;
    if (walks_expected.size() == 0) fail("no walk was expected");
  endtask

  // ===========================================================================
  // Protocol model cases
  // ===========================================================================

  // Events of one watched line, by the cycle in which they happened
  gz_pline_t   watch_line;
  int unsigned watch_id;
  int unsigned watch_requests;
  bit          watch_prefetch;
  longint      watch_second_request;
  longint      watch_beat     [2];
  longint      watch_lookup;
  bit          watch_joined;
  longint      watch_accept;
  longint      watch_snoop;
  longint      watch_fence;
  longint      watch_evict;
  longint      watch_install;
  int unsigned watch_installs;
  longint      watch_flush;
  longint      watch_buffer;
  longint      watch_buffer_try;
  int unsigned watch_buffers;
  logic [23:0] watch_buffer_users;
  bit          watch_buffer_commit;
  longint      watch_head_pass;
  gz_ftq_idx_t watch_block;
  longint      watch_report;
  int unsigned watch_report_way;
  longint      watch_info;
  bit          watch_info_hit;
  int unsigned watch_info_way;
  longint      watch_move_done;
  longint      watch_unused;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (l2_req.valid && l2_req_ready) begin
        if (l2_req.line == watch_line) begin
          watch_requests++;
          if (watch_requests == 1) begin
            watch_id       = int'(l2_req.id);
            watch_prefetch = l2_req.prefetch;
          end
          if (watch_requests == 2) watch_second_request = cycle;
        end
      end
      // beats of the first request only
      if (l2_rsp.valid && watch_requests != 0 && int'(l2_rsp.id) == watch_id &&
          watch_beat[l2_rsp.beat] < 0) begin
        watch_beat[l2_rsp.beat] = cycle;
      end
      if (dut.lookup && dut.lookup_done && dut.lookup_line == watch_line) begin
        watch_lookup = cycle;
        watch_joined = dut.u_miss.joined;
      end
      if (fetch_req.valid && fetch_req_ready) watch_accept = cycle;
      if (snoop.valid && snoop_ready && snoop.line == watch_line) watch_snoop = cycle;
      if (flush && inval.fence_i) watch_fence = cycle;
      if (flush) watch_flush = cycle;
      if (dut.u_fill.entry_write && dut.move_line == watch_line) watch_buffer_try = cycle;
      if (dut.fill_buffer_write_valid && dut.fill_buffer_write_line == watch_line) begin
        watch_buffer        = cycle;
        watch_buffers++;
        watch_buffer_users  = dut.move_users;
        watch_buffer_commit = dut.move_commit;
      end
      if (dut.commit_q[watch_block] && watch_head_pass < 0) watch_head_pass = cycle;
      if (icache_inval_valid && !icache_inval_all && icache_inval_set == watch_line[5:0] &&
          watch_report < 0) begin
        watch_report     = cycle;
        watch_report_way = int'(icache_inval_way);
      end
      if (fetch_info.valid && watch_info < 0) begin
        watch_info     = cycle;
        watch_info_hit = fetch_info.hit;
        watch_info_way = int'(fetch_info.way);
      end
      if (dut.evict && dut.probe_line == watch_line) watch_evict = cycle;
      // the first move of the line, and the first cycle its entry is movable
      // with no user and no commit
      if (dut.u_miss.move_active_q && dut.move_done && dut.move_line == watch_line &&
          watch_move_done < 0) begin
        watch_move_done = cycle;
      end
      for (int i = 0; i < int'(Cfg.MissEntries); i++) begin
        if (dut.u_miss.movable[i] && dut.u_miss.users_kept[i] == '0 &&
            !dut.u_miss.committed_d[i] && dut.u_miss.line_q[i] == watch_line &&
            watch_unused < 0) begin
          watch_unused = cycle;
        end
      end
      if (dut.install && dut.install_line == watch_line) begin
        watch_install = cycle;
        watch_installs++;
      end
    end
  end

  task automatic watch(input gz_pline_t line);
    watch_line           = line;
    watch_requests       = 0;
    watch_prefetch       = 0;
    watch_second_request = -1;
    watch_beat[0]        = -1;
    watch_beat[1]        = -1;
    watch_lookup         = -1;
    watch_joined         = 0;
    watch_accept         = -1;
    watch_snoop          = -1;
    watch_fence          = -1;
    watch_evict          = -1;
    watch_install        = -1;
    watch_installs       = 0;
    watch_flush          = -1;
    watch_buffer         = -1;
    watch_buffer_try     = -1;
    watch_buffers        = 0;
    watch_buffer_users   = '0;
    watch_buffer_commit  = 0;
    watch_head_pass      = -1;
    watch_report         = -1;
    watch_info           = -1;
    watch_move_done      = -1;
    watch_unused         = -1;
  endtask

  // a fresh line in its own set for every trial
  function automatic logic [63:0] trial_va(input int unsigned case_number,
                                           input int unsigned trial);
    return 64'h2000_0000 + 64'(case_number) * 64'h10_0000 + 64'(trial) * 64'h1040;
  endfunction

  // one block of a single window, presented in the next cycle
  task automatic present(input logic [63:0] start);
    script.push_back('{pc: start, priv: PrivM, jump: 0});
    blocks_left = 1;
    fetching    = 1;
  endtask

  // Block A alone misses on its line. Both beats of the line and of the
  // prefetched next line are held until the trial lets them out.
  task automatic open_miss(input logic [63:0] va);
    gz_pline_t line;
    line = va[55:6];
    watch(line);
    beats_allowed[line]   = 0;
    beats_allowed[line+1] = 0;
    cmd_alone             = 1;
    redirect(va, PrivM, 1);
    wait_request(line, 1);
    idle(4);
  endtask

  task automatic close_trial(input gz_pline_t line);
    beats_allowed[line]   = 2;
    beats_allowed[line+1] = 2;
    drain();
    idle(40);
    beats_allowed.delete(line);
    beats_allowed.delete(line + 1);
  endtask

  function automatic void expect_offset(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("case not reached: %s is %0d, expected %0d", what, got, want));
  endfunction

  // 6.1: B joins after beat 0 and at least a cycle before beat 1
  task automatic test_late_join();
    int unsigned trial;
    trial     = 0;
    block_end = 7;
    for (int join_offset = -2; join_offset <= 2; join_offset++) begin
      for (int beat1_offset = -2; beat1_offset <= 2; beat1_offset++) begin
        logic [63:0] va;
        gz_pline_t   line;
        int unsigned data_before;
        va          = trial_va(1, trial++);
        line        = va[55:6];
        data_before = windows_with_data;
        open_miss(va);
        // B looks up four cycles after its step, beats one cycle after theirs
        for (int step = 0; step <= 16; step++) begin
          @(negedge clk);
          if (step == 3 + join_offset) present(va);
          if (step == 4) beats_allowed[line] = 1;
          if (step == 9 + join_offset + beat1_offset) beats_allowed[line] = 2;
        end
        close_trial(line);
        expect_offset("B lookup after beat 0", watch_lookup - watch_beat[0], 2 + join_offset);
        expect_offset("beat 1 after B lookup", watch_beat[1] - watch_lookup, 3 + beat1_offset);
        if (!watch_joined) fail("B did not join the pending miss");
        expect_requests(line, 1);
        if (windows_with_data != data_before + 2) fail("A and B were not both served with data");
      end
    end
    $display("FIGURE late_join_trials %0d", trial);
  endtask

  // 6.2: beat 0 arrives in the cycle of B's F2, swept around it
  task automatic test_join_beat_cycle();
    int unsigned trial;
    trial     = 0;
    block_end = 7;
    for (int beat0_offset = -2; beat0_offset <= 2; beat0_offset++) begin
      logic [63:0] va;
      gz_pline_t   line;
      int unsigned data_before;
      va          = trial_va(2, trial++);
      line        = va[55:6];
      data_before = windows_with_data;
      open_miss(va);
      for (int step = 0; step <= 16; step++) begin
        @(negedge clk);
        if (step == 3) present(va);
        if (step == 5 + beat0_offset) beats_allowed[line] = 1;
        if (step == 11 + beat0_offset) beats_allowed[line] = 2;
      end
      close_trial(line);
      expect_offset("beat 0 after B's F2", watch_beat[0] - (watch_accept + 2), beat0_offset);
      expect_requests(line, 1);
      if (windows_with_data != data_before + 2) fail("A and B were not both served with data");
    end
    $display("FIGURE join_beat_cycle_trials %0d", trial);
  endtask

  // 6.3: B joins the prefetch of the next line, whose beat 0 is errored
  task automatic test_joined_prefetch_error();
    int unsigned trial;
    trial     = 0;
    block_end = 7;
    for (int beat0_offset = -2; beat0_offset <= 2; beat0_offset++) begin
      logic [63:0] va;
      gz_pline_t   line;
      gz_pline_t   next;
      int unsigned faults_before;
      va            = trial_va(3, trial++);
      line          = va[55:6];
      next          = line + 1;
      faults_before = access_faults_seen;
      beats_allowed[line] = 0;
      beats_allowed[next] = 0;
      error_next[next]    = 1;
      watch(next);
      cmd_alone = 1;
      redirect(va, PrivM, 1);
      wait_request(next, 1);
      idle(4);
      for (int step = 0; step <= 16; step++) begin
        @(negedge clk);
        if (step == 1) present(va + 64);
        if (step == 6 + beat0_offset) beats_allowed[next] = 1;
        if (step == 8 + beat0_offset) beats_allowed[next] = 2;
      end
      close_trial(line);
      if (!watch_prefetch) fail("the next line was not requested as a prefetch");
      expect_offset("beat 0 after B lookup", watch_beat[0] - watch_lookup, 2 + beat0_offset);
      if (!watch_joined) fail("B did not join the prefetch");
      expect_requests(next, 1);
      if (access_faults_seen != faults_before + 1) fail("B got no access fault");
      if (watch_installs != 0 || held_way(next) >= 0) fail("errored prefetch line installed");
    end
    $display("FIGURE joined_prefetch_error_trials %0d", trial);
  endtask

  // 6.5: a snoop with the last beat, and with the install of the line
  task automatic test_snoop_last_beat();
    int unsigned trial;
    trial     = 0;
    block_end = 7;
    for (int variant = 0; variant < 2; variant++) begin
      for (int snoop_offset = -2; snoop_offset <= 2; snoop_offset++) begin
        logic [63:0] va;
        gz_pline_t   line;
        int unsigned data_before;
        int unsigned snoop_step;
        va          = trial_va(5, trial++);
        line        = va[55:6];
        data_before = windows_with_data;
        // Beat 1 at step 6, and the final install write three cycles later.
        // With deferred fill the line is written into the fill buffer four
        // cycles after beat 1 instead.
        snoop_step  = (variant == 0 ? 6 : (deferred_on ? 10 : 9)) + snoop_offset;
        open_miss(va);
        for (int step = 0; step <= 16; step++) begin
          @(negedge clk);
          if (step == 2) beats_allowed[line] = 1;
          if (step == 6) beats_allowed[line] = 2;
          if (step == snoop_step) snoop_now.push_back(line);
        end
        if (held_way(line) >= 0) fail("snooped line valid after the snoop");
        if (deferred_on && buffered(line)) fail("snooped line still buffered after the snoop");
        if (watch_install >= watch_snoop) fail("line installed in or after the snoop cycle");
        expect_offset("snoop after beat 1", watch_snoop - watch_beat[1], snoop_step - 6);
        // a snoop before the last cycle of the move closes it first
        if (variant == 1 && deferred_on && snoop_offset >= 0) begin
          expect_offset("buffer write after beat 1", watch_buffer_try - watch_beat[1], 4);
        end else if (variant == 1 && deferred_on) begin
          if (watch_buffers != 0) fail("line buffered after an earlier snoop");
        end else if (variant == 1) begin
          expect_offset("eviction after beat 1", watch_evict - watch_beat[1], 1);
        end
        close_trial(line);
        // the next fetch sees the data written before the snoop
        present(va);
        drain();
        expect_requests(line, 2);
        if (version_of(line) != 1) fail("snoop did not reach the line");
        if (windows_with_data != data_before + 2) fail("the fetch after the snoop got no data");
        idle(40);
      end
    end
    $display("FIGURE snoop_last_beat_trials %0d", trial);
  endtask

  // 6.7: beat 1 in the cycle of a fence.i redirect, swept around it
  task automatic test_fencei_last_beat();
    int unsigned trial;
    trial     = 0;
    block_end = 7;
    for (int beat1_offset = -2; beat1_offset <= 2; beat1_offset++) begin
      logic [63:0] va;
      gz_pline_t   line;
      int unsigned data_before;
      va          = trial_va(7, trial++);
      line        = va[55:6];
      data_before = windows_with_data;
      open_miss(va);
      for (int step = 0; step <= 16; step++) begin
        @(negedge clk);
        if (step == 2) beats_allowed[line] = 1;
        if (step == 6 + beat1_offset) beats_allowed[line] = 2;
        if (step == 6) begin
          // code written before the fence, fetched again by the redirect
          bump(line);
          cmd_fence_i  = 1;
          cmd_alone    = 1;
          cmd_redirect = 1;
          cmd_pc       = va;
          cmd_priv     = PrivM;
        end
      end
      if (held_way(line) >= 0) fail("line valid after the fence");
      close_trial(line);
      expect_offset("beat 1 after the fence", watch_beat[1] - watch_fence, beat1_offset);
      expect_requests(line, 2);
      if (watch_installs != 0 && watch_install < watch_second_request) begin
        fail("line requested before the fence was installed");
      end
      if (windows_with_data != data_before + 2) fail("A or the fetch after the fence got no data");
    end
    $display("FIGURE fencei_last_beat_trials %0d", trial);
  endtask

  // ===========================================================================
  // ITLB entries that overlap after a table change
  // ===========================================================================

  // Neither change is followed by sfence.vma, so a fetch may use either
  // mapping, but never a frame that neither one gives.
  task automatic test_itlb_overlap();
    logic [63:0] base;
    logic [63:0] other;
    logic [43:0] small_ppn;
    logic [43:0] super_ppn;
    logic [43:0] first_ppn;
    logic [43:0] second_ppn;
    logic [ 9:0] flags;
    logic [15:0] asid;
    int unsigned data_before;
    flags = PteV | PteR | PteX | PteA;
    asid  = satp[59:44];

    // a 2 MiB page laid over a cached 4 KiB entry
    base       = 64'h7000_0000;
    small_ppn  = 44'h40_0101;
    super_ppn  = 44'h40_0200;
    map_both(base + 64'h3000, 0, small_ppn, flags, 10'h0);
    redirect(base + 64'h3000, PrivS, 1);
    drain();
    map_both(base, 1, super_ppn, flags, 10'h0);
    alt_frame[(base + 64'h3000) >> 12] = small_ppn;
    redirect(base + 64'h5000, PrivS, 1);
    drain();
    data_before = windows_with_data;
    redirect(base + 64'h3000, PrivS, 1);
    drain();
    if (windows_with_data < data_before + 2) fail("superpage: the page under both entries gave no data");

    // a global page over a non-global entry of another ASID
    other      = 64'h7100_0000;
    first_ppn  = 44'h40_0001;
    second_ppn = 44'h40_0002;
    map_both(other, 0, first_ppn, flags, 10'h0);
    redirect(other, PrivS, 1);
    drain();
    map_both(other, 0, second_ppn, flags | PteG, 10'h0);
    alt_frame[other >> 12] = first_ppn;
    satp[59:44] = asid + 16'd1;
    redirect(other, PrivS, 1);
    drain();
    satp[59:44] = asid;
    data_before = windows_with_data;
    redirect(other, PrivS, 1);
    drain();
    if (windows_with_data < data_before + 2) fail("global page: the page under both entries gave no data");
    alt_frame.delete();
  endtask

  // ===========================================================================
  // Crossing block into a page not walked
  // ===========================================================================

  // A block in the last line of a page ends in a taken jump that crosses into
  // the next page, which is mapped but not walked yet. Its cross window waits
  // for the walk of that page and must then be served from the new entry.
  task automatic test_cross_page_walk();
    logic        [63:0] base;
    logic        [ 9:0] flags;
    int unsigned        data_before;
    int unsigned        walks_before;
    flags = PteV | PteR | PteX | PteA;
    for (int trial = 0; trial < 8; trial++) begin
      base = 64'h7200_0000 + 64'(trial) * 64'h2000;
      map_both(base, 0, frame(0), flags, 10'h0);
      map_both(base + 64'h1000, 0, frame(0), flags, 10'h0);
      data_before  = windows_with_data;
      walks_before = walks_seen.size();
      cmd_cross    = 1;
      redirect(base + 64'h0fc0 + 64'(trial % 4) * 2, PrivS, 1);
      drain();
      if (walks_seen.size() != walks_before + 2) fail("the two pages were not walked once each");
      if (windows_with_data < data_before + 3) fail("the crossing block got no data in the next page");
    end
  endtask

  // ===========================================================================
  // Deferred fill
  // ===========================================================================

  // The head stays at the block before A until released, so A is neither
  // committed nor older than a flush at the head.
  task automatic hold_head();
    head_hold     = 1;
    head_hold_idx = ftq_head;
  endtask

  function automatic bit buffered(input gz_pline_t line);
    for (int i = 0; i < int'(Cfg.FillBufLines); i++) begin
      if (dut.u_fill.valid_q[i] && dut.u_fill.line_q[i] == line) return 1;
    end
    return 0;
  endfunction

  // a flush whose restart keeps the held head, to a line of its own
  task automatic flush_to(input logic [63:0] target);
    cmd_pos_valid = 1;
    cmd_pos       = head_hold_idx;
    cmd_alone     = 1;
    cmd_redirect  = 1;
    cmd_pc        = target;
    cmd_priv      = PrivM;
  endtask

  // 6.4: a policy write turns deferred fill off while A's line is pending
  task automatic test_policy_change_pending();
    int unsigned trial;
    trial           = 0;
    block_end       = 7;
    // lines fetched after the change are installed without a commit
    deferred_strict = 0;
    for (int beat1_offset = -3; beat1_offset <= 2; beat1_offset++) begin
      logic [63:0] va;
      gz_pline_t   line;
      int unsigned data_before;
      va          = trial_va(4, trial++);
      line        = va[55:6];
      data_before = windows_with_data;
      policy.deferred_fill = 1'b1;
      idle(2);
      hold_head();
      open_miss(va);
      for (int step = 0; step <= 16; step++) begin
        @(negedge clk);
        if (step == 2) beats_allowed[line] = 1;
        if (step == 6) begin
          cmd_policy_off = 1;
          flush_to(va + 64'h800);
        end
        if (step == 6 + beat1_offset) beats_allowed[line] = 2;
      end
      head_hold = 0;
      close_trial(line);
      expect_offset("beat 1 after the policy write", watch_beat[1] - watch_flush, beat1_offset);
      if (watch_installs != 0) fail("line of a squashed block installed after the policy change");
      if (buffered(line)) fail("line of a squashed block still buffered");
      present(va);
      drain();
      idle(40);
      expect_requests(line, 2);
      if (watch_installs != 1) fail("line fetched after the policy change was not installed");
      if (windows_with_data != data_before + 3) fail("a fetch of the trial got no data");
    end
    policy.deferred_fill = 1'b1;
    $display("FIGURE policy_change_pending_trials %0d", trial);
  endtask

  // 6.6: A commits, or is squashed, around the cycle its line is buffered
  task automatic test_commit_last_beat();
    int unsigned trial;
    bit          reached[int];
    trial     = 0;
    block_end = 7;
    for (int variant = 0; variant < 2; variant++) begin
      for (int event_offset = -4; event_offset <= 8; event_offset++) begin
        logic [63:0] va;
        gz_pline_t   line;
        gz_ftq_idx_t block_a;
        longint      event_cycle;
        va   = trial_va(6, trial++);
        line = va[55:6];
        hold_head();
        block_a = next_of(head_hold_idx);
        open_miss(va);
        watch_block = block_a;
        for (int step = 0; step <= 20; step++) begin
          @(negedge clk);
          if (step == 2) beats_allowed[line] = 1;
          if (step == 6) beats_allowed[line] = 2;
          if (step == 6 + event_offset) begin
            if (variant == 0) head_hold_idx = next_of(block_a);
            else flush_to(va + 64'h800);
          end
        end
        // the cycle in which the unit applies the commit or the squash
        event_cycle = (variant == 0) ? watch_head_pass : watch_flush + 1;
        head_hold = 0;
        close_trial(line);
        // the block that takes A's entry next uses another line and commits
        present(va + 64'h800);
        drain();
        idle(40);
        if (event_cycle < 0) fail("the commit or squash of A was not seen");
        if (watch_buffers != 0) reached[int'(event_cycle - watch_buffer)] = 1;
        if (watch_buffers > 1) fail("line buffered twice");
        if (watch_buffers != 0 && (watch_buffer_users[block_a] != (event_cycle > watch_buffer))) begin
          fail($sformatf("line buffered at %0d with user A %0d, A left at %0d", watch_buffer,
                         watch_buffer_users[block_a], event_cycle));
        end
        if (variant == 0 && watch_installs != 1) fail("line of a committed block not installed once");
        if (variant == 1 && watch_installs != 0) fail("line of a squashed block installed");
        if (variant == 1 && buffered(line)) fail("line of a squashed block still buffered");
      end
    end
    for (int offset = -1; offset <= 1; offset++) begin
      if (!reached.exists(offset)) fail($sformatf("case not reached: A left %0d cycles after the buffer write", offset));
    end
    $display("FIGURE commit_last_beat_trials %0d", trial);
  endtask

  // commit, squash, invalidation and a full buffer
  task automatic test_deferred_fill();
    logic [63:0] va;
    gz_pline_t   line;
    gz_pline_t   written[$];
    int unsigned waited;
    block_end = 7;

    // a commit writes the buffered line into the cache
    va   = trial_va(10, 0);
    line = va[55:6];
    hold_head();
    watch(line);
    cmd_alone = 1;
    redirect(va, PrivM, 1);
    drain();
    idle(40);
    if (watch_buffers != 1) fail("commit: line not buffered");
    if (watch_installs != 0) fail("commit: line installed before its block committed");
    // both halves served from the buffer while the first block waits
    begin
      int unsigned data_before;
      int unsigned buffer_reports;
      data_before    = windows_with_data;
      buffer_reports = info_fill_buffer;
      block_end      = 31;
      present(va);
      drain();
      block_end = 7;
      if (windows_with_data < data_before + 2) fail("commit: buffered line gave no data");
      if (info_fill_buffer == buffer_reports) fail("commit: no report of a buffer hit");
      expect_requests(line, 1);
    end
    head_hold = 0;
    idle(30);
    if (watch_installs != 1) fail("commit: line not installed after its block committed");
    if (buffered(line)) fail("commit: line still buffered after its install");

    // a flush keeps the lines of the block it restarts in
    va   = trial_va(10, 7);
    line = va[55:6];
    hold_head();
    watch(line);
    cmd_alone = 1;
    redirect(va, PrivM, 1);
    drain();
    idle(40);
    if (!buffered(line)) fail("restart block: line not buffered");
    cmd_pos_valid = 1;
    cmd_pos       = next_of(head_hold_idx);
    cmd_alone     = 1;
    cmd_redirect  = 1;
    cmd_pc        = va + 64'h800;
    cmd_priv      = PrivM;
    idle(4);
    if (!buffered(line)) fail("restart block: line dropped by the flush");
    head_hold = 0;
    drain();
    idle(30);
    if (watch_installs != 1) fail("restart block: line not installed after its block committed");

    // a squash, a domain switch, a snoop and a fence each drop the line
    for (int variant = 0; variant < 4; variant++) begin
      va   = trial_va(10, 1 + variant);
      line = va[55:6];
      hold_head();
      watch(line);
      cmd_alone = 1;
      redirect(va, PrivM, 1);
      drain();
      idle(40);
      if (!buffered(line)) fail($sformatf("variant %0d: line not buffered", variant));
      case (variant)
        0: flush_to(va + 64'h800);
        1: flush_req.domain_switch <= 1'b1;
        2: snoop_now.push_back(line);
        default: begin
          cmd_fence_i = 1;
          flush_to(va + 64'h800);
        end
      endcase
      idle(4);
      if (buffered(line)) fail($sformatf("variant %0d: line still buffered", variant));
      head_hold = 0;
      drain();
      idle(30);
      if (watch_installs != 0) fail($sformatf("variant %0d: dropped line installed", variant));
      present(va);
      drain();
      expect_requests(line, 2);
      idle(30);
    end

    // A full buffer drops its oldest line. An FTQ too small to hold 20
    // blocks of one line each gets 10 blocks of two lines each.
    max_blocks = 22;
    block_end  = 31;
    cross_each = FtqEntries < 22;
    hold_head();
    redirect(trial_va(10, 8) & ~64'h3f, PrivM, cross_each ? 10 : 20);
    waited = 0;
    while (waited < 400) begin
      @(negedge clk);
      waited++;
      if (dut.fill_buffer_write_valid) written.push_back(dut.fill_buffer_write_line);
    end
    if (written.size() < 18) fail($sformatf("full buffer: %0d lines buffered", written.size()));
    for (int k = 0; k < written.size(); k++) begin
      if (buffered(written[k]) != (k + int'(Cfg.FillBufLines) >= written.size())) begin
        fail($sformatf("full buffer: line %0d of %0d buffered %0d", k, written.size(),
                       buffered(written[k])));
      end
    end
    head_hold = 0;
    drain();
    idle(200);
    for (int k = 0; k < written.size(); k++) begin
      if ((held_way(written[k]) >= 0) != (k + int'(Cfg.FillBufLines) >= written.size())) begin
        fail($sformatf("full buffer: line %0d of %0d in the cache %0d", k, written.size(),
                       held_way(written[k]) >= 0));
      end
    end
    max_blocks = 16;
    cross_each = 0;

    // an errored line is never buffered
    va   = trial_va(10, 9);
    line = va[55:6];
    watch(line);
    error_next[line] = 1;
    hold_head();
    cmd_alone = 1;
    redirect(va, PrivM, 1);
    drain();
    idle(40);
    if (watch_buffers != 0) fail("errored line buffered");
    head_hold = 0;
    idle(20);
    if (watch_installs != 0) fail("errored line installed");
  endtask


  // ---------------------------------------------------------------------------
  // Joins in the cycle a miss entry moves or is dropped
  // ---------------------------------------------------------------------------

  function automatic bit buffer_user(input gz_pline_t line, input gz_ftq_idx_t block);
    for (int i = 0; i < int'(Cfg.FillBufLines); i++) begin
      if (dut.u_fill.valid_q[i] && dut.u_fill.line_q[i] == line) return dut.u_fill.users_q[i][block];
    end
    return 0;
  endfunction

  // A waits on its line with the head held. B uses the same line and looks
  // it up around the cycle the entry moves into the fill buffer. B must be a
  // user of the buffered copy however its lookup falls.
  task automatic test_join_at_move();
    int unsigned trial;
    bit          reached[int];
    trial     = 0;
    block_end = 7;
    for (int b_step = 0; b_step <= 10; b_step++) begin
      logic [63:0] va;
      gz_pline_t   line;
      gz_ftq_idx_t block_a;
      gz_ftq_idx_t block_b;
      va   = trial_va(14, trial++);
      line = va[55:6];
      hold_head();
      block_a = next_of(head_hold_idx);
      block_b = next_of(block_a);
      open_miss(va);
      for (int step = 0; step <= 24; step++) begin
        @(negedge clk);
        if (step == 2) beats_allowed[line] = 1;
        if (step == 4) beats_allowed[line] = 2;
        if (step == b_step) present(va);
      end
      beats_allowed[line+1] = 2;
      drain();
      idle(20);
      if (watch_move_done < 0) fail("join at move: line never moved into the buffer");
      else if (watch_joined) reached[int'(watch_lookup - watch_move_done)] = 1;
      if (!buffered(line)) fail("join at move: line not buffered");
      else if (!buffer_user(line, block_b)) begin
        fail($sformatf("join at move: B not a user of the buffered line (lookup %0d, move %0d)",
                       watch_lookup, watch_move_done));
      end
      head_hold = 0;
      drain();
      idle(30);
      if (watch_installs != 1) fail("join at move: line not installed once after the commits");
      beats_allowed.delete(line);
      beats_allowed.delete(line + 1);
    end
    if (!reached.exists(0)) fail("case not reached: B joined in the cycle of the move");
    $display("FIGURE join_at_move_trials %0d", trial);
  endtask

  // A's miss is squashed by a restart into the same line, whose block B
  // joins the entry around the cycle in which its last beat leaves it with
  // no user. B commits, so the line must reach the cache.
  task automatic test_join_at_drop();
    int unsigned trial;
    bit          reached[int];
    trial     = 0;
    block_end = 7;
    for (int beat_step = 0; beat_step <= 12; beat_step++) begin
      logic [63:0] va;
      gz_pline_t   line;
      va   = trial_va(15, trial++);
      line = va[55:6];
      hold_head();
      open_miss(va);
      for (int step = 0; step <= 24; step++) begin
        @(negedge clk);
        if (step == 0) flush_to(va);
        if (step == beat_step) beats_allowed[line] = 2;
      end
      beats_allowed[line+1] = 2;
      drain();
      idle(20);
      if (watch_joined && watch_unused >= 0) reached[int'(watch_lookup - watch_unused)] = 1;
      head_hold = 0;
      drain();
      idle(40);
      if (watch_installs != 1) begin
        fail($sformatf("join at drop: line of committed B installed %0d times (lookup %0d, unused %0d)",
                       watch_installs, watch_lookup, watch_unused));
      end
      beats_allowed.delete(line);
      beats_allowed.delete(line + 1);
    end
    if (!reached.exists(0)) fail("case not reached: B joined in the cycle its entry had no user");
    $display("FIGURE join_at_drop_trials %0d", trial);
  endtask

  // The next line is already in the fill buffer when a demand miss proposes
  // it as a prefetch, so no second request may go out for it.
  task automatic test_prefetch_buffered();
    block_end = 7;
    for (int trial = 0; trial < 4; trial++) begin
      logic [63:0] va;
      gz_pline_t   line;
      gz_pline_t   next;
      va   = trial_va(16, trial) + 64'h40;
      line = va[55:6];
      next = line + 1;
      if (line[5:0] == 6'h3f) fail("prefetch: trial line ends its page");
      hold_head();
      watch(next);
      cmd_alone = 1;
      redirect(va + 64'h40, PrivM, 1);
      drain();
      idle(40);
      if (!buffered(next)) fail("prefetch: next line not buffered");
      expect_requests(next, 1);
      present(va);
      drain();
      idle(40);
      expect_requests(line, 1);
      expect_requests(next, 1);
      head_hold = 0;
      drain();
      idle(40);
      if (held_way(next) < 0) fail("prefetch: buffered next line not installed after its commit");
    end
    $display("FIGURE prefetch_buffered_trials 4");
  endtask

  // ---------------------------------------------------------------------------
  // A snoop in the cycle a buffered line starts its install
  // ---------------------------------------------------------------------------

  // A and B buffer two lines, and both commit while snoops of a line never
  // fetched hold back every install start, so one line waits in the ready
  // register and the other fully staged behind it. The ready line is then
  // snooped around the cycle its install starts, which lets the staged line
  // move up in that same cycle. The staged line must still be installed
  // only into a way of its own set that was evicted for it.
  int unsigned start_snoops;

  always @(posedge clk) begin
    if (rst_ni && snoop.valid && snoop_ready && dut.u_miss.start_evict &&
        dut.u_miss.probe_stage_q && snoop.line == dut.u_fill.ready_line_q && dut.u_fill.promote) begin
      start_snoops++;
    end
  end

  task automatic test_snoop_install_start();
    int unsigned trial;
    trial        = 0;
    block_end    = 7;
    start_snoops = 0;
    for (int snoop_step = 0; snoop_step <= 6; snoop_step++) begin
      logic [63:0] va;
      gz_pline_t   line;
      gz_pline_t   quiet;
      gz_pline_t   ready_line;
      gz_pline_t   staged_line;
      gz_ftq_idx_t block_a;
      va    = trial_va(18, trial);
      line  = va[55:6];
      quiet = trial_va(19, trial) >> 6;
      trial++;
      hold_head();
      block_a = next_of(head_hold_idx);
      redirect(va, PrivM, 1);
      drain();
      idle(40);
      if (!buffered(line) || !buffered(line + 1)) fail("install start: lines not buffered");

      // commit both while the quiet snoops run
      for (int k = 0; k < 16; k++) snoop_now.push_back(quiet);
      head_hold_idx = next_of(next_of(block_a));
      while (snoop_now.size() != 0) @(negedge clk);
      ready_line  = dut.u_fill.ready_line_q;
      staged_line = (ready_line == line) ? line + 1 : line;
      if (!dut.u_fill.ready_valid_q || dut.u_fill.stage_state_q != 2'd3) begin
        fail("install start: no line waits staged behind the ready one");
      end
      for (int step = 0; step <= 10; step++) begin
        @(negedge clk);
        if (step == snoop_step) snoop_now.push_back(ready_line);
      end
      head_hold = 0;
      drain();
      idle(40);
      if (held_way(ready_line) >= 0) fail("install start: snooped line valid after the snoop");
      if (held_way(staged_line) < 0) fail("install start: staged line not installed");
      if (buffered(ready_line) || buffered(staged_line)) fail("install start: line still buffered");

      // the snooped line comes back new
      present({ready_line, 6'h0});
      drain();
      idle(40);
    end
    if (start_snoops == 0) fail("case not reached: ready line snooped in its install start cycle");
    $display("FIGURE snoop_install_start_trials %0d %0d", trial, start_snoops);
  endtask

  // ---------------------------------------------------------------------------
  // An error on one beat of a line
  // ---------------------------------------------------------------------------

  // Each line fails one beat in its first response and the other beat in its
  // second, then comes back clean. Every window must fault exactly when the
  // beat that served it failed, so a refetch after a failed beat is not
  // faulted by the earlier response. The first response is either a prefetch
  // whose low beat is in before the demand joins it, or a demand miss.
  function automatic void expect_faults(input string step, input logic [63:0] pc,
                                        input bit faulted, input int unsigned data_before,
                                        input int unsigned data_windows);
    if (access_fault_pcs.size() != int'(faulted) ||
        (faulted && access_fault_pcs[0] != pc)) begin
      fail($sformatf("%s: %0d access faults, first at %h, expected %0d at %h", step,
                     access_fault_pcs.size(), access_fault_pcs.size() != 0 ? access_fault_pcs[0] : '0,
                     faulted, pc));
    end
    if (windows_with_data != data_before + data_windows) begin
      fail($sformatf("%s: %0d windows with data, expected %0d", step,
                     windows_with_data - data_before, data_windows));
    end
  endfunction

  task automatic test_error_beat_refetch();
    for (int trial = 0; trial < 4; trial++) begin
      logic        [63:0] va;
      gz_pline_t          line;
      logic               first_half;
      bit                 prefetched;
      int unsigned        data_before;
      va         = trial_va(17, trial) + 64'h40;
      line       = va[55:6];
      first_half = trial[0];
      prefetched = trial < 2;
      if (line[5:0] == 6'h3f) fail("error beat: trial line ends its page");

      // first response, with the beat of first_half failed
      watch(line);
      error_next[line]       = 1;
      error_beats_next[line] = first_half ? 2'b10 : 2'b01;
      if (prefetched) begin
        beats_allowed[line] = 0;
        cmd_alone = 1;
        redirect(va - 64'h40, PrivM, 1);
        wait_request(line, 1);
        beats_allowed[line] = 1;
        drain();
        idle(8);
        if (!watch_prefetch) fail("error beat: line not requested as a prefetch");
      end
      access_fault_pcs.delete();
      data_before = windows_with_data;
      cmd_alone   = 1;
      redirect(va, PrivM, 1);
      if (prefetched) begin
        idle(12);
        beats_allowed[line] = 2;
      end
      drain();
      idle(40);
      beats_allowed.delete(line);
      if (prefetched && !watch_joined) fail("error beat: demand did not join the prefetch");
      if (prefetched && (watch_beat[0] < 0 || watch_beat[0] >= watch_accept)) begin
        fail("case not reached: low beat of the prefetch in before the demand");
      end
      expect_requests(line, 1);
      expect_faults("first response", va + (first_half ? 64'h20 : 64'h0), 1, data_before, 1);

      // second response, with the other beat failed
      error_next[line]       = 1;
      error_beats_next[line] = first_half ? 2'b01 : 2'b10;
      access_fault_pcs.delete();
      data_before = windows_with_data;
      cmd_alone   = 1;
      redirect(va, PrivM, 1);
      drain();
      idle(40);
      expect_requests(line, 2);
      expect_faults("second response", va + (first_half ? 64'h0 : 64'h20), 1, data_before, 1);
      if (held_way(line) >= 0) fail("error beat: line with a failed beat installed");

      // a clean third response is installed
      access_fault_pcs.delete();
      data_before = windows_with_data;
      cmd_alone   = 1;
      redirect(va, PrivM, 1);
      drain();
      idle(40);
      expect_requests(line, 3);
      expect_faults("third response", va, 0, data_before, 2);
      if (held_way(line) < 0) fail("error beat: clean line not installed");
    end
    $display("FIGURE error_beat_refetch_trials 4");
  endtask

  // ===========================================================================
  // Reports to the micro-op cache
  // ===========================================================================

  // 6.8: a snoop of the line around B's tag read; a way invalidated before
  // B's F2 must not be reported as a hit
  // ---------------------------------------------------------------------------
  // Restart from the fill buffer against a restart from the cache
  // ---------------------------------------------------------------------------

  // A restart whose line is only in the fill buffer must reach the aligner
  // in the cycle that a cache hit does, because the buffer is searched with
  // the tags in F1 and its data is taken in F2.
  task automatic test_fill_restart();
    logic        [63:0] va;
    gz_pline_t          line;
    int unsigned        cache_cycles[$];
    int unsigned        buffer_cycles[$];
    int unsigned        reports;
    for (int trial = 0; trial < 4; trial++) begin
      // odd trials start in the high half of the line
      block_end = (trial % 2 == 1) ? 23 : 7;

      // a line written into the cache by a commit
      va   = trial_va(13, 2 * trial) + 64'(trial % 2) * 64'h20;
      line = va[55:6];
      watch(line);
      cmd_alone = 1;
      redirect(va, PrivM, 1);
      drain();
      idle(40);
      if (watch_installs != 1) fail("cached line: not installed after its block committed");
      redirect_latency = 0;
      cmd_measure      = 1;
      cmd_alone        = 1;
      redirect(va, PrivM, 1);
      drain();
      idle(10);
      expect_requests(line, 1);
      cache_cycles.push_back(redirect_latency);

      // a line kept in the buffer while the head is held
      va   = trial_va(13, 2 * trial + 1) + 64'(trial % 2) * 64'h20;
      line = va[55:6];
      hold_head();
      watch(line);
      cmd_alone = 1;
      redirect(va, PrivM, 1);
      drain();
      idle(40);
      if (!buffered(line)) fail("buffered line: not in the fill buffer");
      if (watch_installs != 0) fail("buffered line: installed before its block committed");
      reports          = info_fill_buffer;
      redirect_latency = 0;
      cmd_measure      = 1;
      flush_to(va);
      drain();
      if (info_fill_buffer != reports + 1) fail("buffered line: restart not served by the buffer");
      expect_requests(line, 1);
      buffer_cycles.push_back(redirect_latency);
      head_hold = 0;
      idle(40);
    end
    block_end = 31;

    foreach (cache_cycles[i]) begin
      $display("FIGURE restart_cycles_trial_%0d cache %0d buffer %0d", i, cache_cycles[i],
               buffer_cycles[i]);
      if (cache_cycles[i] == 0 || buffer_cycles[i] == 0) fail("restart window not measured");
      if (buffer_cycles[i] != cache_cycles[i]) begin
        fail($sformatf("restart from the buffer took %0d cycles, from the cache %0d",
                       buffer_cycles[i], cache_cycles[i]));
      end
    end
  endtask

  task automatic test_inval_after_hit();
    int unsigned trial;
    int unsigned hits;
    bit          reached[int];
    trial     = 0;
    hits      = 0;
    block_end = 7;
    for (int snoop_step = 0; snoop_step <= 6; snoop_step++) begin
      logic [63:0] va;
      gz_pline_t   line;
      va   = trial_va(8, trial++);
      line = va[55:6];
      present(va);
      drain();
      idle(40);
      if (held_way(line) < 0) fail("line not installed before the trial");
      watch(line);
      for (int step = 0; step <= 10; step++) begin
        @(negedge clk);
        if (step == 3) present(va);
        if (step == snoop_step) snoop_now.push_back(line);
      end
      drain();
      idle(20);
      reached[int'(watch_report - watch_accept)] = 1;
      if (watch_info_hit) hits++;
      // the next fetch misses and gets the data written before the snoop
      present(va);
      drain();
      idle(40);
    end
    // the report in B's F0, F1 and F2 cycles
    for (int offset = 0; offset <= 2; offset++) begin
      if (!reached.exists(offset)) fail($sformatf("case not reached: report %0d cycles after B's F0", offset));
    end
    if (hits == 0) fail("no trial reported a hit");
    $display("FIGURE inval_after_hit_trials %0d hits %0d", trial, hits);
  endtask

  // 6.9: B's way is invalidated after its report; the invalidation names the
  // way B reported, and the next fetch of the line reports a miss
  task automatic test_inval_at_commit();
    int unsigned trial;
    trial       = 0;
    block_end   = 7;
    info_strict = 1;
    for (int delay = 0; delay <= 4; delay++) begin
      logic [63:0] va;
      gz_pline_t   line;
      va   = trial_va(9, trial++);
      line = va[55:6];
      present(va);
      drain();
      idle(40);
      watch(line);
      present(va);
      while (watch_info < 0) @(negedge clk);
      if (!watch_info_hit) fail("B did not report a hit");
      repeat (delay) @(negedge clk);
      snoop_now.push_back(line);
      drain();
      idle(10);
      expect_offset("report after the snoop", watch_report - watch_snoop, 1);
      if (watch_report_way != watch_info_way) fail("report names another way than B's");
      if (held_way(line) >= 0) fail("line valid after the snoop");
      present(va);
      drain();
      idle(40);
      expect_requests(line, 2);
    end
    info_strict = 0;
    $display("FIGURE inval_at_commit_trials %0d", trial);
  endtask

  // Blocks for the micro-op cache on the last line of a page report the
  // first line of the next page, found through that page's own translation.
  // Two neighbouring 4 KiB pages of one privilege are used, whose frames are
  // apart, so the physically next line is not the one reported.
  task automatic test_uopc_page_cross();
    int unsigned first;
    gz_priv_e    level;
    logic [63:0] last_line;
    logic [63:0] next_line;
    int unsigned reported;
    logic [55:0] table_addr;
    logic [63:0] pte;
    first = 0;
    while (first < 9 && regions[first].user != regions[first+1].user) first++;
    level     = regions[first].user ? PrivU : PrivS;
    last_line = regions[first].va + 64'hfc0;
    next_line = regions[first+1].va;
    block_end = 31;

    // The next page gets a fresh frame, apart from the frame of the first.
    table_addr = leaf_table(satp[63:60] == 4'd9 ? root_sv48 : root_sv39,
                            satp[63:60] == 4'd9 ? 4 : 3, next_line, 0);
    table_addr = table_addr + 56'(next_line[20:12]) * 8;
    pte = read_word(table_addr);
    words[table_addr] = {pte[63:54], frame(0), pte[9:0]};
    cmd_sfence = 1;
    cmd_sfence_addr_valid = 0;
    if (translate(last_line, level, satp).pa[55:12] + 1 == translate(next_line, level, satp).pa[55:12])
      fail("the two pages have neighbouring frames");

    // warm both lines and their pages
    for (int pass = 0; pass < 2; pass++) begin
      redirect(last_line, level, 1);
      drain();
      redirect(next_line, level, 1);
      drain();
    end
    idle(60);

    reported = info_next_pages;
    cmd_uopc = 1;
    for (int k = 0; k < 4; k++) begin
      redirect(last_line, level, 1);
      drain();
    end
    cmd_uopc = 0;
    idle(10);
    $display("FIGURE uopc_next_page_hits %0d", info_next_pages - reported);
    if (info_next_pages - reported < 4) fail("the line after the page was not reported in every block");

  endtask

  // blocks for the micro-op cache: tags only, one a cycle, no request
  task automatic test_uopc_mode();
    longint info_cycles[$];
    int unsigned checked_before;
    block_end   = 31;
    info_strict = 1;
    // warm four lines and the line after each
    for (int k = 0; k < 4; k++) begin
      present(trial_va(11, k));
      drain();
      present(trial_va(11, k) + 64);
      drain();
    end
    idle(60);

    // a next line that was snooped keeps its tag but is not valid
    snoop_now.push_back((trial_va(11, 3) + 64) >> 6);
    idle(10);

    // hits and next-line hits, back to back
    checked_before = infos_checked;
    cmd_uopc = 1;
    for (int k = 0; k < 4; k++) script.push_back('{pc: trial_va(11, k), priv: PrivM, jump: 0});
    for (int k = 0; k < 4; k++) script.push_back('{pc: trial_va(12, k), priv: PrivM, jump: 0});
    blocks_left = 8;
    fetching    = 1;
    while (infos_checked < checked_before + 8) begin
      @(posedge clk);
      if (fetch_info.valid) info_cycles.push_back(cycle);
      if (info_cycles.size() > 8) break;
    end
    @(negedge clk);
    cmd_uopc = 0;
    drain();
    idle(10);
    for (int k = 1; k < info_cycles.size(); k++) begin
      if (info_cycles[k] != info_cycles[k-1] + 1) fail("reports of micro-op cache blocks not one a cycle");
    end
    for (int k = 0; k < 4; k++) expect_requests(trial_va(12, k) >> 6, 0);
    if (info_hits < 4 || info_next_hits < 3) fail("warm lines not reported as hits");

    // a fault, and a walk for a block of the micro-op cache
    cmd_uopc = 1;
    redirect(64'h6000_0000, PrivS, 1);
    drain();
    redirect(regions[2].va, regions[2].user ? PrivU : PrivS, 1);
    drain();
    cmd_uopc = 0;
    idle(10);

    // legacy blocks report as well
    redirect(trial_va(11, 0), PrivM, 2);
    drain();
    idle(10);
    info_strict = 0;
    if (infos_checked < checked_before + 12) fail("a block was not reported");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic soak(input longint cycles);
    longint stop_at;
    random_mode  = 1;
    fetching     = 1;
    cmd_redirect = 1;
    cmd_pc       = random_target(cmd_priv);
    stop_at      = cycle + cycles;
    while (cycle < stop_at) begin
      @(negedge clk);
      if (reset_pm != 0 && $urandom_range(99999) < reset_pm) begin
        rst_ni = 1'b0;
        idle(1 + $urandom_range(3));
        cmd_redirect = 1;
        cmd_pc       = random_target(cmd_priv);
        idle(1);
        rst_ni     = 1'b1;
        just_reset = 1;
      end
    end
    random_mode = 0;
    fetching    = 0;
    cmd_redirect = 0;
    idle(2);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ifetch_soak";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    trace = $test$plusargs("trace");
    build(seed);

    flush_pm         = 8;
    kill_all_pm      = 4;
    kill_part_pm     = 4;
    fencei_pm        = 1;
    sfence_pm        = 2;
    domain_pm        = 2;
    itlb_flush_pm    = 1;
    reset_pm         = 0;
    jump_pct         = 25;
    window_ready_pct = 75;
    l2_error_pct     = 0;
    snoop_pct        = 0;
    if ($test$plusargs("errors")) l2_error_pct = 5;
    l2_error_split = $test$plusargs("split_errors");
    if ($test$plusargs("snoops")) snoop_pct = 30;
    if ($test$plusargs("resets")) reset_pm = 20;
    if ($test$plusargs("slow")) begin
      window_ready_pct = 30;
      l2_ready_pct     = 30;
      walk_ready_pct   = 30;
    end

    satp = {4'd8, 16'd1, 44'(root_sv39)};
    if (seed % 2 == 0) satp = {4'd9, 16'd1, 44'(root_sv48)};
    // one table root holds both: Sv48 walks from its own root
    state    = '0;
    state.satp = satp;
    policy   = '0;
    deferred_on = $test$plusargs("deferred");
    deferred_strict = deferred_on && !$test$plusargs("toggle");
    uopc_random = $test$plusargs("uopc");
    policy.deferred_fill = deferred_on;
    next_idx = '0;
    ftq_head = '0;
    fetching = 0;
    random_mode = 0;

    rst_ni = 1'b0;
    repeat (4) @(negedge clk);
    rst_ni     = 1'b1;
    just_reset = 1;

    case (test_name)
      "ifetch_dr5_error_line_not_installed": test_dr5();
      "ifetch_dr11_redirect_wins_port": test_dr11();
      "ifetch_snoop_pending_miss": test_snoop_pending();
      "ifetch_fencei_pending_miss": test_fencei_pending();
      "ifetch_sfence_pending_walk": test_sfence_walk();
      "ifetch_sfence_remap": test_sfence_remap();
      "ifetch_late_join": test_late_join();
      "ifetch_join_beat_cycle": test_join_beat_cycle();
      "ifetch_joined_prefetch_error": test_joined_prefetch_error();
      "ifetch_snoop_last_beat": test_snoop_last_beat();
      "ifetch_fencei_last_beat": test_fencei_last_beat();
      "ifetch_itlb_overlap": test_itlb_overlap();
      "ifetch_cross_page_walk": test_cross_page_walk();
      "ifetch_policy_change_pending": test_policy_change_pending();
      "ifetch_commit_last_beat": test_commit_last_beat();
      "ifetch_deferred_fill": test_deferred_fill();
      "ifetch_inval_after_hit": test_inval_after_hit();
      "ifetch_inval_at_commit": test_inval_at_commit();
      "ifetch_uopc_mode": test_uopc_mode();
      "ifetch_uopc_page_cross": test_uopc_page_cross();
      "ifetch_fill_restart": test_fill_restart();
      "ifetch_join_at_move": test_join_at_move();
      "ifetch_join_at_drop": test_join_at_drop();
      "ifetch_prefetch_buffered": test_prefetch_buffered();
      "ifetch_error_beat_refetch": test_error_beat_refetch();
      "ifetch_snoop_install_start": test_snoop_install_start();
      default: soak(run_cycles);
    endcase

    idle(10);
    $display("FIGURE windows_checked %0d", windows_checked);
    $display("FIGURE windows_with_data %0d", windows_with_data);
    $display("FIGURE page_fault_windows %0d", page_faults_seen);
    $display("FIGURE access_fault_windows %0d", access_faults_seen);
    $display("FIGURE icache_installs %0d", installs_seen);
    $display("FIGURE fill_buffer_writes %0d", buffer_writes);
    $display("FIGURE blocks_committed_squashed %0d %0d", blocks_committed, blocks_squashed);
    $display("FIGURE reports_checked_hits_next_hits %0d %0d %0d", infos_checked, info_hits,
             info_next_hits);
    $display("FIGURE reports_uopc_fill_buffer %0d %0d", info_uopc, info_fill_buffer);
    $display("FIGURE icache_reports_all_snoop_evict %0d %0d %0d", reports_all, reports_snoop,
             reports_evict);
    if (windows_checked == 0) fail("no window was checked");
    if (errors == 0) $display("TEST PASSED: %s seed %0d", test_name, seed);
    else $display("TEST FAILED: %s seed %0d, %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
