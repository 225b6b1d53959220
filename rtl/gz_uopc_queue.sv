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

  // Every micro-op of a packet shares the FTQ index and the PC bits above
  // the 64-byte line, holds no exception and at most one predicted target,
  // so those fields are kept once for the packet.
  typedef struct packed {
    gz_half_off_t      offset;
    logic [InstrW-1:0] instr;
    logic              rvc;
    logic              fused;
    logic [LenW-1:0]   len;
    gz_op_e            op;
    gz_reg_t           rd;
    gz_reg_t           rs1;
    gz_reg_t           rs2;
    gz_reg_t           rs3;
    logic [XLen-1:0]   imm;
    logic [2:0]        rm;
    logic              aq;
    logic              rl;
    logic              pred_taken;
    logic              taint;
  } lane_t;

  typedef struct packed {
    gz_ftq_idx_t          ftq_idx;
    logic                 last;
    logic [PktLanes-1:0]  lane_valid;
    logic [VaddrW-1:6]    line;
    gz_vaddr_t            target;
    lane_t [PktLanes-1:0] lane;
  } entry_t;

  // Only the fields that the stored form keeps are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t pack(input pkt_t pkt);
    entry_t entry;
    entry.ftq_idx    = pkt.ftq_idx;
    entry.last       = pkt.last;
    entry.lane_valid = pkt.lane_valid;
    entry.line       = pkt.uop[0].pc[VaddrW-1:6];
    entry.target     = '0;
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      if (pkt.uop[lane].pred_taken) entry.target = entry.target | pkt.uop[lane].pred_target;
      entry.lane[lane] = '{
          offset: pkt.uop[lane].pos.offset,
          instr: pkt.uop[lane].instr,
          rvc: pkt.uop[lane].rvc,
          fused: pkt.uop[lane].fused,
          len: pkt.uop[lane].len,
          op: pkt.uop[lane].op,
          rd: pkt.uop[lane].rd,
          rs1: pkt.uop[lane].rs1,
          rs2: pkt.uop[lane].rs2,
          rs3: pkt.uop[lane].rs3,
          imm: pkt.uop[lane].imm,
          rm: pkt.uop[lane].rm,
          aq: pkt.uop[lane].aq,
          rl: pkt.uop[lane].rl,
          pred_taken: pkt.uop[lane].pred_taken,
          taint: pkt.uop[lane].taint
      };
    end
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pkt_t unpack(input entry_t entry);
    pkt_t pkt;
    pkt            = '0;
    pkt.ftq_idx    = entry.ftq_idx;
    pkt.last       = entry.last;
    pkt.lane_valid = entry.lane_valid;
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      pkt.uop[lane].pos.ftq_idx = entry.ftq_idx;
      pkt.uop[lane].pos.offset  = entry.lane[lane].offset;
      pkt.uop[lane].pc          = {entry.line, entry.lane[lane].offset, 1'b0};
      pkt.uop[lane].instr       = entry.lane[lane].instr;
      pkt.uop[lane].rvc         = entry.lane[lane].rvc;
      pkt.uop[lane].fused       = entry.lane[lane].fused;
      pkt.uop[lane].len         = entry.lane[lane].len;
      pkt.uop[lane].op          = entry.lane[lane].op;
      pkt.uop[lane].rd          = entry.lane[lane].rd;
      pkt.uop[lane].rs1         = entry.lane[lane].rs1;
      pkt.uop[lane].rs2         = entry.lane[lane].rs2;
      pkt.uop[lane].rs3         = entry.lane[lane].rs3;
      pkt.uop[lane].imm         = entry.lane[lane].imm;
      pkt.uop[lane].rm          = entry.lane[lane].rm;
      pkt.uop[lane].aq          = entry.lane[lane].aq;
      pkt.uop[lane].rl          = entry.lane[lane].rl;
      pkt.uop[lane].pred_taken  = entry.lane[lane].pred_taken;
      pkt.uop[lane].pred_target = entry.lane[lane].pred_taken ? entry.target : '0;
      pkt.uop[lane].taint       = entry.lane[lane].taint;
    end
    return pkt;
  endfunction

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic   [CntW-1:0] count_q;
  entry_t            entry_q [Entries];
  logic   [PtrW-1:0] head_q;
  logic              pop;

  function automatic logic [PtrW-1:0] slot_after(input logic [PtrW-1:0] slot,
                                                 input logic [CntW-1:0] step);
    logic [CntW:0] sum;
    sum = (CntW + 1)'(slot) + (CntW + 1)'(step);
    return (sum >= (CntW + 1)'(Entries)) ? PtrW'(sum - (CntW + 1)'(Entries)) : PtrW'(sum);
  endfunction

  assign room_o = count_q < CntW'(Entries);
  assign pop    = pkt_ready_i && (count_q != '0);

  // Queued packets of killed blocks are the younger end of the queue. The
  // count kept is worked out for both cases of the pop, which comes late.
  logic [CntW-1:0] kept_stay;
  logic [CntW-1:0] kept_pop;

  always_comb begin
    kept_stay = count_q;
    for (int pos = Entries - 1; pos >= 0; pos--) begin
      if (CntW'(pos) < count_q && killed_by(
              entry_q[slot_after(head_q, CntW'(pos))].ftq_idx, kill_i, ftq_head_i
          )) begin
        kept_stay = CntW'(pos);
      end
    end
    kept_pop = (kept_stay == '0) ? '0 : kept_stay - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
    end else if (flush_i) begin
      count_q <= '0;
      head_q  <= '0;
    end else begin
      count_q <= (pop ? kept_pop : kept_stay) + CntW'(push_i);
      if (pop) head_q <= slot_after(head_q, CntW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) entry_q[slot_after(head_q, count_q)] <= pack(pkt_i);
  end

  // After a miss behind it, the held block stays hidden until its kill.
  logic hidden;

  assign hidden  = hide_i && entry_q[head_q].ftq_idx == hide_idx_i;
  assign stuck_o = !room_o && hidden;

  always_comb begin
    pkt_o       = unpack(entry_q[head_q]);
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

  logic [PktLanes-1:0] push_pred;

  always_comb begin
    for (int lane = 0; lane < int'(PktLanes); lane++) push_pred[lane] = pkt_i.uop[lane].pred_taken;
  end

  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> $onehot0(push_pred))
  else $error("gz_uopc_queue: two predicted lanes in one packet");
`endif

endmodule
