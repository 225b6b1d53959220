// =============================================================================
// gz_align_boundary.sv: instruction starts and checks of one window
// =============================================================================

module gz_align_boundary
  import gz_pkg::*;
  import gz_align_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter type             window_t = gz_pkg::gz_window_t
) (
    // verilator lint_off UNUSEDSIGNAL
    // the block position fields are read by the buffer, not here
    input  window_t                          window_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             carry_i,
    output logic           [WindowHalfs-1:0] starts_o,
    output gz_align_half_t [WindowHalfs-1:0] half_o,
    output logic                             carry_o,
    output logic                             keep_o
);

  // ===========================================================================
  // Halfword classes
  // ===========================================================================

  localparam int unsigned RegionBit = $clog2(Cfg.LineBytes) - 1;

  logic [WindowHalfs-1:0] in_range;
  logic [WindowHalfs-1:0] in_block;
  logic [WindowHalfs-1:0] long_half;

  always_comb begin
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      logic [HalfOffW-1:0] line_off;
      line_off        = {window_i.pc[RegionBit], 4'(half)};
      in_range[half]  = (4'(half) >= window_i.first_half) && (4'(half) <= window_i.last_half);
      in_block[half]  = (line_off <= window_i.end_offset) && !window_i.cross_extra;
      long_half[half] = window_i.data[16*half+:2] == 2'b11;
    end
  end

  // ===========================================================================
  // Boundary chain
  // ===========================================================================

  // A halfword is a start unless the one below it started a 32-bit
  // instruction. The tail into each halfword is found by a parallel prefix
  // over its two values for a tail in of zero and one, to avoid a serial
  // chain of 16 halfwords behind the input delay.
  logic [WindowHalfs-1:0] tail_if_clear;
  logic [WindowHalfs-1:0] tail_if_set;
  logic [WindowHalfs-1:0] tail;
  logic [WindowHalfs-1:0] chain_starts;
  logic [WindowHalfs-1:0] block_starts;

  always_comb begin
    for (int half = 0; half < WindowHalfs; half++) begin
      tail_if_clear[half] = in_range[half] && long_half[half];
      tail_if_set[half]   = 1'b0;
    end
    for (int stride = 1; stride < WindowHalfs; stride = 2 * stride) begin
      for (int half = WindowHalfs - 1; half >= stride; half--) begin
        logic low_clear;
        logic low_set;
        logic high_clear;
        logic high_set;
        low_clear           = tail_if_clear[half-stride];
        low_set             = tail_if_set[half-stride];
        high_clear          = tail_if_clear[half];
        high_set            = tail_if_set[half];
        tail_if_clear[half] = low_clear ? high_set : high_clear;
        tail_if_set[half]   = low_set ? high_set : high_clear;
      end
    end
  end

  always_comb begin
    tail[0] = carry_i;
    for (int half = 1; half < WindowHalfs; half++) begin
      tail[half] = carry_i ? tail_if_set[half-1] : tail_if_clear[half-1];
    end
  end

  assign chain_starts = in_range & ~tail;

  assign block_starts = chain_starts & in_block;

  // ===========================================================================
  // Fault and carry
  // ===========================================================================

  // The data of a faulting window is not used, so only its first start is
  // kept. That instruction carries the fault, and nothing younger is sent.
  always_comb begin
    if (window_i.fault != FaultNone) begin
      starts_o = block_starts & (~block_starts + 1'b1);
      carry_o  = 1'b0;
    end else begin
      starts_o = block_starts;
      carry_o  = block_starts[WindowHalfs-1] && long_half[WindowHalfs-1];
    end
  end

  assign keep_o = (|starts_o) || carry_i;

  // ===========================================================================
  // Halfword checks
  // ===========================================================================

  // The check at the last halfword holds for a compressed instruction only.
  // A1 redoes it for a 32-bit one once the next window is there.
  logic [WindowBits+15:0] padded;

  assign padded = {16'h0, window_i.data};

  always_comb begin
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      logic         [      15:0] half_low;
      logic         [      15:0] half_high;
      logic         [InstrW-1:0] instr;
      gz_vaddr_t                 pc;
      gz_half_off_t              line_off;
      half_low = padded[16*half+:16];
      half_high = padded[16*(half+1)+:16];
      instr = (half_low[1:0] == 2'b11) ? {half_high, half_low} : {16'h0, half_low};
      pc = {window_i.pc[VaddrW-1:5], 4'(half), 1'b0};
      line_off = {window_i.pc[RegionBit], 4'(half)};
      half_o[half] = gz_align_check(
        instr,
        pc,
        line_off,
        window_i.end_offset,
        window_i.taken,
        window_i.cfi,
        window_i.next_pc,
        window_i.ras_empty,
        window_i.len,
        window_i.fault != FaultNone
      );
    end
  end

endmodule
