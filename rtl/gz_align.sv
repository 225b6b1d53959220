// =============================================================================
// gz_align.sv: fetch buffer, instruction boundaries and pick
// =============================================================================

module gz_align
  import gz_pkg::*;
  import gz_align_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             window_t    = gz_pkg::gz_window_t,
    parameter type             inst_t      = gz_pkg::gz_inst_t,
    parameter type             dec_group_t = gz_pkg::gz_dec_group_t,
    parameter type             dec_corr_t  = gz_pkg::gz_dec_corr_t,
    parameter type             kill_t      = gz_pkg::gz_kill_t,
    parameter type             cut_t       = gz_pkg::gz_cut_t
) (
    input  logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the window ready is gated with the reset itself
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        flush_i,
    input  kill_t       kill_i,
    input  cut_t        cut_i,
    input  gz_ftq_idx_t ftq_head_i,
    input  logic        ftq_head_lap_i,
    input  window_t     window_i,
    output logic        window_ready_o,
    output dec_group_t  dec_group_o,
    input  logic        dec_group_ready_i,
    output dec_corr_t   dec_corr_o
);

  typedef gz_align_entry_t entry_t;

  localparam int unsigned RegionBit = $clog2(Cfg.LineBytes) - 1;
  localparam int unsigned WindowOffW = $clog2(WindowBytes);

  // ===========================================================================
  // State
  // ===========================================================================

  entry_t                        slot_q           [BufWindows];
  logic        [    BufCntW-1:0] count_q;
  logic        [ BufWindows-1:0] live_q;
  logic                          carry_q;
  logic        [ 2**FtqIdxW-1:0] block_carry_q;
  logic        [ 2**FtqIdxW-1:0] block_seen_q;
  logic                          corr_wait_q;
  logic                          fault_stop_q;
  gz_ftq_idx_t                   stop_ftq_idx_q;
  logic                          out_valid_q;
  logic        [DecodeLanes-1:0] out_lane_valid_q;
  inst_t       [DecodeLanes-1:0] out_lane_q;
  logic        [DecodeLanes-1:0] out_lane_end_q;
  dec_corr_t                     corr_q;

  // ===========================================================================
  // Kill by age
  // ===========================================================================

  // The decoded copy of a block that the micro-op cache delivered may still
  // be here after the head has passed it. Its lap then reads as older than
  // the head, so no kill covers it.
  logic                          head_lap;

  assign head_lap = ftq_head_lap_i;

  logic kill_all;
  logic kill_part;
  logic window_after;
  logic window_passed;
  logic window_killed;

  assign kill_all      = kill_i.valid && kill_i.all;
  assign kill_part     = kill_i.valid && !kill_i.all;
  assign window_after  = gz_ftq_at_or_after(window_i.ftq_idx, kill_i.ftq_idx, ftq_head_i);
  assign window_passed = gz_ftq_passed(window_i.ftq_idx, window_i.lap, ftq_head_i, head_lap);
  assign window_killed = !window_passed && window_after;

  // ===========================================================================
  // Cut at a return on an empty stack
  // ===========================================================================

  // The cut holds until the next kill or flush, but not a kill of its own
  // cycle. Starts after its position are removed from every window written
  // while it holds. The windows already in the buffer when it arrives are
  // masked in the next cycle, which takes no pick. Only the window taken in
  // the cycle of the cut can hold such starts, because the cut arrives no
  // later than the first window of its block, so the next cycle is held only
  // when a window of the cut block or a younger one was taken then.
  logic    cut_valid_q;
  logic    cut_fresh_q;
  gz_pos_t cut_last_q;
  logic    cut_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
      cut_fresh_q <= 1'b0;
      cut_last_q  <= '0;
    end else begin
      cut_fresh_q <= cut_i.valid && !flush_i && cut_window;
      if (flush_i) cut_valid_q <= 1'b0;
      else if (cut_i.valid) cut_valid_q <= 1'b1;
      else if (kill_i.valid) cut_valid_q <= 1'b0;
      if (cut_i.valid) cut_last_q <= cut_i.last;
    end
  end

  // halfwords of a window whose instructions lie after the cut
  function automatic logic [WindowHalfs-1:0] cut_mask(
      input gz_ftq_idx_t ftq_idx, input logic upper_half, input logic cut_valid,
      input gz_pos_t cut_last, input gz_ftq_idx_t head);
    logic [WindowHalfs-1:0] mask;
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      mask[half] = gz_past_cut('{ftq_idx: ftq_idx, offset: {upper_half, 4'(half)}}, cut_valid,
                               cut_last, head);
    end
    return mask;
  endfunction

  // ===========================================================================
  // A0: boundaries of the incoming window
  // ===========================================================================

  logic                             drop_mode;
  logic                             pick_held;
  logic                             window_fire;
  logic           [WindowHalfs-1:0] new_starts;
  gz_align_half_t [WindowHalfs-1:0] new_half;
  logic                             new_carry;
  logic                             new_keep;
  entry_t                           new_entry;

  // The data of a faulting window is undefined, so it is read as zeros to
  // keep unknown values out of the boundary walk.
  window_t                          window_clean;

  always_comb begin
    window_clean = window_i;
    if (window_i.fault != gz_pkg::FaultNone) window_clean.data = '0;
  end

  assign drop_mode      = corr_wait_q || fault_stop_q;
  assign pick_held      = drop_mode || cut_fresh_q;
  assign window_ready_o = rst_ni && !corr_q.valid && (drop_mode || !live_q[BufWindows-1]);
  assign window_fire    = window_i.valid && window_ready_o;

  logic cut_block_window;

  assign cut_block_window = gz_ftq_at_or_after(window_i.ftq_idx, cut_i.last.ftq_idx, ftq_head_i);
  assign cut_window       = window_fire && cut_block_window;

  gz_align_boundary #(
      .Cfg     (Cfg),
      .window_t(window_t)
  ) u_boundary (
      .window_i(window_clean),
      .carry_i (carry_q),
      .starts_o(new_starts),
      .half_o  (new_half),
      .carry_o (new_carry),
      .keep_o  (new_keep)
  );

  logic [WindowHalfs-1:0] new_cut;

  assign new_cut = cut_mask(window_i.ftq_idx, window_i.pc[5], cut_valid_q, cut_last_q, ftq_head_i);

  // first window of a block that ends inside the carried instruction
  logic new_end_in_carry;

  assign new_end_in_carry = window_i.block_first && carry_q &&
      (window_i.end_offset == {window_i.pc[RegionBit], 4'd0});

  // A window of a block that the FTQ head has passed is written without
  // starts, so that only its carry into the next window is used.
  always_comb begin
    new_entry              = '0;
    new_entry.ftq_idx      = window_i.ftq_idx;
    new_entry.lap          = window_i.lap;
    new_entry.pc           = window_i.pc;
    new_entry.data         = window_clean.data;
    new_entry.starts       = window_passed ? '0 : new_starts & ~new_cut;
    new_entry.half         = new_half;
    new_entry.fault        = window_i.fault;
    new_entry.end_offset   = window_i.end_offset;
    new_entry.taken        = window_i.taken;
    new_entry.cfi          = window_i.cfi;
    new_entry.next_pc      = window_i.next_pc;
    new_entry.ras_empty    = window_i.ras_empty;
    new_entry.len          = window_i.len;
    new_entry.end_in_carry = new_end_in_carry;
  end

  // ===========================================================================
  // A1: pick from the two oldest windows
  // ===========================================================================

  // The two oldest windows sit in slots 0 and 1 of a shifting buffer, so the
  // pick reads registers without a select by pointer.
  logic                          head_valid;
  logic                          next_valid;
  logic        [DecodeLanes-1:0] pick_valid;
  inst_t       [DecodeLanes-1:0] pick_lane;
  logic        [DecodeLanes-1:0] pick_end;
  logic        [WindowHalfs-1:0] head_used;
  logic        [WindowHalfs-1:0] next_used;
  logic                          head_done;
  logic                          next_done;
  dec_corr_t                     pick_corr;
  logic                          pick_corr_next;
  logic                          pick_fault;
  gz_ftq_idx_t                   pick_stop_idx;
  logic                          out_free;
  logic                          pick_ready;
  logic                          can_pick;
  logic                          pick_fire;

  assign head_valid = live_q[0];
  assign next_valid = live_q[1];

  gz_align_pick #(
      .Cfg       (Cfg),
      .entry_t   (entry_t),
      .inst_t    (inst_t),
      .dec_corr_t(dec_corr_t)
  ) u_pick (
      .head_i        (slot_q[0]),
      .head_valid_i  (head_valid),
      .next_i        (slot_q[1]),
      .next_valid_i  (next_valid),
      .lane_valid_o  (pick_valid),
      .lane_o        (pick_lane),
      .lane_end_o    (pick_end),
      .head_used_o   (head_used),
      .next_used_o   (next_used),
      .head_done_o   (head_done),
      .next_done_o   (next_done),
      .corr_o        (pick_corr),
      .corr_next_o   (pick_corr_next),
      .fault_o       (pick_fault),
      .stop_ftq_idx_o(pick_stop_idx)
  );

  assign out_free   = !out_valid_q || dec_group_ready_i;
  assign pick_ready = out_free && !pick_held && !flush_i && !kill_i.valid && head_valid;
  assign can_pick   = pick_ready && !slot_q[0].end_in_carry;
  assign pick_fire  = can_pick && (|pick_valid);

  // ===========================================================================
  // End inside the carried instruction
  // ===========================================================================

  // A1 checks the next block's end against a crossing instruction when it
  // picks that instruction. A partial kill can then refetch the next block
  // with the carry restored and a new end in the second half of the picked
  // instruction. Its first window then reaches slot 0 with end_in_carry set
  // and no start. No group is picked from it, and the crossing instruction,
  // the last of the FTQ entry before, is corrected to fall through as A1
  // would have done. The window is unmarked at the same edge.
  //
  // The correction is not sent when the head has passed that entry or the
  // instruction lies at or past a cut, and the window is then used up
  // without a stop.
  logic        carry_stop;
  logic        carry_raise;
  logic        carry_passed;
  logic        carry_past_cut;
  logic        carry_cut;
  gz_ftq_idx_t carry_idx;
  logic        carry_lap;
  dec_corr_t   carry_corr;

  assign carry_stop = pick_ready && slot_q[0].end_in_carry;
  assign carry_idx  = (slot_q[0].ftq_idx == '0) ? gz_ftq_idx_t'(Cfg.FtqEntries - 1) :
      slot_q[0].ftq_idx - 1'b1;
  assign carry_lap = (slot_q[0].ftq_idx == '0) ? !slot_q[0].lap : slot_q[0].lap;

  always_comb begin
    carry_corr         = '0;
    carry_corr.valid   = 1'b1;
    carry_corr.pos     = '{ftq_idx: carry_idx, offset: {!slot_q[0].pc[RegionBit], 4'hF}};
    carry_corr.next_pc = {slot_q[0].pc[VaddrW-1:WindowOffW], WindowOffW'(2)};
    carry_corr.cfi     = CfiNone;
    carry_corr.len     = CfiLen4;
    carry_corr.ras_op  = RasNone;
    carry_corr.link    = carry_corr.next_pc;
  end

  assign carry_passed   = gz_ftq_passed(carry_idx, carry_lap, ftq_head_i, head_lap);
  assign carry_past_cut = gz_past_cut(carry_corr.pos, cut_valid_q, cut_last_q, ftq_head_i);
  assign carry_cut      = carry_past_cut || (cut_valid_q && carry_corr.pos == cut_last_q);
  assign carry_raise    = carry_stop && !carry_passed && !carry_cut;

  // ===========================================================================
  // Buffer update
  // ===========================================================================

  logic   [BufWindows-1:0] entry_killed;
  logic   [   BufCntW-1:0] kept_count;
  logic                    kept_carry;
  logic   [           1:0] pops;
  logic                    pop_one;
  logic                    pop_two;
  logic                    accept;
  logic                    write;
  logic   [   BufCntW-1:0] write_slot;
  logic   [   BufCntW-1:0] count_d;
  logic   [BufWindows-1:0] live_kept;
  logic   [BufWindows-1:0] live_d;
  entry_t                  slot_d       [BufWindows];

  // Windows are held in program order, and those of blocks the head has
  // passed come first and are never killed, so the killed windows are a
  // suffix. The buffer is cut behind the youngest window that survives.
  //
  // A correction or a fault stop leaves the buffer as it is. The pick is then
  // held and new windows are dropped until the kill or flush, which clears
  // the buffer. A correction of a passed block is dropped as it is sent, and
  // the pick then goes on from the buffer.
  always_comb begin
    entry_killed = '0;
    kept_count   = '0;
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      entry_killed[slot] = live_q[slot] && gz_ftq_killed_lap(
          slot_q[slot].ftq_idx, slot_q[slot].lap, 1'b1, 1'b0, kill_i.ftq_idx, ftq_head_i, head_lap);
      if (live_q[slot] && !entry_killed[slot]) kept_count = BufCntW'(slot + 1);
    end
  end

  // A partial kill restarts the carry from the first window of the killed
  // block. That window may already be gone, because an older crossing
  // instruction can take its first halfword and let it pop. A kill drops the
  // records of the blocks it removes, and an older block keeps its record
  // across kills and stops, so a later kill may name it.
  //
  // A killed block that was never seen here, as one that the micro-op cache
  // delivered, has no record. Windows arrive in FTQ order, so the carry then
  // belongs to an older block unless the kill also removes a block that was
  // seen, in which case it belongs to a removed one and is dropped. A record
  // that the head passes in the kill cycle is not yet cleared and is left
  // out, because its block is older than any kill.
  logic [2**FtqIdxW-1:0] record_killed;
  logic [2**FtqIdxW-1:0] freed;
  logic                  seen_killed;

  always_comb begin
    for (int idx = 0; idx < 2 ** FtqIdxW; idx++) begin
      record_killed[idx] =
          gz_ftq_killed(gz_ftq_idx_t'(idx), kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i);
    end
  end

  assign seen_killed = |(block_seen_q & ~freed & record_killed);
  assign kept_carry  = block_seen_q[kill_i.ftq_idx] ? block_carry_q[kill_i.ftq_idx] :
      carry_q && !seen_killed;

  assign pop_two = can_pick && next_done;
  assign pop_one = can_pick && head_done && !next_done;

  always_comb begin
    pops = '0;
    if (can_pick) pops = {1'b0, head_done} + {1'b0, next_done};
  end

  assign accept = window_fire && !drop_mode && !flush_i && !kill_all &&
      !(kill_part && window_killed);
  assign write = accept && new_keep;
  assign write_slot = kill_part ? kept_count : count_q;

  // The write is the last step of the count, for the window input path.
  always_comb begin
    if (flush_i || kill_all) count_d = '0;
    else if (kill_part) count_d = kept_count;
    else count_d = count_q - BufCntW'(pops);
    if (write) count_d = count_d + 1'b1;
  end

  // The live flags shift like the slots, so the write is the last step and
  // no count is compared on the window input path.
  always_comb begin
    live_kept = live_q;
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      if (BufCntW'(slot) >= kept_count) live_kept[slot] = 1'b0;
    end
    if (flush_i || kill_all) live_d = '0;
    else if (kill_part) live_d = live_kept;
    else if (pop_two) live_d = live_q >> 2;
    else if (pop_one) live_d = live_q >> 1;
    else live_d = live_q;
    if (write) live_d = {live_d[BufWindows-2:0], 1'b1};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      live_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      count_q <= count_d;
      live_q  <= live_d;
      if (flush_i || kill_all) carry_q <= 1'b0;
      else if (kill_part) carry_q <= write ? new_carry : kept_carry;
      else if (write) carry_q <= new_carry;
    end
  end

  // An FTQ index is used again once the head has passed it, so its record is
  // dropped when the head moves past. A window of a passed block leaves no
  // record.
  gz_ftq_idx_t head_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_last_q <= '0;
    else head_last_q <= ftq_head_i;
  end

  always_comb begin
    for (int idx = 0; idx < 2 ** FtqIdxW; idx++) begin
      freed[idx] = !gz_ftq_at_or_after(gz_ftq_idx_t'(idx), ftq_head_i, head_last_q);
    end
  end

  // carry into each block's first window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_carry_q <= '0;
      block_seen_q  <= '0;
    end else begin
      if (flush_i) block_seen_q <= '0;
      else block_seen_q <= block_seen_q & ~freed & ~record_killed;
      if (accept && window_i.block_first && !window_passed) begin
        block_seen_q[window_i.ftq_idx]  <= 1'b1;
        block_carry_q[window_i.ftq_idx] <= kill_part ? kept_carry : carry_q;
      end
    end
  end

  // Popped windows shift down, and a picked window keeps only its unpicked
  // starts. The incoming window is written into the first free slot even when
  // it is not taken, because only count_q makes it live. This keeps the
  // boundaries and the pick stop off the select of the slot flip-flops.
  //
  // The free slot is decoded for each pop count from count_q ahead of the
  // pick. Each slot then takes one of four sources by a one-hot select that is
  // a single gate after the pops, which keeps the pops off a subtract and off
  // a second fanout tree. The incoming window still goes through a single
  // 2:1 select, because A0 has little margin. A pop needs a pick, and no group is picked during a
  // kill, so the kept count only matters without a pop.
  localparam int unsigned EntryW = $bits(entry_t);

  logic   [BufWindows-1:0] hit_stay;
  logic   [BufWindows-1:0] hit_pop_one;
  logic   [BufWindows-1:0] hit_pop_two;
  logic   [BufWindows-1:0] take_new;
  logic   [BufWindows-1:0] take_stay;
  logic   [BufWindows-1:0] take_pop_one;
  logic   [BufWindows-1:0] take_pop_two;
  entry_t                  source_stay   [BufWindows];
  entry_t                  source_pop_one[BufWindows];
  entry_t                  source_pop_two[BufWindows];

  // A window whose block the head passes while it waits here loses its
  // starts at the next edge.
  logic   [BufWindows-1:0] slot_passed;

  always_comb begin
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      slot_passed[slot] =
          gz_ftq_passed(slot_q[slot].ftq_idx, slot_q[slot].lap, ftq_head_i, head_lap);
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      hit_stay[slot] = write_slot == BufCntW'(slot);
      hit_pop_one[slot] = count_q == BufCntW'(slot + 1);
      hit_pop_two[slot] = count_q == BufCntW'(slot + 2);
      take_new[slot] = pop_two ? hit_pop_two[slot] : pop_one ? hit_pop_one[slot] : hit_stay[slot];
      take_pop_two[slot] = pop_two && !hit_pop_two[slot];
      take_pop_one[slot] = pop_one && !hit_pop_one[slot];
      take_stay[slot] = !pop_two && !pop_one && !hit_stay[slot];
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      source_stay[slot]    = slot_q[slot];
      source_pop_one[slot] = slot_q[(slot+1)%BufWindows];
      source_pop_two[slot] = slot_q[(slot+2)%BufWindows];
      if (slot_passed[(slot+2)%BufWindows]) source_pop_two[slot].starts = '0;
    end
    if (can_pick) source_stay[0].starts = slot_q[0].starts & ~head_used;
    if (carry_stop) source_stay[0].end_in_carry = 1'b0;
    source_pop_one[0].starts = slot_q[1].starts & ~next_used;
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      if (slot_passed[slot]) source_stay[slot].starts = '0;
      if (slot_passed[(slot+1)%BufWindows]) source_pop_one[slot].starts = '0;
      if (cut_fresh_q) begin
        source_stay[slot].starts = source_stay[slot].starts & ~cut_mask(
            slot_q[slot].ftq_idx, slot_q[slot].pc[5], cut_valid_q, cut_last_q, ftq_head_i);
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < BufWindows; slot++) begin
      slot_d[slot] = take_new[slot] ? new_entry : entry_t'(
          ({EntryW{take_stay[slot]}} & source_stay[slot]) |
          ({EntryW{take_pop_one[slot]}} & source_pop_one[slot]) |
          ({EntryW{take_pop_two[slot]}} & source_pop_two[slot]));
    end
  end

  // Entry contents carry no reset, because count_q says which are live.
  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  // ===========================================================================
  // Stop states
  // ===========================================================================

  // A correction whose block the head has passed by the cycle it is sent
  // belongs to a copy that gz_merge drops. It is not sent, and its stop ends
  // at once. No window is taken while a correction is sent, so none has been
  // dropped by then, and the buffer is as the correction left it.
  logic pick_stop;
  logic corr_lap_q;
  logic corr_passed;
  logic corr_drop;

  assign pick_stop   = pick_fire && (pick_corr.valid || pick_fault);
  assign corr_passed = gz_ftq_passed(corr_q.pos.ftq_idx, corr_lap_q, ftq_head_i, head_lap);
  assign corr_drop   = corr_q.valid && corr_passed;

  // After a correction the old path keeps arriving until the kill, and after a
  // faulting instruction nothing younger goes out until the redirect.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_wait_q    <= 1'b0;
      fault_stop_q   <= 1'b0;
      stop_ftq_idx_q <= '0;
    end else begin
      if (flush_i) begin
        corr_wait_q  <= 1'b0;
        fault_stop_q <= 1'b0;
      end else if (kill_all) begin
        corr_wait_q <= 1'b0;
      end else if (kill_part) begin
        if (gz_ftq_at_or_after(stop_ftq_idx_q, kill_i.ftq_idx, ftq_head_i)) begin
          corr_wait_q  <= 1'b0;
          fault_stop_q <= 1'b0;
        end
      end else if (pick_stop) begin
        corr_wait_q    <= !pick_fault;
        fault_stop_q   <= pick_fault;
        stop_ftq_idx_q <= pick_stop_idx;
      end else if (carry_raise) begin
        corr_wait_q    <= 1'b1;
        stop_ftq_idx_q <= carry_idx;
      end
      if (corr_drop) corr_wait_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  // A kill drops the younger end of the group, so the kept lanes start at
  // lane 0.
  logic [DecodeLanes-1:0] out_lane_kept;
  logic                   out_taken;

  assign out_taken = out_valid_q && dec_group_ready_i;

  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      out_lane_kept[lane] = out_lane_valid_q[lane] && !gz_ftq_killed_lap(
        out_lane_q[lane].pos.ftq_idx,
        out_lane_q[lane].lap,
        kill_i.valid,
        kill_i.all,
        kill_i.ftq_idx,
        ftq_head_i,
        head_lap
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q      <= 1'b0;
      out_lane_valid_q <= '0;
    end else if (flush_i) begin
      out_valid_q      <= 1'b0;
      out_lane_valid_q <= '0;
    end else if (can_pick) begin
      out_valid_q      <= |pick_valid;
      out_lane_valid_q <= pick_valid;
    end else if (out_taken) begin
      out_valid_q      <= 1'b0;
      out_lane_valid_q <= '0;
    end else if (kill_i.valid) begin
      out_valid_q      <= |out_lane_kept;
      out_lane_valid_q <= out_lane_kept;
    end
  end

  // The return at the cut ends its block and, as on an empty stack, is
  // predicted taken to its own address.
  inst_t [DecodeLanes-1:0] pick_out;
  logic  [DecodeLanes-1:0] pick_out_end;

  always_comb begin
    pick_out     = pick_lane;
    pick_out_end = pick_end;
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      if (cut_valid_q && pick_lane[lane].pos == cut_last_q &&
          pick_lane[lane].fault == FaultNone) begin
        pick_out[lane].pred_taken  = 1'b1;
        pick_out[lane].pred_target = pick_lane[lane].pc;
        pick_out_end[lane]         = pick_valid[lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (can_pick) begin
      out_lane_q     <= pick_out;
      out_lane_end_q <= pick_out_end;
    end
  end

  // A correction of the return at a cut would restart fetch behind it, and
  // that return holds fetch until its own mispredict, so it is not sent.
  logic pick_corr_cut;

  assign pick_corr_cut = cut_valid_q && pick_corr.pos == cut_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q     <= '0;
      corr_lap_q <= 1'b0;
    end else begin
      corr_q <= '0;
      if (pick_stop && !pick_fault && !pick_corr_cut) begin
        corr_q     <= pick_corr;
        corr_lap_q <= pick_corr_next ? slot_q[1].lap : slot_q[0].lap;
      end
      if (carry_raise) begin
        corr_q     <= carry_corr;
        corr_lap_q <= carry_lap;
      end
    end
  end

  // The group leaves from the registers alone. A kill of this cycle is
  // applied to it by gz_dec as it takes the group, which keeps the FTQ
  // compare off the ports.
  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      dec_group_o.valid[lane]      = out_valid_q && out_lane_valid_q[lane];
      dec_group_o.block_end[lane]  = out_valid_q && out_lane_valid_q[lane] && out_lane_end_q[lane];
      dec_group_o.inst[lane]       = out_lane_q[lane];
      dec_group_o.inst[lane].valid = out_valid_q && out_lane_valid_q[lane];
    end
  end

  always_comb begin
    dec_corr_o       = corr_q;
    dec_corr_o.valid = corr_q.valid && !corr_drop;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The lanes of a passed block can leave after its index is freed, so a
  // block that uses the index again is told apart by its lap.
  gz_pos_t last_pos_q;
  logic    last_lap_q;
  logic    last_pos_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pos_valid_q <= 1'b0;
      last_pos_q       <= '0;
      last_lap_q       <= 1'b0;
    end else if (flush_i || (kill_i.valid && !kill_i.all)) begin
      // a refetched block starts a new order
      last_pos_valid_q <= 1'b0;
    end else if (out_taken) begin
      for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
        if (out_lane_kept[lane]) begin
          last_pos_valid_q <= 1'b1;
          last_pos_q       <= out_lane_q[lane].pos;
          last_lap_q       <= out_lane_q[lane].lap;
        end
      end
    end
  end

  // A group holds lanes of at most two windows, so its block changes at most
  // once. Ages from the FTQ head are not compared, because the head may have
  // passed a block whose decoded copy is still here.
  logic group_in_order;

  always_comb begin
    int changes;
    group_in_order = 1'b1;
    changes        = 0;
    for (int unsigned lane = 1; lane < DecodeLanes; lane++) begin
      if (out_lane_valid_q[lane] && out_lane_valid_q[lane-1]) begin
        if (out_lane_q[lane].pos.ftq_idx != out_lane_q[lane-1].pos.ftq_idx ||
            out_lane_q[lane].lap != out_lane_q[lane-1].lap) begin
          changes++;
        end else if (out_lane_q[lane].pos.offset <= out_lane_q[lane-1].pos.offset) begin
          group_in_order = 1'b0;
        end
      end
    end
    if (changes > 1) group_in_order = 1'b0;
  end

  function automatic logic pos_after(input gz_pos_t young, input logic young_lap,
                                     input gz_pos_t old, input logic old_lap);
    return (young.ftq_idx != old.ftq_idx) || (young_lap != old_lap) || (young.offset > old.offset);
  endfunction

  // decode handshake
  a_group_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !dec_group_ready_i && !flush_i && !kill_i.valid |=>
      out_valid_q && $stable(
      out_lane_valid_q
  ) && $stable(
      out_lane_q
  ));

  a_corr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_q.valid |=> !corr_q.valid);

  // fetch buffer
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> count_q < BufCntW'(BufWindows));

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) BufCntW'(pops) <= count_q);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= BufCntW'(BufWindows));

  a_kill_suffix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_part |-> (entry_killed & BufWindows'((1 << kept_count) - 1)) == '0);

  a_live_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q == BufWindows'((1 << count_q) - 1));

  a_pop_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {pop_two, pop_one} == {pops == 2'd2, pops == 2'd1});

  for (genvar slot = 0; slot < BufWindows; slot++) begin : g_slot_source
    a_slot_source_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
        {take_new[slot], take_stay[slot], take_pop_one[slot], take_pop_two[slot]}
    ));
  end

  // A block may also start just behind a 32-bit instruction that crosses
  // into its line, as after a second conditional at the line end.
  a_carry_joins_line_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_fire && carry_q && !drop_mode && !flush_i && !kill_i.valid |->
      window_i.first_half == '0 || (window_i.block_first && window_i.first_half == 4'd1));

  // block whose window left the carry, the one before a restored block
  gz_ftq_idx_t carry_owner_q;
  gz_ftq_idx_t carry_owner_next;
  gz_ftq_idx_t kill_before;

  assign carry_owner_next = gz_ftq_next(carry_owner_q, Cfg.FtqEntries);
  assign kill_before = (kill_i.ftq_idx == '0) ? gz_ftq_idx_t'(Cfg.FtqEntries - 1) :
      kill_i.ftq_idx - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carry_owner_q <= '0;
    else if (write) carry_owner_q <= window_i.ftq_idx;
    else if (kill_part && block_seen_q[kill_i.ftq_idx]) carry_owner_q <= kill_before;
  end

  a_carry_joins_own_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && carry_q |->
      window_i.ftq_idx == carry_owner_q ||
      (window_i.block_first && window_i.ftq_idx == carry_owner_next));

  // The pick is held after a cut only when the cut block was taken in its
  // cycle, so no window that the buffer holds then may start past the cut.
  for (genvar slot = 0; slot < BufWindows; slot++) begin : g_slot_cut
    a_cut_not_buffered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cut_i.valid && !flush_i && live_q[slot] && !slot_passed[slot] |->
        (slot_q[slot].starts & cut_mask(
        slot_q[slot].ftq_idx, slot_q[slot].pc[5], 1'b1, cut_i.last, ftq_head_i
    )) == '0);
  end

  // groups
  a_group_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (((out_lane_valid_q | (out_lane_valid_q - 1'b1)) + 1'b1) & out_lane_valid_q) == '0);

  // lanes that decode takes in a kill cycle lose at most a suffix
  logic [DecodeLanes-1:0] handed_killed;

  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      handed_killed[lane] = dec_group_o.valid[lane] && gz_ftq_killed_lap(
        dec_group_o.inst[lane].pos.ftq_idx,
        dec_group_o.inst[lane].lap,
        kill_i.valid,
        kill_i.all,
        kill_i.ftq_idx,
        ftq_head_i,
        head_lap
      );
    end
  end

  a_kill_leaves_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((dec_group_o.valid & ~handed_killed) & ((dec_group_o.valid & ~handed_killed) + 1'b1)) == '0);

  a_group_out_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((dec_group_o.valid + 1'b1) & dec_group_o.valid) == '0);

  a_pick_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      can_pick |-> ((pick_valid + 1'b1) & pick_valid) == '0);

  a_group_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> |out_lane_valid_q);

  a_group_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> group_in_order);

  a_groups_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && last_pos_valid_q && !kill_i.valid |->
      pos_after(
      dec_group_o.inst[0].pos, dec_group_o.inst[0].lap, last_pos_q, last_lap_q
  ));

  // end inside the carried instruction
  a_carry_end_no_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_stop |-> slot_q[0].starts == '0);
`endif

endmodule
