// =============================================================================
// gz_ifetch.sv: instruction fetch, stages F0 to F2
// =============================================================================

module gz_ifetch #(
    parameter  gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter  type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter  type             window_t    = gz_pkg::gz_window_t,
    parameter  type             kill_t      = gz_pkg::gz_kill_t,
    parameter  type             inval_t     = gz_pkg::gz_inval_t,
    parameter  type             state_t     = gz_pkg::gz_state_t,
    parameter  type             policy_t    = gz_pkg::gz_policy_t,
    parameter  type             flush_req_t = gz_pkg::gz_flush_req_t,
    parameter  type             l2_req_t    = gz_pkg::gz_l2_req_t,
    parameter  type             l2_rsp_t    = gz_pkg::gz_l2_rsp_t,
    parameter  type             snoop_t     = gz_pkg::gz_snoop_t,
    parameter  type             walk_req_t  = gz_pkg::gz_walk_req_t,
    parameter  type             walk_rsp_t  = gz_pkg::gz_walk_rsp_t,
    parameter  type             restart_t   = gz_pkg::gz_restart_t,
    parameter  type             info_t      = gz_pkg::gz_fetch_info_t,
    localparam int unsigned     SetW        = $clog2(Cfg.IcacheSets),
    localparam int unsigned     WayW        = $clog2(Cfg.IcacheWays)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the ready outputs are gated with the reset itself
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                flush_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the position of the restart is needed
    input restart_t            restart_i,
    // verilator lint_on UNUSEDSIGNAL
    input kill_t               kill_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,

    input  fetch_req_t fetch_req_i,
    output logic       fetch_req_ready_o,

    output window_t window_o,
    input  logic    window_ready_i,
    output info_t   fetch_info_o,

    input inval_t     inval_i,
    // verilator lint_off UNUSEDSIGNAL
    // landing-pad enables, the other policy fields and the predictor flushes
    // belong to other units
    input state_t     state_i,
    input policy_t    policy_i,
    input flush_req_t flush_req_i,
    // verilator lint_on UNUSEDSIGNAL

    output l2_req_t l2_req_o,
    input  logic    l2_req_ready_i,
    input  l2_rsp_t l2_rsp_i,
    input  snoop_t  snoop_i,
    output logic    snoop_ready_o,

    output walk_req_t walk_req_o,
    input  logic      walk_req_ready_i,
    input  walk_rsp_t walk_rsp_i,

    output logic            icache_inval_valid_o,
    output logic            icache_inval_all_o,
    output logic [SetW-1:0] icache_inval_set_o,
    output logic [WayW-1:0] icache_inval_way_o
);

  import gz_pkg::*;

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned IdW = $clog2(Cfg.MissEntries);
  localparam int unsigned QueueDepth = 2 * Cfg.MissEntries;
  localparam int unsigned CountW = $clog2(QueueDepth) + 1;
  localparam int unsigned TagW = L2LineW - SetW;
  localparam int unsigned HalfBit = 5;

  typedef logic [CountW-1:0] count_t;
  localparam int unsigned PageOffW = 12;

  typedef logic [VaddrW-1:PageOffW] page_t;

  typedef struct packed {
    fetch_req_t req;
    logic       window;
    logic       in_cross;
  } block_t;

  // ===========================================================================
  // Flush and kill
  // ===========================================================================

  logic drop_all;
  logic kill_part;

  assign drop_all  = flush_i || (kill_i.valid && kill_i.all);
  assign kill_part = kill_i.valid && !kill_i.all;

  function automatic logic killed(input gz_ftq_idx_t idx, input logic kill, input gz_ftq_idx_t head,
                                  input gz_ftq_idx_t limit);
    return kill && gz_ftq_at_or_after(idx, limit, head);
  endfunction

  // ===========================================================================
  // F0: window select
  // ===========================================================================

  // Everything about the held block comes from its register, and everything
  // about a new block from the request port, and the two meet in one mux
  // whose select is the held bit. The wide block and waiting registers are
  // steered by the held block's own result only, so the ITLB lookup of a new
  // request reaches only the valid, window and cross bits.
  block_t block_q;
  logic   block_valid_q;
  block_t next_q;
  logic   next_valid_q;
  logic   block_held;
  logic   cand_killed;
  logic   next_live;

  assign block_held = block_valid_q && !drop_all;
  assign cand_killed = block_held && killed(
      block_q.req.ftq_idx, kill_part, ftq_head_i, kill_i.ftq_idx
  );
  assign next_live = next_valid_q && !drop_all && !killed(
      next_q.req.ftq_idx, kill_part, ftq_head_i, kill_i.ftq_idx
  );

  function automatic gz_half_off_t last_position(input gz_half_off_t end_offset);
    // the last window ends at the second halfword of the last instruction
    return (end_offset == '1) ? '1 : end_offset + 1'b1;
  endfunction

  // held block
  gz_half_off_t held_last_pos;
  logic         held_first;
  logic         held_last;
  logic         held_final;
  gz_vaddr_t    cross_va;
  gz_vaddr_t    held_va;

  assign held_last_pos = last_position(block_q.req.end_offset);
  assign held_first = !block_q.in_cross && block_q.window == block_q.req.start_pc[HalfBit];
  assign held_last = !block_q.in_cross && block_q.window == held_last_pos[HalfOffW-1];
  // a block for the micro-op cache is checked in one step, on its first line
  assign held_final = block_q.req.uopc_mode || block_q.in_cross ||
      (held_last && !block_q.req.crosses);
  // The next line of a block is added up from the block register. Its page
  // comes from a register loaded from the block register one cycle before,
  // so a next line in the next page waits while the block's first cycle in
  // the register has not yet filled it. No adder sits before the ITLB.
  page_t                         next_page_q;
  logic                          next_page_ok_q;
  logic  [PageOffW-LineOffW-1:0] cross_set;
  logic                          cross_page;
  logic                          cross_wait;

  assign cross_set = block_q.req.start_pc[PageOffW-1:LineOffW] + 1'b1;
  assign cross_page = &block_q.req.start_pc[PageOffW-1:LineOffW];
  assign cross_wait = block_q.in_cross && cross_page && !next_page_ok_q;
  assign cross_va = {
    cross_page ? next_page_q : block_q.req.start_pc[VaddrW-1:PageOffW], cross_set, LineOffW'(0)
  };
  assign held_va    = block_q.in_cross ? cross_va :
      {block_q.req.start_pc[VaddrW-1:LineOffW], block_q.window, HalfBit'(0)};

  // new request, always on its first window
  gz_half_off_t fresh_last_pos;
  logic         fresh_last;
  logic         fresh_final;
  gz_vaddr_t    req_va;

  assign fresh_last_pos = last_position(fetch_req_i.end_offset);
  assign fresh_last     = fetch_req_i.start_pc[HalfBit] == fresh_last_pos[HalfOffW-1];
  assign fresh_final    = fetch_req_i.uopc_mode || (fresh_last && !fetch_req_i.crosses);
  assign req_va         = {fetch_req_i.start_pc[VaddrW-1:HalfBit], HalfBit'(0)};

  // candidate
  // verilator lint_off UNUSEDSIGNAL
  // the valid bit comes from the held bit and the port
  fetch_req_t       cand_req;
  // verilator lint_on UNUSEDSIGNAL
  logic             cand_valid;
  logic             cand_cross;
  logic       [3:0] last_half;
  logic             cand_first;
  logic             cand_last;
  logic             cand_final;
  gz_vaddr_t        cand_va;
  logic       [3:0] cand_first_half;
  logic       [3:0] cand_last_half;
  logic             cand_uopc;

  assign cand_req   = block_held ? block_q.req : fetch_req_i;
  assign cand_uopc  = cand_req.uopc_mode;
  assign cand_cross = block_held && block_q.in_cross;
  assign cand_valid = rst_ni && (block_held || fetch_req_i.valid);
  assign last_half  = block_held ? held_last_pos[3:0] : fresh_last_pos[3:0];
  assign cand_first = !block_held || held_first;
  assign cand_last  = block_held ? held_last : fresh_last;
  assign cand_final = block_held ? held_final : fresh_final;
  assign cand_va    = block_held ? held_va : req_va;

  // The set and half read by the arrays have a select of their own, from the
  // block register, and the flush and kill inputs meet only its last mux.
  // The tags take the set decoded, and the mux is placed after the decode.
  logic [     SetW:0] held_index;
  logic [     SetW:0] read_index;
  logic [2**SetW-1:0] held_set_hot;
  logic [2**SetW-1:0] req_set_hot;
  logic [2**SetW-1:0] read_set_hot;

  assign held_index = block_valid_q ? held_va[LineOffW+SetW-1:HalfBit] :
      req_va[LineOffW+SetW-1:HalfBit];
  assign read_index = drop_all ? req_va[LineOffW+SetW-1:HalfBit] : held_index;
  assign held_set_hot = (2 ** SetW)'(1) << held_index[SetW:1];
  assign req_set_hot = (2 ** SetW)'(1) << req_va[LineOffW+SetW-1:LineOffW];
  assign read_set_hot = drop_all ? req_set_hot : held_set_hot;

  assign cand_first_half = cand_first ? cand_req.start_pc[4:1] : '0;
  assign cand_last_half = cand_cross ? '0 : (cand_last ? last_half : '1);

  // ===========================================================================
  // F0: read, translation and issue
  // ===========================================================================

  logic                 itlb_held_done;
  logic                 itlb_req_done;
  gz_fault_e            itlb_fault;
  logic      [PpnW-1:0] itlb_ppn;
  logic                 itlb_walking;
  logic                 inval_stall;
  logic                 fill_req;
  logic                 port_free;
  logic                 held_go;
  logic                 fresh_go;
  logic                 held_issue;
  logic                 fresh_issue;
  logic                 redirect_first;
  logic                 credit_ok;
  logic                 go;
  logic                 read;
  logic                 issue;
  logic                 f1_valid_q;
  logic                 f2_valid_q;
  count_t               queue_count;
  count_t               in_flight;

  assign inval_stall = inval_i.fence_i || inval_i.sfence_vma || flush_req_i.itlb;
  assign in_flight = queue_count + count_t'(f1_valid_q) + count_t'(f2_valid_q);
  assign credit_ok = drop_all || in_flight < count_t'(QueueDepth);
  assign port_free = !inval_stall && credit_ok;
  assign redirect_first = cand_req.redirect && cand_first && !itlb_walking;

  // The macros and tags are read before the ITLB answers, so the port and
  // the ready never wait for the lookup. A read that misses the ITLB is
  // wasted. Only the first window of a redirect block wins the data port
  // from a fill, and not while a walk is out, so fills go on during walks.
  // A block for the micro-op cache reads only the tags.
  assign held_go = port_free && !cross_wait && (block_q.req.uopc_mode || !fill_req ||
      (block_q.req.redirect && held_first && !itlb_walking));
  assign fresh_go = port_free && (fetch_req_i.uopc_mode || !fill_req ||
      (fetch_req_i.redirect && !itlb_walking));
  assign held_issue = held_go && itlb_held_done;
  assign fresh_issue = fresh_go && itlb_req_done;

  assign go = cand_valid && (block_held ? held_go : fresh_go);
  assign read = go && !cand_uopc;
  assign issue = cand_valid && (block_held ? held_issue : fresh_issue);

  // One block waits behind the block register, so the ready is a flop.
  assign fetch_req_ready_o = rst_ni && (drop_all || !next_valid_q);

  gz_itlb #(
      .Cfg       (Cfg),
      .walk_req_t(walk_req_t),
      .walk_rsp_t(walk_rsp_t),
      .inval_t   (inval_t)
  ) u_itlb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_i          (cand_valid && !cand_killed && !(block_held && cross_wait)),
      .lookup_held_i     (block_held),
      .lookup_held_va_i  (held_va),
      .lookup_held_priv_i(block_q.req.priv),
      .lookup_req_va_i   (req_va),
      .lookup_req_priv_i (fetch_req_i.priv),
      .satp_i            (state_i.satp),
      .lookup_held_done_o(itlb_held_done),
      .lookup_req_done_o (itlb_req_done),
      .lookup_fault_o    (itlb_fault),
      .lookup_ppn_o      (itlb_ppn),
      .walking_o         (itlb_walking),
      .new_block_i       (issue && cand_final),
      .drop_i            (block_valid_q && (drop_all || cand_killed)),
      .inval_i           (inval_i),
      .flush_all_i       (flush_req_i.itlb),
      .walk_req_o        (walk_req_o),
      .walk_req_ready_i  (walk_req_ready_i),
      .walk_rsp_i        (walk_rsp_i)
  );

  // ===========================================================================
  // F0: block registers
  // ===========================================================================

  // The held block stays until its final window issues. A new request goes
  // into the block register when nothing is held, else behind it into the
  // waiting register, whose fields load in every cycle it is empty.
  logic   accept;
  logic   held_stays;
  logic   fresh_stays;
  block_t held_after;
  block_t fresh_after;
  block_t block_fresh;

  assign accept      = fetch_req_i.valid && fetch_req_ready_o;
  assign held_stays  = !cand_killed && !(held_issue && held_final);
  assign fresh_stays = fetch_req_i.valid && !(fresh_issue && fresh_final);

  always_comb begin
    block_fresh.req      = fetch_req_i;
    block_fresh.window   = fetch_req_i.start_pc[HalfBit];
    block_fresh.in_cross = 1'b0;
    held_after           = block_q;
    if (held_issue) begin
      held_after.window   = held_last ? block_q.window : 1'b1;
      held_after.in_cross = held_last;
    end
    fresh_after = block_fresh;
    if (fresh_issue) begin
      fresh_after.window   = fresh_last ? fetch_req_i.start_pc[HalfBit] : 1'b1;
      fresh_after.in_cross = fresh_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
      block_q       <= '0;
      next_valid_q  <= 1'b0;
      next_q        <= '0;
    end else begin
      if (!block_held) begin
        block_valid_q <= fresh_stays;
        block_q       <= fresh_after;
        next_valid_q  <= 1'b0;
      end else if (held_stays) begin
        block_valid_q <= 1'b1;
        block_q       <= held_after;
        next_valid_q  <= next_live || accept;
      end else begin
        block_valid_q <= next_live || accept;
        block_q       <= next_live ? next_q : block_fresh;
        next_valid_q  <= 1'b0;
      end
      if (!next_valid_q) next_q <= block_fresh;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_page_q    <= '0;
      next_page_ok_q <= 1'b0;
    end else begin
      next_page_q    <= block_q.req.start_pc[VaddrW-1:PageOffW] + 1'b1;
      next_page_ok_q <= block_held && held_stays;
    end
  end

  // ===========================================================================
  // F1: tag compare and way select
  // ===========================================================================

  window_t            f1_window_q;
  logic    [PpnW-1:0] f1_ppn_q;
  logic    [SetW-1:0] f1_set_q;
  logic               f1_uopc_q;
  window_t            f1_window;

  always_comb begin
    f1_window             = '0;
    f1_window.valid       = 1'b1;
    f1_window.ftq_idx     = cand_req.ftq_idx;
    f1_window.pc          = cand_va;
    f1_window.first_half  = cand_first_half;
    f1_window.last_half   = cand_last_half;
    f1_window.fault       = itlb_fault;
    f1_window.block_first = cand_first;
    f1_window.block_last  = cand_last;
    f1_window.cross_extra = cand_cross;
    f1_window.start_pc    = cand_req.start_pc;
    f1_window.end_offset  = cand_req.end_offset;
    f1_window.taken       = cand_req.taken;
    f1_window.cfi         = cand_req.cfi;
    f1_window.crosses     = cand_req.crosses;
    f1_window.next_pc     = cand_req.next_pc;
    f1_window.priv        = cand_req.priv;
    f1_window.force_taint = cand_req.force_taint;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q  <= 1'b0;
      f1_window_q <= '0;
      f1_ppn_q    <= '0;
      f1_set_q    <= '0;
      f1_uopc_q   <= 1'b0;
    end else begin
      // loaded without the port grant, which waits on the snoop compare
      f1_valid_q <= issue && !cand_killed;
      if (cand_valid) begin
        f1_window_q <= f1_window;
        f1_ppn_q    <= itlb_ppn;
        f1_set_q    <= cand_va[LineOffW+SetW-1:LineOffW];
        f1_uopc_q   <= cand_uopc;
      end
    end
  end

  logic [      Ways-1:0][      TagW-1:0] tag_read;
  logic [      Ways-1:0]                 tag_valid;
  logic [      Ways-1:0][      TagW-1:0] next_tag_read;
  logic [      Ways-1:0]                 next_tag_valid;
  logic [      Ways-1:0]                 next_hit_way;
  logic                                  f1_next_hit;
  logic [      WayW-1:0]                 f1_next_way;
  logic [      Ways-1:0][WindowBits-1:0] data_read;
  logic [      Ways-1:0]                 hit_way;
  logic                                  f1_hit;
  logic [WindowBits-1:0]                 f1_data;
  logic [      WayW-1:0]                 f1_way;

  always_comb begin
    f1_data     = '0;
    f1_way      = '0;
    f1_next_way = '0;
    for (int w = 0; w < int'(Ways); w++) begin
      hit_way[w]      = tag_valid[w] && tag_read[w] == f1_ppn_q;
      next_hit_way[w] = next_tag_valid[w] && next_tag_read[w] == f1_ppn_q;
      if (hit_way[w]) begin
        f1_data = f1_data | data_read[w];
        f1_way  = f1_way | WayW'(w);
      end
      if (next_hit_way[w]) f1_next_way = f1_next_way | WayW'(w);
    end
  end

  assign f1_hit      = f1_window_q.fault == FaultNone && hit_way != '0;
  assign f1_next_hit = f1_window_q.fault == FaultNone && next_hit_way != '0;

  // A way invalidated after the tags were read still serves this window,
  // whose lookup began first, but is not reported to the micro-op cache.
  // Reports in the F0 and F1 cycles are caught here, and the one in the F2
  // cycle is the receiver's to match.
  logic            inval_q;
  logic            inval_all_q;
  logic [SetW-1:0] inval_set_q;
  logic [WayW-1:0] inval_way_q;
  logic            f1_stale;
  logic            f1_next_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q     <= 1'b0;
      inval_all_q <= 1'b0;
      inval_set_q <= '0;
      inval_way_q <= '0;
    end else begin
      inval_q     <= icache_inval_valid_o;
      inval_all_q <= icache_inval_all_o;
      inval_set_q <= icache_inval_set_o;
      inval_way_q <= icache_inval_way_o;
    end
  end

  function automatic logic names(input logic valid, input logic all, input logic [SetW-1:0] set,
                                 input logic [WayW-1:0] way, input logic [SetW-1:0] read_set,
                                 input logic [WayW-1:0] read_way);
    return valid && (all || (set == read_set && way == read_way));
  endfunction

  assign f1_stale = names(
      inval_q, inval_all_q, inval_set_q, inval_way_q, f1_set_q, f1_way
  ) || names(
      icache_inval_valid_o,
      icache_inval_all_o,
      icache_inval_set_o,
      icache_inval_way_o,
      f1_set_q,
      f1_way
  );
  assign f1_next_stale = names(
      inval_q, inval_all_q, inval_set_q, inval_way_q, f1_set_q + 1'b1, f1_next_way
  ) || names(
      icache_inval_valid_o,
      icache_inval_all_o,
      icache_inval_set_o,
      icache_inval_way_o,
      f1_set_q + 1'b1,
      f1_next_way
  );

  // ===========================================================================
  // F1: fill buffer
  // ===========================================================================

  // The buffer is searched with the tags, and a hit reads its RAM in F1 for
  // the data in F2. A window served from it records its block as a user.
  logic                     fill_hit;
  logic    [WindowBits-1:0] fill_read_data;
  logic                     f1_keep;

  // ===========================================================================
  // F2: hit or miss into the queue
  // ===========================================================================

  window_t                  f2_window_q;
  logic                     f2_hit_q;
  logic                     f2_miss_q;
  logic    [   L2LineW-1:0] f2_line_q;
  logic    [      WayW-1:0] f2_way_q;
  logic                     f2_uopc_q;
  logic                     f2_fill_q;
  logic                     f2_next_hit_q;
  logic    [      WayW-1:0] f2_next_way_q;
  logic                     f2_report_hit_q;
  logic                     f2_keep;
  logic                     push;
  window_t                  push_window;

  assign f1_keep = f1_valid_q && !drop_all && !killed(
      f1_window_q.ftq_idx, kill_part, ftq_head_i, kill_i.ftq_idx
  );
  assign f2_keep = f2_valid_q && !drop_all && !killed(
      f2_window_q.ftq_idx, kill_part, ftq_head_i, kill_i.ftq_idx
  );
  assign push = f2_keep && !f2_uopc_q;

  always_comb begin
    push_window = f2_window_q;
    if (f2_fill_q) push_window.data = fill_read_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q      <= 1'b0;
      f2_window_q     <= '0;
      f2_hit_q        <= 1'b0;
      f2_miss_q       <= 1'b0;
      f2_line_q       <= '0;
      f2_way_q        <= '0;
      f2_uopc_q       <= 1'b0;
      f2_fill_q       <= 1'b0;
      f2_next_hit_q   <= 1'b0;
      f2_next_way_q   <= '0;
      f2_report_hit_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_keep;
      if (f1_valid_q) begin
        f2_window_q      <= f1_window_q;
        f2_window_q.data <= f1_hit ? f1_data : '0;
        f2_hit_q         <= f1_hit;
        f2_miss_q        <= f1_window_q.fault == FaultNone && !f1_hit && !fill_hit;
        f2_line_q        <= {f1_ppn_q, f1_set_q};
        f2_way_q         <= f1_way;
        f2_uopc_q        <= f1_uopc_q;
        f2_fill_q        <= !f1_hit && fill_hit;
        f2_next_hit_q    <= f1_next_hit && f1_set_q != '1 && !f1_next_stale;
        f2_next_way_q    <= f1_next_way;
        f2_report_hit_q  <= f1_hit && !f1_stale;
      end
    end
  end

  // ===========================================================================
  // F2: report to the micro-op cache
  // ===========================================================================

  // one report a block, at F2 of its first window
  always_comb begin
    fetch_info_o             = '0;
    fetch_info_o.valid       = f2_keep && f2_window_q.block_first;
    fetch_info_o.ftq_idx     = f2_window_q.ftq_idx;
    fetch_info_o.itlb_ok     = f2_window_q.fault == FaultNone;
    fetch_info_o.hit         = f2_report_hit_q;
    fetch_info_o.way         = f2_way_q;
    fetch_info_o.next_hit    = f2_next_hit_q;
    fetch_info_o.next_way    = f2_next_way_q;
    fetch_info_o.fill_buffer = f2_fill_q;
  end

  // ===========================================================================
  // Cache arrays
  // ===========================================================================

  logic                  fill_grant;
  logic [      SetW-1:0] fill_set;
  logic                  fill_half;
  logic [      WayW-1:0] fill_way;
  logic [WindowBits-1:0] fill_data;
  logic                  inval_all;
  logic                  snoop_take;

  assign fill_grant    = rst_ni && fill_req && !read;
  assign inval_all     = inval_i.fence_i || inval_i.sfence_vma;
  assign snoop_ready_o = rst_ni;
  assign snoop_take    = snoop_i.valid && snoop_ready_o;

  gz_icache_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_set_i  (read_index[SetW:1]),
      .read_half_i (read_index[0]),
      .write_i     (fill_grant),
      .write_set_i (fill_set),
      .write_half_i(fill_half),
      .write_way_i (fill_way),
      .write_data_i(fill_data),
      .read_data_o (data_read)
  );

  logic [L2LineW-1:0] probe_line;
  logic               probe_hit;
  logic [   WayW-1:0] probe_victim;
  logic [L2LineW-1:0] prefetch_line;
  logic               prefetch_hit;
  logic               snoop_busy;
  logic               evict;
  logic [   SetW-1:0] evict_set;
  logic [   WayW-1:0] evict_way;
  logic               install;
  logic               install_tag;
  logic               install_touch;
  logic [L2LineW-1:0] install_line;
  logic [   WayW-1:0] install_way;

  gz_icache_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_i           (rst_ni && (block_valid_q || fetch_req_i.valid)),
      .read_set_i       (read_set_hot),
      .read_tag_o       (tag_read),
      .read_valid_o     (tag_valid),
      .read_next_tag_o  (next_tag_read),
      .read_next_valid_o(next_tag_valid),
      .touch_i          (f2_valid_q && f2_hit_q),
      .touch_set_i      (f2_line_q[SetW-1:0]),
      .touch_way_i      (f2_way_q),
      .snoop_i          (snoop_take),
      .snoop_line_i     (snoop_i.line),
      .inval_all_i      (inval_all),
      .probe_line_i     (probe_line),
      .probe_hit_o      (probe_hit),
      .probe_victim_o   (probe_victim),
      .prefetch_line_i  (prefetch_line),
      .prefetch_hit_o   (prefetch_hit),
      .snoop_busy_o     (snoop_busy),
      .evict_i          (evict),
      .evict_set_i      (evict_set),
      .evict_way_i      (evict_way),
      .install_i        (install),
      .install_tag_i    (install_tag),
      .install_touch_i  (install_touch),
      .install_line_i   (install_line),
      .install_way_i    (install_way),
      .inval_valid_o    (icache_inval_valid_o),
      .inval_all_o      (icache_inval_all_o),
      .inval_set_o      (icache_inval_set_o),
      .inval_way_o      (icache_inval_way_o)
  );

  // ===========================================================================
  // Users of fetched lines
  // ===========================================================================

  // A block leaves the user sets when it is squashed or when the head passes
  // it. A flush and a decode correction keep their own block, which stays in
  // the FTQ, and a predictor kill drops its block as well. Both masks are
  // registered and applied one cycle late, which keeps the age compares of
  // the inputs off the user sets. A user added in that cycle is newer than
  // the mask and is kept.
  localparam int unsigned Blocks = Cfg.FtqEntries;

  logic        [Blocks-1:0] squash;
  logic        [Blocks-1:0] commit;
  logic        [Blocks-1:0] squash_q;
  logic        [Blocks-1:0] commit_q;
  logic        [Blocks-1:0] drop_users;
  gz_ftq_idx_t              head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      squash_q <= '0;
      commit_q <= '0;
    end else begin
      head_q   <= ftq_head_i;
      squash_q <= squash;
      commit_q <= commit;
    end
  end

  always_comb begin
    for (int b = 0; b < int'(Blocks); b++) begin
      gz_ftq_idx_t block;
      block     = gz_ftq_idx_t'(b);
      squash[b] = 1'b0;
      if (flush_i) begin
        squash[b] = !restart_i.valid || (block != restart_i.pos.ftq_idx && gz_ftq_at_or_after(
                                         block, restart_i.pos.ftq_idx, ftq_head_i));
      end
      if (gz_ftq_killed(block, kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i)) begin
        squash[b] = 1'b1;
      end
      commit[b] = !gz_ftq_at_or_after(block, ftq_head_i, head_q);
    end
  end

  assign drop_users = squash_q | commit_q;

  // ===========================================================================
  // Fill buffer
  // ===========================================================================

  logic                               move_valid;
  logic [L2LineW-1:0]                 move_line;
  logic [ Blocks-1:0]                 move_users;
  logic                               move_commit;
  logic [        1:0][WindowBits-1:0] move_data;
  logic                               move_close;
  logic                               move_done;
  logic                               stage_valid;
  logic [L2LineW-1:0]                 stage_line;
  logic [        1:0][WindowBits-1:0] stage_data;
  logic                               stage_kill;
  logic                               stage_done;
  // verilator lint_off UNUSEDSIGNAL
  // probes read by the testbench only
  logic                               fill_buffer_write_valid;
  logic [L2LineW-1:0]                 fill_buffer_write_line;
  // verilator lint_on UNUSEDSIGNAL

  gz_fill_buffer #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_i     (f1_valid_q && f1_window_q.fault == FaultNone),
      .lookup_read_i(!f1_uopc_q),
      .lookup_line_i({f1_ppn_q, f1_set_q}),
      .lookup_half_i(f1_window_q.pc[HalfBit]),
      .lookup_add_i (f1_keep && !f1_uopc_q && !f1_hit),
      .lookup_user_i(f1_window_q.ftq_idx),
      .lookup_hit_o (fill_hit),
      .read_data_o  (fill_read_data),
      .drop_users_i (drop_users),
      .commit_i     (commit_q),
      .snoop_i      (snoop_take),
      .snoop_line_i (snoop_i.line),
      .clear_i      (inval_all || flush_req_i.domain_switch),
      .move_valid_i (move_valid),
      .move_line_i  (move_line),
      .move_users_i (move_users),
      .move_commit_i(move_commit),
      .move_data_i  (move_data),
      .move_close_i (move_close),
      .move_done_o  (move_done),
      .write_valid_o(fill_buffer_write_valid),
      .write_line_o (fill_buffer_write_line),
      .stage_valid_o(stage_valid),
      .stage_line_o (stage_line),
      .stage_data_o (stage_data),
      .stage_kill_o (stage_kill),
      .stage_done_i (stage_done)
  );

  // ===========================================================================
  // Testbench probes
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // probes read by the testbench only
  logic               icache_install_valid;
  logic [   SetW-1:0] icache_install_set;
  logic [   WayW-1:0] icache_install_way;
  logic [L2LineW-1:0] icache_install_line;
  // verilator lint_on UNUSEDSIGNAL

  assign icache_install_valid = install;
  assign icache_install_set   = install_line[SetW-1:0];
  assign icache_install_way   = install_way;
  assign icache_install_line  = install_line;

  // ===========================================================================
  // Miss entries and window queue
  // ===========================================================================

  logic                         lookup_try;
  logic                         lookup;
  logic        [   L2LineW-1:0] lookup_line;
  logic                         lookup_half;
  gz_ftq_idx_t                  lookup_user;
  logic                         lookup_try_done;
  logic                         lookup_done;
  logic        [       IdW-1:0] lookup_id;
  logic                         lookup_ready;
  logic                         lookup_found;
  logic                         lookup_error;
  logic        [WindowBits-1:0] lookup_data;

  gz_imiss #(
      .Cfg     (Cfg),
      .l2_req_t(l2_req_t),
      .l2_rsp_t(l2_rsp_t)
  ) u_miss (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_try_i     (lookup_try),
      .lookup_i         (lookup),
      .lookup_line_i    (lookup_line),
      .lookup_half_i    (lookup_half),
      .lookup_user_i    (lookup_user),
      .deferred_i       (policy_i.deferred_fill),
      .drop_users_i     (drop_users),
      .commit_i         (commit_q),
      .lookup_try_done_o(lookup_try_done),
      .lookup_done_o    (lookup_done),
      .lookup_id_o      (lookup_id),
      .lookup_ready_o   (lookup_ready),
      .lookup_found_o   (lookup_found),
      .lookup_error_o   (lookup_error),
      .lookup_data_o    (lookup_data),
      .snoop_i          (snoop_take),
      .snoop_line_i     (snoop_i.line),
      .close_all_i      (inval_all || flush_req_i.domain_switch),
      .report_busy_i    (snoop_busy),
      .l2_req_o         (l2_req_o),
      .l2_req_ready_i   (l2_req_ready_i),
      .l2_rsp_i         (l2_rsp_i),
      .probe_line_o     (probe_line),
      .probe_hit_i      (probe_hit),
      .probe_victim_i   (probe_victim),
      .prefetch_line_o  (prefetch_line),
      .prefetch_hit_i   (prefetch_hit),
      .fill_req_o       (fill_req),
      .fill_set_o       (fill_set),
      .fill_half_o      (fill_half),
      .fill_way_o       (fill_way),
      .fill_data_o      (fill_data),
      .fill_grant_i     (fill_grant),
      .evict_o          (evict),
      .evict_set_o      (evict_set),
      .evict_way_o      (evict_way),
      .install_o        (install),
      .install_tag_o    (install_tag),
      .install_touch_o  (install_touch),
      .install_line_o   (install_line),
      .install_way_o    (install_way),
      .move_valid_o     (move_valid),
      .move_line_o      (move_line),
      .move_users_o     (move_users),
      .move_commit_o    (move_commit),
      .move_data_o      (move_data),
      .move_close_o     (move_close),
      .move_done_i      (move_done),
      .stage_valid_i    (stage_valid),
      .stage_line_i     (stage_line),
      .stage_data_i     (stage_data),
      .stage_kill_i     (stage_kill),
      .stage_done_o     (stage_done)
  );

  gz_ifetch_queue #(
      .Cfg     (Cfg),
      .window_t(window_t),
      .l2_rsp_t(l2_rsp_t)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (drop_all),
      .kill_i           (kill_part),
      .kill_idx_i       (kill_i.ftq_idx),
      .ftq_head_i       (ftq_head_i),
      .push_valid_i     (f2_valid_q && !f2_uopc_q),
      .push_i           (push),
      .push_window_i    (push_window),
      .push_miss_i      (f2_miss_q),
      .push_line_i      (f2_line_q),
      .count_o          (queue_count),
      .lookup_try_o     (lookup_try),
      .lookup_o         (lookup),
      .lookup_line_o    (lookup_line),
      .lookup_half_o    (lookup_half),
      .lookup_user_o    (lookup_user),
      .lookup_try_done_i(lookup_try_done),
      .lookup_done_i    (lookup_done),
      .lookup_id_i      (lookup_id),
      .lookup_ready_i   (lookup_ready),
      .lookup_found_i   (lookup_found),
      .lookup_error_i   (lookup_error),
      .lookup_data_i    (lookup_data),
      .l2_rsp_i         (l2_rsp_i),
      .window_o         (window_o),
      .window_ready_i   (window_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic        last_valid_q;
  logic        last_final_q;
  gz_ftq_idx_t last_idx_q;
  logic        deliver;

  assign deliver = window_o.valid && window_ready_i && !drop_all && !kill_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_final_q <= 1'b0;
      last_idx_q   <= '0;
    end else if (drop_all || kill_i.valid) begin
      last_valid_q <= 1'b0;
    end else if (deliver) begin
      last_valid_q <= 1'b1;
      last_final_q <= window_o.cross_extra || (window_o.block_last && !window_o.crosses);
      last_idx_q   <= window_o.ftq_idx;
    end
  end

  a_delivery_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deliver && last_valid_q |->
      (last_final_q ? window_o.block_first : window_o.ftq_idx == last_idx_q && !window_o.block_first))
  else $error("gz_ifetch: window of block %0d out of order", window_o.ftq_idx);

  a_block_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> fetch_req_i.start_pc[0] == 1'b0 &&
      ({fetch_req_i.start_pc[HalfBit:1]} <= fetch_req_i.end_offset) &&
      (!fetch_req_i.crosses || (fetch_req_i.taken && fetch_req_i.end_offset == '1)))
  else $error("gz_ifetch: malformed fetch block");

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !fetch_req_ready_o && !snoop_ready_o)
  else $error("gz_ifetch: ready asserted in reset");

  a_port_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read && fill_req |-> redirect_first)
  else $error("gz_ifetch: fetch read took the port from a fill");

  a_ready_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !block_held |-> fetch_req_ready_o)
  else $error("gz_ifetch: request not taken with the block register free");

  a_next_behind_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> block_valid_q)
  else $error("gz_ifetch: waiting block with no block in the register");
`endif

endmodule
