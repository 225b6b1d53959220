// =============================================================================
// gz_ram_sp.sv: single-port RAM over flops or SRAM macros
// =============================================================================

// Read data appears the cycle after a read request and holds until the next
// request. After a write the output is undefined until the next read.
module gz_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopBits;

  // Deep arrays take the 2048-deep macro. Shallow ones take the narrowest
  // macro of their depth class that holds a word, or columns of a wide one.
  function automatic int unsigned macro_depth(input int unsigned depth);
    if (depth <= 64) return 64;
    if (depth <= 128) return 128;
    if (depth < 2048) return 256;
    return 2048;
  endfunction

  function automatic int unsigned macro_width(input int unsigned depth, input int unsigned width);
    case (macro_depth(
        depth
    ))
      64: begin
        if (width <= 21) return 21;
        if (width <= 25) return 25;
        if (width <= 28) return 28;
        return 256;
      end
      128:     return 64;
      256: begin
        if (width <= 32) return 32;
        if (width <= 34) return 34;
        if (width <= 128) return 32;
        return 256;
      end
      default: return 39;
    endcase
  endfunction

  localparam int unsigned MacroDepth = macro_depth(Depth);
  localparam int unsigned MacroWidth = macro_width(Depth, Width);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LineW = Cols * MacroWidth;
  localparam int unsigned MaxMacros = 64;

  if (Depth < 2 || Width < 1) begin : g_bad_shape
    $error("gz_ram_sp: unsupported shape %0d x %0d", Depth, Width);
  end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem     [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

    // ===========================================================================
    // Macro tiles
    // ===========================================================================

  end else begin : g_macros
    if (Rows * Cols > MaxMacros) begin : g_too_many
      $error("gz_ram_sp: %0d x %0d needs %0d macros", Depth, Width, Rows * Cols);
    end

    logic [MacroAddrW-1:0] macro_addr;
    logic [      RowW-1:0] row;
    logic [     LineW-1:0] wdata_line;
    logic [     LineW-1:0] rdata_line [Rows];

    // address split
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row        = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row_addr
      assign macro_addr = MacroAddrW'(addr_i);
      assign row        = '0;
    end

    assign wdata_line = LineW'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        gz_ram_sp_macro #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (row_ce),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_line[c*MacroWidth+:MacroWidth]),
            .rdata_o(rdata_line[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] row_q;

      // output row select, held with the macro output
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) row_q <= row;
      end

      assign rdata_o = rdata_line[row_q][Width-1:0];
    end else begin : g_one_row
      assign rdata_o = rdata_line[0][Width-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("gz_ram_sp: address %0d past depth %0d", addr_i, Depth);

  a_req_known :
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("gz_ram_sp: request unknown");
`endif

endmodule
