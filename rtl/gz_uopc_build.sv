// =============================================================================
// gz_uopc_build.sv: micro-op cache build buffer
// =============================================================================

module gz_uopc_build
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg       = gz_pkg::GzCfg,
    parameter type             dec_t     = gz_pkg::gz_dec_out_t,
    parameter type             kill_t    = gz_pkg::gz_kill_t,
    parameter type             restart_t = gz_pkg::gz_restart_t,
    parameter type             line_t    = gz_uopc_pkg::gz_uopc_line_t,
    parameter type             block_t   = gz_uopc_pkg::gz_uopc_block_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        flush_i,
    input kill_t       kill_i,
    input gz_ftq_idx_t ftq_head_i,
    // the restart's kind bits are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t    restart_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        clear_i,
    input gz_domain_t  domain_i,

    // I-cache invalidations
    input logic                 icache_inval_valid_i,
    input logic                 icache_inval_all_i,
    input logic           [5:0] icache_inval_set_i,
    input gz_icache_way_t       icache_inval_way_i,

    // I-cache tag check of the buffer head, and accepted L2 snoops
    output gz_pline_t      check_line_o,
    output gz_pline_t      check_next_line_o,
    input  logic           check_hit_i,
    input  gz_icache_way_t check_way_i,
    input  logic           check_next_hit_i,
    input  gz_icache_way_t check_next_way_i,
    input  logic           snoop_i,

    // decoded micro-ops taken by the merge stage, and their blocks
    input dec_t                    build_i,
    input block_t [2**FtqIdxW-1:0] block_i,

    // committed lines to the cache
    output line_t line_o,
    output logic  line_valid_o,
    input  logic  line_ready_i
);

  localparam int unsigned Lanes = DecodeLanes;

  if (Cfg.UopcLineUops != LineUops || Cfg.DecodeWidth != Lanes) begin : g_bad_cfg
    $error("gz_uopc_build: built for %0d-micro-op lines and %0d decode lanes", LineUops, Lanes);
  end
  localparam int unsigned PtrW = $clog2(BuildEntries);
  localparam int unsigned CntW = $clog2(BuildEntries + 1);

  // ===========================================================================
  // Squash checks
  // ===========================================================================

  // Kills and restarts are applied one cycle late from flops, with the FTQ
  // head of their cycle, which keeps the FTQ head off the buffer writes. A
  // line of a killed block may be built in the kill cycle and is dropped in
  // the next, before its block could commit.
  kill_t       kill_q;
  // the kind bits of the restart are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  restart_t    restart_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gz_ftq_idx_t ftq_head_q;

  typedef struct packed {
    logic           valid;
    logic           all;
    logic [5:0]     set;
    gz_icache_way_t way;
  } inval_t;

  inval_t inval_q;
  logic   snoop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q    <= '0;
      restart_q <= '0;
      inval_q   <= '0;
      snoop_q   <= 1'b0;
    end else begin
      snoop_q <= snoop_i;
      kill_q <= kill_i;
      restart_q <= restart_i;
      restart_q.valid <= restart_i.valid && flush_i;
      inval_q <= '{
          valid: icache_inval_valid_i,
          all: icache_inval_all_i,
          set: icache_inval_set_i,
          way: icache_inval_way_i
      };
    end
  end

  function automatic logic killed(input gz_ftq_idx_t idx);
    return gz_ftq_killed(idx, kill_q.valid, kill_q.all, kill_q.ftq_idx, ftq_head_q);
  endfunction

  // A restart keeps the older blocks and the cut block up to its position.
  function automatic logic cut(input gz_ftq_idx_t idx, input gz_half_off_t last_off);
    if (!restart_q.valid) return 1'b0;
    if (idx == restart_q.pos.ftq_idx) begin
      return (last_off > restart_q.pos.offset) ||
          (last_off == restart_q.pos.offset && !restart_q.survive);
    end
    return gz_ftq_at_or_after(idx, restart_q.pos.ftq_idx, ftq_head_q);
  endfunction

  // A restart inside a line keeps its micro-ops up to the restart position,
  // and the line then ends its block there. Only the offsets and the count
  // are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CountW-1:0] kept_count(input line_t line);
    logic [CountW-1:0] kept;
    kept = '0;
    for (int slot = 0; slot < int'(LineUops); slot++) begin
      if (slot < int'(line.tag.count) &&
          (line.data[slot].offset < restart_q.pos.offset ||
           (line.data[slot].offset == restart_q.pos.offset && restart_q.survive))) begin
        kept = CountW'(slot + 1);
      end
    end
    return kept;
  endfunction

  // only the position, encoding and length bits of the last micro-op
  function automatic line_t trimmed(input line_t line, input logic [CountW-1:0] kept);
    line_t    trim;
    gz_cuop_t last;
    last = line.data[LaneW'(kept-1'b1)];
    trim = line;
    trim.tag.count = kept;
    trim.tag.end_off = EndW'(last.offset) +
        EndW'(gz_uopc_len(last.instr, last.fused, last.second_long) >> 1);
    trim.tag.crosses = trim.tag.end_off > EndW'(32);
    trim.tag.ends_block = 1'b1;
    trim.last_off = last.offset;
    return trim;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the invalidation of this cycle, passed to the checks below
  inval_t inval_now;

  assign inval_now = '{
          valid: icache_inval_valid_i,
          all: icache_inval_all_i,
          set: icache_inval_set_i,
          way: icache_inval_way_i
      };

  // A way that the line takes from the check at its write is not known
  // before it, and a drop of that line is then found by the check itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic included_by(input line_t line, input inval_t inval,
                                       input logic own_known, input logic next_known);
    logic [5:0] next_set;
    next_set = line.va_set + 6'd1;
    if (!inval.valid) return 1'b0;
    if (inval.all) return 1'b1;
    return (own_known && line.va_set == inval.set && line.tag.way == inval.way) ||
        (next_known && line.tag.crosses && next_set == inval.set &&
         line.tag.next_way == inval.way);
  endfunction

  function automatic logic included(input line_t line, input inval_t inval);
    return included_by(line, inval, !line.check_own, !line.check_next);
  endfunction

  // the line needs the tag check at its write
  function automatic logic needs_check(input line_t line);
    return line.check_own || (line.check_next && line.tag.crosses);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // B0: input register
  // ===========================================================================

  // The checks and the compact form of each lane read the micro-op alone,
  // so they are done here, and the FTQ index is kept one-hot for the read
  // of the block table.
  localparam int unsigned Rows = 2 ** FtqIdxW;

  logic     [Lanes-1:0]           in_valid_q;
  logic     [Lanes-1:0]           in_dead_q;
  logic     [Lanes-1:0]           in_end_q;
  gz_uop_t  [Lanes-1:0]           in_uop_q;
  logic     [Lanes-1:0]           in_fits_q;
  gz_cuop_t [Lanes-1:0]           in_cuop_q;
  logic     [Lanes-1:0][Rows-1:0] in_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
      in_end_q   <= '0;
    end else if (flush_i || clear_i) begin
      in_valid_q <= '0;
      in_end_q   <= '0;
    end else begin
      in_valid_q <= build_i.valid;
      in_end_q   <= build_i.block_end;
    end
  end

  // The lanes taken in a kill cycle that the kill covers are not built.
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      in_dead_q[lane] <= gz_ftq_killed(build_i.uop[lane].pos.ftq_idx, kill_i.valid, kill_i.all,
                                       kill_i.ftq_idx, ftq_head_i);
    end
  end

  always_ff @(posedge clk_i) begin
    in_uop_q <= build_i.uop;
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      in_fits_q[lane] <= gz_uopc_fits(build_i.uop[lane]);
      in_cuop_q[lane] <= gz_uopc_compact(build_i.uop[lane]);
      for (int row = 0; row < int'(Rows); row++) begin
        in_row_q[lane][row] <= build_i.uop[lane].pos.ftq_idx == FtqIdxW'(row);
      end
    end
  end

  // block of each lane, read by the one-hot index
  block_t [Lanes-1:0] lane_block;

  always_comb begin
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      lane_block[lane] = '0;
      for (int row = 0; row < int'(Rows); row++) begin
        if (in_row_q[lane][row]) lane_block[lane] = lane_block[lane] | block_i[row];
      end
    end
  end

  // ===========================================================================
  // B1: line assembly
  // ===========================================================================

  // The open line, with the position its next micro-op must start at. A
  // lane that does not follow on marks the line bad, so a line never holds
  // a gap.
  // A line that the lookup of its block found unchanged is assembled as any
  // other but not pushed.
  typedef struct packed {
    logic       valid;
    logic       good;
    logic       found;
    logic [1:0] index;
    line_t      line;
    logic       region;
  } open_t;

  typedef struct packed {
    logic            valid;
    gz_ftq_idx_t     ftq_idx;
    logic            region;
    logic            full;
    logic            bad;
    logic [1:0]      index;
    logic [EndW-1:0] next_off;
  } chain_t;

  open_t  open_q;
  logic   cut_pending_q;
  open_t  open_d;
  chain_t chain_q;
  chain_t chain_d;
  // A decode group closes at most two lines: a full line 0 and the rest of
  // its region, or the end of one region and a line of the next. A third
  // line of one cycle is refused, as by a full buffer.
  localparam int unsigned Emits = 2;

  line_t [Emits-1:0] emit_line;
  logic  [Emits-1:0] emit_valid;

  logic  [Lanes-1:0] lane_ok;
  logic  [Lanes-1:0] lane_live;

  always_comb begin
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      // The position, PC and length of the micro-op are read here, and the
      // checks and the tag fields read different parts of the block.
      /* verilator lint_off UNUSEDSIGNAL */
      gz_uop_t            uop;
      block_t             info;
      /* verilator lint_on UNUSEDSIGNAL */
      logic    [EndW-1:0] end_off;
      logic               crosses;
      uop = in_uop_q[lane];
      info = lane_block[lane];
      end_off = EndW'(uop.pos.offset) + EndW'(uop.len >> 1);
      crosses = end_off > EndW'(32);
      lane_live[lane] = in_valid_q[lane] && !in_dead_q[lane];
      // A line that fetch read from the deferred fill buffer or a refill is
      // built, and checked against the I-cache tags at its write. One whose
      // I-cache line was dropped after fetch read it, or that a snoop may
      // have made stale, is not. The next page's number is known only for a
      // next line that hit, so a line crossing a page needs that hit.
      lane_ok[lane]   = info.missed && info.seen && info.itlb_ok && !info.stale &&
          (info.hit || !info.hit_fetch) && in_fits_q[lane] &&
          !(crosses && (info.next_hit_fetch ? !info.next_hit : info.va_set == 6'h3F));
    end
  end

  always_comb begin
    open_t               cur;
    chain_t              chain;
    logic   [CountW-1:0] kept;
    kept       = '0;
    cur        = open_q;
    chain      = chain_q;
    emit_line  = '0;
    emit_valid = '0;

    // The kill of the open line and of the chain is applied after the lanes.
    // The lanes of a kill cycle are those the kill left, which are older
    // than every killed block, so a killed open line gets no lane.

    // After a flush the open line keeps the micro-ops up to the restart
    // position and is closed there, as its block now ends at that position.
    if (cut_pending_q) begin
      if (cur.valid && cur.good && restart_q.valid &&
          cur.line.ftq_idx == restart_q.pos.ftq_idx) begin
        kept = kept_count(cur.line);
        if (kept != '0) begin
          emit_line[0]  = trimmed(cur.line, kept);
          emit_valid[0] = 1'b1;
        end
      end
      cur.valid   = 1'b0;
      chain.valid = 1'b0;
    end

    for (int lane = 0; lane < int'(Lanes); lane++) begin
      // the position, PC and length of the micro-op and part of its block
      /* verilator lint_off UNUSEDSIGNAL */
      gz_uop_t            uop;
      block_t             info;
      /* verilator lint_on UNUSEDSIGNAL */
      logic               region;
      logic    [EndW-1:0] end_off;
      logic               follows;
      follows = 1'b0;
      uop     = in_uop_q[lane];
      info    = lane_block[lane];
      region  = uop.pos.offset[4];
      end_off = EndW'(uop.pos.offset) + EndW'(uop.len >> 1);

      if (lane_live[lane]) begin
        // a line holds one region of one block
        if (cur.valid && (cur.line.ftq_idx != uop.pos.ftq_idx || cur.region != region)) begin
          if (cur.line.ftq_idx == uop.pos.ftq_idx && cur.good && !cur.found) begin
            if (!emit_valid[0]) begin
              emit_line[0]  = cur.line;
              emit_valid[0] = 1'b1;
            end else if (!emit_valid[1]) begin
              emit_line[1]  = cur.line;
              emit_valid[1] = 1'b1;
            end
          end
          cur.valid = 1'b0;
        end

        follows = chain.valid && chain.ftq_idx == uop.pos.ftq_idx;
        if (!cur.valid) begin
          cur = '0;
          cur.valid = 1'b1;
          cur.good = !(follows && (chain.bad || chain.next_off != EndW'(uop.pos.offset)));
          cur.region = region;
          cur.index = (follows && chain.index != 2'd3) ? chain.index + 2'd1 : follows ? 2'd3 : 2'd0;
          cur.found = info.found[cur.index];
          cur.line.ftq_idx = uop.pos.ftq_idx;
          cur.line.bank = region;
          cur.line.va_set = uop.pc[11:6];
          cur.line.tag.va_high = uop.pc[VaddrW-1:TagLsb];
          cur.line.tag.first = uop.pos.offset[3:0];
          cur.line.tag.line_no = follows && chain.full && chain.region == region;
          cur.line.tag.priv = info.priv;
          cur.line.tag.domain = domain_i;
          cur.line.tag.way = info.way;
          cur.line.tag.next_way = info.next_way;
          cur.line.check_own = !info.hit_fetch;
          cur.line.check_next = !info.next_hit_fetch;
          cur.line.ppn = info.ppn;
          cur.line.next_ppn = info.next_ppn;
        end else if (cur.line.tag.end_off != EndW'(uop.pos.offset)) begin
          cur.good = 1'b0;
        end

        cur.line.data[cur.line.tag.count[LaneW-1:0]] = in_cuop_q[lane];
        cur.line.tag.count                           = cur.line.tag.count + 1'b1;
        cur.line.tag.end_off                         = end_off;
        cur.line.tag.crosses                         = end_off > EndW'(32);
        cur.line.last_off                            = uop.pos.offset;
        cur.good                                     = cur.good && lane_ok[lane];

        chain.valid                                  = 1'b1;
        chain.ftq_idx                                = uop.pos.ftq_idx;
        chain.region                                 = region;
        chain.index                                  = cur.index;
        chain.next_off                               = end_off;
        chain.full                                   = 1'b0;
        chain.bad                                    = chain.bad && follows || !cur.good;

        if (in_end_q[lane] || cur.line.tag.count == CountW'(LineUops)) begin
          cur.line.tag.ends_block = in_end_q[lane];
          if (cur.good && (!cur.found || in_end_q[lane])) begin
            if (!emit_valid[0]) begin
              emit_line[0]  = cur.line;
              emit_valid[0] = 1'b1;
            end else if (!emit_valid[1]) begin
              emit_line[1]  = cur.line;
              emit_valid[1] = 1'b1;
            end
          end
          cur.valid  = 1'b0;
          chain.full = !in_end_q[lane];
          if (in_end_q[lane]) chain.valid = 1'b0;
        end
      end
    end

    // A killed open line emits nothing, and it had no lanes to close it.
    // The index of an empty open line or chain is stale and may count as
    // young, so it must not kill the line that the lanes of this cycle open.
    if (open_q.valid && killed(open_q.line.ftq_idx)) begin
      cur.valid = 1'b0;
      if (cut_pending_q) emit_valid = '0;
    end
    if (chain_q.valid && killed(chain_q.ftq_idx)) chain.valid = 1'b0;

    open_d  = cur;
    chain_d = chain;
  end

  // The open line is dropped by every event that can squash part of it,
  // and the buffer by those that squash all of it. A flush cuts the buffer
  // by position below.
  logic drop_all;
  logic drop_open;

  assign drop_all  = clear_i || (icache_inval_valid_i && icache_inval_all_i);
  assign drop_open = drop_all || flush_i;

  // A flush keeps the open line for the cut in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= '0;
      chain_q       <= '0;
      cut_pending_q <= 1'b0;
    end else if (drop_all) begin
      open_q        <= '0;
      chain_q       <= '0;
      cut_pending_q <= 1'b0;
    end else if (flush_i) begin
      open_q <= open_q;
      open_q.good <= open_q.good && !included(
          open_q.line, inval_now
      ) && !(snoop_i && (open_q.line.check_own || open_q.line.check_next));
      chain_q <= '0;
      // A flush in the cycle of a pending cut keeps the line for the cut
      // by its own restart, which is never younger than the one before.
      cut_pending_q <= open_q.valid;
    end else begin
      cut_pending_q <= 1'b0;
      open_q <= open_d;
      open_q.good <= open_d.good && !included(
          open_d.line, inval_now
      ) && !(snoop_i && (open_d.line.check_own || open_d.line.check_next));
      chain_q <= chain_d;
      chain_q.bad <= chain_d.bad || included(
          open_d.line, inval_now
      ) || (snoop_i && (open_d.line.check_own || open_d.line.check_next));
    end
  end

  // ===========================================================================
  // Buffer
  // ===========================================================================

  line_t                              entry_q       [BuildEntries];
  logic  [BuildEntries-1:0]           live_q;
  logic  [BuildEntries-1:0]           done_q;
  logic  [        PtrW-1:0]           head_q;
  logic  [        CntW-1:0]           count_q;
  logic  [       Emits-1:0]           push;
  logic  [        CntW-1:0]           room;
  logic                               pop;
  logic                               head_move;

  // The state of a pushed line is set in the push cycle, and its data is
  // written one cycle later from flops, which keeps the line assembly off
  // the buffer write. The checks of that cycle read the line from the stage.
  line_t [       Emits-1:0]           stage_line_q;
  logic  [       Emits-1:0][PtrW-1:0] stage_slot_q;
  logic  [       Emits-1:0]           stage_valid_q;
  line_t [BuildEntries-1:0]           entry_view;

  // A pushed line that a restart cuts is trimmed to the micro-ops it keeps,
  // like the open line. The line of a block that ends at a mispredicted
  // branch is then written in the pass that mispredicts it, and not only
  // once the branch is predicted.
  logic  [BuildEntries-1:0]           trim;
  line_t [BuildEntries-1:0]           trim_line;

  always_comb begin
    for (int entry = 0; entry < int'(BuildEntries); entry++) begin
      entry_view[entry] = entry_q[entry];
      for (int emit = 0; emit < int'(Emits); emit++) begin
        if (stage_valid_q[emit] && stage_slot_q[emit] == PtrW'(entry)) begin
          entry_view[entry] = stage_line_q[emit];
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < int'(BuildEntries); entry++) begin
      logic [CountW-1:0] kept;
      kept = kept_count(entry_view[entry]);
      trim[entry] = live_q[entry] && !done_q[entry] && restart_q.valid &&
          entry_view[entry].ftq_idx == restart_q.pos.ftq_idx && kept != '0 &&
          cut(entry_view[entry].ftq_idx, entry_view[entry].last_off);
      trim_line[entry] = trimmed(entry_view[entry], kept);
    end
  end

  // A full buffer refuses new lines and keeps the older ones, which are
  // nearest to commit. The lines of a loop that does not fit are built over
  // its next passes.
  assign head_move = ftq_head_i != ftq_head_q;
  assign room      = CntW'(BuildEntries) - count_q;
  assign push[0]   = emit_valid[0] && !drop_open && (room != '0);
  assign push[1]   = emit_valid[1] && !drop_open && (room > CntW'(1));
  // ===========================================================================
  // Tag check of the head
  // ===========================================================================

  // The I-cache tags are read for the head entry until it has found its
  // lines, and then for the entry behind it, so that a line that needs the
  // check can be written in the cycle after the one before it. A result is
  // used in the next cycle while its entry is still at the same place, and
  // the one behind becomes the head's at a pop. A result read beside an
  // I-cache invalidation, or for an entry still in the stage, is not used. A
  // committed head that does not find its lines within CheckWait cycles is
  // discarded, so no entry waits for an install that has already happened or
  // will never come.
  localparam int unsigned CheckWait = 16;
  localparam int unsigned WaitW = $clog2(CheckWait + 1);

  line_t                      head_line;
  line_t                      head_view;
  logic                       probe_staged;
  logic                       head_ready;
  logic                       head_found;
  logic                       head_checked;
  logic                       head_expired;
  logic                       check_valid_q;
  logic                       check_hit_q;
  gz_icache_way_t             check_way_q;
  logic                       check_next_hit_q;
  gz_icache_way_t             check_next_way_q;
  logic           [WaitW-1:0] check_wait_q;

  // the entry behind the head
  logic           [ PtrW-1:0] probe_slot;
  // only the physical lines of the probed entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  line_t                      probe_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       probe_ahead;
  logic                       probe_ok;
  logic                       ahead_valid_q;
  logic                       ahead_hit_q;
  gz_icache_way_t             ahead_way_q;
  logic                       ahead_next_hit_q;
  gz_icache_way_t             ahead_next_way_q;

  assign head_line = entry_q[head_q];
  assign head_found = check_valid_q && (!head_line.check_own || check_hit_q) &&
      (!(head_line.check_next && head_line.tag.crosses) || check_next_hit_q);
  // The head may still be in the stage, so its need for the check is read
  // through it.
  assign probe_ahead = (count_q != '0) && (!needs_check(entry_view[head_q]) || head_found);
  assign probe_slot = probe_ahead ? PtrW'(head_q + 1'b1) : head_q;
  assign probe_line = entry_q[probe_slot];
  assign probe_staged = (stage_valid_q[0] && stage_slot_q[0] == probe_slot) ||
      (stage_valid_q[1] && stage_slot_q[1] == probe_slot);
  assign probe_ok = !probe_staged && !icache_inval_valid_i && !drop_all &&
      (probe_ahead ? count_q > CntW'(1) : count_q != '0);
  assign check_line_o = {probe_line.ppn, probe_line.va_set};
  assign check_next_line_o = {probe_line.next_ppn, probe_line.va_set + 6'd1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      ahead_valid_q <= 1'b0;
    end else if (pop) begin
      check_valid_q <= probe_ahead ? probe_ok : ahead_valid_q && !icache_inval_valid_i;
      ahead_valid_q <= 1'b0;
    end else if (probe_ahead) begin
      check_valid_q <= check_valid_q && !icache_inval_valid_i;
      ahead_valid_q <= probe_ok;
    end else begin
      check_valid_q <= probe_ok;
      ahead_valid_q <= ahead_valid_q && !icache_inval_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop ? probe_ahead : !probe_ahead) begin
      check_hit_q      <= check_hit_i;
      check_way_q      <= check_way_i;
      check_next_hit_q <= check_next_hit_i;
      check_next_way_q <= check_next_way_i;
    end else if (pop) begin
      check_hit_q      <= ahead_hit_q;
      check_way_q      <= ahead_way_q;
      check_next_hit_q <= ahead_next_hit_q;
      check_next_way_q <= ahead_next_way_q;
    end
    if (!pop && probe_ahead) begin
      ahead_hit_q      <= check_hit_i;
      ahead_way_q      <= check_way_i;
      ahead_next_hit_q <= check_next_hit_i;
      ahead_next_way_q <= check_next_way_i;
    end
  end

  always_comb begin
    head_view = head_line;
    if (head_line.check_own) head_view.tag.way = check_way_q;
    if (head_line.check_next) head_view.tag.next_way = check_next_way_q;
  end

  assign head_ready   = (count_q != '0) && live_q[head_q] && done_q[head_q];
  assign head_checked = !needs_check(head_line) || head_found;
  assign head_expired = head_ready && !head_checked && check_wait_q == WaitW'(CheckWait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_wait_q <= '0;
    else if (pop || !head_ready) check_wait_q <= '0;
    else if (!head_checked && check_wait_q != WaitW'(CheckWait))
      check_wait_q <= check_wait_q + 1'b1;
  end

  assign line_o = head_view;
  assign line_valid_o = head_ready && head_checked && !drop_all && !included_by(
      head_view, inval_now, 1'b1, 1'b1
  ) && !(snoop_i && needs_check(
      head_line
  ));
  assign pop = (count_q != '0) &&
      (!live_q[head_q] || head_expired || (line_valid_o && line_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      done_q     <= '0;
      head_q     <= '0;
      count_q    <= '0;
      ftq_head_q <= '0;
    end else begin
      logic [PtrW-1:0] tail;
      ftq_head_q <= ftq_head_i;
      tail = PtrW'(head_q + count_q[PtrW-1:0]);
      // A committed line is older than every kill and restart, and its FTQ
      // index may already count as young again.
      for (int entry = 0; entry < int'(BuildEntries); entry++) begin
        logic squashed;
        squashed = !done_q[entry] &&
            (killed(entry_view[entry].ftq_idx) ||
             (cut(entry_view[entry].ftq_idx, entry_view[entry].last_off) && !trim[entry]));
        if (live_q[entry] && (squashed || included(
                entry_view[entry], inval_now
            ) || included(
                entry_view[entry], inval_q
            ) || ((snoop_i || snoop_q) &&
                  (entry_view[entry].check_own || entry_view[entry].check_next)))) begin
          live_q[entry] <= 1'b0;
        end
        if (head_move && entry_view[entry].ftq_idx == ftq_head_q) done_q[entry] <= 1'b1;
      end
      if (drop_all) begin
        live_q  <= '0;
        count_q <= '0;
      end else begin
        if (pop) head_q <= head_q + 1'b1;
        if (push[0]) begin
          live_q[tail] <= 1'b1;
          done_q[tail] <= 1'b0;
        end
        if (push[1]) begin
          live_q[PtrW'(tail+1'b1)] <= 1'b1;
          done_q[PtrW'(tail+1'b1)] <= 1'b0;
        end
        count_q <= count_q + CntW'(push[0]) + CntW'(push[1]) - CntW'(pop);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= push;
  end

  always_ff @(posedge clk_i) begin
    for (int emit = 0; emit < int'(Emits); emit++) begin
      if (push[emit]) begin
        stage_line_q[emit] <= emit_line[emit];
        stage_slot_q[emit] <= PtrW'(head_q + count_q[PtrW-1:0] + PtrW'(emit));
      end
      if (stage_valid_q[emit]) entry_q[stage_slot_q[emit]] <= stage_line_q[emit];
    end
    for (int entry = 0; entry < int'(BuildEntries); entry++) begin
      if (trim[entry]) begin
        entry_q[entry].tag      <= trim_line[entry].tag;
        entry_q[entry].last_off <= trim_line[entry].last_off;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A committed head is written or discarded within the check wait and the
  // wait for the write stage, counting cycles that carry no redirect, so
  // every entry leaves the buffer within a bound after its commit.
  localparam int unsigned HeadWait = CheckWait + 6;

  logic [5:0] head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_wait_q <= '0;
    else if (pop || !head_ready) head_wait_q <= '0;
    else if (!flush_i) head_wait_q <= head_wait_q + 1'b1;
  end

  a_head_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_wait_q <= 6'(HeadWait))
  else $error("gz_uopc_build: committed entry waits %0d cycles at the head", head_wait_q);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CntW'(BuildEntries))
  else $error("gz_uopc_build: %0d entries", count_q);

  a_emit_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   emit_valid[0] |-> emit_line[0].tag.count != '0)
  else $error("gz_uopc_build: empty line emitted");

  a_emit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_valid[1] |-> emit_valid[0])
  else $error("gz_uopc_build: second line emitted alone");

  a_line_one_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   emit_valid[0] |->
                   emit_line[0].tag.end_off > EndW'({emit_line[0].bank, emit_line[0].tag.first}))
  else $error("gz_uopc_build: line ends before it starts");
`endif

endmodule
