// =============================================================================
// gz_taint_replay.sv: sticky replay taint after a mistaint
// =============================================================================

// A slot waits from a mistaint until its load passes the stage, then holds that
// load's position until the FTQ head passes it. A redirect that removes the
// held load sets the slot waiting again. Slots are kept in program order of
// their loads, and waiting slots at one address take the loads at that
// address in that order, so a loop that runs the load again between a
// redirect and a replayed instance taints the right instances.
module gz_taint_replay #(
    parameter  gz_pkg::gz_cfg_t Cfg       = gz_pkg::GzCfg,
    parameter  type             bundle_t  = gz_pkg::gz_bundle_t,
    parameter  type             restart_t = gz_pkg::gz_restart_t,
    parameter  int unsigned     Slots     = 4,
    localparam int unsigned     Lanes     = Cfg.DeliverWidth
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // verilator lint_off UNUSEDSIGNAL
    // only the position, survive flag, mistaint flag and target are read
    input restart_t            restart_i,
    // verilator lint_on UNUSEDSIGNAL
    input gz_pkg::gz_ftq_idx_t ftq_head_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the address, operation and position of each lane are read
    input bundle_t             bundle_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [Lanes-1:0] live_i,
    input logic                load_i,

    output logic [Lanes-1:0] force_o
);

  import gz_pkg::*;

  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountW = $clog2(Lanes + 1);

  typedef logic [SlotW-1:0] slot_idx_t;
  typedef logic [CountW-1:0] count_t;

  function automatic logic is_load(input gz_op_e op);
    unique case (op)
      OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD: return 1'b1;
      default:                                                                 return 1'b0;
    endcase
  endfunction

  // position a before position b, both behind the head
  function automatic logic pos_before(input gz_pos_t a, input gz_pos_t b, input gz_ftq_idx_t head);
    if (a.ftq_idx == b.ftq_idx) return a.offset < b.offset;
    return !gz_ftq_at_or_after(a.ftq_idx, b.ftq_idx, head);
  endfunction

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic        [Slots-1:0]            wait_q;
  logic        [Slots-1:0]            held_q;
  gz_vaddr_t   [Slots-1:0]            pc_q;
  gz_pos_t     [Slots-1:0]            held_pos_q;
  logic        [Slots-1:0][Slots-1:0] before_q;
  logic        [Slots-1:0][Slots-1:0] same_pc_q;
  slot_idx_t                          last_q;
  gz_ftq_idx_t                        head_q;

  // ===========================================================================
  // Lane match
  // ===========================================================================

  // A waiting slot takes the matching lane that has as many matching lanes
  // ahead of it as there are older waiting slots at its address. The lanes
  // are matched on their valid bits, and the kill only gates the take at the
  // end. A kill covers the youngest lanes, so the count ahead of a live lane
  // is the same, and the kill stays off the long count.
  count_t      [Slots-1:0]            rank;
  logic        [Slots-1:0][Lanes-1:0] hit;
  logic        [Slots-1:0][Lanes-1:0] pick;
  logic        [Slots-1:0]            taken;
  gz_pos_t     [Slots-1:0]            pick_pos;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rank[slot] = '0;
      for (int other = 0; other < Slots; other++) begin
        if (other != slot && wait_q[other] && same_pc_q[other][slot] && before_q[other][slot])
          rank[slot] = rank[slot] + 1'b1;
      end
    end

    for (int slot = 0; slot < Slots; slot++) begin
      count_t ahead;
      for (int lane = 0; lane < Lanes; lane++) begin
        hit[slot][lane] = wait_q[slot] && bundle_i.valid[lane] && is_load(bundle_i.uop[lane].op) &&
            !bundle_i.uop[lane].exc_valid &&
            bundle_i.uop[lane].pc[VaddrW-1:1] == pc_q[slot][VaddrW-1:1];
      end
      ahead          = '0;
      pick_pos[slot] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        pick[slot][lane] = hit[slot][lane] && ahead == rank[slot];
        ahead = ahead + count_t'(hit[slot][lane]);
        pick_pos[slot] = gz_pos_t
            '(pick_pos[slot] | (bundle_i.uop[lane].pos & {$bits(gz_pos_t) {pick[slot][lane]}}));
      end
      taken[slot] = |(pick[slot] & live_i);
    end

    // a killed lane may be forced, since no live lane reads it
    for (int lane = 0; lane < Lanes; lane++) begin
      force_o[lane] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) force_o[lane] = force_o[lane] || pick[slot][lane];
    end
  end

  // ===========================================================================
  // Slot update
  // ===========================================================================

  logic      [Slots-1:0] freed;
  logic      [Slots-1:0] removed;
  logic      [Slots-1:0] kept;
  logic      [Slots-1:0] busy;
  logic                  alloc;
  slot_idx_t             alloc_slot;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      logic same_entry;
      logic older;
      same_entry = restart_i.pos.ftq_idx == held_pos_q[slot].ftq_idx;
      older = same_entry ?
          (restart_i.pos.offset < held_pos_q[slot].offset ||
           (restart_i.pos.offset == held_pos_q[slot].offset && !restart_i.survive)) :
          !gz_ftq_at_or_after(restart_i.pos.ftq_idx, held_pos_q[slot].ftq_idx, ftq_head_i);
      // a load the head has just passed is committed, whatever the redirect
      freed[slot] = held_q[slot] &&
          !gz_ftq_at_or_after(held_pos_q[slot].ftq_idx, ftq_head_i, head_q);
      removed[slot] = held_q[slot] && !freed[slot] && restart_i.valid && older;
      kept[slot] = held_q[slot] && !freed[slot] && !removed[slot];
      busy[slot] = wait_q[slot] || removed[slot] || kept[slot];
    end

    // a free slot, or else the one written longest ago
    alloc      = restart_i.valid && restart_i.mistaint;
    alloc_slot = (int'(last_q) + 1 == Slots) ? '0 : last_q + 1'b1;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!busy[slot]) alloc_slot = slot_idx_t'(slot);
    end
  end

  // Program order after a redirect: the held loads it keeps by position, then
  // the reported load, then the held loads it removes by position, then the
  // loads still waiting from before in their old order. A waiting load has
  // not come back since the last redirect, so it is younger than every load
  // delivered since.
  logic [Slots-1:0][      1:0] rank_class;
  logic [Slots-1:0][Slots-1:0] before_next;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc && alloc_slot == slot_idx_t'(slot)) rank_class[slot] = 2'd1;
      else if (kept[slot]) rank_class[slot] = 2'd0;
      else if (removed[slot]) rank_class[slot] = 2'd2;
      else rank_class[slot] = 2'd3;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      for (int other = 0; other < Slots; other++) begin
        if (rank_class[slot] != rank_class[other])
          before_next[slot][other] = rank_class[slot] < rank_class[other];
        else if (rank_class[slot] == 2'd0 || rank_class[slot] == 2'd2)
          before_next[slot][other] = pos_before(held_pos_q[slot], held_pos_q[other], ftq_head_i);
        else before_next[slot][other] = before_q[slot][other];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q    <= '0;
      held_q    <= '0;
      last_q    <= '0;
      head_q    <= '0;
      before_q  <= '0;
      same_pc_q <= '0;
    end else begin
      head_q <= ftq_head_i;
      if (restart_i.valid) before_q <= before_next;
      for (int slot = 0; slot < Slots; slot++) begin
        if (alloc && alloc_slot == slot_idx_t'(slot)) begin
          wait_q[slot] <= 1'b1;
          held_q[slot] <= 1'b0;
        end else if (removed[slot]) begin
          wait_q[slot] <= 1'b1;
          held_q[slot] <= 1'b0;
        end else if (freed[slot]) begin
          held_q[slot] <= 1'b0;
        end else if (load_i && taken[slot]) begin
          wait_q[slot] <= 1'b0;
          held_q[slot] <= 1'b1;
        end
      end
      if (alloc) begin
        last_q <= alloc_slot;
        for (int other = 0; other < Slots; other++) begin
          logic same;
          same = restart_i.target[VaddrW-1:1] == pc_q[other][VaddrW-1:1];
          if (slot_idx_t'(other) != alloc_slot) begin
            same_pc_q[alloc_slot][other] <= same;
            same_pc_q[other][alloc_slot] <= same;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc && alloc_slot == slot_idx_t'(slot)) pc_q[slot] <= restart_i.target;
      if (load_i && taken[slot]) held_pos_q[slot] <= pick_pos[slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_slot_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wait_q & held_q) == '0)
  else $error("gz_taint_replay: a slot both waits and holds");

  a_no_take_in_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i.valid |-> !load_i)
  else $error("gz_taint_replay: a bundle taken in a redirect cycle");

  logic [Lanes-1:0] shared_lane;

  always_comb begin
    logic [Lanes-1:0] seen;
    seen        = '0;
    shared_lane = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      shared_lane = shared_lane | (seen & pick[slot]);
      seen        = seen | pick[slot];
    end
  end

  a_one_slot_per_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shared_lane == '0)
  else $error("gz_taint_replay: two slots take one lane");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wait_q, held_q, last_q}))
  else $error("gz_taint_replay: slot state unknown");
`endif

endmodule
