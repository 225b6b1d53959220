// =============================================================================
// gz_nextpc_ftq.sv: FTQ, fetch request and training sequencer
// =============================================================================

module gz_nextpc_ftq
  import gz_pkg::*;
  import gz_nextpc_pkg::*;
#(
    parameter  gz_pkg::gz_cfg_t Cfg          = gz_pkg::GzCfg,
    parameter  type             fetch_req_t  = gz_pkg::gz_fetch_req_t,
    parameter  type             resolve_t    = gz_pkg::gz_resolve_t,
    parameter  type             btb_train_t  = gz_pkg::gz_btb_train_t,
    parameter  type             ind_train_t  = gz_pkg::gz_ind_train_t,
    parameter  type             tage_train_t = gz_pkg::gz_tage_train_t,
    localparam int unsigned     Lanes        = Cfg.ResolveLanes,
    localparam int unsigned     Peeks        = Lanes + 3,
    localparam int unsigned     CountW       = $clog2(Cfg.FtqEntries + 1)
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // restart
    input  logic                               restart_i,
    input  logic                               restart_first_i,
    input  logic                               restart_back_i,
    input  logic                               override_i,
    input  logic                               cut_i,
    input  logic                               keep_i,
    input  gz_pos_t                            restart_pos_i,
    input  logic                               restart_survive_i,
    input  logic                               restart_taken_i,
    input  gz_cfi_e                            restart_cfi_i,
    input  gz_cfi_len_e                        restart_len_i,
    input  gz_vaddr_t                          restart_target_i,
    input  gz_end_src_e                        restart_src_i,
    input  gz_ftq_idx_t                        next_idx_i,
    input  logic          [Cfg.FtqEntries-1:0] next_hot_i,
    input  logic                               next_read_i,
    input  gz_ftq_idx_t   [         Peeks-1:0] peek_idx_i,
    output gz_priv_e      [         Peeks-1:0] peek_priv_o,
    output logic          [ VaddrW-1:LineOffW] restart_line_o,
    output gz_p0_meta_t                        restart_meta_o,
    output gz_pred_meta_t                      restart_pred_o,
    input  logic                               rewind_i,
    input  gz_ftq_idx_t                        rewind_idx_i,

    // P0 allocation
    output logic        full_o,
    output gz_ftq_idx_t tail_o,
    output logic        tail_lap_o,
    input  logic        alloc_i,
    input  fetch_req_t  p0_block_i,
    input  gz_p0_meta_t p0_meta_i,

    // P3 prediction record
    input logic          p3_valid_i,
    input fetch_req_t    p3_block_i,
    input logic          p3_differ_i,
    input gz_pred_meta_t p3_pred_i,

    // fetch
    output fetch_req_t fetch_req_o,
    input  logic       fetch_req_ready_i,
    input  logic       mode_i,
    output logic       bypass_o,
    output logic       take_o,
    output logic       cut_younger_o,

    // back end
    input  logic        [        Lanes-1:0] record_valid_i,
    input  resolve_t    [        Lanes-1:0] record_i,
    input  gz_ftq_idx_t                     read_idx_i,
    output logic        [VaddrW-1:LineOffW] read_line_o,
    input  gz_ftq_idx_t                     commit_idx_i,

    // training, of blocks of the current domain only
    input  gz_domain_t    domain_i,
    input  logic          flush_i,
    output btb_train_t    btb_train_o,
    input  logic          btb_train_ready_i,
    output ind_train_t    ind_train_o,
    input  logic          ind_train_ready_i,
    output tage_train_t   tage_train_o,
    input  logic          tage_train_ready_i,
    output logic          ubtb_write_o,
    output gz_vaddr_t     ubtb_pc_o,
    output gz_priv_e      ubtb_priv_o,
    output gz_domain_t    ubtb_domain_o,
    output gz_ubtb_data_t ubtb_data_o,

    output gz_ftq_idx_t              head_o,
    output logic                     head_lap_o,
    output logic        [CountW-1:0] count_o,

    // oldest decoded copy held by fetch
    input logic        copy_valid_i,
    input gz_ftq_idx_t copy_idx_i,
    input logic        copy_lap_i
);

  // ===========================================================================
  // Commit register
  // ===========================================================================

  gz_ftq_idx_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_q <= '0;
    else commit_q <= commit_idx_i;
  end

  // ===========================================================================
  // Records and prediction metadata
  // ===========================================================================

  gz_record_t    [Lanes-1:0] record;
  gz_ftq_idx_t   [Lanes-1:0] record_idx;
  logic                      pred_write;
  gz_pred_meta_t             pred_meta;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      record[lane].offset     = record_i[lane].pos.offset;
      record[lane].kind       = record_i[lane].kind;
      record[lane].len        = record_i[lane].len;
      record[lane].taken      = record_i[lane].taken;
      record[lane].mispredict = record_i[lane].mispredict;
      record[lane].target     = record_i[lane].target;
      record_idx[lane]        = record_i[lane].pos.ftq_idx;
    end

    pred_write           = p3_valid_i && !restart_back_i;
    pred_meta            = p3_pred_i;
    pred_meta.overridden = override_i || cut_i;
    pred_meta.kept       = p3_differ_i && !override_i && !cut_i;
  end

  // ===========================================================================
  // FTQ
  // ===========================================================================

  logic                        train_pending;
  logic                        train_ready;
  // the training index is read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        train_valid;
  gz_ftq_idx_t                 train_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  fetch_req_t                  train_block;
  gz_p0_meta_t                 train_meta;
  gz_pred_meta_t               train_pred;
  logic          [        1:0] train_src;
  logic                        train_cut;
  logic          [Records-1:0] train_record_used;
  gz_record_t    [Records-1:0] train_records;

  logic                        bypass;
  logic                        refetch_own;
  logic                        cut_own;
  logic                        cut_next_own;
  gz_ftq_idx_t                 fetch_idx;
  fetch_req_t                  fetch_block;
  logic                        take;

  gz_ftq #(
      .Cfg       (Cfg),
      .block_t   (fetch_req_t),
      .meta_t    (gz_p0_meta_t),
      .record_t  (gz_record_t),
      .pred_t    (gz_pred_meta_t),
      .Records   (Records),
      .RecordTrim(1'b1),
      .Peeks     (Peeks)
  ) u_ftq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .restart_i           (restart_i),
      .restart_first_i     (restart_first_i),
      .restart_pos_i       (restart_pos_i),
      .restart_survive_i   (restart_survive_i),
      .restart_taken_i     (restart_taken_i),
      .restart_cfi_i       (restart_cfi_i),
      .restart_len_i       (restart_len_i),
      .restart_next_pc_i   (restart_target_i),
      .restart_refetch_i   (override_i),
      .restart_cut_i       (cut_i),
      .restart_keep_i      (keep_i),
      .restart_src_i       (restart_src_i),
      .restart_ahead_idx_i (next_idx_i),
      .restart_ahead_hot_i (next_hot_i),
      .restart_ahead_read_i(next_read_i),
      .peek_idx_i          (peek_idx_i),
      .peek_priv_o         (peek_priv_o),
      .restart_line_o      (restart_line_o),
      .restart_meta_o      (restart_meta_o),
      .restart_pred_o      (restart_pred_o),
      .rewind_i            (rewind_i),
      .rewind_idx_i        (rewind_idx_i),
      .full_o              (full_o),
      .tail_o              (tail_o),
      .tail_lap_o          (tail_lap_o),
      .alloc_i             (alloc_i),
      .alloc_block_i       (p0_block_i),
      .alloc_meta_i        (p0_meta_i),
      .pred_write_i        (pred_write),
      .pred_idx_i          (p3_block_i.ftq_idx),
      .pred_i              (pred_meta),
      .bypass_o            (bypass),
      .restart_own_o       (refetch_own),
      .cut_own_o           (cut_own),
      .cut_next_own_o      (cut_next_own),
      .cut_younger_o       (cut_younger_o),
      .fetch_idx_o         (fetch_idx),
      .fetch_block_o       (fetch_block),
      .take_i              (take),
      .read_idx_i          (read_idx_i),
      .read_line_o         (read_line_o),
      .record_valid_i      (record_valid_i),
      .record_idx_i        (record_idx),
      .record_i            (record),
      .commit_idx_i        (commit_q),
      .train_ready_i       (train_ready),
      .train_pending_o     (train_pending),
      .train_valid_o       (train_valid),
      .train_idx_o         (train_idx),
      .train_block_o       (train_block),
      .train_meta_o        (train_meta),
      .train_pred_o        (train_pred),
      .train_src_o         (train_src),
      .train_cut_o         (train_cut),
      .train_record_used_o (train_record_used),
      .train_records_o     (train_records),
      .head_o              (head_o),
      .head_lap_o          (head_lap_o),
      .count_o             (count_o),
      .copy_valid_i        (copy_valid_i),
      .copy_idx_i          (copy_idx_i),
      .copy_lap_i          (copy_lap_i)
  );

  // ===========================================================================
  // Training sequencer
  // ===========================================================================

  gz_nextpc_train #(
      .Cfg         (Cfg),
      .fetch_req_t (fetch_req_t),
      .btb_train_t (btb_train_t),
      .ind_train_t (ind_train_t),
      .tage_train_t(tage_train_t)
  ) u_train (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pending_i         (train_pending),
      .ready_o           (train_ready),
      .block_i           (train_block),
      .meta_i            (train_meta),
      .pred_i            (train_pred),
      .src_i             (gz_end_src_e'(train_src)),
      .cut_i             (train_cut),
      .domain_i          (domain_i),
      .flush_i           (flush_i),
      .record_used_i     (train_record_used),
      .records_i         (train_records),
      .btb_train_o       (btb_train_o),
      .btb_train_ready_i (btb_train_ready_i),
      .ind_train_o       (ind_train_o),
      .ind_train_ready_i (ind_train_ready_i),
      .tage_train_o      (tage_train_o),
      .tage_train_ready_i(tage_train_ready_i),
      .ubtb_write_o      (ubtb_write_o),
      .ubtb_pc_o         (ubtb_pc_o),
      .ubtb_priv_o       (ubtb_priv_o),
      .ubtb_domain_o     (ubtb_domain_o),
      .ubtb_data_o       (ubtb_data_o)
  );

  // ===========================================================================
  // Fetch request
  // ===========================================================================

  // With no unfetched entry the block written at P0 goes to fetch directly.
  // The overridden or cut block is sent from its stage register, and the
  // kept next entry of a cut with its new end, because both entries are
  // rewritten on this edge. A cut block whose next entry is kept is sent
  // without its crossing window, as the entry is written, so that the
  // request stays the same until fetch takes it.
  always_comb begin
    if (bypass) begin
      fetch_req_o       = p0_block_i;
      fetch_req_o.valid = alloc_i;
    end else if ((override_i && !rewind_i && refetch_own) || (cut_i && cut_own)) begin
      fetch_req_o       = p3_block_i;
      fetch_req_o.valid = 1'b1;
      if (keep_i) fetch_req_o.crosses = 1'b0;
    end else begin
      fetch_req_o         = fetch_block;
      fetch_req_o.valid   = 1'b1;
      fetch_req_o.ftq_idx = fetch_idx;
      if (keep_i && cut_next_own) begin
        fetch_req_o.end_offset = '0;
        fetch_req_o.taken      = 1'b0;
        fetch_req_o.cfi        = CfiNone;
        fetch_req_o.crosses    = 1'b0;
      end
    end
    // A block that ends at a return in the last halfword goes to decode. The
    // micro-op cache holds a block whose last instruction crosses the line
    // until a block after it hits, and none follows a return on an empty
    // stack, because P0 holds.
    fetch_req_o.uopc_mode = mode_i && !(fetch_req_o.taken && fetch_req_o.cfi == CfiRet &&
                                        fetch_req_o.end_offset == HalfOffW'(LineHalfs - 1));
    take = fetch_req_o.valid && fetch_req_ready_i;
  end

  assign bypass_o = bypass;
  assign take_o   = take;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_refetch_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   override_i |-> (!rewind_i && refetch_own) == (fetch_idx == p3_block_i.ftq_idx))
  else $error("gz_nextpc: registered refetch test disagrees with the fetch index");
`endif

endmodule
