// =============================================================================
// gz_ubtb.sv: fully associative micro-BTB of whole blocks
// =============================================================================

module gz_ubtb #(
    parameter  gz_pkg::gz_cfg_t Cfg     = gz_pkg::GzCfg,
    parameter  type             data_t  = logic,
    localparam int unsigned     Entries = Cfg.UbtbEntries
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic flush_i,

    // P0 lookup of the sequential PC, or when restart_i is set of the
    // back-end or correction target (restart_back_i) or the override target;
    // bit 0 of a block start is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  gz_pkg::gz_vaddr_t  lookup_pc_i,
    input  gz_pkg::gz_vaddr_t  restart_pc_i,
    input  gz_pkg::gz_vaddr_t  override_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gz_pkg::gz_priv_e   lookup_priv_i,
    input  gz_pkg::gz_priv_e   restart_priv_i,
    input  logic               restart_i,
    input  logic               restart_back_i,
    input  gz_pkg::gz_domain_t lookup_domain_i,
    output logic               hit_o,
    output data_t              data_o,

    // write from the training sequencer
    input logic               write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input gz_pkg::gz_vaddr_t  write_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input gz_pkg::gz_priv_e   write_priv_i,
    input gz_pkg::gz_domain_t write_domain_i,
    input data_t              write_data_i
);

  import gz_pkg::*;

  // bit 0 of a block start is always zero
  typedef struct packed {
    logic [VaddrW-1:1] pc;
    gz_priv_e          priv;
    gz_domain_t        domain;
  } key_t;

  typedef logic [Entries-1:0] mask_t;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic  [Entries-1:0] valid_q;
  key_t                key_q            [Entries];
  data_t               data_q           [Entries];
  mask_t               victim_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // The three keys are compared apart and the restart selects act on the
  // match bits, so no select lies between a target register and its compare.
  key_t                lookup_key;
  key_t                restart_key;
  key_t                override_key;
  mask_t               sequential_match;
  mask_t               restart_match;
  mask_t               override_match;
  mask_t               lookup_match;

  always_comb begin
    lookup_key   = '{pc: lookup_pc_i[VaddrW-1:1], priv: lookup_priv_i, domain: lookup_domain_i};
    restart_key  = '{pc: restart_pc_i[VaddrW-1:1], priv: restart_priv_i, domain: lookup_domain_i};
    override_key = '{pc: override_pc_i[VaddrW-1:1], priv: restart_priv_i, domain: lookup_domain_i};
    for (int entry = 0; entry < Entries; entry++) begin
      sequential_match[entry] = key_q[entry] == lookup_key;
      restart_match[entry]    = key_q[entry] == restart_key;
      override_match[entry]   = key_q[entry] == override_key;
    end
    lookup_match = valid_q & ((restart_match & {Entries{restart_i && restart_back_i}}) |
                              (override_match & {Entries{restart_i && !restart_back_i}}) |
                              (sequential_match & {Entries{!restart_i}}));
  end

  // A write never leaves two entries with one key, so the AND-OR select sees
  // one match at most.
  always_comb begin
    hit_o  = |lookup_match;
    data_o = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      data_o = data_o | (data_q[entry] & {$bits(data_t) {lookup_match[entry]}});
    end
  end

  // ===========================================================================
  // Write
  // ===========================================================================

  // The entry with the same key is rewritten, else the first free entry, else
  // the round-robin victim. The choice is kept one-hot from the compare to
  // the row enables, and the spare entry comes from flops alone, so only the
  // key compare lies on the write path.
  key_t  write_key;
  mask_t write_match;
  logic  write_found;
  logic  free_found;
  mask_t first_free;
  mask_t spare;
  mask_t write_row;

  always_comb begin
    write_key = '{pc: write_pc_i[VaddrW-1:1], priv: write_priv_i, domain: write_domain_i};
    for (int entry = 0; entry < Entries; entry++) begin
      write_match[entry] = valid_q[entry] && key_q[entry] == write_key;
    end
    write_found = |write_match;

    free_found  = !(&valid_q);
    first_free  = ~valid_q & (valid_q + 1'b1);
    spare       = free_found ? first_free : victim_q;
    write_row   = write_match | (spare & {Entries{!write_found}});
  end

  // A flush in the cycle of a write wins, so no entry of the old domain stays.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= mask_t'(1);
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (write_i) begin
      valid_q <= valid_q | write_row;
      if (!write_found && !free_found) victim_q <= {victim_q[Entries-2:0], victim_q[Entries-1]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (write_i && write_row[entry]) begin
        key_q[entry]  <= write_key;
        data_q[entry] <= write_data_i;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match))
  else $error("gz_ubtb: more than one entry matches a lookup");

  a_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> $onehot(write_row))
  else $error("gz_ubtb: a write does not name exactly one entry");

  a_victim_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(victim_q))
  else $error("gz_ubtb: round-robin victim is not one-hot");

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({flush_i, write_i}))
  else $error("gz_ubtb: control input unknown");
`endif

endmodule
