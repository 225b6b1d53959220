// =============================================================================
// tb_gz_weak_probe.sv: decode correction pairs at gz_nextpc
// =============================================================================

`default_nettype none

// Counts an aligner correction that follows a micro-op cache correction by
// one cycle and names an older position, outside back-end flushes, and the
// kills of P2 overrides. Only the ports of gz_nextpc are read.
module tb_gz_weak_probe
  import gz_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input gz_dec_corr_t dec_corr,
    input gz_dec_corr_t uopc_corr,
    input gz_rewind_t   rewind,
    input gz_kill_t     kill,
    input gz_ftq_idx_t  ftq_head,
    input logic         flush
);

  import gz_tb_pkg::*;
  import gz_tb_weak_pkg::*;

  gz_dec_corr_t uopc_last;
  logic         flush_last;
  logic         rewind_last;
  bit           verbose;

  initial begin
    corr_probe_bound = 1;
    verbose = knob("verbose", 0) != 0;
  end

  function automatic int unsigned age(input gz_pos_t pos);
    int unsigned distance;
    distance = (int'(pos.ftq_idx) + GzCfg.FtqEntries - int'(ftq_head)) % GzCfg.FtqEntries;
    return distance * 32 + int'(pos.offset);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uopc_last   = '0;
      flush_last  = 1'b0;
      rewind_last = 1'b0;
    end else begin
      // A kill of one block that no rewind of the cycle before explains
      // comes from an override, since corrections set all.
      if (kill.valid && !kill.all && !rewind_last && !flush) cover_hit("p2_override_kill");
      if (dec_corr.valid) begin
        dec_corrections++;
        if (verbose)
          $display("cycle %0d: aligner correction at %0d/%0d to %h, kind %s", cycle, dec_corr.pos.ftq_idx,
                   dec_corr.pos.offset, dec_corr.next_pc, dec_corr.cfi.name());
      end
      if (uopc_corr.valid) begin
        uopc_corrections++;
        if (verbose)
          $display("cycle %0d: micro-op cache correction at %0d/%0d to %h, kind %s", cycle, uopc_corr.pos.ftq_idx,
                   uopc_corr.pos.offset, uopc_corr.next_pc, uopc_corr.cfi.name());
      end
      if (rewind.valid && verbose)
        $display("cycle %0d: rewind to the %s path", cycle, rewind.uopc_mode ? "micro-op cache" : "decode");
      if (rewind.valid && rewind.uopc_mode) rewinds_to_uopc++;
      if (rewind.valid && !rewind.uopc_mode) rewinds_to_decode++;
      if (dec_corr.valid && uopc_corr.valid) corr_same_cycle++;
      if (dec_corr.valid && uopc_last.valid && !flush && !flush_last) begin
        corr_pairs++;
        if (age(dec_corr.pos) < age(uopc_last.pos)) begin
          corr_pairs_older_second++;
          if (verbose)
            $display("cycle %0d: aligner correction at %0d/%0d to %h one cycle after a micro-op cache correction at %0d/%0d",
                     cycle, dec_corr.pos.ftq_idx, dec_corr.pos.offset, dec_corr.next_pc, uopc_last.pos.ftq_idx,
                     uopc_last.pos.offset);
        end
      end
      uopc_last   = uopc_corr;
      flush_last  = flush;
      rewind_last = rewind.valid;
    end
  end

endmodule

bind gz_nextpc tb_gz_weak_probe u_weak_probe (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .dec_corr (dec_corr_i),
    .uopc_corr(uopc_corr_i),
    .rewind   (rewind_i),
    .kill     (kill_o),
    .ftq_head (ftq_head_o),
    .flush    (flush_o)
);

`default_nettype wire
