// =============================================================================
// tb_gz_ret_past_probe.sv: micro-ops queued past an empty-stack return
// =============================================================================

`default_nettype none

// Watches the micro-ops that enter gz_uq. Once a return marked by
// tb_gz_ret_probe enters, every later micro-op up to the next back-end
// redirect was fetched past it and is counted, as is a micro-op of a marked
// block that lies after its return.
module tb_gz_ret_past_probe
  import gz_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush,
    input gz_bundle_t bundle,
    input logic       bundle_ready
);

  import gz_tb_pkg::*;
  import gz_tb_predict_pkg::*;

  bit verbose;

  initial begin
    ret_past_probe_bound = 1;
    verbose = knob("verbose", 0) != 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_past_open = 0;
    end else if (flush) begin
      ret_past_open = 0;
      ret_marks.delete();
    end else if (bundle_ready) begin
      for (int lane = 0; lane < BundleLanes; lane++) begin
        if (bundle.valid[lane]) begin
          gz_pos_t pos;
          pos = bundle.uop[lane].pos;
          if (ret_past_open || (ret_marks.exists(pos.ftq_idx) &&
                                pos.offset > ret_marks[pos.ftq_idx])) begin
            ret_past_count++;
            if (verbose)
              $display("cycle %0d: micro-op at %h (%0d/%0d) queued past a return on an empty stack",
                       cycle, bundle.uop[lane].pc, pos.ftq_idx, pos.offset);
          end else if (ret_marks.exists(pos.ftq_idx) && pos.offset == ret_marks[pos.ftq_idx]) begin
            ret_past_open = 1;
            ret_seen++;
          end
        end
      end
    end
  end

endmodule

bind gz_uq tb_gz_ret_past_probe u_ret_past_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush       (flush_i),
    .bundle      (dec_bundle_i),
    .bundle_ready(dec_bundle_ready_o)
);

`default_nettype wire
