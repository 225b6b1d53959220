// =============================================================================
// gz_ifetch_queue.sv: in-order window queue with miss waits
// =============================================================================

module gz_ifetch_queue #(
    parameter  gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter  type             window_t = gz_pkg::gz_window_t,
    parameter  type             l2_rsp_t = gz_pkg::gz_l2_rsp_t,
    // two windows for each line in flight
    localparam int unsigned     Depth    = 2 * Cfg.MissEntries,
    localparam int unsigned     PtrW     = $clog2(Depth),
    localparam int unsigned     CountW   = PtrW + 1,
    localparam int unsigned     IdW      = $clog2(Cfg.MissEntries),
    localparam int unsigned     LineW    = gz_pkg::L2LineW,
    localparam int unsigned     DataW    = gz_pkg::WindowBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                clear_i,
    input logic                kill_i,
    input gz_pkg::gz_ftq_idx_t kill_idx_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,
    input logic                ftq_head_lap_i,

    input  logic                 push_valid_i,
    input  logic                 push_i,
    input  window_t              push_window_i,
    input  logic                 push_miss_i,
    input  logic    [ LineW-1:0] push_line_i,
    output logic    [CountW-1:0] count_o,

    output logic                            lookup_try_o,
    output logic                            lookup_o,
    output logic                [LineW-1:0] lookup_line_o,
    output logic                            lookup_half_o,
    output gz_pkg::gz_ftq_idx_t             lookup_user_o,
    input  logic                            lookup_try_done_i,
    input  logic                            lookup_done_i,
    input  logic                [  IdW-1:0] lookup_id_i,
    input  logic                            lookup_ready_i,
    input  logic                            lookup_found_i,
    input  logic                            lookup_error_i,
    input  logic                [DataW-1:0] lookup_data_i,

    input l2_rsp_t l2_rsp_i,

    output window_t window_o,
    input  logic    window_ready_i,

    // oldest window, ready or not
    output logic                oldest_valid_o,
    output gz_pkg::gz_ftq_idx_t oldest_idx_o,
    output logic                oldest_lap_o
);

  import gz_pkg::*;

  localparam int unsigned HalfBit = 5;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [Depth-1:0] mask_t;

  typedef enum logic [1:0] {
    QueueReady,
    QueueLookup,
    QueueWait
  } entry_state_e;

  function automatic count_t popcount(input mask_t mask);
    count_t total;
    total = '0;
    for (int unsigned i = 0; i < Depth; i++) total = total + count_t'(mask[i]);
    return total;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  window_t                  window_q[Depth];
  entry_state_e             state_q [Depth];
  logic         [LineW-1:0] line_q  [Depth];
  logic         [  IdW-1:0] id_q    [Depth];
  mask_t                    valid_q;
  ptr_t                     head_q;
  ptr_t                     tail_q;
  count_t                   count_q;

  assign count_o = count_q;

  // ===========================================================================
  // Kills
  // ===========================================================================

  // Windows sit in FTQ order, and those of blocks the head has passed come
  // first and are never covered, so the killed windows are a tail. A window
  // in F2 survives only when no entry is killed.
  mask_t killed;
  mask_t survive;
  logic  kill_any;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      killed[i] = kill_i && valid_q[i] && gz_ftq_killed_lap(
          window_q[i].ftq_idx, window_q[i].lap, 1'b1, 1'b0, kill_idx_i, ftq_head_i, ftq_head_lap_i);
    end
  end

  assign survive  = valid_q & ~killed;
  assign kill_any = killed != '0;

  // ===========================================================================
  // Miss lookup, oldest first
  // ===========================================================================

  // The pick is registered with its line, half and block, so the miss
  // entries compare a flop and not a queue mux. The next one is searched
  // among the waiting entries other than the current pick, before the lookup
  // result is known. A kill drops the pick, and the search starts again from
  // the head.
  ptr_t                    pick_q;
  logic                    pick_valid_q;
  logic        [LineW-1:0] pick_line_q;
  logic                    pick_half_q;
  gz_ftq_idx_t             pick_user_q;
  mask_t                   waiting;
  ptr_t                    after_pick;
  logic                    after_found;
  logic                    resolved;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      waiting[i] = valid_q[i] && state_q[i] == QueueLookup && !(pick_valid_q && pick_q == ptr_t'(i));
    end
    after_pick  = head_q;
    after_found = 1'b0;
    for (int k = int'(Depth) - 1; k >= 0; k--) begin
      ptr_t index;
      index = head_q + ptr_t'(k);
      if (waiting[index]) begin
        after_pick  = index;
        after_found = 1'b1;
      end
    end
  end

  // No lookup is made in a kill cycle. The miss entries see the pick and
  // the kill apart, and apply the kill last.
  assign lookup_try_o  = pick_valid_q;
  assign lookup_o      = pick_valid_q && !clear_i && !kill_i;
  assign lookup_line_o = pick_line_q;
  assign lookup_half_o = pick_half_q;
  assign lookup_user_o = pick_user_q;
  assign resolved      = lookup_o && lookup_done_i;

  // The pick's fields load without the kill, which only clears its valid
  // bit, and a search starts again from the head after it.
  logic pick_load;

  assign pick_load = !pick_valid_q || lookup_try_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else if (clear_i || kill_i) begin
      pick_valid_q <= 1'b0;
    end else if (!pick_valid_q || resolved) begin
      pick_valid_q <= after_found || (push_valid_i && push_miss_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q      <= '0;
      pick_line_q <= '0;
      pick_half_q <= 1'b0;
      pick_user_q <= '0;
    end else if (pick_load) begin
      if (after_found) begin
        pick_q      <= after_pick;
        pick_line_q <= line_q[after_pick];
        pick_half_q <= window_q[after_pick].pc[HalfBit];
        pick_user_q <= window_q[after_pick].ftq_idx;
      end else begin
        pick_q      <= tail_q;
        pick_line_q <= push_line_i;
        pick_half_q <= push_window_i.pc[HalfBit];
        pick_user_q <= push_window_i.ftq_idx;
      end
    end
  end


  // ===========================================================================
  // Delivery
  // ===========================================================================

  // The output mux is selected by a one-hot copy of the head, which keeps
  // the head flops off the select fan-out of 16 windows. A head window that
  // the kill of this cycle covers is dropped by the aligner but stays here,
  // because it may be found dead only then. The kill compare therefore
  // reaches the pop and not the valid output.
  mask_t head_hot_q;
  mask_t ready_mask;
  logic  head_ready;
  logic  pop;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ready_mask[i] = valid_q[i] && state_q[i] == QueueReady;
    end
  end

  assign head_ready = (head_hot_q & ready_mask) != '0;
  assign pop        = head_ready && window_ready_i && (head_hot_q & killed) == '0;

  always_comb begin
    window_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (head_hot_q[i]) window_o = window_o | window_q[i];
    end
    window_o.valid = head_ready;
  end

  assign oldest_valid_o = (head_hot_q & valid_q) != '0;
  assign oldest_idx_o   = window_o.ftq_idx;
  assign oldest_lap_o   = window_o.lap;

  // A kill only clears valid bits. The tail and count are worked out from
  // them in the next cycle, which keeps the age compares off the tail. No
  // window can be pushed in that cycle, since F2 then holds a window that
  // is younger than a killed one, or none.
  logic   fix_q;
  count_t valid_count;
  ptr_t   head_next;
  mask_t  valid_next;

  assign valid_count = popcount(valid_q);
  assign head_next   = head_q + ptr_t'(pop);

  always_comb begin
    valid_next = survive;
    if (pop) valid_next[head_q] = 1'b0;
    if (push_i) valid_next[tail_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      head_q     <= '0;
      head_hot_q <= mask_t'(1);
      tail_q     <= '0;
      count_q    <= '0;
      fix_q      <= 1'b0;
    end else if (clear_i) begin
      valid_q    <= '0;
      head_q     <= '0;
      head_hot_q <= mask_t'(1);
      tail_q     <= '0;
      count_q    <= '0;
      fix_q      <= 1'b0;
    end else begin
      valid_q <= valid_next;
      head_q  <= head_next;
      if (pop) head_hot_q <= {head_hot_q[Depth-2:0], head_hot_q[Depth-1]};
      // the count stays high for the cycle of the fix, which only holds F0
      if (kill_any) begin
        fix_q <= 1'b1;
      end else if (fix_q) begin
        fix_q   <= 1'b0;
        tail_q  <= head_q + ptr_t'(valid_count);
        count_q <= valid_count - count_t'(pop);
      end else begin
        tail_q  <= tail_q + ptr_t'(push_i);
        count_q <= count_q - count_t'(pop) + count_t'(push_i);
      end
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  // The tail entry is free whenever F2 holds a window, so it is written
  // without waiting for the kill compare. Only the valid bit needs push_i.
  mask_t beat_take;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      beat_take[i] = valid_q[i] && state_q[i] == QueueWait && l2_rsp_i.valid &&
          l2_rsp_i.id == id_q[i] && l2_rsp_i.beat == window_q[i].pc[HalfBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(Depth); i++) begin
        state_q[i] <= QueueReady;
        id_q[i]    <= '0;
      end
    end else begin
      for (int i = 0; i < int'(Depth); i++) begin
        if (beat_take[i]) state_q[i] <= QueueReady;
      end
      if (resolved) begin
        state_q[pick_q] <= lookup_ready_i ? QueueReady : QueueWait;
        id_q[pick_q]    <= lookup_id_i;
      end
      if (push_valid_i) begin
        state_q[tail_q] <= push_miss_i ? QueueLookup : QueueReady;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(Depth); i++) begin
      if (beat_take[i]) begin
        window_q[i].data  <= l2_rsp_i.data;
        window_q[i].fault <= l2_rsp_i.error ? FaultAccess : FaultNone;
      end
    end
    // The data is taken whenever the pick finds it, without the kill. A
    // killed pick is dropped, and a surviving one takes it again when it
    // resolves, so the kill compare stays off the data enables.
    if (pick_valid_q && lookup_found_i) begin
      window_q[pick_q].data  <= lookup_data_i;
      window_q[pick_q].fault <= lookup_error_i ? FaultAccess : FaultNone;
    end
    if (push_valid_i) begin
      window_q[tail_q] <= push_window_i;
      line_q[tail_q]   <= push_line_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_head_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_hot_q == mask_t'(1) << head_q)
  else $error("gz_ifetch_queue: one-hot head differs from the head pointer");

  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix_q ? count_q >= valid_count : count_q == valid_count)
  else $error("gz_ifetch_queue: count differs from the valid bits");

  a_no_push_in_fix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix_q |-> !push_valid_i)
  else $error("gz_ifetch_queue: window pushed before the tail was fixed");

  a_tail_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i && !clear_i |-> !valid_q[tail_q] && count_q < count_t'(Depth))
  else $error("gz_ifetch_queue: push into a full queue");

  a_push_not_with_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !kill_any)
  else $error("gz_ifetch_queue: push in a cycle that kills queued windows");

  a_push_is_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_valid_i)
  else $error("gz_ifetch_queue: push without its window");

  // Shifted to start at the head, the survivors are a run from bit 0.
  mask_t survive_from_head;

  assign survive_from_head = mask_t'({survive, survive} >> head_q);

  a_kill_is_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_i |-> (survive_from_head & (survive_from_head + 1'b1)) == '0)
  else $error("gz_ifetch_queue: kill would leave a hole");

  a_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fix_q |-> tail_q == head_q + ptr_t'(count_q) && (count_q == '0 || valid_q[head_q]))
  else $error("gz_ifetch_queue: entries are not contiguous from the head");

  a_pick_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> valid_q[pick_q] && state_q[pick_q] == QueueLookup)
  else $error("gz_ifetch_queue: pick names no window waiting for a lookup");

  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      after_found && pick_valid_q |-> ptr_t'(after_pick - head_q) > ptr_t'(pick_q - head_q))
  else $error("gz_ifetch_queue: an older window waits for a lookup than the pick");

  a_pick_after_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) after_found && !pick_valid_q |-> $past(
      kill_i
  ))
  else $error("gz_ifetch_queue: windows wait for a lookup with no pick");

  a_covered_window_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && kill_i |-> !gz_ftq_killed_lap(
      window_o.ftq_idx, window_o.lap, 1'b1, 1'b0, kill_idx_i, ftq_head_i, ftq_head_lap_i
  ))
  else $error("gz_ifetch_queue: window taken in the cycle of its kill");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("gz_ifetch_queue: pop from an empty queue");

  a_window_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_o.valid && !window_ready_i && !clear_i && !kill_i |=>
      kill_i || (window_o.valid && $stable(
      window_o
  )))
  else $error("gz_ifetch_queue: window changed before it was accepted");
`endif

endmodule
