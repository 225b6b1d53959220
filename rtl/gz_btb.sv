// =============================================================================
// gz_btb.sv: main BTB and indirect predictor
// =============================================================================

// A training read takes every way of its bank, and a lookup of another set
// answers no hit for that bank. A lookup of the set being read shares the
// read, because a loop's closing branch is often trained in the cycle its own
// line is looked up again, and the clash would then repeat on every
// iteration. A training write takes only the way it writes. A lookup of the
// set being written takes that way's new entry from the write register, and a
// lookup of another set loses that way alone. A flush clears the valid flops
// on the next edge and also drops a training transfer that is still in
// flight, which leaves the same state as the write followed by the flush.
module gz_btb #(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             req_t       = gz_pkg::gz_pred_req_t,
    parameter type             rsp_t       = gz_pkg::gz_btb_rsp_t,
    parameter type             train_t     = gz_pkg::gz_btb_train_t,
    parameter type             ind_train_t = gz_pkg::gz_ind_train_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic flush_i,

    // P0 lookup, answered at P2
    input  req_t                         req_i,
    input  logic [gz_pkg::PathHistW-1:0] path_hist_i,
    output rsp_t                         rsp_o,

    // commit-time training
    input  train_t     train_i,
    output logic       train_ready_o,
    input  ind_train_t ind_train_i,
    output logic       ind_train_ready_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned Banks = Cfg.BtbBanks;
  localparam int unsigned Sets = Cfg.BtbSets;
  localparam int unsigned Ways = Cfg.BtbWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned RegionOffW = $clog2(WindowHalfs);
  localparam int unsigned SetLsb = LineOffW;
  localparam int unsigned TagLsb = SetLsb + SetW;
  localparam int unsigned TagW = 18;
  localparam int unsigned TagSpan = VaddrW - TagLsb;

  if (Banks != 2 || BtbHits != Banks * Ways || Sets != 2 ** SetW || Ways != 2 ** WayW)
  begin : g_bad_shape
    $error("gz_btb: %0d banks x %0d sets x %0d ways is not supported", Banks, Sets, Ways);
  end

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [TagW-1:0] tag_t;

  typedef struct packed {
    tag_t                  tag;
    logic [RegionOffW-1:0] offset;
    gz_cfi_e               kind;
    gz_cfi_len_e           len;
    gz_priv_e              priv;
    gz_domain_t            domain;
    logic [VaddrW-2:0]     target;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  // The tag folds every address bit above the set index, so two lines of a
  // bank share a tag only when their upper bits differ in a folded pattern.
  function automatic tag_t tag_of(input logic [TagSpan-1:0] upper);
    tag_t tag;
    tag = '0;
    for (int unsigned bit_idx = 0; bit_idx < TagSpan; bit_idx++) begin
      tag[bit_idx%TagW] ^= upper[bit_idx];
    end
    return tag;
  endfunction

  // ===========================================================================
  // Training pipeline state
  // ===========================================================================

  // A transfer is registered on acceptance, reads its set in T0, compares
  // in T1 and writes in T2.
  logic               accept;
  logic               t0_valid_q;
  logic               t0_bank_q;
  set_t               t0_set_q;
  logic               t0_remove_q;
  entry_t             t0_entry_q;

  logic               t1_valid_q;
  logic               t1_bank_q;
  set_t               t1_set_q;
  logic               t1_remove_q;
  entry_t             t1_entry_q;

  logic               t2_valid_q;
  logic               t2_bank_q;
  set_t               t2_set_q;
  way_t               t2_way_q;
  entry_t             t2_entry_q;

  way_t               victim_q;

  logic   [ Ways-1:0] t1_valid_ways;
  logic   [ Ways-1:0] t1_match;
  logic               t1_any_match;
  logic               t1_any_free;
  way_t               t1_match_way;
  way_t               t1_free_way;
  way_t               t1_way;
  entry_t             t1_stored     [ Ways];

  // ===========================================================================
  // Valid bits
  // ===========================================================================

  logic   [ Ways-1:0] valid_q       [Banks] [Sets];
  logic               valid_set;
  logic               valid_clear;
  logic               valid_bank;
  set_t               valid_set_idx;
  way_t               valid_way;

  // ===========================================================================
  // P0: port arbitration and SRAM address
  // ===========================================================================

  entry_t [Banks-1:0] bank_rdata    [ Ways];
  logic   [Banks-1:0] read_busy_q;

  assign train_ready_o = !t0_valid_q && !t1_valid_q;
  assign accept        = train_i.valid && train_ready_o;

  logic [Ways-1:0][Banks-1:0] write_busy;
  logic [Ways-1:0][Banks-1:0] lookup_read;
  logic [Ways-1:0][Banks-1:0] lookup_forward;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    // The selects are kept in one register per way so that no net of the
    // address mux drives more than one way's macros.
    for (genvar w = 0; w < Ways; w++) begin : g_way
      logic              read_sel_q;
      logic              write_sel_q;
      logic              idle_q;
      logic              way_req;
      set_t              way_addr;
      logic [EntryW-1:0] rdata;

      // lookup port of this way
      assign write_busy[w][b] = write_sel_q;
      assign lookup_forward[w][b] = req_i.valid && write_sel_q &&
          req_i.pc[SetLsb+:SetW] == t2_set_q;
      assign lookup_read[w][b] = req_i.valid && (read_busy_q[b] ?
          req_i.pc[SetLsb+:SetW] == t0_set_q : !write_sel_q || lookup_forward[w][b]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_sel_q  <= 1'b0;
          write_sel_q <= 1'b0;
          idle_q      <= 1'b1;
        end else begin
          read_sel_q <= accept && !flush_i && (train_i.pc[SetLsb-1] == b[0]);
          write_sel_q <= t1_valid_q && !t1_remove_q && !flush_i && (t1_bank_q == b[0]) &&
              (t1_way == w[WayW-1:0]);
          idle_q <= !(accept && !flush_i && (train_i.pc[SetLsb-1] == b[0])) &&
              !(t1_valid_q && !t1_remove_q && !flush_i && (t1_bank_q == b[0]) &&
                (t1_way == w[WayW-1:0]));
        end
      end

      assign way_req = (req_i.valid && idle_q) || read_sel_q || write_sel_q;
      assign way_addr = ({SetW{idle_q}} & req_i.pc[SetLsb+:SetW]) |
          ({SetW{read_sel_q}} & t0_set_q) | ({SetW{write_sel_q}} & t2_set_q);

      gz_ram_sp #(
          .Depth(Sets),
          .Width(EntryW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (way_req),
          .we_i   (write_sel_q),
          .addr_i (way_addr),
          .wdata_i(t2_entry_q),
          .rdata_o(rdata)
      );

      assign bank_rdata[w][b] = entry_t'(rdata);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        read_busy_q[bank] <= accept && !flush_i && (train_i.pc[SetLsb-1] == bank[0]);
      end
    end
  end

  // ===========================================================================
  // P1: tag compare
  // ===========================================================================

  logic                             p1_valid_q;
  logic       [Ways-1:0][Banks-1:0] p1_read_q;
  logic       [Ways-1:0][Banks-1:0] p1_forward_q;
  set_t                             p1_set_q;
  tag_t                             p1_tag_q;
  gz_priv_e                         p1_priv_q;
  gz_domain_t                       p1_domain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q   <= 1'b0;
      p1_read_q    <= '0;
      p1_forward_q <= '0;
    end else begin
      p1_valid_q   <= req_i.valid;
      p1_read_q    <= lookup_read;
      p1_forward_q <= lookup_forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i.valid) begin
      p1_set_q    <= req_i.pc[SetLsb+:SetW];
      p1_tag_q    <= tag_of(req_i.pc[VaddrW-1:TagLsb]);
      p1_priv_q   <= req_i.priv;
      p1_domain_q <= req_i.domain;
    end
  end

  logic         [BtbHits-1:0] p1_hit;
  logic         [BtbHits-1:0] p1_foreign;
  logic         [BtbHits-1:0] p1_lost;
  entry_t       [BtbHits-1:0] p1_entry;
  gz_btb_slot_t [BtbHits-1:0] p1_slot;

  for (genvar b = 0; b < Banks; b++) begin : g_compare_bank
    for (genvar w = 0; w < Ways; w++) begin : g_compare_way
      localparam int unsigned Slot = b * Ways + w;
      entry_t entry;
      logic   tag_match;
      logic   owner_match;

      // the entry written beside the lookup comes from the write register
      assign entry = p1_forward_q[w][b] ? t2_entry_q : bank_rdata[w][b];
      assign p1_entry[Slot] = entry;
      assign tag_match   = p1_valid_q && p1_read_q[w][b] && valid_q[b][p1_set_q][w] &&
          (entry.tag == p1_tag_q);
      assign p1_lost[Slot] = p1_valid_q && !p1_read_q[w][b];
      assign owner_match = (entry.priv == p1_priv_q) && (entry.domain == p1_domain_q);

      assign p1_hit[Slot] = tag_match && owner_match;
      assign p1_foreign[Slot] = tag_match && !owner_match;
      assign p1_slot[Slot].valid = p1_hit[Slot];
      assign p1_slot[Slot].offset = {b[0], entry.offset};
      assign p1_slot[Slot].kind = entry.kind;
      assign p1_slot[Slot].len = entry.len;
      assign p1_slot[Slot].target = {entry.target, 1'b0};
    end
  end

  // ===========================================================================
  // P2: response registers
  // ===========================================================================

  logic                       p2_valid_q;
  logic         [BtbHits-1:0] p2_lost_q;
  gz_btb_slot_t [BtbHits-1:0] p2_slot_q;
  logic         [BtbHits-1:0] way_hit;
  logic         [BtbHits-1:0] foreign_match;

  // A flush also empties the answer of the lookup in P1, so the first lookup
  // answered after the flush edge sees no entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q    <= 1'b0;
      p2_lost_q     <= '0;
      way_hit       <= '0;
      foreign_match <= '0;
    end else begin
      p2_valid_q    <= p1_valid_q;
      p2_lost_q     <= p1_lost;
      way_hit       <= flush_i ? '0 : p1_hit;
      foreign_match <= flush_i ? '0 : p1_foreign;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) p2_slot_q <= p1_slot;
  end

  // ===========================================================================
  // Indirect predictor
  // ===========================================================================

  logic                     ind_hit;
  gz_vaddr_t                ind_target;
  logic      [IndMetaW-1:0] ind_meta;

  gz_btb_ind #(
      .Cfg        (Cfg),
      .req_t      (req_t),
      .ind_train_t(ind_train_t)
  ) u_ind (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .req_i        (req_i),
      .path_hist_i  (path_hist_i),
      .hit_o        (ind_hit),
      .target_o     (ind_target),
      .meta_o       (ind_meta),
      .train_i      (ind_train_i),
      .train_ready_o(ind_train_ready_o)
  );

  // ===========================================================================
  // Response
  // ===========================================================================

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = p2_valid_q;
    for (int unsigned slot = 0; slot < BtbHits; slot++) begin
      if (way_hit[slot]) rsp_o.slot[slot] = p2_slot_q[slot];
    end
    rsp_o.ind_hit    = ind_hit;
    rsp_o.ind_target = ind_target;
    rsp_o.meta       = BtbMetaW'({p2_lost_q, way_hit});
    rsp_o.ind_meta   = ind_meta;
  end

  // ===========================================================================
  // Training: T1 compare and way choice
  // ===========================================================================

  entry_t train_entry;

  always_comb begin
    train_entry        = '0;
    train_entry.tag    = tag_of(train_i.pc[VaddrW-1:TagLsb]);
    train_entry.offset = train_i.pc[1+:RegionOffW];
    train_entry.kind   = train_i.kind;
    train_entry.len    = train_i.len;
    train_entry.priv   = train_i.priv;
    train_entry.domain = train_i.domain;
    train_entry.target = train_i.target[VaddrW-1:1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_valid_q <= 1'b0;
      t1_valid_q <= 1'b0;
    end else begin
      t0_valid_q <= accept && !flush_i;
      t1_valid_q <= t0_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      t0_bank_q   <= train_i.pc[SetLsb-1];
      t0_set_q    <= train_i.pc[SetLsb+:SetW];
      t0_remove_q <= train_i.remove;
      t0_entry_q  <= train_entry;
    end
    if (t0_valid_q) begin
      t1_bank_q   <= t0_bank_q;
      t1_set_q    <= t0_set_q;
      t1_remove_q <= t0_remove_q;
      t1_entry_q  <= t0_entry_q;
    end
  end

  // An entry is found by its tag and offset alone, so a branch trained under
  // another privilege or domain replaces the old owner instead of taking a
  // second way.
  assign t1_valid_ways = valid_q[t1_bank_q][t1_set_q];

  for (genvar w = 0; w < Ways; w++) begin : g_train_compare
    assign t1_stored[w] = t1_bank_q ? bank_rdata[w][1] : bank_rdata[w][0];
    assign t1_match[w] = t1_valid_ways[w] && (t1_stored[w].tag == t1_entry_q.tag) &&
        (t1_stored[w].offset == t1_entry_q.offset);
  end

  always_comb begin
    t1_match_way = '0;
    t1_free_way  = '0;
    for (int unsigned way = Ways; way > 0; way--) begin
      if (t1_match[way-1]) t1_match_way = way_t'(way - 1);
      if (!t1_valid_ways[way-1]) t1_free_way = way_t'(way - 1);
    end
  end

  assign t1_any_match = |t1_match;
  assign t1_any_free  = !(&t1_valid_ways);

  always_comb begin
    t1_way = victim_q;
    if (t1_any_free) t1_way = t1_free_way;
    if (t1_any_match) t1_way = t1_match_way;
  end

  // ===========================================================================
  // Training: T2 write
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      victim_q   <= '0;
    end else begin
      t2_valid_q <= t1_valid_q && !t1_remove_q && !flush_i;
      if (t1_valid_q && !t1_remove_q && !t1_any_match && !t1_any_free) victim_q <= victim_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_bank_q  <= t1_bank_q;
      t2_set_q   <= t1_set_q;
      t2_way_q   <= t1_way;
      t2_entry_q <= t1_entry_q;
    end
  end

  // ===========================================================================
  // Valid bit update
  // ===========================================================================

  assign valid_set     = t2_valid_q;
  assign valid_clear   = t1_valid_q && t1_remove_q && t1_any_match;
  assign valid_bank    = valid_set ? t2_bank_q : t1_bank_q;
  assign valid_set_idx = valid_set ? t2_set_q : t1_set_q;
  assign valid_way     = valid_set ? t2_way_q : t1_match_way;

  // No sweep is needed after reset or a flush because the valid bits are
  // flops that clear in one edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned set = 0; set < Sets; set++) valid_q[bank][set] <= '0;
      end
    end else if (flush_i) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned set = 0; set < Sets; set++) valid_q[bank][set] <= '0;
      end
    end else if (valid_set || valid_clear) begin
      valid_q[valid_bank][valid_set_idx][valid_way] <= valid_set;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_foreign_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (way_hit & foreign_match) == '0)
  else $error("gz_btb: an answered hit belongs to another privilege or domain");

  for (genvar slot = 0; slot < BtbHits; slot++) begin : g_owner_check
    a_hit_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        p1_hit[slot] |-> (p1_entry[slot].priv == p1_priv_q) &&
                         (p1_entry[slot].domain == p1_domain_q))
    else $error("gz_btb: slot %0d hits with a foreign owner", slot);
  end

  for (genvar w = 0; w < Ways; w++) begin : g_port_check
    a_one_port_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (read_busy_q & write_busy[w]) == '0)
    else $error("gz_btb: training read and write meet on way %0d", w);
  end

  a_one_way_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_busy))
  else $error("gz_btb: two ways written in one cycle");

  a_forward_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_forward != '0 |=> $stable(
      t2_entry_q
  ))
  else $error("gz_btb: written entry changed before the lookup that takes it");

  a_train_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_i.valid && !train_ready_o |=> flush_i || (train_i.valid && $stable(
      train_i
  )))
  else $error("gz_btb: training transfer changed while not accepted");

  a_one_training_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {t0_valid_q, t1_valid_q, t2_valid_q}
  ))
  else $error("gz_btb: two training transfers in flight");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.valid, train_i.valid, flush_i, rsp_o.valid, way_hit}
  ))
  else $error("gz_btb: control unknown");
`endif

endmodule
