// =============================================================================
// tb_gz_carry_probe.sv: aligner carry at kills of unrecorded blocks
// =============================================================================

`default_nettype none

// Follows the carry of gz_align from its ports, as the aligner's own walk
// does, and counts the partial kills that name a block with no window at the
// aligner. The case of interest is such a kill while the carry belongs to a
// younger block that the kill removes. The walk is a model, so a hit is
// printed with its cycle for a look at the run.
module tb_gz_carry_probe
  import gz_pkg::*;
#(
    localparam int unsigned Entries = GzCfg.FtqEntries
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         flush,
    input gz_kill_t     kill,
    input gz_ftq_idx_t  head,
    input logic         head_lap,
    input gz_window_t   window,
    input logic         window_ready,
    input gz_dec_corr_t dec_corr
);

  import gz_tb_pkg::*;

  // ===========================================================================
  // State
  // ===========================================================================

  bit          record_valid    [Entries];
  bit          record_lap      [Entries];
  bit          record_carry    [Entries];
  bit          carry;
  gz_ftq_idx_t carry_idx;
  bit          carry_lap;
  bit          dropping;

  function automatic int unsigned distance(input gz_ftq_idx_t idx);
    return (int'(idx) + Entries - int'(head)) % Entries;
  endfunction

  function automatic bit live(input gz_ftq_idx_t idx, input bit lap);
    return !gz_ftq_passed(idx, lap, head, head_lap);
  endfunction

  function automatic void clear_all();
    foreach (record_valid[i]) record_valid[i] = 0;
    carry    = 0;
    dropping = 0;
  endfunction

  // ===========================================================================
  // Walk of one window
  // ===========================================================================

  // The carry out is set when the last halfword of the window starts a
  // 32-bit instruction of the block.
  function automatic bit walk(input gz_window_t win, input bit carry_in);
    int unsigned half;
    int unsigned line_half;
    bit          wide;
    half = win.first_half;
    if (carry_in && half == 0) half = 1;
    while (half <= win.last_half) begin
      line_half = (win.pc[5] ? 16 : 0) + half;
      if (line_half > win.end_offset) return 0;
      wide = win.data[half*16+:2] == 2'b11;
      if (wide && half == 15) return 1;
      half += wide ? 2 : 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Kills and windows
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_all();
    end else if (flush || (kill.valid && kill.all)) begin
      clear_all();
    end else begin
      bit window_live;
      window_live = window.valid && window_ready && !dropping;

      // A record that the head has passed is dropped before its lap bit can
      // read as current again.
      foreach (record_valid[i]) begin
        if (record_valid[i] && !live(gz_ftq_idx_t'(i), record_lap[i])) record_valid[i] = 0;
      end

      // partial kill
      if (kill.valid) begin
        int unsigned killed;
        bit          named;
        bit          removes_record;
        bit          carry_removed;
        killed         = distance(kill.ftq_idx);
        named          = record_valid[kill.ftq_idx] && live(kill.ftq_idx, record_lap[kill.ftq_idx]);
        removes_record = 0;
        foreach (record_valid[i]) begin
          if (record_valid[i] && live(gz_ftq_idx_t'(i), record_lap[i]) && distance(gz_ftq_idx_t'(i)) >= killed)
            removes_record = 1;
        end
        carry_removed = carry && live(carry_idx, carry_lap) && distance(carry_idx) >= killed;
        if (!named) begin
          cover_hit("align_kill_unrecorded");
          if (removes_record) begin
            cover_hit("align_kill_unrecorded_over_record");
            $display("cycle %0d: carry probe: kill of unrecorded entry %0d (head %0d) removes a younger record, carry %0d of entry %0d",
                     cycle, kill.ftq_idx, head, carry, carry_idx);
          end
          if (carry_removed) begin
            cover_hit("align_kill_unrecorded_carry");
            $display("cycle %0d: carry probe: kill of unrecorded entry %0d removes the carry of entry %0d", cycle,
                     kill.ftq_idx, carry_idx);
          end
        end
        if (named) carry = record_carry[kill.ftq_idx];
        else if (removes_record) carry = 0;
        foreach (record_valid[i]) begin
          if (record_valid[i] && live(gz_ftq_idx_t'(i), record_lap[i]) && distance(gz_ftq_idx_t'(i)) >= killed)
            record_valid[i] = 0;
        end
        if (window_live && live(window.ftq_idx, window.lap) && distance(window.ftq_idx) >= killed) window_live = 0;
        dropping = 0;
      end

      // window taken
      if (window_live) begin
        if (window.fault != '0 || window.cross_extra) begin
          carry = 0;
        end else begin
          if (window.block_first && live(window.ftq_idx, window.lap)) begin
            record_valid[window.ftq_idx] = 1;
            record_lap[window.ftq_idx]   = window.lap;
            record_carry[window.ftq_idx] = carry;
          end
          carry     = walk(window, carry);
          carry_idx = window.ftq_idx;
          carry_lap = window.lap;
        end
      end

      // own correction, registered one edge earlier
      if (dec_corr.valid) begin
        carry    = 0;
        dropping = 1;
      end
    end
  end

endmodule

bind gz_align tb_gz_carry_probe u_carry_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush       (flush_i),
    .kill        (kill_i),
    .head        (ftq_head_i),
    .head_lap    (ftq_head_lap_i),
    .window      (window_i),
    .window_ready(window_ready_o),
    .dec_corr    (dec_corr_o)
);

`default_nettype wire
