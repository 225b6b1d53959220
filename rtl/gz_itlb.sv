// =============================================================================
// gz_itlb.sv: instruction TLB and walker port
// =============================================================================

module gz_itlb #(
    parameter  gz_pkg::gz_cfg_t Cfg        = gz_pkg::GzCfg,
    parameter  type             walk_req_t = gz_pkg::gz_walk_req_t,
    parameter  type             walk_rsp_t = gz_pkg::gz_walk_rsp_t,
    parameter  type             inval_t    = gz_pkg::gz_inval_t,
    localparam int unsigned     Entries    = Cfg.ItlbEntries,
    localparam int unsigned     PpnW       = gz_pkg::PpnW
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                 lookup_i,
    // verilator lint_off UNUSEDSIGNAL
    // the page offset and fence.i are not needed here
    input  logic                                 lookup_held_i,
    input  gz_pkg::gz_vaddr_t                    lookup_held_va_i,
    input  gz_pkg::gz_priv_e                     lookup_held_priv_i,
    input  gz_pkg::gz_vaddr_t                    lookup_req_va_i,
    input  gz_pkg::gz_priv_e                     lookup_req_priv_i,
    input  logic              [gz_pkg::XLen-1:0] satp_i,
    output logic                                 lookup_held_done_o,
    output logic                                 lookup_req_done_o,
    output gz_pkg::gz_fault_e                    lookup_fault_o,
    output logic              [        PpnW-1:0] lookup_ppn_o,
    output logic                                 lookup_next_ok_o,
    output logic              [        PpnW-1:0] lookup_next_ppn_o,
    output logic                                 walking_o,

    // block and waiting registers, for the held block's page matches
    input gz_pkg::gz_vaddr_t lookup_block_va_i,
    input gz_pkg::gz_vaddr_t lookup_cross_va_i,
    input gz_pkg::gz_vaddr_t lookup_next_va_i,
    input logic              lookup_cross_i,
    input logic              block_keep_i,
    input logic              block_from_next_i,
    input logic              next_keep_i,

    input logic   new_block_i,
    input logic   drop_i,
    input inval_t inval_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic   flush_all_i,

    output walk_req_t walk_req_o,
    input  logic      walk_req_ready_i,
    input  walk_rsp_t walk_rsp_i
);

  import gz_pkg::*;

  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned LevelBits = 9;
  localparam int unsigned PageOffW = 12;

  typedef logic [VpnW-1:0] vpn_t;
  typedef logic [PpnW-1:0] ppn_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    vpn_t       vpn;
    logic [1:0] level;
    gz_asid_t   asid;
    logic       global_page;
    logic       user;
    ppn_t       ppn;
  } entry_t;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkRequest,
    WalkWait
  } walk_state_e;

  // ===========================================================================
  // Page size helpers
  // ===========================================================================

  // low VPN bits that a page of this level leaves untranslated
  function automatic vpn_t low_mask(input logic [1:0] level);
    vpn_t mask;
    mask = '0;
    for (int unsigned l = 0; l < 4; l++) begin
      if (l < 32'(level)) mask[l*LevelBits+:LevelBits] = '1;
    end
    return mask;
  endfunction

  function automatic logic covers(input vpn_t page, input logic [1:0] level, input vpn_t vpn);
    return ((page ^ vpn) & ~low_mask(level)) == '0;
  endfunction

  // ===========================================================================
  // Lookup
  // ===========================================================================

  typedef struct packed {
    logic      done;
    gz_fault_e fault;
    ppn_t      ppn;
  } result_t;

  entry_t                      entry_q        [Entries];
  logic          [Entries-1:0] valid_q;

  // result of the last failed walk, kept only for the block that asked
  logic                        result_valid_q;
  vpn_t                        result_vpn_q;
  gz_priv_e                    result_priv_q;
  gz_fault_e                   result_fault_q;

  gz_satp_mode_e               satp_mode;
  gz_asid_t                    satp_asid;
  logic          [Entries-1:0] asid_ok;
  result_t                     held_result;
  result_t                     req_result;
  result_t                     lookup_result;
  vpn_t                        lookup_vpn;
  gz_priv_e                    lookup_priv;

  assign satp_mode = gz_satp_mode_e'(satp_i[63:60]);
  assign satp_asid = satp_i[59:44];

  // The held block is translated with the satp of the last cycle, which
  // keeps the satp input off the block register's select. A cycle whose
  // satp differs from it counts as a miss of the held block and starts no
  // walk, so the block waits one cycle after a satp write.
  logic          [       19:0] satp_q;
  gz_satp_mode_e               held_mode;
  logic          [Entries-1:0] held_asid_ok;
  logic                        satp_changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) satp_q <= '0;
    else satp_q <= satp_i[63:44];
  end

  assign held_mode    = gz_satp_mode_e'(satp_q[19:16]);
  assign satp_changed = satp_i[63:44] != satp_q;

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      held_asid_ok[i] = valid_q[i] && (entry_q[i].global_page || entry_q[i].asid == satp_q[15:0]);
    end
  end

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      asid_ok[i] = valid_q[i] && (entry_q[i].global_page || entry_q[i].asid == satp_asid);
    end
  end

  // page compares of the request
  logic [Entries-1:0] req_cover;
  logic [Entries-1:0] held_cover;

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      req_cover[i] = covers(entry_q[i].vpn, entry_q[i].level, lookup_req_va_i[47:12]);
    end
  end

  // The held block and the new request are translated side by side, and the
  // results are selected last, so the flush and kill inputs and the request
  // meet only that select.
  // verilator lint_off UNUSEDSIGNAL
  // the page offset is not translated
  function automatic result_t translate(
      input gz_vaddr_t va, input gz_priv_e priv, input logic [Entries-1:0] hits,
      input entry_t entries[Entries], input logic held_valid, input vpn_t held_vpn,
      input gz_priv_e held_priv, input gz_fault_e held_fault, input gz_satp_mode_e mode);
    result_t result;
    logic    bare;
    logic    canonical;
    logic    user;
    ppn_t    frame;
    ppn_t    frames    [Entries];
    logic    users     [Entries];
    vpn_t    vpn;
    vpn_t    offset;
    vpn = va[47:12];
    bare = (priv == PrivM) || (mode != SatpSv39 && mode != SatpSv48);
    canonical           = (mode == SatpSv39) ? ((&va[63:38]) || !(|va[63:38])) :
        ((&va[63:47]) || !(|va[63:47]));
    // Each entry's frame is merged with the page offset before the select,
    // and the frame is taken whatever the fault, which only F1 looks at.
    // The hit frames are ORed in a balanced tree, because synthesis built a
    // running OR as one long chain.
    for (int i = 0; i < int'(Entries); i++) begin
      offset = vpn & low_mask(entries[i].level);
      frames[i] = hits[i] ?
          (entries[i].ppn & ~ppn_t'(low_mask(entries[i].level))) | ppn_t'(offset) : '0;
      users[i] = hits[i] && entries[i].user;
    end
    for (int span = 1; span < int'(Entries); span = span * 2) begin
      for (int i = 0; i + span < int'(Entries); i = i + 2 * span) begin
        frames[i] = frames[i] | frames[i+span];
        users[i]  = users[i] | users[i+span];
      end
    end
    frame        = frames[0];
    user         = users[0];
    result.done  = 1'b1;
    result.fault = FaultNone;
    result.ppn   = bare ? va[PaddrW-1:PageOffW] : frame;
    if (bare) begin
      if (va[VaddrW-1:PaddrW] != '0) result.fault = FaultAccess;
    end else if (!canonical) begin
      result.fault = FaultPage;
    end else if (hits != '0) begin
      if (user != (priv == PrivU)) result.fault = FaultPage;
    end else if (held_valid && held_vpn == vpn && held_priv == priv) begin
      result.fault = held_fault;
    end else begin
      result.done = 1'b0;
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign held_result = translate(
      lookup_held_va_i,
      lookup_held_priv_i,
      held_asid_ok & held_cover,
      entry_q,
      result_valid_q,
      result_vpn_q,
      result_priv_q,
      result_fault_q,
      held_mode
  );
  assign req_result = translate(
      lookup_req_va_i,
      lookup_req_priv_i,
      asid_ok & req_cover,
      entry_q,
      result_valid_q,
      result_vpn_q,
      result_priv_q,
      result_fault_q,
      satp_mode
  );

  always_comb begin
    lookup_result = lookup_held_i ? held_result : req_result;
    if (lookup_held_i && satp_changed) lookup_result.done = 1'b0;
  end
  // ===========================================================================
  // Next page
  // ===========================================================================

  // The page after the looked-up one is matched through a second port, for
  // a block whose line is the last of its page. A miss there starts no walk
  // and only makes the micro-op cache miss. F0 only registers the page, and
  // F1 adds one to it and matches it with the satp that F0 used, so the
  // request port and the flush select reach no adder and no entry compare.
  localparam int unsigned PageW = VaddrW - PageOffW;

  typedef logic [PageW-1:0] page_t;

  // The increment is a prefix AND of log depth, because synthesis built a
  // plain adder here as a ripple chain.
  function automatic page_t page_after(input page_t page);
    page_t ones;
    ones = page;
    for (int span = 1; span < int'(PageW); span = span * 2) begin
      for (int i = int'(PageW) - 1; i >= span; i--) ones[i] = ones[i] & ones[i-span];
    end
    return page ^ {ones[PageW-2:0], 1'b1};
  endfunction

  page_t                   page_q;
  gz_priv_e                page_priv_q;
  gz_vaddr_t               next_va;
  logic      [Entries-1:0] next_cover;
  result_t                 next_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q      <= '0;
      page_priv_q <= PrivM;
    end else begin
      page_q      <= lookup_held_i ? lookup_held_va_i[VaddrW-1:PageOffW] :
          lookup_req_va_i[VaddrW-1:PageOffW];
      page_priv_q <= lookup_priv;
    end
  end

  assign next_va = {page_after(page_q), PageOffW'(0)};

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      next_cover[i] = covers(entry_q[i].vpn, entry_q[i].level, next_va[47:12]);
    end
  end

  assign next_result = translate(
      next_va,
      page_priv_q,
      held_asid_ok & next_cover,
      entry_q,
      1'b0,
      '0,
      page_priv_q,
      FaultNone,
      held_mode
  );

  assign lookup_next_ok_o = next_result.done && next_result.fault == FaultNone;
  assign lookup_next_ppn_o = next_result.ppn;
  assign lookup_held_done_o = held_result.done && !satp_changed;
  assign lookup_req_done_o = req_result.done;
  assign lookup_fault_o = lookup_result.fault;
  assign lookup_ppn_o = lookup_result.ppn;
  assign lookup_vpn = lookup_held_i ? lookup_held_va_i[47:12] : lookup_req_va_i[47:12];
  assign lookup_priv = lookup_held_i ? lookup_held_priv_i : lookup_req_priv_i;

  // ===========================================================================
  // Walk
  // ===========================================================================

  walk_state_e   state_q;
  logic          discard_q;
  logic          orphan_q;
  gz_priv_e      walk_priv_q;
  gz_satp_mode_e walk_mode_q;
  gz_asid_t      walk_asid_q;
  vpn_t          walk_vpn_q;
  logic          flush_now;
  logic          start_walk;
  logic          rsp_take;
  logic          rsp_keep;

  assign walking_o = state_q != WalkIdle;
  assign flush_now = inval_i.sfence_vma || flush_all_i;
  assign start_walk = lookup_i && !lookup_result.done && state_q == WalkIdle && !flush_now &&
      !(lookup_held_i && satp_changed);
  assign rsp_take = state_q == WalkWait && walk_rsp_i.valid;
  assign rsp_keep = rsp_take && !discard_q && !flush_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WalkIdle;
      walk_req_o  <= '0;
      discard_q   <= 1'b0;
      orphan_q    <= 1'b0;
      walk_priv_q <= PrivM;
      walk_mode_q <= SatpBare;
      walk_asid_q <= '0;
      walk_vpn_q  <= '0;
    end else begin
      unique case (state_q)
        // The walk fields follow the lookup in every idle cycle, so only the
        // state and the valid bit wait for the ITLB result.
        WalkIdle: begin
          walk_req_o.vpn      <= lookup_vpn;
          walk_req_o.mode     <= satp_mode;
          walk_req_o.asid     <= satp_asid;
          walk_req_o.root_ppn <= satp_i[PpnW-1:0];
          walk_priv_q         <= lookup_priv;
          walk_mode_q         <= satp_mode;
          walk_asid_q         <= satp_asid;
          walk_vpn_q          <= lookup_vpn;
          discard_q           <= 1'b0;
          orphan_q            <= 1'b0;
          if (start_walk) begin
            state_q          <= WalkRequest;
            walk_req_o.valid <= 1'b1;
          end
        end
        WalkRequest: begin
          if (walk_req_ready_i) begin
            state_q          <= WalkWait;
            walk_req_o.valid <= 1'b0;
          end
        end
        WalkWait: begin
          if (walk_rsp_i.valid) state_q <= WalkIdle;
        end
        default: state_q <= WalkIdle;
      endcase
      if (state_q != WalkIdle && flush_now) discard_q <= 1'b1;
      if (state_q != WalkIdle && drop_i) orphan_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Leaf checks
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // dirty and software bits do not matter to a fetch
  logic [63:0] pte;
  // verilator lint_on UNUSEDSIGNAL
  logic [ 1:0] leaf_level;
  ppn_t        leaf_ppn;
  logic        leaf_ok;

  assign pte        = walk_rsp_i.pte;
  assign leaf_level = walk_rsp_i.level;
  assign leaf_ppn   = pte[53:10];

  // bits 63:54 are reserved here (no Svnapot or Svpbmt)
  always_comb begin
    leaf_ok = pte[0] && pte[3] && pte[6] && !(pte[2] && !pte[1]) && pte[63:54] == '0;
    if (pte[4] != (walk_priv_q == PrivU)) leaf_ok = 1'b0;
    if (walk_mode_q == SatpSv39 && leaf_level == 2'd3) leaf_ok = 1'b0;
    if ((leaf_ppn & ppn_t'(low_mask(leaf_level))) != '0) leaf_ok = 1'b0;
  end

  // ===========================================================================
  // Fill and flush
  // ===========================================================================

  idx_t               victim;
  idx_t               round_robin_q;
  logic [Entries-1:0] flush_mask;
  logic [Entries-1:0] overlap;
  logic               fill;

  assign fill = rsp_keep && walk_rsp_i.fault == FaultNone && leaf_ok;

  // A fill removes every entry that a lookup could match together with the
  // new one, so the hit select never merges two entries. Stale entries can
  // overlap when the tables change without sfence.vma.
  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      overlap[i] = valid_q[i] && (pte[5] || entry_q[i].global_page ||
          entry_q[i].asid == walk_asid_q) &&
          ((entry_q[i].vpn ^ walk_vpn_q) & ~(low_mask(entry_q[i].level) | low_mask(leaf_level))) ==
          '0;
    end
  end

  always_comb begin
    victim = round_robin_q;
    for (int i = int'(Entries) - 1; i >= 0; i--) begin
      if (!valid_q[i]) victim = idx_t'(i);
    end
  end

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      flush_mask[i] = flush_all_i;
      if (inval_i.sfence_vma) begin
        flush_mask[i] = 1'b1;
        if (inval_i.addr_valid && !covers(
                entry_q[i].vpn, entry_q[i].level, inval_i.addr[47:12]
            )) begin
          flush_mask[i] = 1'b0;
        end
        if (inval_i.asid_valid && (entry_q[i].global_page || entry_q[i].asid != inval_i.asid)) begin
          flush_mask[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      round_robin_q <= '0;
    end else begin
      valid_q <= valid_q & ~flush_mask & ~(fill ? overlap : '0);
      if (fill) begin
        valid_q[victim] <= 1'b1;
        if (valid_q == '1) begin
          round_robin_q <= (round_robin_q == idx_t'(Entries - 1)) ? '0 : round_robin_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill) begin
      entry_q[victim] <= '{
          vpn: walk_vpn_q & ~low_mask(leaf_level),
          level: leaf_level,
          asid: walk_asid_q,
          global_page: pte[5],
          user: pte[4],
          ppn: leaf_ppn
      };
    end
  end

  // ===========================================================================
  // Page matches of the held block
  // ===========================================================================

  // The held block's entry compares come from registers, so its loop through
  // the ITLB starts from flops and costs no cycle on a hit. The block and
  // waiting registers each keep the compares of their block's start page,
  // taken from the request when they load it, and the page after the held
  // block's start is compared in every cycle for a block that crosses into
  // it. A fill writes the new entry's compare into each of them on its own
  // edge, so the block that asked for the walk finds the entry in the next
  // cycle as before. Flushed and removed entries are masked by their valid
  // bits at the lookup.
  logic [Entries-1:0] block_match_q;
  logic [Entries-1:0] next_match_q;
  logic [Entries-1:0] cross_match_q;
  logic [Entries-1:0] block_match;
  logic [Entries-1:0] next_match;
  logic [Entries-1:0] cross_match;
  logic [Entries-1:0] kept_match;
  logic [Entries-1:0] moved_match;
  logic [Entries-1:0] req_match;
  vpn_t               fill_vpn;

  assign fill_vpn = walk_vpn_q & ~low_mask(leaf_level);

  // The fill is written into each candidate before the selects, so the
  // kill, which reaches the block register's select, meets only the last
  // mux and no page compare.
  always_comb begin
    kept_match  = block_match_q;
    moved_match = next_match_q;
    req_match   = req_cover;
    for (int i = 0; i < int'(Entries); i++) begin
      cross_match[i] = covers(entry_q[i].vpn, entry_q[i].level, lookup_cross_va_i[47:12]);
    end

    if (fill) begin
      kept_match[victim]  = covers(fill_vpn, leaf_level, lookup_block_va_i[47:12]);
      moved_match[victim] = covers(fill_vpn, leaf_level, lookup_next_va_i[47:12]);
      req_match[victim]   = covers(fill_vpn, leaf_level, lookup_req_va_i[47:12]);
      cross_match[victim] = covers(fill_vpn, leaf_level, lookup_cross_va_i[47:12]);
    end

    if (block_keep_i) block_match = kept_match;
    else if (block_from_next_i) block_match = moved_match;
    else block_match = req_match;

    next_match = next_keep_i ? moved_match : req_match;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_match_q <= '0;
      next_match_q  <= '0;
      cross_match_q <= '0;
    end else begin
      block_match_q <= block_match;
      next_match_q  <= next_match;
      cross_match_q <= cross_match;
    end
  end

  assign held_cover = lookup_cross_i ? cross_match_q : block_match_q;

  // ===========================================================================
  // Fault result
  // ===========================================================================

  // The result's fields are loaded without the drop, which waits on the kill
  // compare. Only the valid bit needs it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else if (rsp_keep && !orphan_q && !drop_i && !fill) begin
      result_valid_q <= 1'b1;
    end else if (new_block_i || drop_i || flush_now) begin
      result_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_vpn_q   <= '0;
      result_priv_q  <= PrivM;
      result_fault_q <= FaultNone;
    end else if (rsp_keep && !orphan_q && !fill) begin
      result_vpn_q   <= walk_vpn_q;
      result_priv_q  <= walk_priv_q;
      result_fault_q <= (walk_rsp_i.fault == FaultAccess) ? FaultAccess : FaultPage;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Entries-1:0] match;

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      match[i] = asid_ok[i] && covers(entry_q[i].vpn, entry_q[i].level, lookup_vpn);
    end
  end

  a_walk_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_o.valid && !walk_req_ready_i |=> walk_req_o.valid && $stable(
      walk_req_o
  ))
  else $error("gz_itlb: walk request changed before it was accepted");

  a_walk_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_rsp_i.valid |-> state_q == WalkWait)
  else $error("gz_itlb: walk response with no walk pending");

  logic [Entries-1:0] held_compare;

  always_comb begin
    for (int i = 0; i < int'(Entries); i++) begin
      held_compare[i] = covers(entry_q[i].vpn, entry_q[i].level, lookup_held_va_i[47:12]);
    end
  end

  a_held_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_i && lookup_held_i |-> (held_cover & valid_q) == (held_compare & valid_q))
  else $error("gz_itlb: registered page match of the held block disagrees with the entries");

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> $onehot0(match))
  else $error("gz_itlb: address hits two entries");
`endif

endmodule
