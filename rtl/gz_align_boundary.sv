// =============================================================================
// gz_align_boundary.sv: instruction starts of one window
// =============================================================================

module gz_align_boundary
  import gz_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter type             window_t = gz_pkg::gz_window_t
) (
    // verilator lint_off UNUSEDSIGNAL
    // only the data, the halfword range and the block end are read here
    input  window_t                   window_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      carry_i,
    output logic    [WindowHalfs-1:0] starts_o,
    output logic                      carry_o,
    output logic                      keep_o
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

  logic [WindowHalfs-1:0] chain_starts;
  logic [WindowHalfs-1:0] block_starts;

  always_comb begin
    logic tail;
    tail = carry_i;
    for (int unsigned half = 0; half < WindowHalfs; half++) begin
      chain_starts[half] = in_range[half] && !tail;
      tail               = chain_starts[half] && long_half[half];
    end
  end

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

endmodule
