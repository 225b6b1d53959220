// =============================================================================
// tb_gz_uopc_probe.sv: micro-op cache hit and write probe
// =============================================================================

module tb_gz_uopc_probe (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] uopc_hit_block,
    input logic [63:0] uopc_write_valid,
    input logic [63:0] uopc_write_addr
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  bit verbose;

  initial begin
    uopc_probe_bound = 1;
    verbose = knob("verbose", 0) != 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (uopc_hit_block != '0) begin
        uopc_hits++;
        uopc_last_hit = cycle;
      end
      if (uopc_write_valid != '0) begin
        uopc_writes++;
        uopc_written(uopc_write_addr);
        if (verbose) $display("cycle %0d: micro-op cache write at %h", cycle, uopc_write_addr);
      end
    end
  end

  // Blocks looked up, by the joint handshake of fetch and the cache on the
  // unit's own ports
  always @(posedge clk_i) begin
    if (rst_ni && gz_uopc.fetch_req_i.valid && gz_uopc.fetch_req_ready_i && gz_uopc.ready_o) uopc_lookups++;
  end

  // Hits on a line that holds a return before the block end, in a block that
  // starts on an empty stack, which the lookup corrects at that return
  always @(posedge clk_i) begin
    if (rst_ni && gz_uopc.f2_valid_q && !gz_uopc.f2_phase_q && gz_uopc.f2_q.req.ras_empty &&
        gz_uopc.f2_hit && gz_uopc.f2_q.ctl.fix &&
        gz_uopc_pkg::gz_uopc_cfi_of(gz_uopc.fix_pick.op, gz_uopc.fix_pick.rd.idx,
                                    gz_uopc.fix_pick.rs1.idx) == gz_pkg::CfiRet) begin
      cover_hit("uopc_empty_ret_line");
      if (gz_uopc.f2_q.req.uopc_mode) cover_hit("uopc_empty_ret_cache_mode");
    end
  end

  // Blocks that gz_merge takes from the packet queue, read through the
  // unit's own pkt_o handshake so that no probe wire is needed for them.
  always @(posedge clk_i) begin
    if (rst_ni && gz_uopc.pkt_o.valid && gz_uopc.pkt_ready_i)
      for (int lane = 0; lane < $bits(gz_uopc.pkt_o.lane_valid); lane++)
        if (gz_uopc.pkt_o.lane_valid[lane]) uopc_delivered(gz_uopc.pkt_o.uop[lane]);
  end

endmodule
