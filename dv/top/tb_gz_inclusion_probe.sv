// =============================================================================
// tb_gz_inclusion_probe.sv: micro-op cache lines against I-cache tags
// =============================================================================

`default_nettype none

// Every valid micro-op cache line must have its source line, and its next
// line when it ends in a crossing instruction, valid in the I-cache in the
// recorded way and with the physical page the line was built from. Both tag
// arrays are flops written at the same edge, so the check runs in every
// cycle. Bound into gz_ifu.
module tb_gz_inclusion_probe
  import gz_pkg::*;
  import gz_uopc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned IcacheSets = GzCfg.IcacheSets;

  logic [PpnW-1:0] ppn_of     [Banks][Sets][Ways];
  logic [PpnW-1:0] next_ppn_of[Banks][Sets][Ways];
  bit              reported   [Banks][Sets][Ways];

  function automatic bit icache_holds(input int unsigned set, input int unsigned way,
                                      input logic [PpnW-1:0] ppn);
    return u_ifetch.u_tags.valid_q[set][way] && u_ifetch.u_tags.tag_q[set][way] == ppn;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      int unsigned checked;
      checked = 0;

      // lines valid in this cycle
      for (int bank = 0; bank < Banks; bank++) begin
        for (int set = 0; set < Sets; set++) begin
          for (int way = 0; way < Ways; way++) begin
            // a line is reported once until it is written again
            if (u_uopc.u_store.valid_q[bank][set][way] && !reported[bank][set][way]) begin
              int unsigned own_set;
              int unsigned next_set;
              int unsigned own_way;
              int unsigned next_way;
              own_set  = {u_uopc.u_store.va11_q[bank][set][way], 5'(set)};
              next_set = (own_set + 1) % IcacheSets;
              own_way  = u_uopc.u_store.way_q[bank][set][way];
              next_way = u_uopc.u_store.next_way_q[bank][set][way];
              checked++;
              if (!icache_holds(own_set, own_way, ppn_of[bank][set][way])) begin
                reported[bank][set][way] = 1;
                gz_tb_pkg::fail($sformatf(
                                "micro-op cache line %0d/%0d/%0d without its I-cache line (set %0d way %0d page %h)",
                                bank, set, way, own_set, own_way, ppn_of[bank][set][way]));
              end else if (u_uopc.u_store.crosses_q[bank][set][way] &&
                           !icache_holds(next_set, next_way, next_ppn_of[bank][set][way])) begin
                reported[bank][set][way] = 1;
                gz_tb_pkg::fail($sformatf(
                                "micro-op cache line %0d/%0d/%0d without its next I-cache line (set %0d way %0d page %h)",
                                bank, set, way, next_set, next_way, next_ppn_of[bank][set][way]));
              end
            end
          end
        end
      end
      if (checked != 0) gz_tb_pkg::cover_hit("uopc_inclusion_checked");

      // a line written in this cycle is valid from the next one
      if (u_uopc.uopc_write_valid) begin
        ppn_of[u_uopc.wr_bank_q][u_uopc.wr_set_q][u_uopc.wr_way_q]      = u_uopc.wr_line_q.ppn;
        next_ppn_of[u_uopc.wr_bank_q][u_uopc.wr_set_q][u_uopc.wr_way_q] = u_uopc.wr_line_q.next_ppn;
        reported[u_uopc.wr_bank_q][u_uopc.wr_set_q][u_uopc.wr_way_q]    = 0;
        if (u_uopc.wr_line_q.check_own || u_uopc.wr_line_q.check_next)
          gz_tb_pkg::cover_hit("uopc_write_tag_checked");
      end
    end
  end

endmodule

bind gz_ifu tb_gz_inclusion_probe u_inclusion_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

`default_nettype wire
