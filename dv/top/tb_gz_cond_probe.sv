// =============================================================================
// tb_gz_cond_probe.sv: corrections and conditional BTB writes at gz_nextpc
// =============================================================================

`default_nettype none

module tb_gz_cond_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input gz_dec_corr_t  dec_corr,
    input gz_dec_corr_t  uopc_corr,
    input gz_btb_train_t btb_train,
    input logic          btb_train_ready
);

  import gz_tb_pkg::*;
  import gz_tb_cond_pkg::*;

  logic [63:0] corr_low;
  logic [63:0] corr_high;
  bit          corr_check;
  bit          verbose;

  initial begin
    probe_bound = 1;
    verbose     = knob("verbose", 0) != 0;
    corr_check  = knob_range("cond_corr", corr_low, corr_high);
  end

  function automatic int unsigned len_bytes(input gz_cfi_len_e len);
    case (len)
      CfiLen2: return 2;
      CfiLen4: return 4;
      CfiLen6: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic void correction(input gz_dec_corr_t corr, input string source);
    if (!corr_check || !corr.valid || corr.next_pc < corr_low || corr.next_pc > corr_high) return;
    corrections_in_range++;
    cover_hit("cond_corr_in_range");
    if (verbose)
      $display("cycle %0d: %s correction at %0d/%0d to %h, kind %s, length %s", cycle, source, corr.pos.ftq_idx,
               corr.pos.offset, corr.next_pc, corr.cfi.name(), corr.len.name());
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      correction(dec_corr, "aligner");
      correction(uopc_corr, "micro-op cache");

      // conditional writes, and those that name the fall-through
      if (btb_train.valid && btb_train_ready && !btb_train.remove && btb_train.kind == CfiCond) begin
        btb_cond_writes++;
        if (btb_train.target == btb_train.pc + 64'(len_bytes(btb_train.len))) btb_cond_fall_through++;
        if (verbose)
          $display("cycle %0d: BTB write of the conditional at %h, length %s, target %h", cycle, btb_train.pc,
                   btb_train.len.name(), btb_train.target);
      end
    end
  end

endmodule

bind gz_nextpc tb_gz_cond_probe u_cond_probe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dec_corr       (dec_corr_i),
    .uopc_corr      (uopc_corr_i),
    .btb_train      (btb_train_o),
    .btb_train_ready(btb_train_ready_i)
);

`default_nettype wire
