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
    output logic        [DecodeLanes-1:0] lane_end_o,
    output logic        [WindowHalfs-1:0] head_used_o,
    output logic        [WindowHalfs-1:0] next_used_o,
    output logic                          head_done_o,
    output logic                          next_done_o,
    output dec_corr_t                     corr_o,
    output logic                          corr_next_o,
    output logic                          fault_o,
    output gz_ftq_idx_t                   stop_ftq_idx_o
);

  localparam int unsigned RegionBit = $clog2(Cfg.LineBytes) - 1;
  localparam int unsigned LastHalf = WindowHalfs - 1;
  localparam int unsigned HalfW = $bits(gz_align_half_t);

  // ===========================================================================
  // Start ranks
  // ===========================================================================

  // Counts are thermometer codes saturated at PickLanes (bit j set for a
  // count above j), so a sum is a small AND-OR without a carry.
  function automatic logic count_above(input logic [PickLanes-1:0] count, input int value);
    if (value < 0) return 1'b1;
    if (value >= int'(PickLanes)) return 1'b0;
    return count[value];
  endfunction

  function automatic logic [PickLanes-1:0] count_add(input logic [PickLanes-1:0] a,
                                                     input logic [PickLanes-1:0] b);
    logic [PickLanes-1:0] sum;
    for (int bound = 0; bound < int'(PickLanes); bound++) begin
      sum[bound] = 1'b0;
      for (int split = -1; split <= bound; split++) begin
        sum[bound] = sum[bound] | (count_above(a, split) && count_above(b, bound - split - 1));
      end
    end
    return sum;
  endfunction

  function automatic logic count_is(input logic [PickLanes-1:0] count, input int value);
    return count_above(count, value - 1) && !count_above(count, value);
  endfunction

  // count at most the number of lanes set in a prefix mask
  function automatic logic count_within(input logic [PickLanes-1:0] count,
                                        input logic [DecodeLanes-1:0] lanes);
    return !count[PickLanes-1] && ((count[DecodeLanes-1:0] & ~lanes) == '0);
  endfunction

  // Starts below each halfword, counted by a parallel prefix. The top entry
  // holds the count of the whole window.
  function automatic logic [WindowHalfs:0][PickLanes-1:0] window_ranks(
      input logic [WindowHalfs-1:0] starts);
    logic [WindowHalfs-1:0][PickLanes-1:0] running;
    logic [  WindowHalfs:0][PickLanes-1:0] result;
    for (int half = 0; half < WindowHalfs; half++) running[half] = PickLanes'(starts[half]);
    for (int stride = 1; stride < WindowHalfs; stride = 2 * stride) begin
      for (int half = WindowHalfs - 1; half >= stride; half--) begin
        running[half] = count_add(running[half], running[half-stride]);
      end
    end
    result[0] = '0;
    for (int half = 1; half <= WindowHalfs; half++) result[half] = running[half-1];
    return result;
  endfunction

  // ===========================================================================
  // First five starts
  // ===========================================================================

  // Lane k takes the start with k older starts before it. The fifth start is
  // only looked at, to tell whether the fourth lane opens a fused pair.
  logic [WindowHalfs-1:0]                head_starts;
  logic [WindowHalfs-1:0]                next_starts;
  logic [  WindowHalfs:0][PickLanes-1:0] head_rank;
  logic [  WindowHalfs:0][PickLanes-1:0] next_rank;
  logic [  PickLanes-1:0][SpanHalfs-1:0] select;
  logic [  PickLanes-1:0][ SpanIdxW-1:0] index;
  logic [  PickLanes-1:0]                span_count;

  assign head_starts = head_valid_i ? head_i.starts : '0;
  assign next_starts = next_valid_i ? next_i.starts : '0;
  assign head_rank   = window_ranks(head_starts);
  assign next_rank   = window_ranks(next_starts);
  assign span_count  = count_add(next_rank[WindowHalfs], head_rank[WindowHalfs]);

  always_comb begin
    for (int lane = 0; lane < int'(PickLanes); lane++) begin
      for (int half = 0; half < int'(WindowHalfs); half++) begin
        select[lane][half] = head_starts[half] && count_is(head_rank[half], lane);
        select[lane][WindowHalfs+half] = next_starts[half] &&
            count_is(count_add(next_rank[half], head_rank[WindowHalfs]), lane);
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < PickLanes; lane++) begin
      index[lane] = '0;
      for (int unsigned half = 0; half < SpanHalfs; half++) begin
        if (select[lane][half]) index[lane] = SpanIdxW'(half);
      end
    end
  end

  // ===========================================================================
  // Checks of the span
  // ===========================================================================

  logic                           head_fault;
  logic                           next_fault;
  logic                           tail_long;
  logic                           next_tail_long;
  logic                           same_block;
  logic                           end_in_tail;
  gz_align_half_t                 tail_check;
  gz_align_half_t                 tail_result;
  gz_align_half_t [SpanHalfs-1:0] span_check;
  logic           [SpanHalfs-1:0] span_complete;
  logic           [SpanHalfs-1:0] span_faulted;

  assign head_fault = head_i.fault != FaultNone;
  assign next_fault = next_i.fault != FaultNone;
  assign tail_long = head_i.data[16*LastHalf+:2] == 2'b11;
  assign next_tail_long = next_i.data[16*LastHalf+:2] == 2'b11;
  assign same_block = head_i.ftq_idx == next_i.ftq_idx;

  // 32-bit instruction in the last halfword of the head window
  assign tail_result = gz_align_check(
      {
        next_i.data[15:0], head_i.data[16*LastHalf+:16]
      },
      {
        head_i.pc[VaddrW-1:5], 4'(LastHalf), 1'b0
      },
      {
        head_i.pc[RegionBit], 4'(LastHalf)
      },
      head_i.end_offset,
      head_i.taken,
      head_i.cfi,
      head_i.next_pc,
      head_i.ras_empty,
      head_i.len,
      head_fault || next_fault
  );

  // The next block may be predicted to end in the second half of this
  // instruction, as a stale BTB entry at its first halfword does. That block
  // then holds no start and nothing would end it, so the instruction is
  // corrected to fall through, and fetch goes on behind it.
  assign end_in_tail = !same_block && !head_fault && !next_fault &&
      (next_i.end_offset == {next_i.pc[RegionBit], 4'd0});

  always_comb begin
    tail_check         = tail_result;
    tail_check.correct = tail_result.correct || end_in_tail;
  end

  always_comb begin
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      span_check[half]                = head_i.half[half];
      span_check[WindowHalfs+half]    = next_i.half[half];
      span_complete[half]             = 1'b1;
      span_complete[WindowHalfs+half] = 1'b1;
      span_faulted[half]              = head_fault;
      span_faulted[WindowHalfs+half]  = next_fault;
    end
    if (tail_long && !head_fault) begin
      span_check[LastHalf]    = tail_check;
      span_complete[LastHalf] = next_valid_i;
      span_faulted[LastHalf]  = next_fault;
    end
    if (next_tail_long && !next_fault) span_complete[SpanHalfs-1] = 1'b0;
  end

  // ===========================================================================
  // Lane checks
  // ===========================================================================

  logic           [PickLanes-1:0] complete;
  logic           [PickLanes-1:0] faulted;
  logic           [PickLanes-1:0] in_next;
  gz_align_half_t [PickLanes-1:0] check;

  always_comb begin
    for (int unsigned lane = 0; lane < PickLanes; lane++) begin
      logic [HalfW-1:0] merged;
      complete[lane] = |(select[lane] & span_complete);
      faulted[lane]  = |(select[lane] & span_faulted);
      in_next[lane]  = |select[lane][SpanHalfs-1:WindowHalfs];
      merged         = '0;
      for (int unsigned half = 0; half < SpanHalfs; half++) begin
        merged = merged | (span_check[half] & {HalfW{select[lane][half]}});
      end
      check[lane] = gz_align_half_t'(merged);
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
      open           = open && !faulted[lane] && !check[lane].correct;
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
      opens = (check[lane].fuse_first.kind != FuseNone) && !faulted[lane] &&
          !check[lane].covers_end;
      partner = complete[lane+1] && !faulted[lane+1] &&
          ((in_next[lane] == in_next[lane+1]) || same_block) &&
          gz_fuses(check[lane].fuse_first, check[lane+1].fuse_second);
      hold[lane] = is_last && opens && (!complete[lane+1] || partner);
    end
  end

  assign lane_valid_o = in_order & ~hold;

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

  // Valid lanes take the oldest starts, so a window is done when the starts
  // up to its end are no more than the valid lanes. This keeps the consumed
  // starts off the pops.
  assign head_done_o = head_valid_i && count_within(head_rank[WindowHalfs], lane_valid_o);
  assign next_done_o = head_done_o && next_valid_i && count_within(span_count, lane_valid_o);

  // ===========================================================================
  // Instruction fields
  // ===========================================================================

  // These only feed the output registers, so they may follow the halfword
  // select and the target add.
  logic [15:0] halves[SpanHalfs+1];

  // A direct jump offset fits in 21 bits, so the bits above are the PC's
  // own, one more or one less, and only the low part needs a carry chain.
  // The upper sums of both windows start from their registers.
  localparam int unsigned JumpW = 21;
  localparam int unsigned WindowOffW = $clog2(WindowBytes);

  // The low jump sum takes a parallel prefix carry. A ripple carry after the
  // halfword select and predecode misses the clock on the correction path.
  function automatic logic [JumpW:0] jump_add(input logic [JumpW-1:0] a, input logic [JumpW-1:0] b);
    logic [JumpW-1:0] generate_bits;
    logic [JumpW-1:0] propagate_bits;
    logic [JumpW-1:0] half_sum;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    half_sum       = propagate_bits;
    for (int stride = 1; stride < int'(JumpW); stride = 2 * stride) begin
      for (int bit_index = int'(JumpW) - 1; bit_index >= stride; bit_index--) begin
        generate_bits[bit_index] = generate_bits[bit_index] |
            (propagate_bits[bit_index] & generate_bits[bit_index-stride]);
        propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-stride];
      end
    end
    return {generate_bits[JumpW-1], half_sum ^ {generate_bits[JumpW-2:0], 1'b0}};
  endfunction

  localparam int unsigned BaseW = VaddrW - WindowOffW;
  localparam int unsigned HighW = VaddrW - JumpW;

  // The steps of the window base take the carry of every bit from a parallel
  // prefix of the bits below. Written as adds they were mapped to a ripple
  // chain that missed the clock on the correction path.
  function automatic logic [BaseW-1:0] base_step(input logic [BaseW-1:0] value, input logic down);
    logic [BaseW-1:0] all_set;
    all_set = down ? ~value : value;
    for (int stride = 1; stride < int'(BaseW); stride = 2 * stride) begin
      for (int bit_index = int'(BaseW) - 1; bit_index >= stride; bit_index--) begin
        all_set[bit_index] = all_set[bit_index] & all_set[bit_index-stride];
      end
    end
    return value ^ {all_set[BaseW-2:0], 1'b1};
  endfunction

  logic [1:0][VaddrW-WindowOffW-1:0] window_base;
  logic [1:0][VaddrW-WindowOffW-1:0] window_up;
  logic [1:0][     VaddrW-JumpW-1:0] jump_up;
  logic [1:0][     VaddrW-JumpW-1:0] jump_down;

  assign window_base[0] = head_i.pc[VaddrW-1:WindowOffW];
  assign window_base[1] = next_i.pc[VaddrW-1:WindowOffW];

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      window_up[side] = base_step(window_base[side], 1'b0);
      jump_up[side] = HighW'(base_step(BaseW'(window_base[side][BaseW-1:JumpW-WindowOffW]), 1'b0));
      jump_down[side] =
          HighW'(base_step(BaseW'(window_base[side][BaseW-1:JumpW-WindowOffW]), 1'b1));
    end
  end

  always_comb begin
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      halves[half]             = head_i.data[16*half+:16];
      halves[WindowHalfs+half] = next_i.data[16*half+:16];
    end
    halves[SpanHalfs] = '0;
  end

  entry_t        [DecodeLanes-1:0] owner;
  logic          [DecodeLanes-1:0] falls;
  logic          [DecodeLanes-1:0] is_long;
  gz_predecode_t [DecodeLanes-1:0] predecode;
  inst_t         [DecodeLanes-1:0] cand;
  gz_vaddr_t     [DecodeLanes-1:0] link;
  gz_vaddr_t     [DecodeLanes-1:0] target;

  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      logic [            15:0] half_low;
      logic [            15:0] half_high;
      logic [      InstrW-1:0] instr;
      logic                    own_fault;
      logic [    HalfOffW-1:0] line_off;
      logic                    side;
      logic [    WindowOffW:0] link_low;
      logic [         JumpW:0] jump_low;
      logic [VaddrW-JumpW-1:0] jump_high;

      side        = index[lane][SpanIdxW-1];
      owner[lane] = index[lane][SpanIdxW-1] ? next_i : head_i;
      half_low    = '0;
      half_high   = '0;
      for (int unsigned half = 0; half < SpanHalfs; half++) begin
        half_low  = half_low | (halves[half] & {16{select[lane][half]}});
        half_high = half_high | (halves[half+1] & {16{select[lane][half]}});
      end
      instr            = (half_low[1:0] == 2'b11) ? {half_high, half_low} : {16'h0, half_low};
      is_long[lane]    = half_low[1:0] == 2'b11;
      own_fault        = owner[lane].fault != FaultNone;
      line_off         = {owner[lane].pc[RegionBit], index[lane][3:0]};

      cand[lane]       = '0;
      cand[lane].valid = complete[lane];
      cand[lane].pos   = '{ftq_idx: owner[lane].ftq_idx, offset: line_off};
      cand[lane].lap   = owner[lane].lap;
      cand[lane].pc    = {owner[lane].pc[VaddrW-1:5], index[lane][3:0], 1'b0};
      if (own_fault) begin
        cand[lane].fault      = owner[lane].fault;
        cand[lane].fault_addr = cand[lane].pc;
      end else if (faulted[lane]) begin
        cand[lane].fault      = next_i.fault;
        cand[lane].fault_addr = next_i.pc;
      end else begin
        cand[lane].instr = instr;
        cand[lane].rvc   = !is_long[lane];
      end

      predecode[lane] = gz_predecode(instr);
      link_low = {1'b0, index[lane][3:0], 1'b0} + (is_long[lane] ? 6'd4 : 6'd2);
      link[lane] = {
        link_low[WindowOffW] ? window_up[side] : window_base[side], link_low[WindowOffW-1:0]
      };

      jump_low = jump_add(cand[lane].pc[JumpW-1:0], predecode[lane].offset[JumpW-1:0]);
      jump_high = cand[lane].pc[VaddrW-1:JumpW];
      if (jump_low[JumpW] && !predecode[lane].offset[JumpW-1]) jump_high = jump_up[side];
      if (!jump_low[JumpW] && predecode[lane].offset[JumpW-1]) jump_high = jump_down[side];
      target[lane] = {jump_high, jump_low[JumpW-1:0]};

      // A block predicted not taken is corrected only at a direct jump, at a
      // return on an empty stack or at its end. The end is corrected to fall
      // through, with no branch for gz_nextpc to record or train.
      falls[lane]  = !owner[lane].taken && !predecode[lane].direct && !check[lane].empty_ret;

      if (check[lane].slot_hit) begin
        cand[lane].pred_taken  = 1'b1;
        cand[lane].pred_target = owner[lane].next_pc;
      end else if (check[lane].empty_ret) begin
        cand[lane].pred_taken  = 1'b1;
        cand[lane].pred_target = cand[lane].pc;
      end else if (check[lane].correct && predecode[lane].direct) begin
        cand[lane].pred_taken  = 1'b1;
        cand[lane].pred_target = target[lane];
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      lane_o[lane]       = cand[lane];
      lane_o[lane].valid = lane_valid_o[lane];
    end
  end

  // A corrected instruction becomes the last of its block.
  always_comb begin
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      lane_end_o[lane] = lane_valid_o[lane] && (check[lane].covers_end || check[lane].correct);
    end
  end

  // ===========================================================================
  // Correction and fault
  // ===========================================================================

  always_comb begin
    corr_o         = '0;
    corr_next_o    = 1'b0;
    fault_o        = 1'b0;
    stop_ftq_idx_o = '0;
    for (int unsigned lane = 0; lane < DecodeLanes; lane++) begin
      if (lane_valid_o[lane] && faulted[lane]) begin
        fault_o        = 1'b1;
        stop_ftq_idx_o = cand[lane].pos.ftq_idx;
      end
      if (lane_valid_o[lane] && check[lane].correct) begin
        corr_o.valid   = 1'b1;
        corr_o.pos     = cand[lane].pos;
        corr_o.next_pc = predecode[lane].direct ? target[lane] : link[lane];
        if (check[lane].empty_ret) corr_o.next_pc = cand[lane].pc;
        corr_o.cfi     = falls[lane] ? CfiNone : predecode[lane].cfi;
        corr_o.len     = is_long[lane] ? CfiLen4 : CfiLen2;
        corr_o.ras_op  = (check[lane].empty_ret || falls[lane]) ? RasNone : predecode[lane].ras_op;
        corr_o.link    = link[lane];
        corr_next_o    = in_next[lane];
        stop_ftq_idx_o = cand[lane].pos.ftq_idx;
      end
    end
  end

endmodule
