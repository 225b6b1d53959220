// =============================================================================
// gz_merge.sv: merge stage M, micro-op cache and decode paths
// =============================================================================

module gz_merge
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter type             dec_t    = gz_pkg::gz_dec_out_t,
    parameter type             pkt_t    = gz_uopc_pkg::gz_uopc_pkt_t,
    parameter type             order_t  = gz_uopc_pkg::gz_uopc_order_t,
    parameter type             bundle_t = gz_pkg::gz_bundle_t,
    parameter type             kill_t   = gz_pkg::gz_kill_t,
    parameter type             cut_t    = gz_pkg::gz_cut_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        flush_i,
    input kill_t       kill_i,
    input gz_ftq_idx_t ftq_head_i,
    input logic        ftq_head_lap_i,

    // cut of a block at a return on an empty stack
    input cut_t cut_i,

    // block order from the micro-op cache
    input  order_t order_i,
    output logic   order_ready_o,

    // decode path
    input  dec_t dec_bundle_i,
    output logic dec_bundle_ready_o,

    // micro-op cache path
    input  pkt_t pkt_i,
    output logic pkt_ready_o,

    // decoded micro-ops taken this cycle, for the build buffer
    output dec_t build_o,

    output bundle_t bundle_o,
    input  logic    bundle_ready_i
);

  localparam int unsigned Lanes = BundleLanes;
  localparam int unsigned DecLanes = DecodeLanes;
  localparam int unsigned PendLanes = PktLanes;
  localparam int unsigned PendCntW = $clog2(PendLanes + 1);
  localparam int unsigned JoinLanes = Lanes + PktLanes;
  localparam int unsigned OrderCntW = $clog2(OrderEntries + 1);

  if (Cfg.DeliverWidth != Lanes) begin : g_bad_width
    $error("gz_merge: %0d lanes configured, the bundle has %0d", Cfg.DeliverWidth, Lanes);
  end

  // ===========================================================================
  // Kill by age
  // ===========================================================================

  function automatic logic killed_by(input gz_ftq_idx_t idx, input kill_t kill,
                                     input gz_ftq_idx_t head);
    return gz_ftq_killed(idx, kill.valid, kill.all, kill.ftq_idx, head);
  endfunction

  // ===========================================================================
  // Block cut
  // ===========================================================================

  // A cut holds from its cycle until the next kill or flush. A kill in the
  // cycle of the cut comes with it and leaves it in place. The cut is still
  // applied in the cycle of the kill that ends it, which costs nothing
  // because that kill covers the cut block or is younger than it.
  logic    cut_valid_q;
  gz_pos_t cut_last_q;
  logic    cut_on;
  gz_pos_t cut_last;

  assign cut_on   = cut_i.valid || cut_valid_q;
  assign cut_last = cut_i.valid ? cut_i.last : cut_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else if (flush_i) begin
      cut_valid_q <= 1'b0;
    end else if (cut_i.valid) begin
      cut_valid_q <= 1'b1;
    end else if (kill_i.valid) begin
      cut_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_i.valid) cut_last_q <= cut_i.last;
  end

  // ===========================================================================
  // Block order
  // ===========================================================================

  // A ring of 32 slots holds at most OrderEntries blocks, so the pops move
  // a pointer and no entry is shifted.
  localparam int unsigned OrderSlots = 32;
  localparam int unsigned OrderPtrW = $clog2(OrderSlots);

  order_t [OrderSlots-1:0] order_q;
  logic   [ OrderPtrW-1:0] order_head_q;
  logic   [ OrderCntW-1:0] order_count_q;

  // the oldest blocks, for the lane pick
  order_t [    DecLanes:0] order_peek;

  always_comb begin
    for (int k = 0; k <= int'(DecLanes); k++) order_peek[k] = order_q[order_head_q+OrderPtrW'(k)];
  end
  logic [OrderCntW-1:0] order_pops;
  logic                 order_push;

  assign order_ready_o = rst_ni && (order_count_q < OrderCntW'(OrderEntries)) && !flush_i &&
      !kill_i.valid;
  assign order_push = order_i.valid && order_ready_o && !killed_by(
      order_i.ftq_idx, kill_i, ftq_head_i
  );

  // ===========================================================================
  // Input select
  // ===========================================================================

  logic                         out_valid_q;
  logic        [     Lanes-1:0] out_lane_q;
  gz_uop_t     [     Lanes-1:0] out_uop_q;
  logic        [  PendCntW-1:0] pend_count_q;
  gz_uop_t     [ PendLanes-1:0] pend_uop_q;
  logic        [  DecLanes-1:0] dec_used_q;
  logic                         halted_q;
  gz_ftq_idx_t                  halt_idx_q;
  logic                         halt_now;
  gz_ftq_idx_t                  halt_idx_now;

  logic                         advance;
  logic                         room;
  logic                         head_uopc;
  logic                         take_pkt;
  logic        [  DecLanes-1:0] dec_avail;
  logic        [  DecLanes-1:0] dec_take;
  logic        [  DecLanes-1:0] dec_drop;
  logic        [2**FtqIdxW-1:0] discard_q;
  logic        [ OrderCntW-1:0] dec_ends;
  gz_uop_t     [  PktLanes-1:0] in_uop;
  logic        [  PktLanes-1:0] in_live;
  logic        [  DecLanes-1:0] dec_dead;
  logic        [  DecLanes-1:0] dec_cut;
  logic                         pkt_dead;
  logic        [  PktLanes-1:0] pkt_cut;
  logic        [ PendLanes-1:0] pend_dead;

  // The head source selects the whole input and, through the packet ready,
  // the queue pointers and body macro addresses of the micro-op cache, so
  // it is picked by a one-hot copy of the order head. A valid packet is
  // always the block at the head of the order (a_packet_matches_order), so
  // no index compare is made.
  logic        [OrderSlots-1:0] order_head_hot_q;
  logic        [OrderSlots-1:0] order_from_uopc;

  always_comb begin
    for (int slot = 0; slot < int'(OrderSlots); slot++) begin
      order_from_uopc[slot] = order_q[slot].from_uopc;
    end
  end

  assign advance   = !out_valid_q || bundle_ready_i;
  assign room      = pend_count_q <= PendCntW'(Lanes);
  assign head_uopc = (order_count_q != '0) && ((order_head_hot_q & order_from_uopc) != '0);

  assign take_pkt  = advance && room && !halt_now && head_uopc && pkt_i.valid;

  // The decoded copy of a block that the cache delivered may come after the
  // block has committed and its index has been given to a new block. Its
  // lap then reads as older than the head, and a copy is dropped only at the
  // lap it was recorded with.
  logic [2**FtqIdxW-1:0] discard_lap_q;

  // A lane is a copy when the head has passed its block at the lane's lap,
  // or when the dropped copies hold its index at that lap. Each lane works
  // out the answer for every index from the head compare, its own lap and
  // the dropped copies split by lap, and its index selects last, so neither
  // the age compare nor the lap compare follows the lookup.
  logic [2**FtqIdxW-1:0] discard_at_lap0;
  logic [2**FtqIdxW-1:0] discard_at_lap1;
  logic [2**FtqIdxW-1:0] below_head;
  logic [2**FtqIdxW-1:0] copy_at         [DecLanes];

  assign discard_at_lap0 = discard_q & ~discard_lap_q;
  assign discard_at_lap1 = discard_q & discard_lap_q;

  always_comb begin
    for (int idx = 0; idx < 2 ** FtqIdxW; idx++) begin
      below_head[idx] = gz_ftq_idx_t'(idx) < ftq_head_i;
    end
    for (int lane = 0; lane < int'(DecLanes); lane++) begin
      logic lap;
      lap = dec_bundle_i.uop[lane].lap;
      for (int idx = 0; idx < 2 ** FtqIdxW; idx++) begin
        copy_at[lane][idx] = (below_head[idx] ^ (lap != ftq_head_lap_i)) ||
            (lap ? discard_at_lap1[idx] : discard_at_lap0[idx]);
      end
    end
  end

  // Decoded lanes are taken up to a block end whose next block is not yet
  // known to come from the decode path. Lanes of a block that the cache
  // delivered as well are dropped in order, whatever the block order holds.
  // Every lane is decided at once from the block ends ahead of it, so no
  // decision waits on the lane before.
  //
  // Neither a kill nor a flush stops the intake, which keeps both off the
  // readies. The lanes a kill covers are taken or dropped as usual and
  // removed from the registers at the edge, and a flush clears every
  // register and the build stage input.
  logic                intake;
  logic [  DecLanes:0] legacy_run;
  logic [DecLanes-1:0] dec_skip;

  assign intake = advance && room && !halt_now;

  // head blocks of the order that all come from decode
  always_comb begin
    logic run;
    run = 1'b1;
    for (int k = 0; k <= int'(DecLanes); k++) begin
      run           = run && (OrderCntW'(k) < order_count_q) && !order_peek[k].from_uopc;
      legacy_run[k] = run;
    end
  end

  // The block ends ahead of a lane are counted as a thermometer, which
  // selects from the legacy run without an adder. The take and drop flags
  // are worked out for every pattern of dropped lanes, and the drop flags,
  // which come last from the lookup by FTQ index, only select them.
  logic [DecLanes-1:0] take_if[2**DecLanes];
  logic [DecLanes-1:0] drop_if[2**DecLanes];

  always_comb begin
    for (int lane = 0; lane < int'(DecLanes); lane++) begin
      dec_avail[lane] = dec_bundle_i.valid[lane] && !dec_used_q[lane];
      dec_skip[lane]  = copy_at[lane][dec_bundle_i.uop[lane].pos.ftq_idx];
    end
  end

  always_comb begin
    for (int pattern = 0; pattern < 2 ** DecLanes; pattern++) begin
      logic [DecLanes:0] ahead;
      logic              clear;
      ahead = (DecLanes + 1)'(1);
      clear = 1'b1;
      for (int lane = 0; lane < int'(DecLanes); lane++) begin
        logic counted;
        logic fits;
        counted                = dec_avail[lane] && !pattern[lane];
        fits                   = ((ahead & ~legacy_run) == '0);
        take_if[pattern][lane] = intake && counted && fits && clear;
        drop_if[pattern][lane] = dec_avail[lane] && pattern[lane] && clear;
        if (counted && dec_bundle_i.block_end[lane]) ahead = ahead | (ahead << 1);
        if (counted && !(intake && fits)) clear = 1'b0;
      end
    end
  end

  always_comb begin
    dec_take = take_if[dec_skip];
    dec_drop = drop_if[dec_skip];
    dec_ends = '0;
    for (int lane = 0; lane < int'(DecLanes); lane++) begin
      dec_ends += OrderCntW'(dec_take[lane] && dec_bundle_i.block_end[lane]);
    end
  end

  assign pkt_ready_o = take_pkt;

  // Every valid lane is used, taken or dropped. The drop flags come last,
  // from the lookup by FTQ index, so the ready is worked out for every
  // pattern of dropped lanes, reset and flush included, and the flags only
  // select it.
  logic [2**DecLanes-1:0] ready_if;

  always_comb begin
    for (int pattern = 0; pattern < 2 ** DecLanes; pattern++) begin
      logic [DecLanes:0] ahead;
      logic              all_go;
      ahead  = (DecLanes + 1)'(1);
      all_go = 1'b1;
      for (int lane = 0; lane < int'(DecLanes); lane++) begin
        logic counted;
        counted = dec_avail[lane] && !pattern[lane];
        if (counted && !(intake && ((ahead & ~legacy_run) == '0))) all_go = 1'b0;
        if (counted && dec_bundle_i.block_end[lane]) ahead = ahead | (ahead << 1);
      end
      ready_if[pattern] = rst_ni && (all_go || flush_i);
    end
  end

  assign dec_bundle_ready_o = ready_if[dec_skip];

  // Kill and cut of each input lane, compared before the lane select. A
  // decoded lane reaches this stage three stages after F2 of its block
  // (A0, A1, D0), so it is compared with the registered cut only, which
  // keeps cut_i off the decode lanes.
  always_comb begin
    for (int lane = 0; lane < int'(DecLanes); lane++) begin
      dec_dead[lane] = killed_by(dec_bundle_i.uop[lane].pos.ftq_idx, kill_i, ftq_head_i);
      dec_cut[lane]  = gz_past_cut(dec_bundle_i.uop[lane].pos, cut_valid_q, cut_last_q, ftq_head_i);
    end
    pkt_dead = killed_by(pkt_i.ftq_idx, kill_i, ftq_head_i);
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      pkt_cut[lane] = gz_past_cut(
        '{ftq_idx: pkt_i.ftq_idx, offset: pkt_i.uop[lane].pos.offset},
        cut_on,
        cut_last,
        ftq_head_i
      );
    end
  end

  // Taken lanes are a contiguous run, so they move down by the index of the
  // first one. That is the first lane that is neither used nor dropped,
  // because when it is not taken no lane is, so the shift does not wait on
  // the intake and fit checks. The payload follows the head of the order,
  // which needs no input, and the live flags qualify it. No decoded lane is
  // taken while the head comes from the cache.
  int unsigned dec_first;

  always_comb begin
    dec_first = 0;
    for (int lane = DecLanes - 1; lane >= 0; lane--) begin
      if (dec_avail[lane] && !dec_skip[lane]) dec_first = lane;
    end
  end

  always_comb begin
    int used;
    used    = int'(dec_first);
    in_uop  = '0;
    in_live = '0;
    if (head_uopc) begin
      in_uop = pkt_i.uop;
      for (int lane = 0; lane < int'(PktLanes); lane++) begin
        in_live[lane] = take_pkt && pkt_i.lane_valid[lane] && !pkt_dead && !pkt_cut[lane];
        // the return of a cut ends its block, predicted to itself as P0 stops
        if (cut_on && pkt_i.uop[lane].pos == cut_last) begin
          in_uop[lane].pred_taken  = 1'b1;
          in_uop[lane].pred_target = pkt_i.uop[lane].pc;
        end
      end
    end else begin
      for (int lane = 0; lane < int'(DecLanes); lane++) begin
        in_uop[lane] = dec_bundle_i.uop[(lane+used)%DecLanes];
        in_live[lane] = dec_take[(lane+used)%DecLanes] && !dec_dead[(lane+used)%DecLanes] &&
            !dec_cut[(lane+used)%DecLanes];
      end
    end
  end

  // a block from the cache ends with its last packet
  assign order_pops = take_pkt ? OrderCntW'(pkt_i.last) : dec_ends;

  // ===========================================================================
  // Build lanes
  // ===========================================================================

  // The lanes of a kill cycle go to the build as they are taken, and the
  // build drops those the kill covers, which keeps the kill compare off
  // this port. Lanes past a cut are taken and dropped here, as the cut is
  // known to this stage alone.
  logic [DecLanes-1:0] build_take;

  assign build_take = dec_take & ~dec_cut;

  always_comb begin
    build_o = '0;
    for (int lane = 0; lane < int'(DecLanes); lane++) begin
      build_o.valid[lane]     = build_take[lane];
      build_o.block_end[lane] = build_take[lane] && dec_bundle_i.block_end[lane];
      build_o.uop[lane]       = dec_bundle_i.uop[lane];
    end
  end

  // ===========================================================================
  // Packing
  // ===========================================================================

  // The new micro-ops join behind the pending ones, the first eight go to the
  // output register and the rest wait. Input is taken only while at most
  // eight are pending, so nothing is lost.
  //
  // The micro-ops that a kill of this cycle leaves are a prefix of the join,
  // so the live flags of the join are a thermometer. They give the output
  // lanes directly and the pending count from the top of the thermometer,
  // with no adder behind the lane pick.
  gz_uop_t [JoinLanes-1:0] join_uop;
  logic    [JoinLanes-1:0] join_live;
  logic    [PendLanes-1:0] pend_live;
  logic    [    Lanes-1:0] out_lane_d;
  logic    [ PendCntW-1:0] pend_count_d;

  always_comb begin
    for (int lane = 0; lane < int'(JoinLanes); lane++) begin
      join_uop[lane]  = '0;
      join_live[lane] = 1'b0;
      if (lane < int'(PendLanes) && lane < int'(pend_count_q)) begin
        join_uop[lane]  = pend_uop_q[lane%PendLanes];
        join_live[lane] = !pend_dead[lane%PendLanes];
      end else begin
        for (int shift = 0; shift <= int'(Lanes); shift++) begin
          if (shift == int'(pend_count_q) && lane >= shift && lane - shift < int'(PktLanes)) begin
            join_uop[lane]  = in_uop[(lane-shift)%PktLanes];
            join_live[lane] = in_live[(lane-shift)%PktLanes];
          end
        end
      end
    end
    out_lane_d   = join_live[Lanes-1:0];
    pend_live    = join_live[Lanes+:PendLanes];
    pend_count_d = '0;
    for (int lane = 0; lane < int'(PendLanes); lane++) begin
      if (pend_live[lane] && (lane == PendLanes - 1 || !pend_live[(lane+1)%PendLanes])) begin
        pend_count_d = pend_count_d | PendCntW'(lane + 1);
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  logic [PendLanes-1:0] pend_kept;
  logic [    Lanes-1:0] out_kept;
  logic [    Lanes-1:0] out_exc;

  always_comb begin
    for (int lane = 0; lane < int'(PendLanes); lane++) begin
      pend_dead[lane] = killed_by(pend_uop_q[lane].pos.ftq_idx, kill_i, ftq_head_i);
      pend_kept[lane] = (lane < int'(pend_count_q)) && !pend_dead[lane];
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      out_kept[lane] = out_lane_q[lane] &&
          !killed_by(out_uop_q[lane].pos.ftq_idx, kill_i, ftq_head_i);
    end
  end

  // An exception micro-op stops the intake from the cycle after it enters
  // the output register, so the halt is found there rather than on the join.
  // The oldest exception held decides the halt, because a kill that removes
  // it removes every younger one as well.
  always_comb begin
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      out_exc[lane] = out_lane_q[lane] && out_uop_q[lane].exc_valid;
    end
    halt_now     = halted_q || (out_exc != '0);
    halt_idx_now = halt_idx_q;
    if (!halted_q) begin
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (out_exc[lane]) halt_idx_now = out_uop_q[lane].pos.ftq_idx;
      end
    end
  end

  // Killed micro-ops and blocks form the younger end of every register, so
  // the kill cuts each one at its oldest killed entry.
  logic [    PendCntW-1:0] pend_count_kept;
  logic [   OrderCntW-1:0] order_count_kill;

  // The blocks kept are counted behind each possible number of pops, so the
  // pops select a count and no subtract follows the kill compare.
  logic [OrderEntries-1:0] order_dead;
  logic [   OrderCntW-1:0] order_alive      [DecLanes+1];
  logic [      DecLanes:0] pops_hot;

  always_comb begin
    logic [DecLanes+1:0] ended;
    ended = (DecLanes + 2)'(1);
    for (int lane = 0; lane < int'(DecLanes); lane++) begin
      if (dec_take[lane] && dec_bundle_i.block_end[lane]) ended = ended | (ended << 1);
    end
    for (int pops = 0; pops <= int'(DecLanes); pops++) begin
      pops_hot[pops] = take_pkt ? (pops == int'(pkt_i.last)) : (ended[pops] && !ended[pops+1]);
    end
    for (int entry = 0; entry < int'(OrderEntries); entry++) begin
      order_dead[entry] = (OrderCntW'(entry) >= order_count_q) ||
          killed_by(order_q[order_head_q+OrderPtrW'(entry)].ftq_idx, kill_i, ftq_head_i);
    end
    for (int pops = 0; pops <= int'(DecLanes); pops++) begin
      order_alive[pops] = OrderCntW'(int'(OrderEntries) - pops);
      for (int entry = OrderEntries - 1; entry >= pops; entry--) begin
        if (order_dead[entry]) order_alive[pops] = OrderCntW'(entry - pops);
      end
    end
  end

  always_comb begin
    pend_count_kept = pend_count_q;
    for (int lane = PendLanes - 1; lane >= 0; lane--) begin
      if (lane < int'(pend_count_q) && !pend_kept[lane]) pend_count_kept = PendCntW'(lane);
    end
    order_count_kill = '0;
    for (int pops = 0; pops <= int'(DecLanes); pops++) begin
      if (pops_hot[pops]) order_count_kill = order_count_kill | order_alive[pops];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_lane_q    <= '0;
      pend_count_q  <= '0;
      dec_used_q    <= '0;
      halted_q      <= 1'b0;
      halt_idx_q    <= '0;
      order_count_q <= '0;
    end else if (flush_i) begin
      out_valid_q   <= 1'b0;
      out_lane_q    <= '0;
      pend_count_q  <= '0;
      dec_used_q    <= '0;
      halted_q      <= 1'b0;
      order_count_q <= '0;
    end else begin
      // A kill is applied to the join in its lane flags, and to the held
      // output register and pending lanes here.
      if (advance) begin
        out_valid_q  <= out_lane_d != '0;
        out_lane_q   <= out_lane_d;
        pend_count_q <= pend_count_d;
      end else if (kill_i.valid) begin
        out_valid_q  <= out_kept != '0;
        out_lane_q   <= out_kept;
        pend_count_q <= pend_count_kept;
      end
      halt_idx_q <= halt_idx_now;
      if (kill_i.valid) begin
        halted_q      <= halt_now && !killed_by(halt_idx_now, kill_i, ftq_head_i);
        order_count_q <= order_count_kill;
      end else begin
        halted_q      <= halt_now;
        order_count_q <= order_count_q - order_pops + OrderCntW'(order_push);
      end
      if (dec_bundle_ready_o) dec_used_q <= '0;
      else dec_used_q <= dec_used_q | dec_take | dec_drop | (dec_bundle_i.valid & dec_dead);
    end
  end

  // Blocks whose decoded copy is dropped. Once the head has passed a block,
  // its copy reads as passed, so the entry is no longer needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else if (flush_i) begin
      discard_q <= '0;
    end else begin
      for (int idx = 0; idx < 2 ** FtqIdxW; idx++) begin
        if (kill_i.valid && killed_by(gz_ftq_idx_t'(idx), kill_i, ftq_head_i))
          discard_q[idx] <= 1'b0;
        if (gz_ftq_passed(gz_ftq_idx_t'(idx), discard_lap_q[idx], ftq_head_i, ftq_head_lap_i))
          discard_q[idx] <= 1'b0;
      end
      // The copy of a lap before lags the head and may end after the block
      // of the new lap at its index was pushed, so only the recorded lap
      // clears the flag.
      for (int lane = 0; lane < int'(DecLanes); lane++) begin
        if (dec_drop[lane] && dec_bundle_i.block_end[lane] &&
            dec_bundle_i.uop[lane].lap == discard_lap_q[dec_bundle_i.uop[lane].pos.ftq_idx]) begin
          discard_q[dec_bundle_i.uop[lane].pos.ftq_idx] <= 1'b0;
        end
      end
      if (order_push && order_i.dual) discard_q[order_i.ftq_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push && order_i.dual) begin
      discard_lap_q[order_i.ftq_idx] <= order_i.lap;
    end
  end

  // payload, qualified by the counts and lane bits
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < int'(Lanes); lane++) out_uop_q[lane] <= join_uop[lane];
      for (int lane = 0; lane < int'(PendLanes); lane++) begin
        pend_uop_q[lane] <= join_uop[(lane+Lanes)%JoinLanes];
      end
    end
  end

  // The new block is written behind the ones kept.
  always_ff @(posedge clk_i) begin
    if (order_push) order_q[OrderPtrW'(order_head_q+OrderPtrW'(order_count_q))] <= order_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q     <= '0;
      order_head_hot_q <= OrderSlots'(1);
    end else if (!flush_i) begin
      order_head_q <= order_head_q + OrderPtrW'(order_pops);
      for (int pops = 0; pops <= int'(DecLanes); pops++) begin
        if (order_pops == OrderCntW'(pops)) begin
          order_head_hot_q <= (order_head_hot_q << pops) |
              (order_head_hot_q >> ((OrderSlots - pops) % OrderSlots));
        end
      end
    end
  end

  always_comb begin
    bundle_o = '0;
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      bundle_o.valid[lane] = out_lane_q[lane];
      bundle_o.uop[lane]   = out_uop_q[lane];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_q && !bundle_ready_i && !flush_i && !kill_i.valid |=>
                   out_valid_q && $stable(
      out_lane_q
  ) && $stable(
      out_uop_q
  ))
  else $error("gz_merge: bundle changed before it was taken");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_q))
  else $error("gz_merge: valid unknown");

  a_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_count_q <= PendCntW'(PendLanes))
  else $error("gz_merge: %0d micro-ops pending", pend_count_q);

  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count_q <= OrderCntW'(OrderEntries))
  else $error("gz_merge: block order overflow");

  a_pops_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_pops <= order_count_q)
  else $error("gz_merge: more blocks ended than were queued");

  a_pops_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_pops <= OrderCntW'(DecLanes))
  else $error("gz_merge: %0d blocks ended in one cycle", order_pops);

  a_order_head_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   order_head_hot_q == (OrderSlots'(1) << order_head_q))
  else $error("gz_merge: one-hot order head %h, head %0d", order_head_hot_q, order_head_q);

  a_first_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dec_take != '0) |-> dec_take[dec_first] && (dec_take & ((1 << dec_first) - 1)) == '0)
  else $error("gz_merge: decoded lanes %b taken, first takeable lane %0d", dec_take, dec_first);

  a_packet_matches_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pkt_i.valid && head_uopc |-> pkt_i.ftq_idx == order_peek[0].ftq_idx)
  else
    $error(
        "gz_merge: packet of block %0d, order expects %0d", pkt_i.ftq_idx, order_peek[0].ftq_idx
    );

  logic [DecLanes-1:0] first_take;

  assign first_take = dec_take & ~(dec_take << 1);

  a_dec_matches_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dec_take != '0) |-> dec_bundle_i.uop[$clog2(
      first_take
  )].pos.ftq_idx == order_peek[0].ftq_idx)
  else $error("gz_merge: decoded block does not match the block order");

  a_join_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance |-> ((join_live & (join_live + 1'b1)) == '0))
  else $error("gz_merge: joined lanes %b have gaps", join_live);

  a_out_valid_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q == (out_lane_q != '0))
  else $error("gz_merge: output valid %b with lanes %b", out_valid_q, out_lane_q);

  a_halted_after_exception :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_exc != '0) |-> !take_pkt &&
                   (dec_take == '0))
  else $error("gz_merge: micro-ops taken behind an exception");

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_uopc |-> (dec_take == '0))
  else $error("gz_merge: decoded lanes taken while the cache block is due");

  // Every micro-op that enters the registers while a cut holds is at or
  // before it, pending ones included.
  logic [JoinLanes-1:0] join_past;

  always_comb begin
    for (int lane = 0; lane < int'(JoinLanes); lane++) begin
      join_past[lane] = gz_past_cut(join_uop[lane].pos, cut_on, cut_last, ftq_head_i);
    end
  end

  a_cut_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance && !flush_i |-> (join_live & join_past) == '0)
  else
    $error(
        "gz_merge: micro-ops %b past the cut at %0d.%0d",
        join_live & join_past,
        cut_last.ftq_idx,
        cut_last.offset
    );

  a_build_before_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (build_o.valid & dec_cut) == '0)
  else $error("gz_merge: decoded lanes %b past the cut sent to the build", build_o.valid & dec_cut);

  a_out_no_gaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((out_lane_q + 1'b1) & out_lane_q) == '0)
  else $error("gz_merge: output lanes %b have gaps", out_lane_q);
`endif

endmodule
