// =============================================================================
// tb_gz_rewrite_probe.sv: fetch of blocks on the rewritten line
// =============================================================================

`default_nettype none

module tb_gz_rewrite_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input gz_fetch_req_t fetch_req,
    input logic          fetch_ready
);

  import gz_tb_pkg::*;

  function automatic bit covers_site();
    if (!rewrite_valid || !rst_ni || !fetch_req.valid || !fetch_ready) return 0;
    if (fetch_req.start_pc[63:6] == rewrite_site[63:6]) return 1;
    return fetch_req.crosses && fetch_req.start_pc[63:6] + 1 == rewrite_site[63:6];
  endfunction

  // The L2 model decides at the falling edge whether to present a snoop for
  // the rising edge that takes this block.
  always @(negedge clk_i) begin
    rewrite_fetch_now = covers_site();
    rewrite_fetch_decode_now = covers_site() && !fetch_req.uopc_mode;
  end

  always @(posedge clk_i) begin
    if (covers_site()) begin
      rewrite_fetch_cycle = cycle;
      rewrite_fetch_decode = !fetch_req.uopc_mode;
    end
  end

endmodule

bind gz_nextpc tb_gz_rewrite_probe u_rewrite_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fetch_req  (fetch_req_o),
    .fetch_ready(fetch_req_ready_i)
);

`default_nettype wire
