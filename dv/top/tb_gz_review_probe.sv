// =============================================================================
// tb_gz_review_probe.sv: probes of the release-blocker review cases
// =============================================================================

`default_nettype none

// ==============================================================================
// Blocks, cuts and corrections at the ports of gz_nextpc
// ==============================================================================

module tb_gz_review_nextpc_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input gz_fetch_req_t fetch_req,
    input logic          fetch_ready,
    input gz_commit_t    commit,
    input gz_restart_t   restart,
    input gz_dec_corr_t  dec_corr,
    input gz_dec_corr_t  uopc_corr,
    input gz_rewind_t    rewind,
    input gz_cut_t       cut,
    input logic          p2_write,
    input logic          p2_underflow,
    input logic          backend_redirect
);

  import gz_tb_pkg::*;
  import gz_tb_review_pkg::*;

  bit cut_rewind_last;

  initial takes_bound = 1;

  function automatic gz_ftq_idx_t next_index(input gz_ftq_idx_t index);
    return gz_ftq_idx_t'((int'(index) + 1) % GzCfg.FtqEntries);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      takes.delete();
      commit_seen     = 0;
      cut_rewind_last = 0;
    end else begin
      if (!commit_seen || commit.ftq_idx != commit_last) commit_moved(commit.ftq_idx);

      // The new path of a redirect or correction starts in the next entry,
      // which fetch may take without a request of its own.
      if (restart.valid) block_taken(next_index(restart.pos.ftq_idx), restart.target);
      else if (dec_corr.valid) block_taken(next_index(dec_corr.pos.ftq_idx), dec_corr.next_pc);
      else if (uopc_corr.valid) block_taken(next_index(uopc_corr.pos.ftq_idx), uopc_corr.next_pc);
      if (fetch_req.valid && fetch_ready) begin
        logic [63:0] end_pc;
        logic [ 7:0] end_byte;
        block_taken(fetch_req.ftq_idx, fetch_req.start_pc);

        // a BTB slot that gives a 4-byte return over a compressed instruction
        end_pc   = {fetch_req.start_pc[63:LineOffW], fetch_req.end_offset, 1'b0};
        end_byte = mem_read8(end_pc);
        if (fetch_req.cfi == CfiRet && fetch_req.len == CfiLen4 && end_byte[1:0] != 2'b11) begin
          stale_slots++;
          cover_hit("ret_slot_len_stale");
        end
      end

      // Cut corners. P2 finding a return on an empty stack is counted as well
      // as the published cut, because a cut that meets a redirect may be
      // dropped before it is published.
      if (cut.valid) begin
        cuts_published++;
        cover_hit("cut_published");
        if (rewind.valid) published_rewinds++;
        if (dec_corr.valid || uopc_corr.valid) published_corrections++;
        if (restart.valid || backend_redirect) published_redirects++;
      end
      if ((cut.valid || (p2_write && p2_underflow)) && rewind.valid) begin
        cut_rewinds++;
        cover_hit("cut_with_rewind");
      end
      if (cut_rewind_last && rewind.valid) begin
        cut_rewind_pairs++;
        cover_hit("cut_rewind_then_rewind");
      end
      cut_rewind_last = (cut.valid || (p2_write && p2_underflow)) && rewind.valid;
      if ((cut.valid || (p2_write && p2_underflow)) && (dec_corr.valid || uopc_corr.valid)) begin
        cut_corrections++;
        cover_hit("cut_with_correction");
      end
      if ((cut.valid || (p2_write && p2_underflow)) && (restart.valid || backend_redirect)) begin
        cut_redirects++;
        cover_hit("cut_with_redirect");
      end
    end
  end

endmodule

bind gz_nextpc tb_gz_review_nextpc_probe u_review_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fetch_req   (fetch_req_o),
    .fetch_ready (fetch_req_ready_i),
    .commit      (commit_i),
    .restart     (restart_o),
    .dec_corr    (dec_corr_i),
    .uopc_corr   (uopc_corr_i),
    .rewind      (rewind_i),
    .cut         (cut_o),
    .p2_write    (u_ftq_if.pred_write),
    .p2_underflow(u_stage.p3_q.underflow),

    // a back-end redirect presented at the ports in this cycle
    .backend_redirect(trap_i.valid || mistaint_i.valid || (resolve_i[0].valid && resolve_i[0].mispredict) ||
                      (resolve_i[1].valid && resolve_i[1].mispredict))
);

// ==============================================================================
// Windows and corrections at the ports of gz_align
// ==============================================================================

module tb_gz_review_align_probe
  import gz_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         flush,
    input gz_ftq_idx_t  head,
    input logic         head_lap,
    input gz_window_t   window,
    input logic         window_ready,
    input gz_dec_corr_t dec_corr
);

  import gz_tb_review_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && !flush) begin
      if (window.valid && window_ready) window_taken(window.ftq_idx, window.lap, window.start_pc);
      if (dec_corr.valid) align_corrected(dec_corr.pos, head, head_lap);
    end
  end

endmodule

bind gz_align tb_gz_review_align_probe u_review_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush       (flush_i),
    .head        (ftq_head_i),
    .head_lap    (ftq_head_lap_i),
    .window      (window_i),
    .window_ready(window_ready_o),
    .dec_corr    (dec_corr_o)
);

// ==============================================================================
// Cache packets and the build port of gz_merge
// ==============================================================================

module tb_gz_review_merge_probe
  import gz_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush,
    input gz_dec_out_t build
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;
  import gz_tb_review_pkg::*;

  // Lanes of the flush cycle are dropped by the stage.
  always @(posedge clk_i) begin
    if (rst_ni && !flush) begin
      for (int lane = 0; lane < DecodeLanes; lane++) begin
        gz_pos_t pos;
        bit      marked;
        if (!build.valid[lane]) continue;
        pos = build.uop[lane].pos;
        marked = ret_marks.exists(pos.ftq_idx);
        built(build.uop[lane], marked, marked ? ret_marks[pos.ftq_idx] : '0);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !flush && gz_merge.dec_bundle_ready_o)
      for (int lane = 0; lane < DecodeLanes; lane++)
        if (gz_merge.dec_bundle_i.valid[lane]) decoded_taken(gz_merge.dec_bundle_i.uop[lane]);
  end

  always @(posedge clk_i) begin
    if (rst_ni && gz_merge.pkt_i.valid && gz_merge.pkt_ready_o)
      for (int lane = 0; lane < $bits(gz_merge.pkt_i.lane_valid); lane++)
        if (gz_merge.pkt_i.lane_valid[lane]) cache_delivered(gz_merge.pkt_i.uop[lane]);
  end

endmodule

bind gz_merge tb_gz_review_merge_probe u_review_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .flush (flush_i),
    .build (build_o)
);

// ==============================================================================
// L2 port of gz_ifu
// ==============================================================================

module tb_gz_review_port_probe
  import gz_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input gz_l2_req_t l2_req,
    input logic       l2_req_ready,
    input logic       flush,
    input logic       lap_hold
);

  import gz_tb_review_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (lap_hold) head_held();
      if (flush) redirected();
      if (l2_req.valid && l2_req_ready) line_requested(l2_req.line);
    end
  end

endmodule

bind gz_ifu tb_gz_review_port_probe u_review_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .l2_req      (l2_req_o),
    .l2_req_ready(l2_req_ready_i),
    .flush       (flush),
    .lap_hold    (u_nextpc.u_ftq_if.u_ftq.lap_hold)
);

`default_nettype wire
