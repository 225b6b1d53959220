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

    // P0 lookup; bit 0 of a block start is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  gz_pkg::gz_vaddr_t  lookup_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gz_pkg::gz_priv_e   lookup_priv_i,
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

  localparam int unsigned SlotW = $clog2(Entries);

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
  key_t                key_q        [Entries];
  data_t               data_q       [Entries];
  logic  [  SlotW-1:0] victim_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  key_t                lookup_key;
  mask_t               lookup_match;

  always_comb begin
    lookup_key = '{pc: lookup_pc_i[VaddrW-1:1], priv: lookup_priv_i, domain: lookup_domain_i};
    for (int entry = 0; entry < Entries; entry++) begin
      lookup_match[entry] = valid_q[entry] && key_q[entry] == lookup_key;
    end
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
  // the round-robin victim.
  key_t              write_key;
  mask_t             write_match;
  logic              write_found;
  logic              free_found;
  logic  [SlotW-1:0] free_slot;
  logic  [SlotW-1:0] match_slot;
  logic  [SlotW-1:0] write_slot;

  always_comb begin
    write_key   = '{pc: write_pc_i[VaddrW-1:1], priv: write_priv_i, domain: write_domain_i};
    write_found = 1'b0;
    free_found  = 1'b0;
    free_slot   = '0;
    match_slot  = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      write_match[entry] = valid_q[entry] && key_q[entry] == write_key;
    end
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (write_match[entry]) begin
        write_found = 1'b1;
        match_slot  = SlotW'(entry);
      end
      if (!valid_q[entry]) begin
        free_found = 1'b1;
        free_slot  = SlotW'(entry);
      end
    end
    if (write_found) write_slot = match_slot;
    else if (free_found) write_slot = free_slot;
    else write_slot = victim_q;
  end

  // A flush in the cycle of a write wins, so no entry of the old domain stays.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (write_i) begin
      valid_q[write_slot] <= 1'b1;
      if (!write_found && !free_found) victim_q <= victim_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      key_q[write_slot]  <= write_key;
      data_q[write_slot] <= write_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match))
  else $error("gz_ubtb: more than one entry matches a lookup");

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({flush_i, write_i}))
  else $error("gz_ubtb: control input unknown");
`endif

endmodule
