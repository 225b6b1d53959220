// =============================================================================
// gz_ram_1r1w_macro.sv: one register file macro by shape
// =============================================================================

module gz_ram_1r1w_macro #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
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
  // Macro by shape
  // ===========================================================================

  if (Depth == 64 && Width == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (wmask_i)
    );
  end else if (Depth == 32 && Width == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (wmask_i)
    );
  end else begin : g_unsupported
    $error("gz_ram_1r1w_macro: no register file macro of %0d x %0d", Depth, Width);
  end

endmodule
