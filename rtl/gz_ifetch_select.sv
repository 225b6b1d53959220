// =============================================================================
// gz_ifetch_select.sv: F0 block registers and window select
// =============================================================================

module gz_ifetch_select #(
    parameter  gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter  type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter  type             window_t    = gz_pkg::gz_window_t,
    localparam int unsigned     SetW        = $clog2(Cfg.IcacheSets),
    // two windows for each line in flight
    localparam int unsigned     QueueDepth  = 2 * Cfg.MissEntries,
    localparam int unsigned     CountW      = $clog2(QueueDepth) + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the ready and the reads are gated with the reset itself
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                drop_all_i,
    input logic                kill_i,
    input gz_pkg::gz_ftq_idx_t kill_idx_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,

    input  fetch_req_t fetch_req_i,
    output logic       fetch_req_ready_o,

    input logic              stall_i,
    input logic [CountW-1:0] queue_count_i,
    input logic              f1_valid_i,
    input logic              f2_valid_i,
    input logic              fill_req_i,

    output logic              lookup_o,
    output logic              lookup_held_o,
    output gz_pkg::gz_vaddr_t lookup_held_va_o,
    output gz_pkg::gz_priv_e  lookup_held_priv_o,
    output gz_pkg::gz_vaddr_t lookup_req_va_o,
    input  logic              lookup_held_done_i,
    input  logic              lookup_req_done_i,
    input  gz_pkg::gz_fault_e lookup_fault_i,
    input  logic              walking_i,
    output gz_pkg::gz_vaddr_t lookup_block_va_o,
    output gz_pkg::gz_vaddr_t lookup_cross_va_o,
    output gz_pkg::gz_vaddr_t lookup_next_va_o,
    output logic              lookup_cross_o,
    output logic              block_keep_o,
    output logic              block_from_next_o,
    output logic              next_keep_o,
    output logic              new_block_o,
    output logic              drop_o,

    output logic               tag_read_o,
    output logic [2**SetW-1:0] tag_set_o,
    output logic               read_o,
    output logic [   SetW-1:0] read_set_o,
    output logic               read_half_o,

    output logic    f1_load_o,
    output logic    f1_issue_o,
    output window_t f1_window_o,
    output logic    f1_uopc_o
);

  import gz_pkg::*;

  localparam int unsigned HalfBit = 5;
  localparam int unsigned PageOffW = 12;

  typedef logic [CountW-1:0] count_t;
  typedef logic [VaddrW-1:PageOffW] page_t;

  typedef struct packed {
    fetch_req_t req;
    logic       window;
    logic       in_cross;
  } block_t;

  function automatic logic killed(input gz_ftq_idx_t idx, input logic kill, input gz_ftq_idx_t head,
                                  input gz_ftq_idx_t limit);
    return kill && gz_ftq_at_or_after(idx, limit, head);
  endfunction

  // ===========================================================================
  // Window select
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

  assign block_held = block_valid_q && !drop_all_i;
  assign cand_killed = block_held && killed(block_q.req.ftq_idx, kill_i, ftq_head_i, kill_idx_i);
  assign next_live = next_valid_q && !drop_all_i && !killed(
      next_q.req.ftq_idx, kill_i, ftq_head_i, kill_idx_i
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
  page_t                         next_page;
  page_t                         next_page_q;
  logic                          next_page_ok_q;
  logic  [PageOffW-LineOffW-1:0] cross_set;
  logic                          cross_page;
  logic                          cross_wait;

  assign next_page = block_q.req.start_pc[VaddrW-1:PageOffW] + 1'b1;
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

  assign held_index = block_valid_q ? held_va[LineOffW+SetW-1:HalfBit] :
      req_va[LineOffW+SetW-1:HalfBit];
  assign read_index = drop_all_i ? req_va[LineOffW+SetW-1:HalfBit] : held_index;
  assign held_set_hot = (2 ** SetW)'(1) << held_index[SetW:1];
  assign req_set_hot = (2 ** SetW)'(1) << req_va[LineOffW+SetW-1:LineOffW];

  assign tag_read_o = rst_ni && (block_valid_q || fetch_req_i.valid);
  assign tag_set_o = drop_all_i ? req_set_hot : held_set_hot;
  assign read_set_o = read_index[SetW:1];
  assign read_half_o = read_index[0];

  assign cand_first_half = cand_first ? cand_req.start_pc[4:1] : '0;
  assign cand_last_half = cand_cross ? '0 : (cand_last ? last_half : '1);

  // ===========================================================================
  // Port grant and issue
  // ===========================================================================

  logic   port_free;
  logic   held_go;
  logic   fresh_go;
  logic   held_issue;
  logic   fresh_issue;
  logic   redirect_first;
  logic   credit_ok;
  logic   go;
  logic   issue;
  count_t in_flight;

  assign in_flight = queue_count_i + count_t'(f1_valid_i) + count_t'(f2_valid_i);
  assign credit_ok = drop_all_i || in_flight < count_t'(QueueDepth);
  assign port_free = !stall_i && credit_ok;
  assign redirect_first = cand_req.redirect && cand_first && !walking_i;

  // The macros and tags are read before the ITLB answers, so the port and
  // the ready never wait for the lookup. A read that misses the ITLB is
  // wasted. Only the first window of a redirect block wins the data port
  // from a fill, and not while a walk is out, so fills go on during walks.
  // A block for the micro-op cache reads only the tags.
  assign held_go = port_free && !cross_wait && (block_q.req.uopc_mode || !fill_req_i ||
      (block_q.req.redirect && held_first && !walking_i));
  assign fresh_go = port_free && (fetch_req_i.uopc_mode || !fill_req_i ||
      (fetch_req_i.redirect && !walking_i));
  assign held_issue = held_go && lookup_held_done_i;
  assign fresh_issue = fresh_go && lookup_req_done_i;

  assign go = cand_valid && (block_held ? held_go : fresh_go);
  assign read_o = go && !cand_uopc;
  assign issue = cand_valid && (block_held ? held_issue : fresh_issue);

  // One block waits behind the block register, so the ready is a flop.
  assign fetch_req_ready_o = rst_ni && (drop_all_i || !next_valid_q);

  // translation
  assign lookup_o = cand_valid && !cand_killed && !(block_held && cross_wait);
  assign lookup_held_o = block_held;
  assign lookup_held_va_o = held_va;
  assign lookup_held_priv_o = block_q.req.priv;
  assign lookup_req_va_o = req_va;
  assign lookup_block_va_o = block_q.req.start_pc;
  assign lookup_cross_va_o = {next_page, PageOffW'(0)};
  assign lookup_next_va_o = next_q.req.start_pc;
  assign lookup_cross_o = block_q.in_cross && cross_page;
  assign new_block_o = issue && cand_final;
  assign drop_o = block_valid_q && (drop_all_i || cand_killed);

  // ===========================================================================
  // Block registers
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

  // the ITLB keeps the page matches of both registers alongside
  assign block_keep_o      = block_held && held_stays;
  assign block_from_next_o = block_held && !held_stays && next_live;
  assign next_keep_o       = next_valid_q;

  assign accept            = fetch_req_i.valid && fetch_req_ready_o;
  assign held_stays        = !cand_killed && !(held_issue && held_final);
  assign fresh_stays       = fetch_req_i.valid && !(fresh_issue && fresh_final);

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
      next_page_q    <= next_page;
      next_page_ok_q <= block_held && held_stays;
    end
  end

  // ===========================================================================
  // Window into F1
  // ===========================================================================

  assign f1_load_o  = cand_valid;
  assign f1_issue_o = issue && !cand_killed;
  assign f1_uopc_o  = cand_uopc;

  always_comb begin
    f1_window_o             = '0;
    f1_window_o.valid       = 1'b1;
    f1_window_o.ftq_idx     = cand_req.ftq_idx;
    f1_window_o.lap         = cand_req.lap;
    f1_window_o.pc          = cand_va;
    f1_window_o.first_half  = cand_first_half;
    f1_window_o.last_half   = cand_last_half;
    f1_window_o.fault       = lookup_fault_i;
    f1_window_o.block_first = cand_first;
    f1_window_o.block_last  = cand_last;
    f1_window_o.cross_extra = cand_cross;
    f1_window_o.start_pc    = cand_req.start_pc;
    f1_window_o.end_offset  = cand_req.end_offset;
    f1_window_o.taken       = cand_req.taken;
    f1_window_o.cfi         = cand_req.cfi;
    f1_window_o.crosses     = cand_req.crosses;
    f1_window_o.next_pc     = cand_req.next_pc;
    f1_window_o.priv        = cand_req.priv;
    f1_window_o.ras_empty   = cand_req.ras_empty;
    f1_window_o.len         = cand_req.len;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_block_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> fetch_req_i.start_pc[0] == 1'b0 &&
      ({fetch_req_i.start_pc[HalfBit:1]} <= fetch_req_i.end_offset) &&
      (!fetch_req_i.crosses || (fetch_req_i.taken && fetch_req_i.end_offset == '1)))
  else $error("gz_ifetch_select: malformed fetch block");

  a_port_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o && fill_req_i |-> redirect_first)
  else $error("gz_ifetch_select: fetch read took the port from a fill");

  a_ready_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !block_held |-> fetch_req_ready_o)
  else $error("gz_ifetch_select: request not taken with the block register free");

  a_next_behind_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> block_valid_q)
  else $error("gz_ifetch_select: waiting block with no block in the register");
`endif

endmodule
