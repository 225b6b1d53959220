// =============================================================================
// tb_gz_ram.sv: RAM wrapper testbench at flop and macro shapes
// =============================================================================

module tb_gz_ram;

  // ===========================================================================
  // Shapes
  // ===========================================================================


  localparam int unsigned Checks = 6;
  localparam int unsigned MinReads = 200;

  logic                     clk;
  logic        [Checks-1:0] done;
  int unsigned              errors[Checks];
  int unsigned              reads [Checks];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // flops
  tb_gz_ram_sp_check #(
      .Depth(64),
      .Width(44)
  ) u_sp_flops (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .reads_o (reads[0])
  );

  // one macro padded in depth
  tb_gz_ram_sp_check #(
      .Depth(32),
      .Width(256)
  ) u_sp_padded (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .reads_o (reads[1])
  );

  // two rows of two columns
  tb_gz_ram_sp_check #(
      .Depth(512),
      .Width(64)
  ) u_sp_tiled (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .reads_o (reads[2])
  );

  // flops
  tb_gz_ram_1r1w_check #(
      .Depth(64),
      .Width(44)
  ) u_1r1w_flops (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .reads_o (reads[3])
  );

  // four entries a word, two rows
  tb_gz_ram_1r1w_check #(
      .Depth(1024),
      .Width(12)
  ) u_1r1w_folded (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .reads_o (reads[4])
  );

  // two rows of two columns
  tb_gz_ram_1r1w_check #(
      .Depth(256),
      .Width(70)
  ) u_1r1w_tiled (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .reads_o (reads[5])
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // A checker that compared too few reads has not tested its shape.
  initial begin
    int unsigned total_errors;
    int unsigned thin;

    @(negedge clk);
    wait (&done);
    total_errors = 0;
    thin         = 0;
    for (int check = 0; check < Checks; check++) begin
      total_errors += errors[check];
      if (reads[check] < MinReads) thin++;
      $display("check %0d: %0d reads compared, %0d errors", check, reads[check], errors[check]);
    end

    if (total_errors == 0 && thin == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checkers with too few reads", total_errors, thin);
    $finish;
  end

endmodule
