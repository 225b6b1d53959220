// =============================================================================
// tb_gz_walker.sv: page walker model over the shared memory
// =============================================================================

module tb_gz_walker
  import gz_pkg::*;
  import gz_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  gz_walk_req_t req_i,
    output logic         req_ready_o,
    output gz_walk_rsp_t rsp_o
);

  bit              pending;
  gz_walk_req_t    request;
  longint unsigned ready_at;

  int unsigned     ready_percent;
  int unsigned     latency_min;
  int unsigned     latency_max;

  logic            ready_reg;
  gz_walk_rsp_t    rsp_reg;

  initial begin
    ready_percent = knob("walk_ready", 80);
    latency_min   = knob("walk_lat_min", 2);
    latency_max   = knob("walk_lat_max", 30);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending = 0;
      ready_reg = 0;
      rsp_reg = '0;
    end else begin
      rsp_reg = '0;
      if (req_i.valid && req_ready_o) begin
        if (pending) fail("walk request while a walk is outstanding");
        if (!(req_i.mode inside {SatpSv39, SatpSv48}))
          fail($sformatf("walk request in mode %0d", req_i.mode));
        pending = 1;
        request = req_i;
        ready_at = cycle + range(latency_min, latency_max);
        walk_vpn = req_i.vpn;
        cover_hit(req_i.mode == SatpSv48 ? "walk_sv48" : "walk_sv39");
      end else if (pending && cycle >= ready_at) begin
        gz_walk_result_t result;
        result = page_walk(request.vpn, request.mode, request.root_ppn);
        rsp_reg = '{valid: 1, fault: result.fault, level: result.level, pte: result.pte};
        pending = 0;
        case (result.fault)
          FaultPage:   cover_hit("walk_page_fault");
          FaultAccess: cover_hit("walk_access_fault");
          default:     cover_hit($sformatf("walk_level_%0d", result.level));
        endcase
      end
      ready_reg = chance(ready_percent);
    end
    walk_outstanding = pending;
    req_ready_o <= ready_reg;
    rsp_o <= rsp_reg;
  end

endmodule
