// =============================================================================
// gz_btb_ind.sv: tagged indirect target predictor
// =============================================================================

module gz_btb_ind #(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             req_t       = gz_pkg::gz_pred_req_t,
    parameter type             ind_train_t = gz_pkg::gz_ind_train_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic flush_i,

    // P0 lookup, answered at P2
    input  req_t                                      req_i,
    input  logic              [gz_pkg::PathHistW-1:0] path_hist_i,
    output logic                                      hit_o,
    output gz_pkg::gz_vaddr_t                         target_o,
    output logic              [ gz_pkg::IndMetaW-1:0] meta_o,

    // commit-time training
    input  ind_train_t train_i,
    output logic       train_ready_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned Entries = Cfg.IndEntries;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned TagW = 10;
  localparam int unsigned ConfW = 2;
  localparam int unsigned TagSpan = VaddrW - IndexW - 1;

  if (Entries != 2 ** IndexW) begin : g_bad_shape
    $error("gz_btb_ind: %0d entries is not a power of two", Entries);
  end

  typedef logic [IndexW-1:0] index_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [ConfW-1:0] conf_t;

  typedef struct packed {
    tag_t              tag;
    gz_priv_e          priv;
    gz_domain_t        domain;
    logic [VaddrW-2:0] target;
  } entry_t;

  typedef struct packed {
    logic   indexed;
    logic   valid;
    logic   hit;
    logic   occupied;
    conf_t  conf;
    index_t index;
  } meta_t;

  localparam int unsigned EntryW = $bits(entry_t);

  if ($bits(meta_t) > IndMetaW) begin : g_bad_meta
    $error("gz_btb_ind: meta needs %0d bits", $bits(meta_t));
  end

  // ===========================================================================
  // Hashes
  // ===========================================================================

  function automatic index_t index_of(input index_t pc_bits, input logic [PathHistW-1:0] path);
    index_t index;
    index = pc_bits;
    for (int unsigned bit_idx = 0; bit_idx < PathHistW; bit_idx++) begin
      index[bit_idx%IndexW] ^= path[bit_idx];
    end
    return index;
  endfunction

  function automatic tag_t tag_of(input logic [TagSpan-1:0] upper);
    tag_t tag;
    tag = '0;
    for (int unsigned bit_idx = 0; bit_idx < TagSpan; bit_idx++) begin
      tag[bit_idx%TagW] ^= upper[bit_idx];
    end
    return tag;
  endfunction

  // ===========================================================================
  // Arrays
  // ===========================================================================

  index_t                 lookup_index;
  logic   [   EntryW-1:0] entry_rdata;
  conf_t                  conf_rdata;
  logic                   entry_we;
  logic                   conf_we;
  index_t                 write_index;
  entry_t                 write_entry;
  conf_t                  write_conf;
  logic   [  Entries-1:0] valid_q;

  // The counter and valid bit are read at P1 from the registered index,
  // which keeps the late path history off their 512-way read. Their writes
  // land one cycle late to match, so a lookup still sees every training
  // issued before its P0 cycle and none issued in it.
  logic                   conf_we_q;
  index_t                 conf_index_q;
  conf_t                  conf_wdata_q;
  logic                   set_valid_q;
  index_t                 set_index_q;

  logic                   p1_valid_q;
  index_t                 p1_pc_q;
  logic   [PathHistW-1:0] p1_path_q;
  index_t                 p1_index;

  // The address is held at zero between lookups. The gate also drives the
  // eight macro address pins, which the hash gate alone drove too weakly.
  assign lookup_index = index_of(req_i.pc[1+:IndexW], path_hist_i) & {IndexW{req_i.valid}};

  gz_ram_1r1w #(
      .Depth(Entries),
      .Width(EntryW)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   (req_i.valid),
      .raddr_i(lookup_index),
      .rdata_o(entry_rdata),
      .we_i   (entry_we),
      .waddr_i(write_index),
      .wdata_i(write_entry),
      .wmask_i('1)
  );

  gz_ram_1r1w #(
      .Depth(Entries),
      .Width(ConfW)
  ) u_conf (
      .clk_i  (clk_i),
      .re_i   (p1_valid_q),
      .raddr_i(p1_index),
      .rdata_o(conf_rdata),
      .we_i   (conf_we_q),
      .waddr_i(conf_index_q),
      .wdata_i(conf_wdata_q),
      .wmask_i('1)
  );

  // ===========================================================================
  // P1: compare
  // ===========================================================================

  tag_t       p1_tag_q;
  gz_priv_e   p1_priv_q;
  gz_domain_t p1_domain_q;
  entry_t     p1_entry;
  logic       p1_occupied;
  logic       p1_hit;

  // A flush in the P0 cycle has already cleared the valid bits that P1 reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) p1_valid_q <= 1'b0;
    else p1_valid_q <= req_i.valid;
  end

  always_ff @(posedge clk_i) begin
    if (req_i.valid) begin
      p1_pc_q     <= req_i.pc[1+:IndexW];
      p1_path_q   <= path_hist_i;
      p1_tag_q    <= tag_of(req_i.pc[VaddrW-1:IndexW+1]);
      p1_priv_q   <= req_i.priv;
      p1_domain_q <= req_i.domain;
    end
  end

  // The hash is formed again from its inputs, so that the one of P0 drives
  // only the macro addresses.
  assign p1_index = index_of(p1_pc_q, p1_path_q);
  assign p1_entry = entry_t'(entry_rdata);
  assign p1_occupied = p1_valid_q && valid_q[p1_index];
  assign p1_hit = p1_occupied && (p1_entry.tag == p1_tag_q) &&
      (p1_entry.priv == p1_priv_q) && (p1_entry.domain == p1_domain_q);

  // ===========================================================================
  // P2: answer
  // ===========================================================================

  logic               p2_hit_q;
  logic  [VaddrW-2:0] p2_target_q;
  meta_t              p2_meta_q;
  meta_t              p2_meta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_hit_q  <= 1'b0;
      p2_meta_q <= '0;
    end else begin
      p2_hit_q           <= p1_hit && !flush_i;
      p2_meta_q.indexed  <= p1_valid_q;
      p2_meta_q.valid    <= p1_valid_q && !flush_i;
      p2_meta_q.hit      <= p1_hit && !flush_i;
      p2_meta_q.occupied <= p1_occupied && !flush_i;
      p2_meta_q.conf     <= '0;
      p2_meta_q.index    <= p1_index;
    end
  end

  // A free entry answers confidence 0, because its counter may never have
  // been written and would put an unknown value into the meta.
  always_comb begin
    p2_meta      = p2_meta_q;
    p2_meta.conf = p2_meta_q.occupied ? conf_rdata : '0;
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) p2_target_q <= p1_entry.target;
  end

  assign hit_o    = p2_hit_q;
  assign target_o = p2_hit_q ? {p2_target_q, 1'b0} : '0;
  assign meta_o   = IndMetaW'(p2_meta);

  // ===========================================================================
  // Training
  // ===========================================================================

  // The write port is free every cycle, so training never waits. A lookup
  // that a flush cut short still names the entry it read, and training
  // writes that entry, because the path history of the training is the one
  // after the older blocks and would give another index. Only a transfer
  // without any lookup hashes its own index.
  meta_t train_meta;
  logic  train_allocate;
  logic  train_conf_only;

  assign train_ready_o = 1'b1;
  assign train_meta = meta_t'(train_i.meta[$bits(meta_t)-1:0]);
  assign write_index = train_meta.indexed ? train_meta.index : index_of(
      train_i.block_pc[1+:IndexW], train_i.path_hist
  );

  always_comb begin
    write_entry        = '0;
    write_entry.tag    = tag_of(train_i.block_pc[VaddrW-1:IndexW+1]);
    write_entry.priv   = train_i.priv;
    write_entry.domain = train_i.domain;
    write_entry.target = train_i.target[VaddrW-1:1];
  end

  // A hit gains confidence when right and loses it when wrong, and is
  // replaced once none is left. A miss that mispredicted takes a free or
  // unconfident entry, or ages the confident owner. Without a lookup record
  // the entry is taken.
  always_comb begin
    train_allocate  = 1'b0;
    train_conf_only = 1'b0;
    write_conf      = train_meta.conf;
    if (train_i.valid) begin
      if (!train_meta.valid) begin
        train_allocate = train_i.mispredict;
      end else if (train_meta.hit) begin
        if (!train_i.mispredict) begin
          train_conf_only = 1'b1;
          if (train_meta.conf != '1) write_conf = train_meta.conf + 1'b1;
        end else if (train_meta.conf != '0) begin
          train_conf_only = 1'b1;
          write_conf      = train_meta.conf - 1'b1;
        end else begin
          train_allocate = 1'b1;
        end
      end else if (train_i.mispredict) begin
        if (!train_meta.occupied || train_meta.conf == '0) begin
          train_allocate = 1'b1;
        end else begin
          train_conf_only = 1'b1;
          write_conf      = train_meta.conf - 1'b1;
        end
      end
    end
    if (train_allocate) write_conf = conf_t'(1);
  end

  assign entry_we = train_allocate;
  assign conf_we  = train_allocate || train_conf_only;

  // ===========================================================================
  // Valid bits
  // ===========================================================================

  // An allocation dropped by a flush of its own cycle never sets its bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_q <= 1'b0;
      conf_we_q   <= 1'b0;
    end else begin
      set_valid_q <= train_allocate && !flush_i;
      conf_we_q   <= conf_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_allocate) set_index_q <= write_index;
    if (conf_we) begin
      conf_index_q <= write_index;
      conf_wdata_q <= write_conf;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (set_valid_q) begin
      valid_q[set_index_q] <= 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hit_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p1_hit |-> (p1_entry.priv == p1_priv_q) && (p1_entry.domain == p1_domain_q))
  else $error("gz_btb_ind: hit with a foreign owner");

  a_one_write_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(train_allocate && train_conf_only))
  else $error("gz_btb_ind: allocation and confidence update together");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.valid, train_i.valid, flush_i, hit_o}
  ))
  else $error("gz_btb_ind: control unknown");

  a_meta_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_meta_q.valid |-> !$isunknown(meta_o))
  else $error("gz_btb_ind: meta of an answered lookup unknown");

  a_late_writes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {set_valid_q, conf_we_q, set_valid_q ? set_index_q : '0, conf_we_q ? conf_index_q : '0}
  ))
  else $error("gz_btb_ind: late counter or valid write unknown");

  a_set_valid_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !set_valid_q)
  else $error("gz_btb_ind: allocation of a flushed cycle sets its valid bit");
`endif

endmodule
