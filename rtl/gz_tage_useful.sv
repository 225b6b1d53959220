// =============================================================================
// gz_tage_useful.sv: usefulness counters of one tagged table
// =============================================================================

// The counters are flops outside the RAM wrapper because the usefulness reset
// clears one bit of every counter in a single cycle, which a macro cannot do.
// A write is registered with its address split into two one-hot halves and
// lands one cycle later, so no net of the write decode drives more than one
// row or column of counters.
module gz_tage_useful #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 2,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // read in the cycle of the address
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,

    // write and clear, both applied at the end of the next cycle
    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic [Width-1:0] clear_i
);

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned ColW = AddrW / 2;
  localparam int unsigned RowW = AddrW - ColW;
  localparam int unsigned Cols = 2 ** ColW;
  localparam int unsigned Rows = 2 ** RowW;

  if (Depth != Rows * Cols || ColW < 1) begin : g_bad_shape
    $error("gz_tage_useful: depth %0d is not a power of two", Depth);
  end

  // ===========================================================================
  // Write request register
  // ===========================================================================

  logic [ Rows-1:0] write_row_q;
  logic [ Cols-1:0] write_col_q;
  logic [Width-1:0] wdata_q;
  logic [Width-1:0] clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= '0;
      write_col_q <= '0;
      // every counter is cleared on the first edge out of reset
      clear_q     <= '1;
    end else begin
      write_row_q <= '0;
      write_col_q <= '0;
      if (we_i) begin
        write_row_q[waddr_i[AddrW-1:ColW]] <= 1'b1;
        write_col_q[waddr_i[ColW-1:0]]     <= 1'b1;
      end
      clear_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) wdata_q <= wdata_i;
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [Width-1:0] count_q[Rows][Cols];

  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar col = 0; col < Cols; col++) begin : g_col
      always_ff @(posedge clk_i) begin
        if (write_row_q[row] && write_col_q[col]) count_q[row][col] <= wdata_q & ~clear_q;
        else count_q[row][col] <= count_q[row][col] & ~clear_q;
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  // column select inside every row, then the row select
  logic [ Cols-1:0] read_col;
  logic [ Rows-1:0] read_row;
  logic [Width-1:0] row_data [Rows];

  always_comb begin
    read_col                        = '0;
    read_row                        = '0;
    read_col[raddr_i[ColW-1:0]]     = 1'b1;
    read_row[raddr_i[AddrW-1:ColW]] = 1'b1;
  end

  always_comb begin
    rdata_o = '0;
    for (int unsigned row = 0; row < Rows; row++) begin
      row_data[row] = '0;
      for (int unsigned col = 0; col < Cols; col++) begin
        row_data[row] |= count_q[row][col] & {Width{read_col[col]}};
      end
      rdata_o |= row_data[row] & {Width{read_row[row]}};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      write_row_q
  ) && $onehot0(
      write_col_q
  ))
  else $error("gz_tage_useful: write decode not one-hot");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, clear_i}))
  else $error("gz_tage_useful: control unknown");
`endif

endmodule
