// =============================================================================
// gz_ram_1r1w.sv: register file over flops or macros
// =============================================================================

// Read data appears the cycle after a read and holds until the next read. A
// read and a write of the same address in one cycle return the old data. A
// write changes only the bits set in its mask.
module gz_ram_1r1w #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 12,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopBits;

  // Narrow entries are packed several to a macro word and written through the
  // macro's bit mask, so a deep narrow table does not waste most of each word.
  function automatic int unsigned fold_of(input int unsigned width);
    if (width <= 8) return 8;
    if (width <= 16) return 4;
    if (width <= 32) return 2;
    return 1;
  endfunction

  localparam int unsigned Fold = fold_of(Width);
  localparam int unsigned FoldW = (Fold > 1) ? $clog2(Fold) : 1;
  localparam int unsigned Lines = (Depth + Fold - 1) / Fold;
  localparam int unsigned WordW = Fold * Width;

  // The 128-deep register file is not used. Its M4 power rails start 0.024 um
  // from its pin edge, and the router cannot reach those pins without
  // breaking the M4 spacing rules, so deep tables take 64-deep macros.
  function automatic int unsigned macro_depth(input int unsigned lines, input int unsigned word_w);
    if (lines <= 32 && word_w <= 46) return 32;
    return 64;
  endfunction

  localparam int unsigned MacroDepth = macro_depth(Lines, WordW);
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Lines + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WordW + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LineW = Cols * MacroWidth;
  localparam int unsigned LineAddrW = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned MaxMacros = 64;
  localparam int unsigned SharedMacros = 8;

  if (Depth < 2 || Width < 1) begin : g_bad_shape
    $error("gz_ram_1r1w: unsupported shape %0d x %0d", Depth, Width);
  end

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // Each bit is an array of its own with one write port, because a bit
  // written under its own enable in one array reads as a write port a bit.
  if (UseFlops) begin : g_flops
    logic [Width-1:0] rdata_q;

    for (genvar b = 0; b < Width; b++) begin : g_bit
      logic mem[Depth];

      always_ff @(posedge clk_i) begin
        if (re_i) rdata_q[b] <= mem[raddr_i];
      end

      always_ff @(posedge clk_i) begin
        if (we_i && wmask_i[b]) mem[waddr_i] <= wdata_i[b];
      end
    end

    assign rdata_o = rdata_q;

    // ===========================================================================
    // Macro tiles
    // ===========================================================================

  end else begin : g_macros
    if (Rows * Cols > MaxMacros) begin : g_too_many
      $error("gz_ram_1r1w: %0d x %0d needs %0d macros", Depth, Width, Rows * Cols);
    end

    logic [ LineAddrW-1:0]            rline;
    logic [ LineAddrW-1:0]            wline;
    logic [MacroAddrW-1:0]            raddr_macro;
    logic [MacroAddrW-1:0]            waddr_macro;
    logic [      RowW-1:0]            rrow;
    logic [      RowW-1:0]            wrow;
    logic [      Fold-1:0][Width-1:0] wdata_word;
    logic [      Fold-1:0][Width-1:0] wmask_word;
    logic [     LineW-1:0]            wdata_line;
    logic [     LineW-1:0]            wmask_line;
    logic [     LineW-1:0]            rdata_line  [Rows];
    logic [      Fold-1:0][Width-1:0] rdata_word;

    // entry slot within a macro word
    if (Fold > 1) begin : g_fold
      logic [FoldW-1:0] wslot;
      logic [FoldW-1:0] rslot_q;

      assign rline = raddr_i[AddrW-1:FoldW];
      assign wline = waddr_i[AddrW-1:FoldW];
      assign wslot = waddr_i[FoldW-1:0];

      always_comb begin
        wmask_word        = '0;
        wmask_word[wslot] = wmask_i;
      end

      always_ff @(posedge clk_i) begin
        if (re_i) rslot_q <= raddr_i[FoldW-1:0];
      end

      assign rdata_o = rdata_word[rslot_q];
    end else begin : g_no_fold
      assign rline      = raddr_i;
      assign wline      = waddr_i;
      assign wmask_word = wmask_i;
      assign rdata_o    = rdata_word[0];
    end

    assign wdata_word = {Fold{wdata_i}};
    assign wdata_line = LineW'(wdata_word);
    assign wmask_line = LineW'(wmask_word);

    // line address split
    if (LineAddrW > MacroAddrW) begin : g_row_addr
      assign raddr_macro = rline[MacroAddrW-1:0];
      assign waddr_macro = wline[MacroAddrW-1:0];
      assign rrow        = rline[LineAddrW-1:MacroAddrW];
      assign wrow        = wline[LineAddrW-1:MacroAddrW];
    end else begin : g_one_row_addr
      assign raddr_macro = MacroAddrW'(rline);
      assign waddr_macro = MacroAddrW'(wline);
      assign rrow        = '0;
      assign wrow        = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic                  row_re;
      logic                  row_we;
      logic [MacroAddrW-1:0] row_raddr;
      logic [MacroAddrW-1:0] row_waddr;
      logic [     LineW-1:0] row_wmask;

      assign row_re = re_i && (rrow == RowW'(r));
      assign row_we = we_i && (wrow == RowW'(r));

      // The addresses of a table of more than SharedMacros macros, and a
      // folded mask, reach only the row that is read or written, so each of
      // their nets drives the pins of one row. Shared by all rows, one gate
      // would drive the pins of every macro of the table.
      if (Rows > 1 && Rows * Cols > SharedMacros) begin : g_row_addr
        assign row_raddr = row_re ? raddr_macro : '0;
        assign row_waddr = row_we ? waddr_macro : '0;
      end else begin : g_line_addr
        assign row_raddr = raddr_macro;
        assign row_waddr = waddr_macro;
      end

      if (Fold > 1) begin : g_row_mask
        assign row_wmask = row_we ? wmask_line : '0;
      end else begin : g_line_mask
        assign row_wmask = wmask_line;
      end

      for (genvar c = 0; c < Cols; c++) begin : g_col
        gz_ram_1r1w_macro #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .re_i   (row_re),
            .raddr_i(row_raddr),
            .rdata_o(rdata_line[r][c*MacroWidth+:MacroWidth]),
            .we_i   (row_we),
            .waddr_i(row_waddr),
            .wdata_i(wdata_line[c*MacroWidth+:MacroWidth]),
            .wmask_i(row_wmask[c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] rrow_q;

      // output row select, held with the macro output
      always_ff @(posedge clk_i) begin
        if (re_i) rrow_q <= rrow;
      end

      assign rdata_word = WordW'(rdata_line[rrow_q]);
    end else begin : g_one_row
      assign rdata_word = WordW'(rdata_line[0]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("gz_ram_1r1w: read address %0d past depth %0d", raddr_i, Depth);

  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("gz_ram_1r1w: write address %0d past depth %0d", waddr_i, Depth);

  a_enables_known :
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}))
  else $error("gz_ram_1r1w: enable unknown");
`endif

endmodule
