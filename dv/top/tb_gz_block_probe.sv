// =============================================================================
// tb_gz_block_probe.sv: block end at a second not-taken conditional
// =============================================================================

`default_nettype none

// With +block_end=LINE:BRANCH and +block_next=NEXT, every block that fetch
// takes at LINE is checked: it must end at BRANCH, not taken, of kind
// CfiCond, with NEXT as its next PC. The addresses come from the program's
// symbols, so the expected end does not depend on the design.
module tb_gz_block_probe
  import gz_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input gz_fetch_req_t fetch_req,
    input logic          fetch_ready
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  logic [63:0] line_pc;
  logic [63:0] branch_pc;
  logic [63:0] next_pc;
  bit          verbose;

  initial begin
    block_probe_bound = 1;
    verbose = knob("verbose", 0) != 0;
    block_check = knob_range("block_end", line_pc, branch_pc) && knob_address("block_next", next_pc);
  end

  always @(posedge clk_i) begin
    if (rst_ni && block_check && fetch_req.valid && fetch_ready && fetch_req.start_pc == line_pc)
    begin
      block_checked++;
      if (fetch_req.end_offset == branch_pc[LineOffW-1:1] && !fetch_req.taken &&
          fetch_req.cfi == CfiCond && fetch_req.next_pc == next_pc) begin
        block_right++;
      end else if (verbose) begin
        $display("cycle %0d: block at %h ends at %0d, taken %b, kind %0d, next %h", cycle,
                 fetch_req.start_pc, fetch_req.end_offset, fetch_req.taken, fetch_req.cfi,
                 fetch_req.next_pc);
      end
    end
  end

endmodule

bind gz_nextpc tb_gz_block_probe u_block_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fetch_req  (fetch_req_o),
    .fetch_ready(fetch_req_ready_i)
);

`default_nettype wire
