// =============================================================================
// gz_taint_replay.sv: sticky replay taint after a mistaint
// =============================================================================

// A slot waits from a mistaint until a load at the reported address passes the
// stage, then holds that load's position until the FTQ head passes it. A
// redirect that removes the held load sets the slot waiting again, so the flag
// survives every redirect taken before the replayed load is committed.
module gz_taint_replay #(
    parameter  gz_pkg::gz_cfg_t Cfg       = gz_pkg::GzCfg,
    parameter  type             bundle_t  = gz_pkg::gz_bundle_t,
    parameter  type             restart_t = gz_pkg::gz_restart_t,
    parameter  int unsigned     Slots     = 2,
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

  typedef logic [SlotW-1:0] slot_idx_t;

  function automatic logic is_load(input gz_op_e op);
    unique case (op)
      OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD: return 1'b1;
      default:                                                                 return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic        [Slots-1:0]            wait_q;
  logic        [Slots-1:0]            held_q;
  gz_vaddr_t   [Slots-1:0]            pc_q;
  gz_pos_t     [Slots-1:0]            held_pos_q;
  slot_idx_t                          last_q;
  gz_ftq_idx_t                        head_q;

  // ===========================================================================
  // Lane match
  // ===========================================================================

  // Only the oldest matching lane of a slot is forced, so a loop that runs the
  // load twice in one bundle taints the first instance alone.
  logic        [Slots-1:0][Lanes-1:0] hit;
  logic        [Slots-1:0][Lanes-1:0] first;
  gz_pos_t     [Slots-1:0]            first_pos;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        hit[slot][lane] = wait_q[slot] && live_i[lane] && is_load(bundle_i.uop[lane].op) &&
            !bundle_i.uop[lane].exc_valid &&
            bundle_i.uop[lane].pc[VaddrW-1:1] == pc_q[slot][VaddrW-1:1];
      end
      first_pos[slot] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        first[slot][lane] = hit[slot][lane] && ((hit[slot] & ((Lanes'(1) << lane) - Lanes'(1))) == '0);
        first_pos[slot] = gz_pos_t
            '(first_pos[slot] | (bundle_i.uop[lane].pos & {$bits(gz_pos_t) {first[slot][lane]}}));
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      force_o[lane] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) force_o[lane] = force_o[lane] || first[slot][lane];
    end
  end

  // ===========================================================================
  // Slot update
  // ===========================================================================

  logic      [Slots-1:0] freed;
  logic      [Slots-1:0] removed;
  logic      [Slots-1:0] wait_kept;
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
      wait_kept[slot] = wait_q[slot] || removed[slot];
    end

    // the lowest slot not waiting, or else the one written longest ago
    alloc      = restart_i.valid && restart_i.mistaint;
    alloc_slot = (int'(last_q) + 1 == Slots) ? '0 : last_q + 1'b1;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!wait_kept[slot]) alloc_slot = slot_idx_t'(slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      held_q <= '0;
      last_q <= '0;
      head_q <= '0;
    end else begin
      head_q <= ftq_head_i;
      for (int slot = 0; slot < Slots; slot++) begin
        if (alloc && alloc_slot == slot_idx_t'(slot)) begin
          wait_q[slot] <= 1'b1;
          held_q[slot] <= 1'b0;
        end else if (removed[slot]) begin
          wait_q[slot] <= 1'b1;
          held_q[slot] <= 1'b0;
        end else if (freed[slot]) begin
          held_q[slot] <= 1'b0;
        end else if (load_i && (|first[slot])) begin
          wait_q[slot] <= 1'b0;
          held_q[slot] <= 1'b1;
        end
      end
      if (alloc) last_q <= alloc_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (alloc && alloc_slot == slot_idx_t'(slot)) pc_q[slot] <= restart_i.target;
      if (load_i && (|first[slot])) held_pos_q[slot] <= first_pos[slot];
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

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wait_q, held_q, last_q}))
  else $error("gz_taint_replay: slot state unknown");
`endif

endmodule
