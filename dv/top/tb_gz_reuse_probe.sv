// =============================================================================
// tb_gz_reuse_probe.sv: FTQ index reused behind a cached block
// =============================================================================

`default_nettype none

// Counts allocations of an FTQ index whose previous block was delivered by
// the micro-op cache and taken by fetch at most ReuseWindow cycles earlier.
// The decode path needs about that long for its copy of a block, so the copy
// is then likely still in flight when the index comes round.
module tb_gz_reuse_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          alloc,
    input gz_ftq_idx_t   alloc_idx,
    input gz_fetch_req_t fetch_req,
    input logic          fetch_ready
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  localparam int unsigned ReuseWindow = 12;

  bit verbose;

  initial begin
    reuse_probe_bound = 1;
    verbose = knob("verbose", 0) != 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reuse_taken_at.delete();
      reuse_uopc_at.delete();
    end else begin
      if (alloc && reuse_taken_at.exists(alloc_idx) && reuse_uopc_at.exists(alloc_idx) &&
          reuse_uopc_at[alloc_idx] >= reuse_taken_at[alloc_idx] &&
          cycle - reuse_taken_at[alloc_idx] <= ReuseWindow) begin
        reuse_in_flight++;
        if (verbose)
          $display("cycle %0d: FTQ index %0d allocated %0d cycles after fetch took its cached block", cycle,
                   alloc_idx, cycle - reuse_taken_at[alloc_idx]);
      end
      if (fetch_req.valid && fetch_ready) reuse_taken_at[fetch_req.ftq_idx] = cycle;
    end
  end

endmodule

bind gz_nextpc tb_gz_reuse_probe u_reuse_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .alloc      (alloc),
    .alloc_idx  (p0_block.ftq_idx),
    .fetch_req  (fetch_req_o),
    .fetch_ready(fetch_req_ready_i)
);

`default_nettype wire
