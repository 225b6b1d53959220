// =============================================================================
// gz_align_pick.sv: A1 instruction pick and decode correction
// =============================================================================

module gz_align_pick
  import gz_pkg::*;
  import gz_align_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg        = gz_pkg::GzCfg,
    parameter type             entry_t    = gz_align_pkg::gz_align_entry_t,
    parameter type             inst_t     = gz_pkg::gz_inst_t,
    parameter type             dec_corr_t = gz_pkg::gz_dec_corr_t
) (
    input  entry_t                        head_i,
    input  logic                          head_valid_i,
    input  entry_t                        next_i,
    input  logic                          next_valid_i,
    output logic        [DecodeLanes-1:0] lane_valid_o,
    output inst_t       [DecodeLanes-1:0] lane_o,
    output logic        [WindowHalfs-1:0] head_used_o,
    output logic        [WindowHalfs-1:0] next_used_o,
    output logic                          head_done_o,
    output logic                          next_done_o,
    output dec_corr_t                     corr_o,
    output logic                          fault_o,
    output gz_ftq_idx_t                   stop_ftq_idx_o
);

  // ===========================================================================
  // Span of two windows
  // ===========================================================================

  localparam int unsigned RegionBit = $clog2(Cfg.LineBytes) - 1;
  localparam int unsigned HalfIdxW = SpanIdxW + 1;

  logic [SpanHalfs-1:0] span_starts;
  logic [         15:0] halves      [SpanHalfs+1];

  assign span_starts = {next_valid_i ? next_i.starts : '0, head_valid_i ? head_i.starts : '0};

  always_comb begin
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      halves[half]             = head_i.data[16*half+:16];
      halves[WindowHalfs+half] = next_i.data[16*half+:16];
    end
    halves[SpanHalfs] = '0;
  end

  // ===========================================================================
  // First five starts
  // ===========================================================================

  // Lane k takes the start with k older starts before it. The fifth start is
  // only looked at, to tell whether the fourth lane opens a fused pair.
  logic [PickLanes-1:0][SpanHalfs-1:0] select;
  logic [PickLanes-1:0]                found;
  logic [PickLanes-1:0][ SpanIdxW-1:0] index;

  always_comb begin
    logic [2:0] older;
    older  = '0;
    select = '0;
    for (int unsigned half = 0; half < SpanHalfs; half++) begin
      for (int unsigned lane = 0; lane < PickLanes; lane++) begin
        select[lane][half] = span_starts[half] && (older == 3'(lane));
      end
      if (span_starts[half] && older < 3'(PickLanes)) older = older + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < PickLanes; lane++) begin
      found[lane] = |select[lane];
      index[lane] = '0;
      for (int unsigned half = 0; half < SpanHalfs; half++) begin
        if (select[lane][half]) index[lane] = SpanIdxW'(half);
      end
    end
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================

  entry_t        [PickLanes-1:0] owner;
  logic          [PickLanes-1:0] complete;
  logic          [PickLanes-1:0] is_long;
  logic          [PickLanes-1:0] covers_end;
  logic          [PickLanes-1:0] correct;
  logic          [PickLanes-1:0] faulted;
  gz_predecode_t [PickLanes-1:0] predecode;
  inst_t         [PickLanes-1:0] cand;
  gz_vaddr_t     [PickLanes-1:0] link;
  gz_vaddr_t     [PickLanes-1:0] target;

  always_comb begin
    for (int unsigned lane = 0; lane < PickLanes; lane++) begin
      logic [        15:0] half_low;
      logic [        15:0] half_high;
      logic                own_fault;
      logic                need_next;
      logic                second_ok;
      logic                second_fault;
      logic [HalfOffW-1:0] line_off;
      logic                slot;
      logic                exact;

      owner[lane]   = index[lane][SpanIdxW-1] ? next_i : head_i;
      half_low      = halves[HalfIdxW'(index[lane])];
      half_high     = halves[HalfIdxW'(index[lane])+1'b1];
      is_long[lane] = half_low[1:0] == 2'b11;
      own_fault     = owner[lane].fault != FaultNone;
      need_next     = is_long[lane] && !own_fault;

      // second halfword of an instruction at the last halfword of a window
      if (index[lane] == SpanIdxW'(WindowHalfs - 1)) second_ok = next_valid_i;
      else second_ok = index[lane] != SpanIdxW'(SpanHalfs - 1);
      complete[lane] = found[lane] && (!need_next || second_ok);
      second_fault   = need_next && (index[lane] == SpanIdxW'(WindowHalfs - 1)) &&
          (next_i.fault != FaultNone);
      faulted[lane] = own_fault || second_fault;

      line_off = {owner[lane].pc[RegionBit], index[lane][3:0]};

      // instruction fields
      cand[lane] = '0;
      cand[lane].valid = complete[lane];
      cand[lane].pos = '{ftq_idx: owner[lane].ftq_idx, offset: line_off};
      cand[lane].pc = {owner[lane].pc[VaddrW-1:5], index[lane][3:0], 1'b0};
      if (own_fault) begin
        cand[lane].fault      = owner[lane].fault;
        cand[lane].fault_addr = cand[lane].pc;
      end else if (second_fault) begin
        cand[lane].fault      = next_i.fault;
        cand[lane].fault_addr = next_i.pc;
      end else begin
        cand[lane].instr = is_long[lane] ? {half_high, half_low} : {16'h0, half_low};
        cand[lane].rvc   = !is_long[lane];
      end
      cand[lane].force_taint = owner[lane].force_taint && (line_off == owner[lane].start_off);

      // predecode and direct target
      predecode[lane] = gz_predecode(cand[lane].instr);
      link[lane] = cand[lane].pc + (is_long[lane] ? VaddrW'(4) : VaddrW'(2));
      target[lane] = cand[lane].pc + predecode[lane].offset;

      // predicted-taken slot check
      covers_end[lane] = (line_off == owner[lane].end_offset) ||
          (is_long[lane] && ({1'b0, line_off} + 1'b1 == {1'b0, owner[lane].end_offset}));
      slot = owner[lane].taken && covers_end[lane];
      exact = (line_off == owner[lane].end_offset) && (predecode[lane].cfi == owner[lane].cfi) &&
          (!predecode[lane].direct || (target[lane] == owner[lane].next_pc));
      correct[lane] = !faulted[lane] && ((slot && !exact) || (!slot && predecode[lane].direct));

      if (!faulted[lane] && slot && exact) begin
        cand[lane].pred_taken  = 1'b1;
        cand[lane].pred_target = owner[lane].next_pc;
      end else if (correct[lane] && predecode[lane].direct) begin
        cand[lane].pred_taken  = 1'b1;
        cand[lane].pred_target = target[lane];
      end
    end
  end

  // ===========================================================================
  // Group
  // ===========================================================================

  logic [DecodeLanes-1:0] in_order;
  logic [DecodeLanes-1:0] hold;

  always_comb begin
    logic open;
    open = 1'b1;
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      open           = open && complete[lane];
      in_order[lane] = open;
      open           = open && !faulted[lane] && !correct[lane];
    end
  end

  // The last lane of a group never opens a pair whose second instruction is
  // outside the group. It waits when the next instruction is not here yet.
  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      logic is_last;
      logic opens;
      logic partner;
      is_last = in_order[lane] && ((lane == DecodeLanes - 1) || !in_order[(lane+1)%DecodeLanes]);
      opens = (predecode[lane].fuse_first.kind != FuseNone) && !faulted[lane] && !covers_end[lane];
      partner = complete[lane+1] && !faulted[lane+1] &&
          (owner[lane+1].ftq_idx == owner[lane].ftq_idx) &&
          gz_fuses(predecode[lane].fuse_first, predecode[lane+1].fuse_second);
      hold[lane] = is_last && opens && (!complete[lane+1] || partner);
    end
  end

  assign lane_valid_o = in_order & ~hold;

  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      lane_o[lane]       = cand[lane];
      lane_o[lane].valid = lane_valid_o[lane];
    end
  end

  // ===========================================================================
  // Consumed starts
  // ===========================================================================

  always_comb begin
    head_used_o = '0;
    next_used_o = '0;
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      if (lane_valid_o[lane]) begin
        head_used_o = head_used_o | select[lane][WindowHalfs-1:0];
        next_used_o = next_used_o | select[lane][SpanHalfs-1:WindowHalfs];
      end
    end
  end

  assign head_done_o = head_valid_i && ((head_i.starts & ~head_used_o) == '0);
  assign next_done_o = head_done_o && next_valid_i && ((next_i.starts & ~next_used_o) == '0);

  // ===========================================================================
  // Correction and fault
  // ===========================================================================

  always_comb begin
    corr_o         = '0;
    fault_o        = 1'b0;
    stop_ftq_idx_o = '0;
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      if (lane_valid_o[lane] && faulted[lane]) begin
        fault_o        = 1'b1;
        stop_ftq_idx_o = cand[lane].pos.ftq_idx;
      end
      if (lane_valid_o[lane] && correct[lane]) begin
        corr_o.valid   = 1'b1;
        corr_o.pos     = cand[lane].pos;
        corr_o.next_pc = predecode[lane].direct ? target[lane] : link[lane];
        corr_o.cfi     = predecode[lane].cfi;
        corr_o.ras_op  = predecode[lane].ras_op;
        corr_o.link    = link[lane];
        stop_ftq_idx_o = cand[lane].pos.ftq_idx;
      end
    end
  end

endmodule
