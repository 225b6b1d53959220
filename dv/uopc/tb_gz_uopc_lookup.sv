// =============================================================================
// tb_gz_uopc_lookup.sv: direct jump target check of the line pick
// =============================================================================

module tb_gz_uopc_lookup;
  import gz_pkg::*;
  import gz_uopc_pkg::*;

  localparam int unsigned Blocks = 20000;

  logic                                clk;
  logic                                rst_n;
  gz_fetch_req_t                       req;
  logic          [Banks-1:0][Ways-1:0] valid;
  gz_uopc_tag_t  [Banks-1:0][Ways-1:0] tags;
  gz_uopc_data_t [Banks-1:0][Ways-1:0] data;
  gz_uopc_look_t                       look;
  gz_uopc_data_t                       a_data;
  gz_uopc_data_t                       b_data;
  gz_uopc_data_t                       c_data;

  assign clk   = 1'b0;
  assign rst_n = 1'b0;

  gz_uopc_lookup u_lookup (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lookup_valid_i(1'b0),
      .req_i         (req),
      .domain_i      ('0),
      .carry_i       (1'b0),
      .valid_i       (valid),
      .tag_i         (tags),
      .data_i        (data),
      .look_o        (look),
      .a_data_o      (a_data),
      .b_data_o      (b_data),
      .c_data_o      (c_data)
  );

  // ===========================================================================
  // Stimulus and check
  // ===========================================================================

  // Each block holds one line with a single jal at the predicted-taken end.
  // The prediction names the jal's target, a target with one bit flipped, or
  // a target 2 MiB away, and the start is often placed where the 21-bit
  // offset add carries into the upper address bits. The expected correction
  // comes from a 64-bit add of the PC and the offset.
  initial begin
    static int unsigned errors = 0;
    static int unsigned wrong = 0;
    for (int unsigned block = 0; block < Blocks; block++) begin
      logic     [63:0] start;
      logic     [63:0] pc;
      logic     [63:0] target;
      logic     [63:0] next_pc;
      logic     [20:0] offset;
      logic            bank;
      logic            expect_fix;
      gz_cuop_t        cuop;

      start = {$urandom, $urandom};
      case ($urandom_range(
          0, 3
      ))
        0:       start[20:6] = '1;
        1:       start[20:6] = '0;
        default: ;
      endcase
      start[0] = 1'b0;
      if (start[5:1] > 5'd29) start[5:1] = 5'd20;
      offset = 21'($urandom) & 21'h1ffffe;
      pc     = {start[63:1], 1'b0};
      target = pc + {{43{offset[20]}}, offset};
      case ($urandom_range(
          0, 3
      ))
        0, 1:    next_pc = target;
        2:       next_pc = target ^ (64'd1 << $urandom_range(1, 63));
        default: next_pc = ($urandom_range(0, 1) == 0) ? target + 64'h200000 : target - 64'h200000;
      endcase
      expect_fix = next_pc != target;
      if (expect_fix) wrong++;

      bank                     = start[5];
      valid                    = '0;
      tags                     = '0;
      data                     = '0;
      valid[bank][0]           = 1'b1;
      tags[bank][0].va_high    = start[63:TagLsb];
      tags[bank][0].first      = start[4:1];
      tags[bank][0].count      = CountW'(1);
      tags[bank][0].end_off    = EndW'(start[5:1]) + EndW'(2);
      tags[bank][0].ends_block = 1'b1;
      cuop                     = '0;
      cuop.offset              = start[5:1];
      cuop.instr               = 32'h0000006f;
      cuop.op                  = OpJal;
      cuop.imm                 = offset;
      data[bank][0][0]         = cuop;
      req                      = '0;
      req.valid                = 1'b1;
      req.start_pc             = start;
      req.end_offset           = start[5:1];
      req.taken                = 1'b1;
      req.cfi                  = CfiJump;
      req.next_pc              = next_pc;
      #1;

      if (!look.covered || !look.out[0] || !look.pred[0] || look.fix !== expect_fix ||
          look.fix_first[0] !== expect_fix) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR block %0d: start %h offset %h next %h target %h fix %b covered %b",
                   block, start, offset, next_pc, target, look.fix, look.covered);
        end
      end
    end
    $display("tb_gz_uopc_lookup: %0d blocks, %0d with a wrong target, %0d errors", Blocks, wrong,
             errors);
    if (errors == 0 && wrong != 0 && wrong != Blocks) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
