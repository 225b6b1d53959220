// =============================================================================
// tb_gz_ret_probe.sv: returns predicted on an empty return stack
// =============================================================================

`default_nettype none

// Marks the position of every return that gz_nextpc predicts on an empty
// stack, at P0 or in a P2 record, and counts the first blocks after a
// redirect that P2 overrides at one. An allocation clears the mark of its
// entry, and so does an override to a block without such a return.
module tb_gz_ret_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          alloc,
    input gz_ftq_idx_t   alloc_idx,
    input logic          alloc_underflow,
    input gz_half_off_t  alloc_offset,
    input logic          pred_write,
    input gz_ftq_idx_t   pred_idx,
    input logic          pred_underflow,
    input gz_half_off_t  pred_offset,
    input logic          first,
    input logic          override,
    input gz_fetch_req_t fetch_req,
    input logic          fetch_ready,
    input gz_kill_t      kill
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  bit verbose;

  initial begin
    ret_probe_bound = 1;
    verbose = knob("verbose", 0) != 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_marks.delete();
    end else begin
      // an override replaces the P0 block and its mark
      if (pred_write && pred_underflow) ret_marks[pred_idx] = pred_offset;
      else if (pred_write && override && ret_marks.exists(pred_idx)) ret_marks.delete(pred_idx);
      if (alloc) begin
        if (alloc_underflow) ret_marks[alloc_idx] = alloc_offset;
        else if (ret_marks.exists(alloc_idx)) ret_marks.delete(alloc_idx);
      end
      if (alloc && alloc_underflow) begin
        ret_marked_p0++;
        ret_p0_at[cycle] = 1;
      end
      if (pred_write && pred_underflow) ret_marked_p2++;
      if (override && first && pred_underflow) ret_first_overrides++;
      if (verbose && fetch_req.valid && fetch_ready)
        $display("cycle %0d: fetch takes %0d at %h, end %0d taken %b kind %0d next %h", cycle,
                 fetch_req.ftq_idx, fetch_req.start_pc, fetch_req.end_offset, fetch_req.taken,
                 fetch_req.cfi, fetch_req.next_pc);
      if (verbose && kill.valid)
        $display("cycle %0d: kill from %0d, all %b", cycle, kill.ftq_idx, kill.all);
      if (verbose && alloc && alloc_underflow)
        $display("cycle %0d: P0 predicts a return on an empty stack at %0d/%0d", cycle, alloc_idx,
                 alloc_offset);
      if (verbose && pred_write && pred_underflow)
        $display("cycle %0d: P2 finds a return on an empty stack at %0d/%0d%s", cycle, pred_idx,
                 pred_offset, override ? (first ? ", first block overridden" : ", overridden") : "");
      if (override && pred_underflow) ret_overrides++;
    end
  end

endmodule

bind gz_nextpc tb_gz_ret_probe u_ret_probe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc          (alloc),
    .alloc_idx      (p0_block.ftq_idx),
    .alloc_underflow(p0_meta.ras_underflow),
    .alloc_offset   (p0_block.end_offset),
    .pred_write     (u_ftq_if.pred_write),
    .pred_idx       (u_stage.p3_q.block.ftq_idx),
    .pred_underflow (u_stage.p3_q.underflow),
    .pred_offset    (u_stage.p3_q.block.end_offset),
    .first          (u_stage.p3_q.block.redirect),
    .override       (override || cut),
    .fetch_req      (fetch_req_o),
    .fetch_ready    (fetch_req_ready_i),
    .kill           (kill_o)
);

`default_nettype wire
