// =============================================================================
// gz_icache_tags.sv: I-cache tags, valid bits and replacement
// =============================================================================

module gz_icache_tags #(
    parameter  gz_pkg::gz_cfg_t Cfg   = gz_pkg::GzCfg,
    localparam int unsigned     Ways  = Cfg.IcacheWays,
    localparam int unsigned     Sets  = Cfg.IcacheSets,
    localparam int unsigned     SetW  = $clog2(Sets),
    localparam int unsigned     WayW  = $clog2(Ways),
    localparam int unsigned     LineW = gz_pkg::L2LineW,
    localparam int unsigned     TagW  = LineW - SetW
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      read_i,
    input  logic [Sets-1:0]           read_set_i,
    output logic [Ways-1:0][TagW-1:0] read_tag_o,
    output logic [Ways-1:0]           read_valid_o,
    output logic [Ways-1:0][TagW-1:0] read_next_tag_o,
    output logic [Ways-1:0]           read_next_valid_o,

    input logic            touch_i,
    input logic [SetW-1:0] touch_set_i,
    input logic [WayW-1:0] touch_way_i,

    input logic             snoop_i,
    input logic [LineW-1:0] snoop_line_i,
    input logic             inval_all_i,

    input  logic [LineW-1:0] probe_line_i,
    output logic             probe_hit_o,
    output logic [ WayW-1:0] probe_victim_o,
    input  logic [LineW-1:0] prefetch_line_i,
    output logic             prefetch_hit_o,

    // lines of a micro-op cache build entry, checked at its write
    input  logic [LineW-1:0] uopc_line_i,
    input  logic [LineW-1:0] uopc_next_line_i,
    output logic             uopc_hit_o,
    output logic [ WayW-1:0] uopc_way_o,
    output logic             uopc_next_hit_o,
    output logic [ WayW-1:0] uopc_next_way_o,

    input logic             evict_i,
    input logic [ SetW-1:0] evict_set_i,
    input logic [ WayW-1:0] evict_way_i,
    input logic             install_i,
    input logic             install_tag_i,
    input logic             install_touch_i,
    input logic [LineW-1:0] install_line_i,
    input logic [ WayW-1:0] install_way_i,

    output logic snoop_busy_o,

    output logic            inval_valid_o,
    output logic            inval_all_o,
    output logic [SetW-1:0] inval_set_o,
    output logic [WayW-1:0] inval_way_o
);

  localparam int unsigned PlruW = Ways - 1;

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [PlruW-1:0] plru_t;

  // ===========================================================================
  // Tree pseudo-LRU
  // ===========================================================================

  // Node n of the tree is bit n-1, children of n are 2n and 2n+1. A bit
  // points at the subtree that holds the next victim.
  function automatic plru_t plru_touch(input plru_t bits, input way_t way);
    plru_t       result;
    int unsigned node;
    result = bits;
    node   = 1;
    for (int level = int'(WayW) - 1; level >= 0; level--) begin
      result[node-1] = !way[level];
      node           = 2 * node + int'(way[level]);
    end
    return result;
  endfunction

  function automatic way_t plru_victim(input plru_t bits);
    way_t        way;
    int unsigned node;
    node = 1;
    for (int level = int'(WayW) - 1; level >= 0; level--) begin
      way[level] = bits[node-1];
      node       = 2 * node + int'(bits[node-1]);
    end
    return way;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  tag_t             tag_q              [Sets] [Ways];
  logic  [Ways-1:0] valid_q            [Sets];
  plru_t            plru_q             [Sets];

  // ===========================================================================
  // Snoop register
  // ===========================================================================

  // An accepted snoop is matched against the tags at once, and clears its
  // way and reports it one cycle later, which keeps the snoop port off the
  // invalidation report. The way is cleared only if it is still valid then.
  logic             snoop_valid_q;
  set_t             snoop_set_q;
  set_t             snoop_prev_set_q;
  logic  [Ways-1:0] snoop_match_q;
  logic  [Ways-1:0] snoop_accept_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q    <= 1'b0;
      snoop_set_q      <= '0;
      snoop_prev_set_q <= '0;
      snoop_match_q    <= '0;
    end else begin
      snoop_valid_q <= snoop_i;
      if (snoop_i) begin
        snoop_set_q      <= snoop_line_i[SetW-1:0];
        snoop_prev_set_q <= snoop_line_i[SetW-1:0] - 1'b1;
        snoop_match_q    <= snoop_accept_match;
      end
    end
  end

  assign snoop_busy_o = snoop_valid_q;

  // ===========================================================================
  // Lookup read
  // ===========================================================================

  // A read in the cycle that clears a snooped way already sees it cleared,
  // as if the snoop had been matched when it was accepted.
  logic [Ways-1:0] snoop_clear;
  logic [Ways-1:0] snoop_clear_next;

  // The next line, for an instruction that crosses it. The next set's state
  // is wired to the index of the set, so the read select carries no
  // increment. The last set reads set 0, which fetch compares against the
  // next page.
  logic [Ways-1:0] valid_next       [Sets];
  tag_t            tag_next         [Sets] [Ways];

  always_comb begin
    for (int s = 0; s < int'(Sets); s++) begin
      valid_next[s] = valid_q[(s+1)%int'(Sets)];
      for (int w = 0; w < int'(Ways); w++) begin
        tag_next[s][w] = tag_q[(s+1)%int'(Sets)][w];
      end
    end
  end

  // The set comes one-hot, so the select that the flush and kill inputs
  // reach is decoded already and each set is taken with an AND-OR.
  logic [Ways-1:0]           set_valid;
  logic [Ways-1:0]           set_next_valid;
  logic [Ways-1:0][TagW-1:0] set_tag;
  logic [Ways-1:0][TagW-1:0] set_next_tag;

  always_comb begin
    set_valid      = '0;
    set_next_valid = '0;
    set_tag        = '0;
    set_next_tag   = '0;
    for (int s = 0; s < int'(Sets); s++) begin
      if (read_set_i[s]) begin
        set_valid      = set_valid | valid_q[s];
        set_next_valid = set_next_valid | valid_next[s];
        for (int w = 0; w < int'(Ways); w++) begin
          set_tag[w]      = set_tag[w] | tag_q[s][w];
          set_next_tag[w] = set_next_tag[w] | tag_next[s][w];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o      <= '0;
      read_next_valid_o <= '0;
    end else if (read_i) begin
      read_valid_o      <= set_valid & ~snoop_clear;
      read_next_valid_o <= set_next_valid & ~snoop_clear_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_tag_o      <= set_tag;
      read_next_tag_o <= set_next_tag;
    end
  end

  // ===========================================================================
  // Line matches
  // ===========================================================================

  function automatic logic [Ways-1:0] line_match(input tag_t tag, input logic [Ways-1:0] valid,
                                                 input tag_t tags[Ways]);
    logic [Ways-1:0] match;
    for (int w = 0; w < int'(Ways); w++) begin
      match[w] = valid[w] && (tags[w] == tag);
    end
    return match;
  endfunction

  function automatic way_t onehot_way(input logic [Ways-1:0] onehot);
    way_t way;
    way = '0;
    for (int w = 0; w < int'(Ways); w++) begin
      if (onehot[w]) way = way | way_t'(w);
    end
    return way;
  endfunction

  set_t            snoop_set;
  logic [Ways-1:0] snoop_match;
  logic            snoop_hit;
  way_t            snoop_way;

  assign snoop_accept_match = line_match(
      snoop_line_i[LineW-1:SetW], valid_q[snoop_line_i[SetW-1:0]], tag_q[snoop_line_i[SetW-1:0]]
  );
  assign snoop_set = snoop_set_q;
  assign snoop_match = snoop_match_q & valid_q[snoop_set_q];
  assign snoop_hit = snoop_valid_q && (snoop_match != '0);
  assign snoop_way = onehot_way(snoop_match);
  assign snoop_clear = (snoop_valid_q && read_set_i[snoop_set]) ? snoop_match : '0;
  assign snoop_clear_next = (snoop_valid_q && read_set_i[snoop_prev_set_q]) ? snoop_match : '0;

  set_t            probe_set;
  logic [Ways-1:0] probe_valid;
  logic [Ways-1:0] probe_free;

  assign probe_set   = probe_line_i[SetW-1:0];
  assign probe_valid = valid_q[probe_set];
  assign probe_hit_o = line_match(probe_line_i[LineW-1:SetW], probe_valid, tag_q[probe_set]) != '0;

  // victim: lowest invalid way, else the tree's choice
  always_comb begin
    probe_free     = ~probe_valid;
    probe_victim_o = plru_victim(plru_q[probe_set]);
    for (int w = int'(Ways) - 1; w >= 0; w--) begin
      if (probe_free[w]) probe_victim_o = way_t'(w);
    end
  end

  set_t prefetch_set;

  assign prefetch_set = prefetch_line_i[SetW-1:0];
  assign prefetch_hit_o = line_match(
      prefetch_line_i[LineW-1:SetW], valid_q[prefetch_set], tag_q[prefetch_set]
  ) != '0;

  // micro-op cache build entry
  logic [Ways-1:0] uopc_match;
  logic [Ways-1:0] uopc_next_match;

  assign uopc_match = line_match(
      uopc_line_i[LineW-1:SetW], valid_q[uopc_line_i[SetW-1:0]], tag_q[uopc_line_i[SetW-1:0]]
  );
  assign uopc_next_match = line_match(
      uopc_next_line_i[LineW-1:SetW],
      valid_q[uopc_next_line_i[SetW-1:0]],
      tag_q[uopc_next_line_i[SetW-1:0]]
  );
  assign uopc_hit_o = uopc_match != '0;
  assign uopc_way_o = onehot_way(uopc_match);
  assign uopc_next_hit_o = uopc_next_match != '0;
  assign uopc_next_way_o = onehot_way(uopc_next_match);

  // ===========================================================================
  // Updates
  // ===========================================================================

  set_t install_set;
  logic evict_was_valid;

  assign install_set     = install_line_i[SetW-1:0];
  assign evict_was_valid = valid_q[evict_set_i][evict_way_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < int'(Sets); s++) begin
        valid_q[s] <= '0;
      end
    end else if (inval_all_i) begin
      for (int s = 0; s < int'(Sets); s++) begin
        valid_q[s] <= '0;
      end
    end else begin
      if (snoop_hit) valid_q[snoop_set][snoop_way] <= 1'b0;
      if (evict_i) valid_q[evict_set_i][evict_way_i] <= 1'b0;
      if (install_i) valid_q[install_set][install_way_i] <= 1'b1;
    end
  end

  // The tag is written in every cycle of the last install step, and the
  // pseudo-LRU bits by its write even when a snoop of the same cycle aborts
  // it, because the way stays invalid. Only the valid bit waits for the port
  // grant and the snoop compare.
  always_ff @(posedge clk_i) begin
    if (install_tag_i) begin
      tag_q[install_set][install_way_i] <= install_line_i[LineW-1:SetW];
    end
  end

  // an install in the same set takes precedence over a hit touch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < int'(Sets); s++) begin
        plru_q[s] <= '0;
      end
    end else begin
      if (touch_i && !(install_touch_i && install_set == touch_set_i)) begin
        plru_q[touch_set_i] <= plru_touch(plru_q[touch_set_i], touch_way_i);
      end
      if (install_touch_i) begin
        plru_q[install_set] <= plru_touch(plru_q[install_set], install_way_i);
      end
    end
  end

  // ===========================================================================
  // Invalidation report
  // ===========================================================================

  // The set and way are left as they are under a full invalidation, so the
  // fence input reaches only the valid and all bits.
  assign inval_valid_o = inval_all_i || snoop_hit || (evict_i && evict_was_valid);
  assign inval_all_o   = inval_all_i;
  assign inval_set_o   = snoop_hit ? snoop_set : evict_set_i;
  assign inval_way_o   = snoop_hit ? snoop_way : evict_way_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_snoop_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_i |-> $onehot0(snoop_accept_match))
  else $error("gz_icache_tags: snoop line valid in two ways");

  a_evict_not_with_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_i |-> !snoop_valid_q)
  else $error("gz_icache_tags: eviction would share the invalidation report");

  a_install_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_i |-> line_match(
      install_line_i[LineW-1:SetW], valid_q[install_set], tag_q[install_set]
  ) == '0)
  else $error("gz_icache_tags: installed line already valid in the set");

  a_one_read_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> $onehot(read_set_i))
  else $error("gz_icache_tags: read set not one-hot");

  a_install_with_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i |-> install_tag_i && install_touch_i)
  else $error("gz_icache_tags: valid bit set without its tag");

  a_install_into_invalid_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i |-> !valid_q[install_set][install_way_i])
  else $error("gz_icache_tags: install over a valid way");
`endif

endmodule
