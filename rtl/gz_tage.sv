// =============================================================================
// gz_tage.sv: TAGE conditional predictor and speculative histories
// =============================================================================

// Training rewrites a tagged entry from the counters saved in the meta of its
// prediction, so the write port never needs a second read. A training that
// moves no counter and allocates nothing writes no table. The base writes
// only the counters it moves.
module gz_tage #(
    parameter gz_pkg::gz_cfg_t Cfg           = gz_pkg::GzCfg,
    parameter type             req_t         = gz_pkg::gz_pred_req_t,
    parameter type             rsp_t         = gz_pkg::gz_tage_rsp_t,
    parameter type             btb_rsp_t     = gz_pkg::gz_btb_rsp_t,
    parameter type             hist_t        = gz_pkg::gz_hist_t,
    parameter type             hist_update_t = gz_pkg::gz_hist_update_t,
    parameter type             train_t       = gz_pkg::gz_tage_train_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // P0 lookup, answered at P2
    // verilator lint_off UNUSEDSIGNAL
    // the tables are shared by every privilege and domain
    input  req_t     req_i,
    // verilator lint_on UNUSEDSIGNAL
    // BTB answer to the same lookup, for the base counters of its conditionals
    input  btb_rsp_t btb_rsp_i,
    output rsp_t     rsp_o,

    // histories
    input  hist_update_t                         hist_update_i,
    output logic         [gz_pkg::PathHistW-1:0] path_hist_o,

    // commit-time training
    input  train_t train_i,
    output logic   train_ready_o,

    // kept for the interface, and high out of reset because unswept rows
    // answer as cleared ones
    output logic ready_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned Tables = Cfg.TageTables;
  localparam int unsigned Slots = CondSlots;
  localparam int unsigned TableEntries = 1024;
  localparam int unsigned IndexW = $clog2(TableEntries);
  localparam int unsigned TagW = 9;
  localparam int unsigned CtrW = 3;
  localparam int unsigned UsefulW = 2;
  localparam int unsigned BaseLines = 256;
  localparam int unsigned BaseLineW = $clog2(BaseLines);
  localparam int unsigned BaseCtrW = 2;
  localparam int unsigned TableIdW = $clog2(Tables + 1);
  localparam int unsigned TickW = 8;
  localparam int unsigned SweepPatience = 32;
  localparam int unsigned SweepPauseMax = SweepPatience + 2;
  localparam int unsigned SweepWaitW = $clog2(SweepPauseMax + 1);

  if (Tables != 4 || Cfg.TageMaxHist != GlobalHistW || Slots != 2) begin : g_bad_shape
    $error("gz_tage: %0d tables and %0d history bits are not supported", Tables, Cfg.TageMaxHist);
  end

  typedef logic [IndexW-1:0] index_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [CtrW-1:0] ctr_t;
  typedef logic [UsefulW-1:0] useful_t;
  typedef logic [BaseLineW-1:0] base_line_t;
  typedef logic [BaseCtrW-1:0] base_ctr_t;
  typedef logic [TableIdW-1:0] table_id_t;

  typedef struct packed {
    logic                 valid;
    tag_t                 tag;
    ctr_t [CondSlots-1:0] ctr;
  } entry_t;

  // Provider and alt 0 name the base, 1 to 4 the tagged tables. A slot whose
  // rank held no conditional records a weak not-taken counter at offset 0.
  typedef struct packed {
    logic                         valid;
    table_id_t                    provider;
    table_id_t                    alt;
    ctr_t [CondSlots-1:0]         provider_ctr;
    ctr_t [CondSlots-1:0]         alt_ctr;
    base_ctr_t [CondSlots-1:0]    base_ctr;
    useful_t [Tables-1:0]         useful;
    tag_t [Tables-1:0]            tag;
    index_t [Tables-1:0]          index;
    logic [CondSlots-1:0]         base_seen;
    gz_half_off_t [CondSlots-1:0] base_offset;
    base_line_t                   base_line;
  } meta_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam ctr_t CtrWeakTaken = ctr_t'(4);
  localparam ctr_t CtrWeakNotTaken = ctr_t'(3);
  localparam base_ctr_t BaseWeakNotTaken = base_ctr_t'(1);

  if ($bits(meta_t) > TageMetaW) begin : g_bad_meta
    $error("gz_tage: meta needs %0d bits", $bits(meta_t));
  end

  // ===========================================================================
  // Counter steps
  // ===========================================================================

  function automatic ctr_t ctr_update(input ctr_t ctr, input logic taken);
    if (taken && ctr != '1) return ctr + 1'b1;
    if (!taken && ctr != '0) return ctr - 1'b1;
    return ctr;
  endfunction

  function automatic base_ctr_t base_update(input base_ctr_t ctr, input logic taken);
    if (taken && ctr != '1) return ctr + 1'b1;
    if (!taken && ctr != '0) return ctr - 1'b1;
    return ctr;
  endfunction

  // ===========================================================================
  // Histories
  // ===========================================================================

  hist_t                          hist;
  logic  [Tables-1:0][IndexW-1:0] fold_index;
  logic  [Tables-1:0][  TagW-1:0] fold_tag;
  logic  [Tables-1:0][  TagW-2:0] fold_tag_short;
  logic  [Tables-1:0][IndexW-1:0] fold_path;

  gz_tage_hist #(
      .Tables       (Tables),
      .IndexW       (IndexW),
      .TagW         (TagW),
      .hist_t       (hist_t),
      .hist_update_t(hist_update_t)
  ) u_hist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .update_i        (hist_update_i),
      .hist_o          (hist),
      .fold_index_o    (fold_index),
      .fold_tag_o      (fold_tag),
      .fold_tag_short_o(fold_tag_short),
      .fold_path_o     (fold_path),
      .lookup_path_o   (path_hist_o)
  );

  // ===========================================================================
  // Sweep after reset
  // ===========================================================================

  // Each table has its own sweep, which clears one row a cycle. A lookup
  // reads a row only once the sweep of its table has passed it, and an
  // unswept row answers as if it were cleared, so prediction and training
  // work from the first cycle after reset.
  //
  // A sweep steps in every cycle in which no training write goes to its
  // table. A training write to a row that the sweep has not reached is left
  // out, because the sweep would erase it anyway. When a sweep has paused for
  // SweepPatience cycles in a row, train_ready_o is low for one cycle, and
  // two cycles later no training write is made, so every sweep steps then.
  // train_ready_o is never low in the two cycles after a low one, because
  // that empty write cycle is already on its way.
  localparam int unsigned Sweeps = Tables + 1;
  localparam int unsigned BaseSweep = Tables;

  logic   [Sweeps-1:0]                 sweep_q;
  index_t [Sweeps-1:0]                 sweep_row_q;
  logic   [Sweeps-1:0][SweepWaitW-1:0] sweep_wait_q;
  logic   [Sweeps-1:0]                 sweep_step;
  logic   [Sweeps-1:0]                 sweep_pause;
  logic   [Sweeps-1:0]                 sweep_impatient;
  logic                                train_ready_q;
  logic                                train_ready_last_q;
  logic                                train_live;
  logic                                train_accept;

  function automatic index_t sweep_last(input int unsigned sweep);
    return (sweep == BaseSweep) ? index_t'(BaseLines - 1) : index_t'(TableEntries - 1);
  endfunction

  always_comb begin
    for (int unsigned sweep = 0; sweep < Sweeps; sweep++) begin
      sweep_pause[sweep] = sweep_q[sweep] && !sweep_step[sweep];
      sweep_impatient[sweep] = sweep_pause[sweep] &&
          (sweep_wait_q[sweep] == SweepWaitW'(SweepPatience - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q            <= '1;
      sweep_row_q        <= '0;
      sweep_wait_q       <= '0;
      train_ready_q      <= 1'b1;
      train_ready_last_q <= 1'b1;
    end else begin
      train_ready_q      <= !((|sweep_impatient) && train_ready_q && train_ready_last_q);
      train_ready_last_q <= train_ready_q;
      for (int unsigned sweep = 0; sweep < Sweeps; sweep++) begin
        if (sweep_step[sweep]) begin
          sweep_row_q[sweep]  <= sweep_row_q[sweep] + 1'b1;
          sweep_wait_q[sweep] <= '0;
          if (sweep_row_q[sweep] == sweep_last(sweep)) sweep_q[sweep] <= 1'b0;
        end else if (sweep_q[sweep]) begin
          sweep_wait_q[sweep] <= sweep_wait_q[sweep] + 1'b1;
        end
      end
    end
  end

  assign ready_o       = 1'b1;
  assign train_ready_o = train_ready_q;

  // rows the sweep has already cleared
  function automatic logic row_swept(input index_t row, input logic active, input index_t done);
    return !active || row < done;
  endfunction

  // ===========================================================================
  // P0: index and tag
  // ===========================================================================

  index_t     [Tables-1:0] lookup_index;
  tag_t       [Tables-1:0] lookup_tag;
  base_line_t              lookup_line;

  for (genvar t = 0; t < Tables; t++) begin : g_hash
    assign lookup_index[t] = req_i.pc[1+:IndexW] ^ req_i.pc[1+IndexW+:IndexW] ^ fold_index[t] ^
        fold_path[t];
    assign lookup_tag[t] = req_i.pc[1+:TagW] ^ req_i.pc[1+2*IndexW+:TagW] ^ fold_tag[t] ^
        {fold_tag_short[t], 1'b0};
  end

  assign lookup_line = req_i.pc[LineOffW+:BaseLineW] ^ req_i.pc[LineOffW+BaseLineW+:BaseLineW];

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic    [Tables-1:0][EntryW-1:0] table_rdata;
  logic    [Tables-1:0]             table_we;
  index_t  [Tables-1:0]             table_waddr;
  entry_t  [Tables-1:0]             table_wdata;
  logic    [Tables-1:0]             useful_we;
  useful_t [Tables-1:0]             useful_wdata;
  useful_t [Tables-1:0]             useful_rdata;
  useful_t                          useful_clear;
  logic    [Tables-1:0]             useful_we_q;
  useful_t [Tables-1:0]             useful_wdata_q;
  useful_t                          useful_clear_q;
  index_t  [Tables-1:0]             write_index_q;
  index_t  [Tables-1:0]             p1_index_q;
  meta_t                            train_meta;

  for (genvar t = 0; t < Tables; t++) begin : g_table
    gz_ram_1r1w #(
        .Depth(TableEntries),
        .Width(EntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (req_i.valid),
        .raddr_i(lookup_index[t]),
        .rdata_o(table_rdata[t]),
        .we_i   (table_we[t]),
        .waddr_i(table_waddr[t]),
        .wdata_i(table_wdata[t]),
        .wmask_i('1)
    );

    gz_tage_useful #(
        .Depth(TableEntries),
        .Width(UsefulW)
    ) u_useful (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .raddr_i(p1_index_q[t]),
        .rdata_o(useful_rdata[t]),
        .we_i   (useful_we_q[t]),
        .waddr_i(write_index_q[t]),
        .wdata_i(useful_wdata_q[t]),
        .clear_i(useful_clear_q)
    );
  end

  // base read at P0 and picked by slot at P2
  logic                         p1_valid_q;
  logic                         p1_base_swept;
  logic         [CondSlots-1:0] p2_base_seen;
  gz_half_off_t [CondSlots-1:0] p2_base_offset;
  base_ctr_t    [CondSlots-1:0] p2_base_ctr;
  gz_half_off_t                 p2_start_offset_q;
  logic                         base_sweep;
  base_line_t                   base_waddr;
  logic         [CondSlots-1:0] base_wslot;
  gz_half_off_t [CondSlots-1:0] base_woffset;
  base_ctr_t    [CondSlots-1:0] base_wctr;

  gz_tage_base #(
      .btb_rsp_t(btb_rsp_t),
      .Lines    (BaseLines)
  ) u_base (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_i          (req_i.valid),
      .raddr_i       (lookup_line),
      .p1_valid_i    (p1_valid_q),
      .p1_swept_i    (p1_base_swept),
      .start_offset_i(p2_start_offset_q),
      .btb_rsp_i     (btb_rsp_i),
      .seen_o        (p2_base_seen),
      .offset_o      (p2_base_offset),
      .ctr_o         (p2_base_ctr),
      .sweep_i       (base_sweep),
      .waddr_i       (base_waddr),
      .wslot_i       (base_wslot),
      .woffset_i     (base_woffset),
      .wctr_i        (base_wctr)
  );

  // ===========================================================================
  // P1: tag compare
  // ===========================================================================

  logic         [Sweeps-1:0] p1_sweep_q;
  index_t       [Sweeps-1:0] p1_sweep_row_q;
  logic         [Tables-1:0] p1_swept;
  tag_t         [Tables-1:0] p1_tag_q;
  base_line_t                p1_line_q;
  gz_half_off_t              p1_start_offset_q;
  logic         [Tables-1:0] p1_hit;
  entry_t       [Tables-1:0] p1_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= req_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i.valid) begin
      p1_index_q        <= lookup_index;
      p1_tag_q          <= lookup_tag;
      p1_line_q         <= lookup_line;
      p1_start_offset_q <= req_i.pc[LineOffW-1:1];
      p1_sweep_q        <= sweep_q;
      p1_sweep_row_q    <= sweep_row_q;
    end
  end

  // The sweep row is taken with the address, because the row being cleared
  // in the read cycle returns its old contents.
  always_comb begin
    p1_base_swept =
        row_swept(index_t'(p1_line_q), p1_sweep_q[BaseSweep], p1_sweep_row_q[BaseSweep]);
    for (int unsigned t = 0; t < Tables; t++) begin
      p1_swept[t] = row_swept(p1_index_q[t], p1_sweep_q[t], p1_sweep_row_q[t]);
    end
  end

  for (genvar t = 0; t < Tables; t++) begin : g_compare
    assign p1_entry[t] = entry_t'(table_rdata[t]);
    assign p1_hit[t]   = p1_swept[t] && p1_entry[t].valid && (p1_entry[t].tag == p1_tag_q[t]);
  end

  // ===========================================================================
  // P2: provider and alternate
  // ===========================================================================

  logic                    p2_valid_q;
  logic       [Tables-1:0] p2_hit_q;
  entry_t     [Tables-1:0] p2_entry_q;
  useful_t    [Tables-1:0] p2_useful_q;
  index_t     [Tables-1:0] p2_index_q;
  tag_t       [Tables-1:0] p2_tag_q;
  base_line_t              p2_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_hit_q          <= p1_hit;
      p2_entry_q        <= p1_entry;
      p2_useful_q       <= useful_rdata;
      p2_index_q        <= p1_index_q;
      p2_tag_q          <= p1_tag_q;
      p2_line_q         <= p1_line_q;
      p2_start_offset_q <= p1_start_offset_q;
    end
  end

  table_id_t                 provider;
  table_id_t                 alt;
  ctr_t      [CondSlots-1:0] provider_ctr;
  ctr_t      [CondSlots-1:0] alt_ctr;
  logic      [CondSlots-1:0] p2_taken;
  meta_t                     p2_meta;

  // The provider is known from flops, so the late base counters pass one
  // select only.
  always_comb begin
    provider     = '0;
    alt          = '0;
    provider_ctr = '0;
    alt_ctr      = '0;
    for (int unsigned t = 0; t < Tables; t++) begin
      if (p2_hit_q[t]) begin
        alt          = provider;
        alt_ctr      = provider_ctr;
        provider     = table_id_t'(t + 1);
        provider_ctr = p2_entry_q[t].ctr;
      end
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      p2_taken[slot] = (provider != '0) ? provider_ctr[slot][CtrW-1] :
          p2_base_ctr[slot][BaseCtrW-1];
    end
  end

  always_comb begin
    p2_meta              = '0;
    p2_meta.valid        = p2_valid_q;
    p2_meta.provider     = provider;
    p2_meta.alt          = alt;
    p2_meta.provider_ctr = provider_ctr;
    p2_meta.alt_ctr      = alt_ctr;
    p2_meta.base_ctr     = p2_base_ctr;
    p2_meta.useful       = p2_useful_q;
    p2_meta.tag          = p2_tag_q;
    p2_meta.index        = p2_index_q;
    p2_meta.base_seen    = p2_base_seen;
    p2_meta.base_offset  = p2_base_offset;
    p2_meta.base_line    = p2_line_q;
  end

  always_comb begin
    rsp_o      = '0;
    rsp_o.hist = hist;
    if (p2_valid_q) begin
      rsp_o.valid = 1'b1;
      rsp_o.taken = p2_taken;
      rsp_o.meta  = TageMetaW'(p2_meta);
    end
  end

  // ===========================================================================
  // Training: decisions
  // ===========================================================================

  // The transfer is registered first, so the decisions below and the write
  // decode of the usefulness counters start from flops.
  logic                      train_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the pc is not needed because the meta holds every index and tag
  train_t                    train_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [CondSlots-1:0] slot_valid;
  logic      [CondSlots-1:0] slot_taken;
  logic      [CondSlots-1:0] provider_pred;
  logic      [CondSlots-1:0] alt_pred;
  logic      [CondSlots-1:0] alt_update;
  logic                      provider_new;
  useful_t                   provider_useful;
  logic                      useful_up;
  logic                      useful_down;
  logic                      mispredict;
  logic      [   Tables-1:0] alloc_candidate;
  table_id_t                 alloc_id;
  logic                      alloc_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) train_valid_q <= 1'b0;
    else train_valid_q <= train_i.valid;
  end

  always_ff @(posedge clk_i) begin
    if (train_i.valid) train_q <= train_i;
  end

  assign train_meta   = meta_t'(train_q.meta[$bits(meta_t)-1:0]);
  assign train_live   = train_valid_q && train_meta.valid;
  assign train_accept = train_live;
  assign slot_valid   = train_q.slot_valid;
  assign slot_taken   = train_q.slot_taken;
  assign mispredict   = |(train_q.slot_valid & train_q.slot_mispredict);

  always_comb begin
    provider_useful = '0;
    for (int unsigned t = 0; t < Tables; t++) begin
      if (train_meta.provider == table_id_t'(t + 1)) provider_useful = train_meta.useful[t];
    end
  end

  assign provider_new = (train_meta.provider != '0) && (provider_useful == '0);

  // The alternate learns beside a provider that is weak and not yet useful.
  always_comb begin
    useful_up   = 1'b0;
    useful_down = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      provider_pred[slot] = (train_meta.provider != '0) ?
          train_meta.provider_ctr[slot][CtrW-1] : train_meta.base_ctr[slot][BaseCtrW-1];
      alt_pred[slot] = (train_meta.alt != '0) ?
          train_meta.alt_ctr[slot][CtrW-1] : train_meta.base_ctr[slot][BaseCtrW-1];
      alt_update[slot] = slot_valid[slot] && provider_new &&
          (train_meta.provider_ctr[slot] == CtrWeakTaken ||
           train_meta.provider_ctr[slot] == CtrWeakNotTaken);
      if (slot_valid[slot] && (train_meta.provider != '0) &&
          (provider_pred[slot] != alt_pred[slot])) begin
        if (provider_pred[slot] == slot_taken[slot]) useful_up = 1'b1;
        else useful_down = 1'b1;
      end
    end
  end

  // A mispredicted block takes the shortest longer table whose entry is not
  // useful. When none is free, those entries age instead.
  always_comb begin
    alloc_id = '0;
    for (int unsigned t = Tables; t > 0; t--) begin
      alloc_candidate[t-1] = (table_id_t'(t) > train_meta.provider) &&
          (train_meta.useful[t-1] == '0);
      if (alloc_candidate[t-1]) alloc_id = table_id_t'(t);
    end
  end

  assign alloc_fail = train_accept && mispredict && (alloc_id == '0) &&
      (train_meta.provider != table_id_t'(Tables));

  // ===========================================================================
  // Training: writes
  // ===========================================================================

  // A counter that is saturated toward its outcome does not move.
  logic provider_moves;
  logic alt_moves;

  always_comb begin
    provider_moves = 1'b0;
    alt_moves      = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && train_meta.provider_ctr[slot] != (slot_taken[slot] ? '1 : '0)) begin
        provider_moves = 1'b1;
      end
      if (alt_update[slot] && train_meta.alt_ctr[slot] != (slot_taken[slot] ? '1 : '0)) begin
        alt_moves = 1'b1;
      end
    end
  end

  // Slot 1 has no outcome when slot 0 ends the block taken. The provider's
  // counter for it may be the placeholder of an earlier allocation, or
  // belong to another branch once the BTB has gained a conditional ahead of
  // it, so a new entry takes the direction of the branch's base counter
  // unless the provider's counter is strong, and a written entry turns a weak
  // counter there to the direction of a saturated base counter. The branch
  // is the meta's slot 1, or its slot 0 when that lies after the trained
  // slot 0.
  logic [CondSlots-1:0] idle_known;
  logic [CondSlots-1:0] idle_taken;
  logic [CondSlots-1:0] idle_sure;
  logic [CondSlots-1:0] provider_strong;

  always_comb begin
    logic      same_first;
    logic      first_moved;
    base_ctr_t idle_ctr;
    same_first  = train_meta.base_seen[0] && train_meta.base_offset[0] == train_q.slot_offset[0];
    first_moved = train_meta.base_seen[0] && train_meta.base_offset[0] > train_q.slot_offset[0];
    idle_ctr    = same_first ? train_meta.base_ctr[1] : train_meta.base_ctr[0];
    idle_known  = {same_first ? train_meta.base_seen[1] : first_moved, 1'b0};
    idle_taken  = {idle_ctr[BaseCtrW-1], 1'b0};
    idle_sure   = {idle_ctr == '0 || idle_ctr == '1, 1'b0};
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      provider_strong[slot] = (train_meta.provider != '0) &&
          train_meta.provider_ctr[slot] != CtrWeakTaken &&
          train_meta.provider_ctr[slot] != CtrWeakNotTaken;
    end
  end

  logic   [Tables-1:0] train_we;
  entry_t [Tables-1:0] train_entry;

  for (genvar t = 0; t < Tables; t++) begin : g_train
    localparam table_id_t Id = table_id_t'(t + 1);
    logic   is_provider;
    logic   is_alt;
    logic   is_alloc;
    logic   is_aged;
    entry_t kept;
    entry_t fresh;

    assign is_provider = train_accept && (train_meta.provider == Id);
    assign is_alt      = train_accept && (train_meta.alt == Id) && (|alt_update);
    assign is_alloc    = train_accept && mispredict && (alloc_id == Id);
    assign is_aged     = alloc_fail && (Id > train_meta.provider) && (train_meta.useful[t] != '0);

    always_comb begin
      kept.valid = 1'b1;
      kept.tag   = train_meta.tag[t];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        kept.ctr[slot] = is_provider ? train_meta.provider_ctr[slot] : train_meta.alt_ctr[slot];
        if (is_provider && slot_valid[slot]) begin
          kept.ctr[slot] = ctr_update(train_meta.provider_ctr[slot], slot_taken[slot]);
        end
        if (!is_provider && alt_update[slot]) begin
          kept.ctr[slot] = ctr_update(train_meta.alt_ctr[slot], slot_taken[slot]);
        end
        if (!slot_valid[slot] && idle_known[slot] && idle_sure[slot] &&
            (kept.ctr[slot] == CtrWeakTaken || kept.ctr[slot] == CtrWeakNotTaken)) begin
          kept.ctr[slot] = idle_taken[slot] ? CtrWeakTaken : CtrWeakNotTaken;
        end
      end
    end

    always_comb begin
      fresh.valid = 1'b1;
      fresh.tag   = train_meta.tag[t];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic fresh_taken;
        fresh_taken = slot_valid[slot] ? slot_taken[slot] :
            provider_strong[slot] ? train_meta.provider_ctr[slot][CtrW-1] :
            idle_known[slot] ? idle_taken[slot] : provider_pred[slot];
        fresh.ctr[slot] = fresh_taken ? CtrWeakTaken : CtrWeakNotTaken;
      end
    end

    assign train_we[t]    = is_alloc || (is_provider && provider_moves) || (is_alt && alt_moves);
    assign train_entry[t] = is_alloc ? fresh : kept;

    always_comb begin
      useful_we[t]    = 1'b0;
      useful_wdata[t] = train_meta.useful[t];
      if (is_provider && useful_down) begin
        useful_we[t]    = train_meta.useful[t] != '0;
        useful_wdata[t] = train_meta.useful[t] - 1'b1;
      end else if (is_provider && useful_up) begin
        useful_we[t]    = train_meta.useful[t] != '1;
        useful_wdata[t] = train_meta.useful[t] + 1'b1;
      end
      if (is_alloc) begin
        useful_we[t]    = 1'b1;
        useful_wdata[t] = '0;
      end
      if (is_aged) begin
        useful_we[t]    = 1'b1;
        useful_wdata[t] = train_meta.useful[t] - 1'b1;
      end
    end
  end

  // A counter is moved from its value at prediction when the meta recorded
  // the same conditional, and from the swept value when the branch is new to
  // the BTB.
  logic      [CondSlots-1:0] base_train_slot;
  base_ctr_t [CondSlots-1:0] train_base_ctr;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      base_ctr_t start;
      start = (train_meta.base_seen[slot] &&
               train_meta.base_offset[slot] == train_q.slot_offset[slot]) ?
          train_meta.base_ctr[slot] : BaseWeakNotTaken;
      train_base_ctr[slot] = base_update(start, slot_taken[slot]);
      base_train_slot[slot] = train_accept && (train_base_ctr[slot] != start) &&
          ((train_meta.provider == '0 && slot_valid[slot]) ||
           (train_meta.alt == '0 && alt_update[slot]));
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // The writes decided above are registered and made in the next cycle, so
  // that the choice between a training write and the sweep on each write
  // port starts from flops. A write is kept only for a row that the sweep of
  // its table will have cleared by then.
  logic         [   Sweeps-1:0] write_swept;
  logic         [   Tables-1:0] write_q;
  entry_t       [   Tables-1:0] write_entry_q;
  logic         [CondSlots-1:0] base_write_q;
  base_line_t                   base_write_line_q;
  gz_half_off_t [CondSlots-1:0] base_write_offset_q;
  base_ctr_t    [CondSlots-1:0] base_write_ctr_q;

  always_comb begin
    for (int unsigned sweep = 0; sweep < Sweeps; sweep++) begin
      index_t row;
      row = (sweep == BaseSweep) ? index_t'(train_meta.base_line) : train_meta.index[sweep];
      write_swept[sweep] = !sweep_q[sweep] || (row < sweep_row_q[sweep]) ||
          (sweep_step[sweep] && row == sweep_row_q[sweep]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q        <= '0;
      base_write_q   <= '0;
      useful_we_q    <= '0;
      useful_clear_q <= '0;
    end else begin
      write_q        <= train_we & write_swept[Tables-1:0];
      base_write_q   <= base_train_slot & {CondSlots{write_swept[BaseSweep]}};
      useful_we_q    <= useful_we;
      useful_clear_q <= useful_clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_live) begin
      write_index_q       <= train_meta.index;
      write_entry_q       <= train_entry;
      useful_wdata_q      <= useful_wdata;
      base_write_line_q   <= train_meta.base_line;
      base_write_offset_q <= train_q.slot_offset;
      base_write_ctr_q    <= train_base_ctr;
    end
  end

  // ===========================================================================
  // Sweep and training on the write ports
  // ===========================================================================

  for (genvar t = 0; t < Tables; t++) begin : g_port
    assign sweep_step[t]  = sweep_q[t] && !write_q[t];
    assign table_we[t]    = sweep_step[t] || write_q[t];
    assign table_waddr[t] = write_q[t] ? write_index_q[t] : sweep_row_q[t];
    assign table_wdata[t] = write_q[t] ? write_entry_q[t] : entry_t'('0);
  end

  assign sweep_step[BaseSweep] = sweep_q[BaseSweep] && !(|base_write_q);
  assign base_sweep = sweep_step[BaseSweep];
  assign base_waddr = (|base_write_q) ? base_write_line_q : base_line_t'(sweep_row_q[BaseSweep]);
  assign base_wslot = base_write_q;
  assign base_woffset = base_write_offset_q;
  assign base_wctr = base_write_ctr_q;

  // ===========================================================================
  // Usefulness reset
  // ===========================================================================

  // Every 256 failed allocations clear one bit of every usefulness counter,
  // the high bit and the low bit in turn.
  logic [TickW-1:0] tick_q;
  logic             clear_high_q;
  logic             tick_wrap;

  assign tick_wrap = alloc_fail && (tick_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q       <= '0;
      clear_high_q <= 1'b1;
    end else begin
      if (alloc_fail) tick_q <= tick_q + 1'b1;
      if (tick_wrap) clear_high_q <= !clear_high_q;
    end
  end

  always_comb begin
    useful_clear = '0;
    if (tick_wrap) useful_clear = clear_high_q ? useful_t'(2) : useful_t'(1);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // cycles since reset, for the sweep bound
  int unsigned since_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_reset <= 0;
    else if (|sweep_q) since_reset <= since_reset + 1;
  end

  for (genvar t = 0; t < Tables; t++) begin : g_sweep_check
    a_table_write_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_q[t] |-> row_swept(
        write_index_q[t], sweep_q[t], sweep_row_q[t]
    ))
    else $error("gz_tage: training write to table %0d at a row its sweep has not cleared", t + 1);
  end

  a_base_write_swept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|base_write_q) |-> row_swept(
      index_t'(base_write_line_q), sweep_q[BaseSweep], sweep_row_q[BaseSweep]
  ))
  else $error("gz_tage: base training write at a line the sweep has not cleared");

  a_train_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_i.valid |-> train_ready_o)
  else $error("gz_tage: training sent while the sweep holds the port");

  a_ready_drop_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !train_ready_o |=> train_ready_o [* 2])
  else $error("gz_tage: train_ready_o low again within two cycles");

  a_provider_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_accept |-> (train_meta.provider <= table_id_t'(Tables)) &&
                       (train_meta.provider == '0 || train_meta.alt < train_meta.provider))
  else $error("gz_tage: training meta names no table");

  for (genvar sweep = 0; sweep < Sweeps; sweep++) begin : g_sweep_bound
    a_sweep_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sweep_q[sweep] && sweep_wait_q[sweep] == SweepWaitW'(SweepPauseMax) |-> sweep_step[sweep])
    else $error("gz_tage: sweep %0d paused more than %0d cycles in a row", sweep, SweepPauseMax);

    a_sweep_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sweep_q[sweep] |-> since_reset < (int'(sweep_last(
        sweep
    )) + 1) * (SweepPauseMax + 1))
    else $error("gz_tage: sweep %0d still running %0d cycles after reset", sweep, since_reset);

    a_sweep_ends :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sweep_q[sweep] && sweep_row_q[sweep] == sweep_last(
        sweep
    ) && sweep_step[sweep] |=> !sweep_q[sweep])
    else $error("gz_tage: sweep %0d did not end after its last row", sweep);
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.valid, train_i.valid, rsp_o.valid, ready_o, train_ready_o}
  ))
  else $error("gz_tage: control unknown");
`endif

endmodule
