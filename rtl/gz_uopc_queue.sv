// =============================================================================
// gz_uopc_queue.sv: micro-op cache packet queue to the merge stage
// =============================================================================

module gz_uopc_queue
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    parameter type             kill_t = gz_pkg::gz_kill_t,
    parameter type             pkt_t  = gz_uopc_pkg::gz_uopc_pkt_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        flush_i,
    input kill_t       kill_i,
    input gz_ftq_idx_t ftq_head_i,

    // packet of the block completing F2
    input  logic push_i,
    input  pkt_t pkt_i,
    output logic room_o,

    // a crossing block held back until the block after it hits
    input logic        hide_i,
    input gz_ftq_idx_t hide_idx_i,

    output pkt_t pkt_o,
    input  logic pkt_ready_i,
    // full, and its head is hidden
    output logic stuck_o
);

  // Held crossing blocks leave room for the first packet of the block that
  // releases them. The count must be a power of two.
  localparam int unsigned Entries = 8;
  localparam int unsigned PtrW = $clog2(Entries);
  localparam int unsigned CntW = PtrW + 1;

  if (Cfg.UopcLineUops != LineUops) begin : g_bad_cfg
    $error("gz_uopc_queue: built for %0d-micro-op lines", LineUops);
  end

  function automatic logic killed_by(input gz_ftq_idx_t idx, input kill_t kill,
                                     input gz_ftq_idx_t head);
    return gz_ftq_killed(idx, kill.valid, kill.all, kill.ftq_idx, head);
  endfunction

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic [CntW-1:0] count_q;
  pkt_t            entry_q [Entries];
  logic [PtrW-1:0] head_q;
  logic            pop;

  assign room_o = count_q < CntW'(Entries);
  assign pop    = pkt_ready_i && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
    end else if (flush_i) begin
      count_q <= '0;
      head_q  <= '0;
    end else begin
      logic [CntW-1:0] count;
      logic [PtrW-1:0] head;
      count = count_q;
      head  = head_q;
      if (pop) begin
        count = count - 1'b1;
        head  = head + 1'b1;
      end
      // Queued packets of killed blocks are the younger end of the queue.
      for (int pos = Entries - 1; pos >= 0; pos--) begin
        if (CntW'(pos) < count && killed_by(entry_q[head+PtrW'(pos)].ftq_idx, kill_i,
                                             ftq_head_i)) begin
          count = CntW'(pos);
        end
      end
      if (push_i) count = count + 1'b1;
      count_q <= count;
      head_q  <= head;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) entry_q[head_q+count_q[PtrW-1:0]] <= pkt_i;
  end

  // After a miss behind it, the held block stays hidden until its kill.
  logic hidden;

  assign hidden = hide_i && entry_q[head_q].ftq_idx == hide_idx_i;
  assign stuck_o = !room_o && hidden;

  always_comb begin
    pkt_o       = entry_q[head_q];
    pkt_o.valid = (count_q != '0) && !hidden;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o)
  else $error("gz_uopc_queue: packet pushed without room");

  a_pkt_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |->
                   ((pkt_i.lane_valid + 1'b1) & pkt_i.lane_valid) == '0 && pkt_i.lane_valid != '0)
  else $error("gz_uopc_queue: packet lanes %b", pkt_i.lane_valid);
`endif

endmodule
