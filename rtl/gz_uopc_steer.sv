// =============================================================================
// gz_uopc_steer.sv: micro-op cache steering, rewinds and block order
// =============================================================================

module gz_uopc_steer
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter type             kill_t      = gz_pkg::gz_kill_t,
    parameter type             rewind_t    = gz_pkg::gz_rewind_t,
    parameter type             order_t     = gz_uopc_pkg::gz_uopc_order_t,
    parameter type             prev_t      = gz_uopc_pkg::gz_uopc_prev_t,
    // Rewinds are sent only when the next-PC unit acts on them.
    parameter bit              Steer       = 1'b1
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        flush_i,
    input kill_t       kill_i,
    input gz_ftq_idx_t ftq_head_i,

    // block in F2 and what the lookup found
    input logic       f2_valid_i,
    // Only the index, mode, taken flag and next PC of the block are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_req_t f2_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       f2_hit_i,
    input logic       f2_crosses_i,
    input logic       f2_fix_i,
    input logic       f2_second_i,
    input logic       f2_multi_i,
    input logic       f2_phase_i,
    input logic       f2_result_i,

    // block in F1
    input logic        f1_valid_i,
    input gz_ftq_idx_t f1_idx_i,
    input logic        f1_seen_i,

    // room downstream
    input  logic   order_ready_i,
    input  logic   pkt_room_i,
    input  logic   pkt_stuck_i,
    output order_t order_o,

    // F2 handshake
    output logic  done_o,
    output logic  complete_o,
    output prev_t prev_o,

    // packet push and the held block that the queue hides
    output logic        push_o,
    output logic        next_phase_o,
    output logic        split_o,
    output logic        held_o,
    output gz_ftq_idx_t held_idx_o,

    // correction of the block completing F2
    output logic fix_take_o,
    output logic fix_start_o,

    output rewind_t rewind_o
);

  localparam int unsigned FtqEntries = Cfg.FtqEntries;

  function automatic logic killed_by(input gz_ftq_idx_t idx, input kill_t kill,
                                     input gz_ftq_idx_t head);
    return gz_ftq_killed(idx, kill.valid, kill.all, kill.ftq_idx, head);
  endfunction

  // ===========================================================================
  // Steering
  // ===========================================================================

  // After a rewind or a correction the younger blocks are dropped here until
  // the kill that the next-PC unit sends for them.
  logic        wait_q;
  gz_ftq_idx_t wait_idx_q;
  logic        wait_clear;
  logic        drop;
  logic        uopc_block;
  logic        switch_ok;
  logic        rewind_d;
  logic        rewind_mode_d;
  gz_ftq_idx_t rewind_idx_d;
  logic        done;
  logic        complete;
  logic        fix_take;
  prev_t       prev_q;
  prev_t       prior_q;
  gz_ftq_idx_t owner_q;
  gz_ftq_idx_t prior_owner_q;

  // The kill of a correction of this unit names the block after the
  // corrected one.
  assign wait_clear = kill_i.valid && (kill_i.ftq_idx == wait_idx_q ||
                                       kill_i.ftq_idx == gz_ftq_next(
      wait_idx_q, FtqEntries
  ) || killed_by(
      wait_idx_q, kill_i, ftq_head_i
  ));
  assign drop = wait_q || killed_by(f2_req_i.ftq_idx, kill_i, ftq_head_i);
  assign uopc_block = f2_req_i.uopc_mode;

  // A decode block that hits is delivered from the cache as well, and the
  // merge stage drops its decoded copy, so a hit right after a redirect
  // keeps the short latency. The blocks behind it are moved to cache mode
  // by a rewind of the block in F1, which decode has not seen yet. After a
  // return to decode a few blocks must complete first, so that lines
  // missing from a loop get built and the two paths cannot trade one block
  // back and forth.
  logic dual_hit;
  logic next_in_f1;

  // Only a block that falls through from a crossing instruction needs its
  // first half. The target of a taken crossing branch starts afresh. On the
  // decode path the aligner must also have been sent the crossing half, so
  // a switch there needs the block to be marked as crossing as well.
  logic carried;
  logic switch_carried;

  assign carried        = f2_crosses_i && !f2_req_i.taken;
  assign switch_carried = f2_crosses_i && !(f2_req_i.taken && f2_req_i.crosses);

  // A decode block whose line needs a correction is left to decode, which
  // raises it, so the cache never runs ahead of that kill.
  // A block of two packets is left to decode as well, so that its decoded
  // copy never lags far behind its commit.
  logic legacy_hit;

  assign legacy_hit = !uopc_block && f2_hit_i && !f2_fix_i;
  assign dual_hit   = legacy_hit && !f2_second_i;
  assign next_in_f1 = f1_valid_i && f1_idx_i == gz_ftq_next(f2_req_i.ftq_idx, FtqEntries);
  // A block whose fetch result has arrived may already be in the aligner,
  // which could still correct it after the rewind.
  assign switch_ok  = Steer && legacy_hit && next_in_f1 && !f1_seen_i && !switch_carried;

  // F2 waits for room downstream and for the fetch result, whatever the
  // lookup found, so the handshake stays off the compares. A kill clears F2
  // on its own. The steering, the block order and the correction are
  // settled with the first packet, and the second one only waits for room.
  logic step;
  logic push_second;
  logic held_q;

  assign step        = f2_valid_i && !f2_phase_i &&
      (wait_q || (order_ready_i && f2_result_i && (pkt_room_i || pkt_stuck_i)));
  assign complete = step && !drop;
  assign push_second = f2_valid_i && f2_phase_i && pkt_room_i && !killed_by(
      f2_req_i.ftq_idx, kill_i, ftq_head_i
  );
  assign fix_take = complete && uopc_block && f2_fix_i;

  // A block that falls through from an instruction crossing into the next
  // line is held back with the blocks behind it until a block after it hits
  // without crossing. When one of them misses, or the held packets fill the
  // queue, fetch returns to the held block on the decode path, because the
  // aligner cannot join the second half of an instruction it never saw.
  gz_ftq_idx_t held_idx_q;
  prev_t       held_prev_q;
  prev_t       held_prev;
  logic        held_miss;
  logic        held_set;
  logic        push;

  // A second packet that finds the queue stuck behind the held block ends
  // the hold in the same way.
  logic        stuck_second;
  logic        held_back;

  gz_ftq_idx_t held_before;

  assign held_before = (held_idx_q == '0) ? gz_ftq_idx_t'(FtqEntries - 1) : held_idx_q - 1'b1;
  assign held_miss = held_q && complete && !(uopc_block && f2_hit_i && pkt_room_i);
  assign stuck_second = Steer && held_q && f2_valid_i && f2_phase_i && pkt_stuck_i && !killed_by(
      f2_req_i.ftq_idx, kill_i, ftq_head_i
  );
  assign held_back = held_miss || stuck_second;
  assign rewind_d      = stuck_second ||
      (complete && Steer && (held_miss || (uopc_block ? !f2_hit_i : switch_ok)));
  assign rewind_mode_d = !uopc_block && !held_back;
  assign rewind_idx_d = held_back ? held_idx_q : uopc_block ? f2_req_i.ftq_idx : f1_idx_i;

  assign push = push_second || (complete && f2_hit_i && (uopc_block ? !rewind_d : dual_hit));
  assign held_set = push && !f2_phase_i && uopc_block && carried && !f2_fix_i && !held_q;
  assign split_o = dual_hit && f2_multi_i;
  assign next_phase_o = push && !f2_phase_i && (f2_second_i || split_o);
  assign done = f2_phase_i ? (push_second || stuck_second) : (step && !next_phase_o);

  // ===========================================================================
  // Outputs and steering state
  // ===========================================================================

  always_comb begin
    order_o           = '0;
    order_o.valid     = complete;
    order_o.ftq_idx   = f2_req_i.ftq_idx;
    order_o.lap       = f2_req_i.lap;
    order_o.from_uopc = uopc_block || dual_hit;
    order_o.dual      = dual_hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= 1'b0;
      wait_idx_q    <= '0;
      rewind_o      <= '0;
      prev_q        <= '0;
      prior_q       <= '0;
      owner_q       <= '0;
      prior_owner_q <= '0;
    end else begin
      rewind_o <= '0;
      if (flush_i) begin
        wait_q  <= 1'b0;
        prev_q  <= '0;
        prior_q <= '0;
      end else begin
        if (wait_clear) wait_q <= 1'b0;
        if (rewind_d) begin
          wait_q             <= 1'b1;
          wait_idx_q         <= rewind_idx_d;
          rewind_o.valid     <= 1'b1;
          rewind_o.ftq_idx   <= rewind_idx_d;
          rewind_o.uopc_mode <= rewind_mode_d;
        end else if (fix_take) begin
          wait_q     <= 1'b1;
          wait_idx_q <= f2_req_i.ftq_idx;
        end
        // The end before the held block is owned by the block before it, so
        // the kill of the rewind does not take it back.
        if (rewind_d && held_back) begin
          prev_q        <= held_prev;
          prior_q       <= held_prev;
          owner_q       <= held_before;
          prior_owner_q <= held_before;
        end else if (complete && !(rewind_d && uopc_block)) begin
          // The correction flag of a lookup that missed was read from part
          // of the block, and the end of such a block stays valid.
          prev_q.valid   <= !(f2_fix_i && f2_hit_i);
          prev_q.taken   <= f2_req_i.taken;
          prev_q.hit     <= f2_hit_i;
          prev_q.crosses <= f2_crosses_i;
          prev_q.next_pc <= f2_req_i.next_pc;
          prior_q        <= prev_q;
          owner_q        <= f2_req_i.ftq_idx;
          prior_owner_q  <= owner_q;
        end else if (killed_by(owner_q, kill_i, ftq_head_i)) begin
          // A kill of the block that set the end takes it back.
          prev_q       <= prior_q;
          prev_q.valid <= prior_q.valid && !killed_by(prior_owner_q, kill_i, ftq_head_i);
          owner_q      <= prior_owner_q;
        end
      end
    end
  end

  // After a miss behind it, the held block stays hidden until its kill.
  // The block that ends the hold may still be killed by an override in the
  // two cycles after F2, and its refetch may then miss. The hold therefore
  // ends two cycles later, unless a kill comes first. A block that falls
  // through from a crossing instruction after that block starts a hold of
  // its own when the first one ends, because the blocks before it no longer
  // need the aligner.
  logic        release_q;
  gz_ftq_idx_t release_idx_q;
  logic        release_age_q;
  logic        next_q;
  gz_ftq_idx_t next_idx_q;
  prev_t       next_prev_q;
  logic        behind_carried;
  logic        behind_plain;
  logic        release_live;
  logic        next_live;

  assign behind_carried = complete && held_q && !held_miss && carried && !f2_fix_i;
  assign behind_plain   = complete && held_q && !held_miss && !(carried && !f2_fix_i);
  assign release_live   = release_q && !killed_by(release_idx_q, kill_i, ftq_head_i);
  assign next_live      = next_q && !killed_by(next_idx_q, kill_i, ftq_head_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      held_idx_q    <= '0;
      release_q     <= 1'b0;
      release_idx_q <= '0;
      release_age_q <= 1'b0;
      next_q        <= 1'b0;
      next_idx_q    <= '0;
    end else if (flush_i || (held_q && killed_by(held_idx_q, kill_i, ftq_head_i))) begin
      held_q    <= 1'b0;
      release_q <= 1'b0;
      next_q    <= 1'b0;
    end else if (held_set) begin
      held_q     <= 1'b1;
      held_idx_q <= f2_req_i.ftq_idx;
      release_q  <= 1'b0;
      next_q     <= 1'b0;
    end else if (complete && held_q && held_miss) begin
      release_q <= 1'b0;
      next_q    <= 1'b0;
    end else if (release_live && release_age_q) begin
      // the hold ends, or moves on to the next crossing block
      release_q <= 1'b0;
      next_q    <= 1'b0;
      if (next_live) begin
        held_idx_q    <= next_idx_q;
        release_q     <= behind_plain;
        release_idx_q <= f2_req_i.ftq_idx;
        release_age_q <= 1'b0;
      end else if (behind_carried) begin
        held_idx_q <= f2_req_i.ftq_idx;
      end else begin
        held_q <= 1'b0;
      end
    end else begin
      if (!release_q && behind_plain) begin
        release_q     <= 1'b1;
        release_idx_q <= f2_req_i.ftq_idx;
        release_age_q <= 1'b0;
      end else if (release_q && !release_live) begin
        release_q <= 1'b0;
        next_q    <= 1'b0;
      end else if (release_q) begin
        release_age_q <= 1'b1;
      end
      if (release_live && behind_carried && !next_q) begin
        next_q      <= 1'b1;
        next_idx_q  <= f2_req_i.ftq_idx;
        next_prev_q <= prev_q;
      end else if (next_q && !next_live) begin
        next_q <= 1'b0;
      end
    end
  end

  // The end before the held block is written one cycle late, because its
  // write enable waits on the kill compares of F2 and of the held blocks.
  // The data is picked by flops alone. A block behind a killed next block
  // is killed as well, so the next block's end is the only other source
  // while a hold goes on.
  logic  held_write;
  logic  held_write_q;
  prev_t held_data_q;

  assign held_write = !(flush_i || (held_q && killed_by(
      held_idx_q, kill_i, ftq_head_i
  ))) && (held_set || (!(complete && held_q && held_miss) && release_live && release_age_q &&
                       (next_live || behind_carried)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_write_q <= 1'b0;
    else held_write_q <= held_write;
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= (held_q && next_q) ? next_prev_q : prev_q;
    held_prev_q <= held_prev;
  end

  assign held_prev   = held_write_q ? held_data_q : held_prev_q;

  assign done_o      = done;
  assign complete_o  = complete;
  assign prev_o      = prev_q;
  assign push_o      = push;
  assign held_o      = held_q;
  assign held_idx_o  = held_idx_q;
  assign fix_take_o  = fix_take;
  assign fix_start_o = fix_take && !rewind_d && !flush_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_order_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_o.valid |-> order_ready_i)
  else $error("gz_uopc_steer: block order pushed without room");

  a_held_data_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   held_write && !held_set |-> held_q && (next_q == next_live))
  else $error("gz_uopc_steer: end of the held block taken from a killed next block");

  a_rewind_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind_o.valid |=> !rewind_o.valid)
  else $error("gz_uopc_steer: rewind held");
`endif

endmodule
