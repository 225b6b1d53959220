// =============================================================================
// gz_uopc_queue.sv: micro-op cache packet queue to the merge stage
// =============================================================================

module gz_uopc_queue
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    parameter type             kill_t = gz_pkg::gz_kill_t,
    parameter type             cpkt_t = gz_uopc_pkg::gz_uopc_cpkt_t,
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

    // packet of the block completing F2, in the stored form
    input  logic  push_i,
    input  cpkt_t pkt_i,
    output logic  room_o,

    // a crossing block held back until the block after it hits
    input logic        hide_i,
    input gz_ftq_idx_t hide_idx_i,

    output pkt_t pkt_o,
    input  logic pkt_ready_i,
    // full, and its head is hidden
    output logic stuck_o
);

  // Held crossing blocks leave room for the first packet of the block that
  // releases them.
  localparam int unsigned Entries = 8;
  localparam int unsigned PtrW = $clog2(Entries);
  localparam int unsigned CntW = $clog2(Entries + 1);

  if (Cfg.UopcLineUops != LineUops) begin : g_bad_cfg
    $error("gz_uopc_queue: built for %0d-micro-op lines", LineUops);
  end

  function automatic logic killed_by(input gz_ftq_idx_t idx, input kill_t kill,
                                     input gz_ftq_idx_t head);
    return gz_ftq_killed(idx, kill.valid, kill.all, kill.ftq_idx, head);
  endfunction

  // ===========================================================================
  // Stored form
  // ===========================================================================

  // The body of a packet goes to the array. The FTQ index and the last flag
  // stay in flops, because the kill compares every entry and the merge stage
  // decides its ready on the last flag.
  typedef struct packed {
    logic [PktLanes-1:0]          lane_valid;
    logic [VaddrW-1:6]            line;
    gz_vaddr_t                    target;
    gz_uopc_lane_t [PktLanes-1:0] lane;
  } body_t;

  localparam int unsigned BodyW = $bits(body_t);

  // The valid bit, the FTQ index and the last flag are not part of the body.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic body_t body_of(input cpkt_t pkt);
    body_t body;
    body.lane_valid = pkt.lane_valid;
    body.line       = pkt.line;
    body.target     = pkt.target;
    body.lane       = pkt.lane;
    return body;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // micro-ops rebuilt at the output
  function automatic pkt_t unpack(input body_t body, input gz_ftq_idx_t ftq_idx, input logic last);
    pkt_t pkt;
    pkt            = '0;
    pkt.ftq_idx    = ftq_idx;
    pkt.last       = last;
    pkt.lane_valid = body.lane_valid;
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      pkt.uop[lane]             = gz_uopc_expand(body.lane[lane].cuop, {body.line, 6'b0}, ftq_idx);
      pkt.uop[lane].pred_taken  = body.lane[lane].pred_taken;
      pkt.uop[lane].pred_target = body.lane[lane].pred_taken ? body.target : '0;
    end
    return pkt;
  endfunction

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic        [CntW-1:0] count_q;
  gz_ftq_idx_t            idx_q   [Entries];
  logic                   last_q  [Entries];
  logic        [PtrW-1:0] head_q;
  logic        [PtrW-1:0] head_d;
  logic        [CntW-1:0] count_d;
  logic        [PtrW-1:0] tail_q;
  logic                   pop;

  function automatic logic [PtrW-1:0] slot_after(input logic [PtrW-1:0] slot,
                                                 input logic [CntW-1:0] step);
    logic [CntW:0] sum;
    sum = (CntW + 1)'(slot) + (CntW + 1)'(step);
    return (sum >= (CntW + 1)'(Entries)) ? PtrW'(sum - (CntW + 1)'(Entries)) : PtrW'(sum);
  endfunction

  assign room_o = count_q < CntW'(Entries);
  assign pop    = pkt_ready_i && (count_q != '0);

  // Queued packets of killed blocks are the younger end of the queue. The
  // pop comes late from the merge stage, so every pointer, count and slot
  // compare is worked out for both cases and the pop selects last.
  logic [CntW-1:0] kept_stay;
  logic [CntW-1:0] kept_pop;
  logic [PtrW-1:0] head_next;
  logic [PtrW-1:0] tail_stay;
  logic [PtrW-1:0] tail_pop;
  logic [PtrW-1:0] tail_d;

  always_comb begin
    kept_stay = count_q;
    for (int pos = Entries - 1; pos >= 0; pos--) begin
      if (CntW'(pos) < count_q && killed_by(
              idx_q[slot_after(head_q, CntW'(pos))], kill_i, ftq_head_i
          )) begin
        kept_stay = CntW'(pos);
      end
    end
    kept_pop = (kept_stay == '0) ? '0 : kept_stay - 1'b1;
  end

  // A pop of a killed head leaves the queue empty one slot further on.
  always_comb begin
    head_next = slot_after(head_q, CntW'(1));
    tail_stay = slot_after(head_q, kept_stay + CntW'(push_i));
    tail_pop  = (kept_stay == '0) ? slot_after(head_next, CntW'(push_i)) : tail_stay;
  end

  always_comb begin
    if (flush_i) begin
      head_d  = '0;
      count_d = '0;
      tail_d  = '0;
    end else if (pop) begin
      head_d  = head_next;
      count_d = kept_pop + CntW'(push_i);
      tail_d  = tail_pop;
    end else begin
      head_d  = head_q;
      count_d = kept_stay + CntW'(push_i);
      tail_d  = tail_stay;
    end
  end

  // The tail is registered, because it addresses every macro of the array.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      count_q <= count_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      idx_q[tail_q]  <= pkt_i.ftq_idx;
      last_q[tail_q] <= pkt_i.last;
    end
  end

  // ===========================================================================
  // Body array
  // ===========================================================================

  // A pushed packet waits one cycle in a write register, so that the
  // macro pins are driven from flops, and is written from there. It is given
  // out from that register when it is the head in that cycle. The array is
  // read in every cycle at the head of the next cycle, and a packet written
  // to that slot in the same cycle would be read old, so a copy of it is
  // kept beside the array and given out instead.
  body_t            write_q;
  logic             write_valid_q;
  logic  [PtrW-1:0] write_slot_q;
  body_t            body_rd;
  body_t            bypass_q;
  logic             bypass_sel_q;
  logic             bypass_hit;
  logic             write_head;
  body_t            head_body;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_valid_q <= 1'b0;
    else write_valid_q <= push_i && !flush_i;
  end

  // The write register loads in every cycle, because the push waits on the
  // kill compares. It is read only in the cycle after a push.
  always_ff @(posedge clk_i) begin
    write_q      <= body_of(pkt_i);
    write_slot_q <= tail_q;
  end

  gz_ram_1r1w #(
      .Depth(Entries),
      .Width(BodyW)
  ) u_body (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(head_d),
      .rdata_o(body_rd),
      .we_i   (write_valid_q),
      .waddr_i(write_slot_q),
      .wdata_i(write_q),
      .wmask_i('1)
  );

  // The slot of the write register is compared with the head and the slot
  // after it when the packet is pushed, and the results are registered. The
  // select of the head and the copy enable then start from flops, apart from
  // the late pop, which the write register slot would otherwise reach
  // through the loaded macro address.
  logic write_at_head_q;
  logic write_at_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_at_head_q <= 1'b0;
      write_at_next_q <= 1'b0;
    end else if (pop) begin
      write_at_head_q <= push_i && !flush_i && (tail_q == head_next);
      write_at_next_q <= push_i && !flush_i && (tail_q == slot_after(head_next, CntW'(1)));
    end else begin
      write_at_head_q <= push_i && !flush_i && (tail_q == head_q);
      write_at_next_q <= push_i && !flush_i && (tail_q == head_next);
    end
  end

  assign bypass_hit = !flush_i && (pop ? write_at_next_q : write_at_head_q);
  assign write_head = write_at_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bypass_sel_q <= 1'b0;
    else bypass_sel_q <= bypass_hit;
  end

  always_ff @(posedge clk_i) begin
    if (bypass_hit) bypass_q <= write_q;
  end

  always_comb begin
    head_body = body_rd;
    if (write_head) head_body = write_q;
    else if (bypass_sel_q) head_body = bypass_q;
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  // After a miss behind it, the held block stays hidden until its kill.
  logic hidden;

  assign hidden  = hide_i && idx_q[head_q] == hide_idx_i;
  assign stuck_o = !room_o && hidden;

  always_comb begin
    pkt_o       = unpack(head_body, idx_q[head_q], last_q[head_q]);
    pkt_o.valid = (count_q != '0) && !hidden;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_q |->
                   write_at_head_q == (write_slot_q == head_q) &&
                   write_at_next_q == (write_slot_q == slot_after(
      head_q, CntW'(1)
  )))
  else $error("gz_uopc_queue: write slot flags do not match slot %0d", write_slot_q);

  a_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q == slot_after(head_q, count_q))
  else $error("gz_uopc_queue: tail %0d, head %0d and count %0d", tail_q, head_q, count_q);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o)
  else $error("gz_uopc_queue: packet pushed without room");

  a_pkt_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |->
                   ((pkt_i.lane_valid + 1'b1) & pkt_i.lane_valid) == '0 && pkt_i.lane_valid != '0)
  else $error("gz_uopc_queue: packet lanes %b", pkt_i.lane_valid);

  logic [PktLanes-1:0] push_pred;

  always_comb begin
    for (int lane = 0; lane < int'(PktLanes); lane++) push_pred[lane] = pkt_i.lane[lane].pred_taken;
  end

  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> $onehot0(push_pred))
  else $error("gz_uopc_queue: two predicted lanes in one packet");

  // A hidden head is not taken, so the output is known whenever it is valid.
  a_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_o.valid |-> !$isunknown(
      {pkt_o.last, pkt_o.lane_valid}
  ))
  else $error("gz_uopc_queue: head packet unknown");
`endif

endmodule
