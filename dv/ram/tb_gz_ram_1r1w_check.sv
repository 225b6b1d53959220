// =============================================================================
// tb_gz_ram_1r1w_check.sv: random traffic and checks for gz_ram_1r1w
// =============================================================================

module tb_gz_ram_1r1w_check #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 44,
    parameter  int unsigned Ops   = 4000,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned reads_o
);

  localparam int unsigned HotAddrs = 8;

  logic             re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;
  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;

  gz_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  // bits of each address written so far, and their values
  logic [Width-1:0] model        [int unsigned];
  logic [Width-1:0] known        [int unsigned];
  logic [Width-1:0] expected;
  logic [Width-1:0] expect_known;
  logic             expect_valid;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  function automatic logic [AddrW-1:0] random_addr();
    if ($urandom_range(1) == 0) return AddrW'($urandom_range(HotAddrs - 1));
    return AddrW'($urandom_range(Depth - 1));
  endfunction

  // Half the writes change every bit and the others the bits of a random mask.
  function automatic logic [Width-1:0] random_mask();
    if ($urandom_range(1) == 0) return '1;
    return random_word();
  endfunction

  // Inputs change and outputs are checked on the falling edge. A read takes
  // the model before a write in the same cycle, which often hits its address.
  initial begin
    done_o       = 1'b0;
    errors_o     = 0;
    reads_o      = 0;
    expect_valid = 1'b0;
    re           = 1'b0;
    we           = 1'b0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;
    wmask        = '0;
    expect_known = '0;

    repeat (Ops) begin
      @(negedge clk_i);
      if (expect_valid && (rdata & expect_known) !== (expected & expect_known)) begin
        errors_o++;
        $display("gz_ram_1r1w %0dx%0d: read %h, expected %h at %0t", Depth, Width, rdata, expected,
                 $time);
      end

      re    = $urandom_range(2) != 0;
      we    = $urandom_range(1) == 0;
      raddr = random_addr();
      waddr = ($urandom_range(3) == 0) ? raddr : random_addr();
      wdata = random_word();
      wmask = random_mask();

      if (re) begin
        expect_valid = model.exists(32'(raddr));
        if (expect_valid) begin
          expected     = model[32'(raddr)];
          expect_known = known[32'(raddr)];
        end
        reads_o += expect_valid;
      end
      if (we) begin
        if (!model.exists(32'(waddr))) begin
          model[32'(waddr)] = '0;
          known[32'(waddr)] = '0;
        end
        model[32'(waddr)] = (model[32'(waddr)] & ~wmask) | (wdata & wmask);
        known[32'(waddr)] = known[32'(waddr)] | wmask;
      end
    end

    @(negedge clk_i);
    re     = 1'b0;
    we     = 1'b0;
    done_o = 1'b1;
  end

endmodule
