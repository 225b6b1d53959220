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

    input  logic                 push_i,
    input  window_t              push_window_i,
    input  logic                 push_miss_i,
    input  logic    [ LineW-1:0] push_line_i,
    output logic    [CountW-1:0] count_o,

    output logic             lookup_o,
    output logic [LineW-1:0] lookup_line_o,
    output logic             lookup_half_o,
    input  logic             lookup_done_i,
    input  logic [  IdW-1:0] lookup_id_i,
    input  logic             lookup_ready_i,
    input  logic             lookup_error_i,
    input  logic [DataW-1:0] lookup_data_i,

    input l2_rsp_t l2_rsp_i,

    output window_t window_o,
    input  logic    window_ready_i
);

  import gz_pkg::*;

  localparam int unsigned HalfBit = 5;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [1:0] {
    QueueReady,
    QueueLookup,
    QueueWait
  } entry_state_e;

  // ===========================================================================
  // Storage
  // ===========================================================================

  window_t                  window_q[Depth];
  entry_state_e             state_q [Depth];
  logic         [LineW-1:0] line_q  [Depth];
  logic         [  IdW-1:0] id_q    [Depth];
  ptr_t                     head_q;
  count_t                   count_q;

  assign count_o = count_q;

  // ===========================================================================
  // Live entries and kills
  // ===========================================================================

  logic        [Depth-1:0] live;
  logic        [Depth-1:0] killed;
  count_t                  keep_count;
  gz_ftq_idx_t             kill_age;

  assign kill_age = gz_ftq_age(kill_idx_i, ftq_head_i, Cfg.FtqEntries);

  // Windows sit in FTQ order, so the killed ones are always a tail.
  always_comb begin
    keep_count = '0;
    for (int unsigned k = 0; k < Depth; k++) begin
      ptr_t index;
      index = head_q + ptr_t'(k);
      live[index] = count_t'(k) < count_q;
      killed[index] = kill_i &&
          gz_ftq_age(window_q[index].ftq_idx, ftq_head_i, Cfg.FtqEntries) >= kill_age;
    end
    for (int unsigned i = 0; i < Depth; i++) begin
      keep_count = keep_count + count_t'(live[i] && !killed[i]);
    end
  end

  // ===========================================================================
  // Miss lookup, oldest first
  // ===========================================================================

  ptr_t pick;
  logic pick_found;

  always_comb begin
    pick       = head_q;
    pick_found = 1'b0;
    for (int k = int'(Depth) - 1; k >= 0; k--) begin
      ptr_t index;
      index = head_q + ptr_t'(k);
      if (live[index] && state_q[index] == QueueLookup) begin
        pick       = index;
        pick_found = 1'b1;
      end
    end
  end

  assign lookup_o      = pick_found && !clear_i && !killed[pick];
  assign lookup_line_o = line_q[pick];
  assign lookup_half_o = window_q[pick].pc[HalfBit];

  // ===========================================================================
  // Delivery
  // ===========================================================================

  logic   head_ready;
  logic   pop;
  logic   pop_keep;
  count_t base_count;
  ptr_t   head_next;
  ptr_t   push_index;

  assign head_ready = count_q != '0 && state_q[head_q] == QueueReady;
  assign pop        = head_ready && window_ready_i;
  assign pop_keep   = pop && !killed[head_q];
  assign base_count = (kill_i ? keep_count : count_q) - count_t'(pop_keep);
  assign head_next  = head_q + ptr_t'(pop);
  assign push_index = head_next + ptr_t'(base_count);

  always_comb begin
    window_o       = window_q[head_q];
    window_o.valid = head_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_next;
      count_q <= base_count + count_t'(push_i);
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(Depth); i++) begin
        state_q[i] <= QueueReady;
        id_q[i]    <= '0;
      end
    end else begin
      for (int i = 0; i < int'(Depth); i++) begin
        if (state_q[i] == QueueWait && l2_rsp_i.valid && l2_rsp_i.id == id_q[i] &&
            l2_rsp_i.beat == window_q[i].pc[HalfBit]) begin
          state_q[i] <= QueueReady;
        end
      end
      if (lookup_o && lookup_done_i) begin
        state_q[pick] <= lookup_ready_i ? QueueReady : QueueWait;
        id_q[pick]    <= lookup_id_i;
      end
      if (push_i && !clear_i) begin
        state_q[push_index] <= push_miss_i ? QueueLookup : QueueReady;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(Depth); i++) begin
      if (state_q[i] == QueueWait && l2_rsp_i.valid && l2_rsp_i.id == id_q[i] &&
          l2_rsp_i.beat == window_q[i].pc[HalfBit]) begin
        window_q[i].data  <= l2_rsp_i.data;
        window_q[i].fault <= l2_rsp_i.error ? FaultAccess : FaultNone;
      end
    end
    if (lookup_o && lookup_done_i && lookup_ready_i) begin
      window_q[pick].data  <= lookup_data_i;
      window_q[pick].fault <= lookup_error_i ? FaultAccess : FaultNone;
    end
    if (push_i && !clear_i) begin
      window_q[push_index] <= push_window_i;
      line_q[push_index]   <= push_line_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !clear_i |-> base_count < count_t'(Depth))
  else $error("gz_ifetch_queue: push into a full queue");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("gz_ifetch_queue: pop from an empty queue");

  a_kill_is_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_i |-> (live & ~killed) == '0 || !killed[head_q])
  else $error("gz_ifetch_queue: kill would leave a hole");

  a_window_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_o.valid && !window_ready_i && !clear_i && !kill_i |=>
      window_o.valid && $stable(
      window_o
  ))
  else $error("gz_ifetch_queue: window changed before it was accepted");
`endif

endmodule
