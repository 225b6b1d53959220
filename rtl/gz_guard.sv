// =============================================================================
// gz_guard.sv: fence placement and landing-pad check, stage G
// =============================================================================

module gz_guard #(
    parameter  gz_pkg::gz_cfg_t Cfg       = gz_pkg::GzCfg,
    parameter  type             bundle_t  = gz_pkg::gz_bundle_t,
    parameter  type             uop_t     = gz_pkg::gz_uop_t,
    parameter  type             restart_t = gz_pkg::gz_restart_t,
    parameter  type             resolve_t = gz_pkg::gz_resolve_t,
    parameter  type             policy_t  = gz_pkg::gz_policy_t,
    parameter  type             state_t   = gz_pkg::gz_state_t,
    localparam int unsigned     Lanes     = Cfg.DeliverWidth,
    localparam int unsigned     Resolves  = Cfg.ResolveLanes
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic flush_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the new privilege, the fence kinds and the landing-pad enables are
    // read from these
    input restart_t restart_i,
    input policy_t  policy_i,
    input state_t   state_i,
    // verilator lint_on UNUSEDSIGNAL

    input resolve_t [Resolves-1:0] resolve_i,

    input  bundle_t             bundle_i,
    input  logic    [Lanes-1:0] rs1_taint_i,
    output logic                bundle_ready_o,

    output bundle_t bundle_o,
    input  logic    bundle_ready_i,

    output logic lpad_stall_o
);

  import gz_pkg::*;

  localparam int unsigned Slots = 2 * Lanes;
  localparam int unsigned CountW = $clog2(Slots + 1);

  localparam logic [CauseW-1:0] CauseSoftwareCheck = 5'd18;
  localparam logic [XLen-1:0] TvalLandingPad = 64'd2;

  typedef logic [$bits(uop_t)-1:0] uop_bits_t;
  typedef logic [CountW-1:0] count_t;

  // ===========================================================================
  // Operation classes
  // ===========================================================================

  function automatic logic is_load(input gz_op_e op);
    unique case (op)
      OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD: return 1'b1;
      default:                                                                 return 1'b0;
    endcase
  endfunction

  function automatic logic is_control(input gz_op_e op);
    unique case (op)
      OpJal, OpJalr, OpAuipcJalr, OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu: return 1'b1;
      default:                                                                return 1'b0;
    endcase
  endfunction

  // The fused auipc and jalr carries the jump register as its rd.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RegIdxW-1:0] jump_register(input uop_t uop);
    return (uop.op == OpAuipcJalr) ? uop.rd.idx : uop.rs1.idx;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // x1 and x5 are returns and x7 is the software-guarded jump register
  function automatic logic needs_landing_pad(input logic [RegIdxW-1:0] idx);
    return (idx != 5'd1) && (idx != 5'd5) && (idx != 5'd7);
  endfunction

  // zero unless present, so that it can be ORed into a slot
  function automatic uop_t fence_uop(input gz_pos_t pos, input gz_vaddr_t pc, input logic serial,
                                     input logic present);
    uop_t result;
    result     = '0;
    result.pos = pos;
    result.pc  = pc;
    if (present) result.op = serial ? OpFenceSerial : OpFenceNoAlloc;
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uop_t lpad_fault_uop(input uop_t uop);
    uop_t result;
    result           = '0;
    result.pos       = uop.pos;
    result.pc        = uop.pc;
    result.taint     = uop.taint;
    result.op        = OpException;
    result.exc_valid = 1'b1;
    result.exc_cause = CauseSoftwareCheck;
    result.exc_tval  = TvalLandingPad;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // State
  // ===========================================================================

  logic                  out_any_q;
  logic      [Lanes-1:0] out_valid_q;
  uop_t      [Lanes-1:0] out_q;
  // a group that needs a fence, expanded in the following cycle, and in
  // the one after when it fills more than one bundle
  logic                  stage_valid_q;
  logic                  stage_upper_q;
  uop_t      [Lanes-1:0] stage_q;
  logic      [Lanes-1:0] stage_keep_q;
  logic      [Lanes-1:0] stage_fence_q;
  logic      [Lanes-1:0] stage_serial_q;

  gz_priv_e              priv_q;
  logic                  block_noalloc_q;
  logic                  block_serial_q;

  // landing-pad check of the block after a jump through a register
  logic                  jump_wait_q;
  gz_pos_t               jump_pos_q;
  logic      [Lanes-1:0] jump_lane_q;
  logic                  jump_ok_q;
  logic                  hold_valid_q;
  logic      [Lanes-1:0] cut_lane_q;
  logic                  closed_q;

  // ===========================================================================
  // Policy of the current privilege
  // ===========================================================================

  // The kinds and enables are registered to keep the policy and state ports
  // off the expansion path. A policy write is followed by a refetch, so no
  // micro-op sees the extra cycle.
  gz_priv_e              priv_next;
  gz_fence_e             fence_kind_q;
  logic                  lpad_enabled_q;

  assign priv_next = (flush_i && restart_i.valid) ? restart_i.priv : priv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_kind_q   <= FenceOff;
      lpad_enabled_q <= 1'b0;
    end else begin
      unique case (priv_next)
        PrivU: begin
          fence_kind_q   <= policy_i.fence_u;
          lpad_enabled_q <= state_i.lpad_en_u;
        end
        PrivS: begin
          fence_kind_q   <= policy_i.fence_s;
          lpad_enabled_q <= state_i.lpad_en_s;
        end
        default: begin
          fence_kind_q   <= policy_i.fence_m;
          lpad_enabled_q <= state_i.lpad_en_m;
        end
      endcase
    end
  end

  // ===========================================================================
  // Lane classes
  // ===========================================================================

  logic [Lanes-1:0] control;
  logic [Lanes-1:0] want_noalloc;
  logic [Lanes-1:0] want_serial;
  logic [Lanes-1:0] lpad_jump;
  logic [Lanes-1:0] lpad_bad;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      uop_t uop;
      logic live;
      logic tainted;
      logic checked;
      logic pass;

      uop = bundle_i.uop[lane];
      live = bundle_i.valid[lane] && !uop.exc_valid;
      tainted = live && uop.rs1.valid && rs1_taint_i[lane] && (fence_kind_q != FenceOff);

      control[lane] = live && is_control(uop.op);
      want_noalloc[lane] = tainted && is_load(uop.op) && (fence_kind_q == FenceNoAlloc);
      want_serial[lane] = tainted &&
          ((is_load(uop.op) && fence_kind_q == FenceSerial) || uop.op == OpJalr);

      lpad_jump[lane]    = live && lpad_enabled_q && uop.pred_taken &&
          (uop.op == OpJalr || uop.op == OpAuipcJalr) && needs_landing_pad(jump_register(uop));

      // a fetch fault outranks the landing-pad fault, an illegal encoding does not
      checked = (lane == 0) ? jump_wait_q : lpad_jump[(lane+Lanes-1)%Lanes];
      // a landing pad off a 4-byte boundary is no landing pad
      pass               = (uop.op == OpLpad && !uop.exc_valid && uop.pc[1:0] == 2'b00) ||
                           (uop.exc_valid && uop.exc_cause != CauseIllegal);
      lpad_bad[lane] = bundle_i.valid[lane] && checked && !pass;
    end
  end

  // ===========================================================================
  // Cut at a failed landing-pad check
  // ===========================================================================

  logic [Lanes-1:0] keep;
  logic             cut;
  logic [Lanes-1:0] cut_at;

  always_comb begin
    logic bad_seen;
    bad_seen = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      cut_at[lane] = lpad_bad[lane] && !bad_seen;
      bad_seen     = bad_seen || lpad_bad[lane];
      keep[lane]   = bundle_i.valid[lane] && !bad_seen;
    end
    cut = bad_seen;
  end

  // ===========================================================================
  // Fence placement
  // ===========================================================================

  // A lane sees the fences wanted by older lanes of its own basic block. A
  // wanted fence raises the block strength whether or not it was placed, so
  // the scan needs no placement result. Lanes behind a failed landing-pad
  // check stay in the scan and are masked only when the group is staged,
  // which keeps the cut off this path.
  logic [  Lanes:0] seen_noalloc;
  logic [  Lanes:0] seen_serial;
  logic [Lanes-1:0] fence_at;
  logic [Lanes-1:0] fence_serial;

  always_comb begin
    for (int lane = 0; lane <= Lanes; lane++) begin
      logic open;
      open               = 1'b1;
      seen_noalloc[lane] = 1'b0;
      seen_serial[lane]  = 1'b0;
      for (int older = lane - 1; older >= 0; older--) begin
        if (control[older]) open = 1'b0;
        if (open) begin
          seen_noalloc[lane] = seen_noalloc[lane] || want_noalloc[older] || want_serial[older];
          seen_serial[lane]  = seen_serial[lane] || want_serial[older];
        end
      end
      if (open) begin
        seen_noalloc[lane] = seen_noalloc[lane] || block_noalloc_q;
        seen_serial[lane]  = seen_serial[lane] || block_serial_q;
      end
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      fence_serial[lane] = want_serial[lane] && !seen_serial[lane];
      fence_at[lane]     = fence_serial[lane] || (want_noalloc[lane] && !seen_noalloc[lane]);
    end
  end

  // ===========================================================================
  // Expansion into slots
  // ===========================================================================

  // A group with a fence is expanded from the stage register one cycle after
  // it is taken. Counting fences and steering lanes across slots does not fit
  // behind the classification in one cycle, and only groups with a tainted
  // load or jump pay the extra cycle.
  logic any_fence;

  assign any_fence = |(fence_at & keep);

  // Lane i goes to slot i plus the fences up to and including its own, and
  // its fence to the slot before. Slots from Lanes on go out in the next
  // cycle.
  count_t [Lanes-1:0] fences_through;
  count_t             slots_used;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      count_t sum;
      sum = '0;
      for (int older = 0; older <= lane; older++) sum = sum + count_t'(stage_fence_q[older]);
      fences_through[lane] = sum;
    end
  end

  always_comb begin
    slots_used = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      slots_used = slots_used + count_t'(stage_keep_q[lane]) + count_t'(stage_fence_q[lane]);
    end
  end

  logic [Slots-1:0] slot_valid;
  uop_t [Slots-1:0] slot_uop;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      uop_bits_t uop_bits;
      gz_pos_t   fence_pos;
      gz_vaddr_t fence_pc;
      logic      fence_here;
      logic      fence_strong;
      logic      uop_here;

      uop_bits     = '0;
      fence_pos    = '0;
      fence_pc     = '0;
      fence_here   = 1'b0;
      fence_strong = 1'b0;
      uop_here     = 1'b0;

      for (int lane = 0; lane < Lanes; lane++) begin
        // only lanes that can reach this slot are compared
        if (slot >= lane && slot <= 2 * lane + 1) begin
          if (stage_keep_q[lane] && fences_through[lane] == count_t'(slot - lane)) begin
            uop_bits |= uop_bits_t'(stage_q[lane]);
            uop_here = 1'b1;
          end
        end
        if (slot >= lane && slot <= 2 * lane) begin
          if (stage_fence_q[lane] && fences_through[lane] == count_t'(slot - lane + 1)) begin
            fence_pos |= stage_q[lane].pos;
            fence_pc |= stage_q[lane].pc;
            fence_strong |= stage_serial_q[lane];
            fence_here = 1'b1;
          end
        end
      end

      // a slot holds a fence or a lane, never both, so the two are ORed
      slot_valid[slot] = uop_here || fence_here;
      slot_uop[slot] =
          uop_t'(uop_bits | uop_bits_t'(fence_uop(fence_pos, fence_pc, fence_strong, fence_here)));
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================

  logic                advance;
  logic                take;
  logic                release_hold;
  logic                last_jump;
  logic    [Lanes-1:0] last_lane;
  logic    [Lanes-1:0] jump_lane;
  gz_pos_t             staged_jump_pos;
  uop_t                hold_uop;
  logic                jump_resolved;

  assign advance        = !out_any_q || bundle_ready_i;
  assign bundle_ready_o = rst_ni && (closed_q || (advance && !stage_valid_q));
  assign take           = bundle_ready_o && (|bundle_i.valid) && !flush_i && !closed_q;
  assign release_hold   = hold_valid_q && jump_ok_q && !stage_valid_q;

  // The lane whose position the landing-pad check waits on: the jump before
  // the cut, or a jump in the youngest lane. Its position is read from the
  // stage register a cycle later, which is safe because a jump cannot
  // resolve before it has left the unit.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      last_lane[lane] = bundle_i.valid[lane] && (lane == Lanes - 1 || !bundle_i.valid[(lane+1)%Lanes]);
      jump_lane[lane] = cut ? (lane < Lanes - 1 && cut_at[(lane+1)%Lanes]) : (last_lane[lane] && lpad_jump[lane]);
    end
    last_jump = |(last_lane & lpad_jump);
  end

  always_comb begin
    gz_pos_t pos;
    pos = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (jump_lane_q[lane]) pos |= stage_q[lane].pos;
    end
    staged_jump_pos = pos;
  end

  // the held micro-op is rebuilt from the stage register, which stays put
  // while the unit is closed
  always_comb begin
    uop_bits_t bits;
    bits = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      bits |= {$bits(uop_t) {cut_lane_q[lane]}} & uop_bits_t'(stage_q[lane]);
    end
    hold_uop = lpad_fault_uop(uop_t'(bits));
  end

  always_comb begin
    jump_resolved = 1'b0;
    for (int port = 0; port < Resolves; port++) begin
      jump_resolved |= resolve_i[port].valid && !resolve_i[port].mispredict &&
          resolve_i[port].pos == jump_pos_q;
    end
  end

  // ===========================================================================
  // Output and stage registers
  // ===========================================================================

  logic [Lanes-1:0] half_valid;
  uop_t [Lanes-1:0] half_uop;

  assign half_valid = stage_upper_q ? slot_valid[Slots-1:Lanes] : slot_valid[Lanes-1:0];
  assign half_uop   = stage_upper_q ? slot_uop[Slots-1:Lanes] : slot_uop[Lanes-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_any_q     <= 1'b0;
      out_valid_q   <= '0;
      stage_valid_q <= 1'b0;
      stage_upper_q <= 1'b0;
    end else if (flush_i) begin
      out_any_q     <= 1'b0;
      out_valid_q   <= '0;
      stage_valid_q <= 1'b0;
      stage_upper_q <= 1'b0;
    end else if (advance) begin
      if (stage_valid_q) begin
        out_any_q     <= 1'b1;
        out_valid_q   <= half_valid;
        stage_valid_q <= !stage_upper_q && slot_valid[Lanes];
        stage_upper_q <= !stage_upper_q && slot_valid[Lanes];
      end else if (release_hold) begin
        out_any_q   <= 1'b1;
        out_valid_q <= Lanes'(1);
      end else if (take && !any_fence) begin
        out_any_q   <= keep[0];
        out_valid_q <= keep;
      end else begin
        out_any_q     <= 1'b0;
        out_valid_q   <= '0;
        stage_valid_q <= take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (stage_valid_q) out_q <= half_uop;
      else if (release_hold) out_q <= {{(Lanes - 1) {uop_t'('0)}}, hold_uop};
      else if (take) out_q <= bundle_i.uop;
    end
    if (take) begin
      stage_q        <= bundle_i.uop;
      stage_keep_q   <= keep;
      stage_fence_q  <= fence_at & keep;
      stage_serial_q <= fence_serial;
    end
  end

  always_comb begin
    bundle_o.valid = out_valid_q;
    bundle_o.uop   = out_q;
  end

  // ===========================================================================
  // Block and landing-pad state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q          <= PrivM;
      block_noalloc_q <= 1'b0;
      block_serial_q  <= 1'b0;
      jump_wait_q     <= 1'b0;
      jump_ok_q       <= 1'b0;
      hold_valid_q    <= 1'b0;
      closed_q        <= 1'b0;
    end else if (flush_i) begin
      priv_q          <= priv_next;
      block_noalloc_q <= 1'b0;
      block_serial_q  <= 1'b0;
      jump_wait_q     <= 1'b0;
      jump_ok_q       <= 1'b0;
      hold_valid_q    <= 1'b0;
      closed_q        <= 1'b0;
    end else begin
      // the position of a jump taken in the last cycle is not loaded yet
      if ((jump_wait_q || hold_valid_q) && !(|jump_lane_q) && jump_resolved) jump_ok_q <= 1'b1;

      if (advance && release_hold) hold_valid_q <= 1'b0;

      if (take) begin
        block_noalloc_q <= seen_noalloc[Lanes];
        block_serial_q  <= seen_serial[Lanes];
        if (cut) begin
          closed_q     <= 1'b1;
          hold_valid_q <= 1'b1;
          jump_wait_q  <= 1'b0;
          if (!cut_at[0]) jump_ok_q <= 1'b0;
        end else begin
          jump_wait_q <= last_jump;
          if (last_jump) jump_ok_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_lane_q <= '0;
      cut_lane_q  <= '0;
    end else if (flush_i) begin
      jump_lane_q <= '0;
      cut_lane_q  <= '0;
    end else begin
      jump_lane_q <= take ? jump_lane : '0;
      if (take) cut_lane_q <= cut_at;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|jump_lane_q) jump_pos_q <= staged_jump_pos;
  end

  assign lpad_stall_o = hold_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_any_q && !bundle_ready_i && !flush_i |=> out_any_q && $stable(
      bundle_o
  ))
  else $error("gz_guard: bundle changed before it was taken");

  a_input_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (bundle_i.valid & (bundle_i.valid + 1'b1)) == '0)
  else $error("gz_guard: input lanes %b not filled from lane 0", bundle_i.valid);

  a_output_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_valid_q & (out_valid_q + 1'b1)) == '0 && out_any_q == (|out_valid_q))
  else $error("gz_guard: output lanes %b not filled from lane 0", out_valid_q);

  a_fence_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fence_kind_q inside {FenceOff, FenceNoAlloc, FenceSerial})
  else $error("gz_guard: reserved fence kind %0d", fence_kind_q);

  a_slots_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_valid_q |-> slot_valid == Slots'((1 << slots_used) - 1))
  else $error("gz_guard: %0d slots used but slot valids %b", slots_used, slot_valid);

  a_stage_blocks_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q && !closed_q |-> !bundle_ready_o)
  else $error("gz_guard: input taken over a staged group");

  a_stall_only_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lpad_stall_o |-> closed_q)
  else $error("gz_guard: landing-pad stall outside a held block");

  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {out_valid_q, stage_valid_q, stage_upper_q, closed_q, hold_valid_q, jump_wait_q}
  ))
  else $error("gz_guard: control state unknown");
`endif

endmodule
