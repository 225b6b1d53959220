// =============================================================================
// ifetch_walk_model.sv: page walker model over the memory image
// =============================================================================

module ifetch_walk_model (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  gz_pkg::gz_walk_req_t walk_req_i,
    output logic                 walk_req_ready_o,
    output gz_pkg::gz_walk_rsp_t walk_rsp_o,
    output logic                 failed_o
);

  import gz_pkg::*;
  import ifetch_mem_pkg::*;

  bit     busy;
  walk_t  result;
  longint due;

  // The tables are read when the request is taken, so a table change made
  // while the walk is out is not seen by it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy             <= 0;
      walk_req_ready_o <= 1'b0;
      walk_rsp_o       <= '0;
      failed_o         <= 1'b0;
    end else begin
      walk_rsp_o.valid <= 1'b0;
      if (walk_req_i.valid && walk_req_ready_o) begin
        if (busy) begin
          $display("TEST FAILED: second walk while one is pending");
          failed_o <= 1'b1;
        end
        busy <= 1;
        result <= walk(walk_req_i.mode, walk_req_i.root_ppn, walk_req_i.vpn);
        due <= cycle + 1 + longint'(walk_lat_min) + longint'($urandom_range(
            walk_lat_max - walk_lat_min
        ));
      end else if (busy && due <= cycle) begin
        busy             <= 0;
        walk_rsp_o.valid <= 1'b1;
        walk_rsp_o.fault <= result.fault;
        walk_rsp_o.level <= 2'(result.level);
        walk_rsp_o.pte   <= result.pte;
      end
      walk_req_ready_o <= !busy && $urandom_range(
          99
      ) < walk_ready_pct && !(walk_req_i.valid && walk_req_ready_o);
    end
  end

endmodule
