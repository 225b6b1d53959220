// =============================================================================
// gz_icache_data.sv: I-cache data macros, one half line a way
// =============================================================================

module gz_icache_data #(
    parameter  gz_pkg::gz_cfg_t Cfg   = gz_pkg::GzCfg,
    localparam int unsigned     Ways  = Cfg.IcacheWays,
    localparam int unsigned     Sets  = Cfg.IcacheSets,
    localparam int unsigned     SetW  = $clog2(Sets),
    localparam int unsigned     WayW  = $clog2(Ways),
    localparam int unsigned     DataW = gz_pkg::WindowBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            read_i,
    input logic [SetW-1:0] read_set_i,
    input logic            read_half_i,

    input logic             write_i,
    input logic [ SetW-1:0] write_set_i,
    input logic             write_half_i,
    input logic [ WayW-1:0] write_way_i,
    input logic [DataW-1:0] write_data_i,

    output logic [Ways-1:0][DataW-1:0] read_data_o
);

  localparam int unsigned Halves = 2;

  logic read_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
    end else if (read_i) begin
      read_half_q <= read_half_i;
    end
  end

  // ===========================================================================
  // Macros
  // ===========================================================================

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [Halves-1:0][DataW-1:0] half_data;

    for (genvar h = 0; h < Halves; h++) begin : g_half
      logic write_here;
      logic read_here;

      assign write_here = write_i && (write_way_i == WayW'(w)) && (write_half_i == 1'(h));
      assign read_here  = read_i && (read_half_i == 1'(h));

      gz_ram_sp #(
          .Depth(Sets),
          .Width(DataW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (write_here || read_here),
          .we_i   (write_here),
          .addr_i (write_here ? write_set_i : read_set_i),
          .wdata_i(write_data_i),
          .rdata_o(half_data[h])
      );
    end

    assign read_data_o[w] = half_data[read_half_q];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && write_i))
  else $error("gz_icache_data: read and write in one cycle");
`endif

endmodule
