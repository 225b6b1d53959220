// =============================================================================
// gz_ftq_props.sv: FTQ ordering proof harness
// =============================================================================

// The inputs are the proof's free environment. Define GZ_FORMAL_RESTART_WIDE or
// GZ_FORMAL_COMMIT_WIDE to let restart positions or the commit index roam the
// whole allocated range instead of the fetched range.
module gz_ftq_props
  import gz_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               restart_i,
    input logic               restart_first_i,
    input gz_pos_t            restart_pos_i,
    input logic               restart_survive_i,
    input logic               restart_taken_i,
    input gz_cfi_e            restart_cfi_i,
    input gz_vaddr_t          restart_next_pc_i,
    input logic               alloc_i,
    input gz_half_off_t       alloc_end_i,
    input logic               take_i,
    input gz_ftq_idx_t        read_idx_i,
    input logic         [1:0] record_valid_i,
    input gz_ftq_idx_t  [1:0] record_idx_i,
    input logic         [1:0] record_i,
    input gz_ftq_idx_t        commit_idx_i,
    input logic               train_ready_i,
    input logic               restart_refetch_i,
    input logic               restart_cut_i,
    input logic               restart_keep_i,
    input logic               rewind_i,
    input gz_ftq_idx_t        rewind_idx_i,
    input gz_ftq_idx_t        restart_ahead_idx_i
);

  // ===========================================================================
  // Size
  // ===========================================================================

  function automatic gz_cfg_t ftq_cfg(input int unsigned entries);
    gz_cfg_t cfg;
    cfg            = GzCfg;
    cfg.FtqEntries = entries;
    return cfg;
  endfunction

  localparam gz_cfg_t Cfg = ftq_cfg(4);

  localparam int unsigned Entries = Cfg.FtqEntries;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned TagW = $clog2(2 * Entries) + 1;
  localparam int unsigned Records = 3;

  typedef logic [FtqIdxW:0] wide_t;

  function automatic wide_t age(input gz_ftq_idx_t idx, input gz_ftq_idx_t head);
    return (idx >= head) ? wide_t'(idx) - wide_t'(head) :
                           wide_t'(idx) + wide_t'(Entries) - wide_t'(head);
  endfunction

  function automatic gz_ftq_idx_t advance(input gz_ftq_idx_t idx, input logic [CountW-1:0] steps);
    wide_t sum;
    sum = wide_t'(idx) + wide_t'(steps);
    if (sum >= wide_t'(Entries)) sum = sum - wide_t'(Entries);
    return gz_ftq_idx_t'(sum);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  gz_fetch_req_t                     alloc_block;
  logic                              tail_lap;
  logic                              full;
  gz_ftq_idx_t                       tail;
  logic                              bypass;
  gz_ftq_idx_t                       fetch_idx;
  gz_fetch_req_t                     fetch_block;
  logic          [VaddrW-1:LineOffW] read_line;
  logic                              train_valid;
  gz_ftq_idx_t                       train_idx;
  gz_fetch_req_t                     train_block;
  logic                              train_cut;
  gz_ftq_idx_t                       head;
  logic          [       CountW-1:0] count;

  /* verilator lint_off UNUSEDSIGNAL */
  gz_priv_e                    [0:0] next_priv;
  logic          [VaddrW-1:LineOffW] restart_line;
  logic                              restart_meta;
  logic                              restart_pred;
  logic                              train_pending;
  logic                              train_pred;
  logic          [              1:0] train_src;
  logic                              train_meta;
  logic          [      Records-1:0] train_record_used;
  logic          [      Records-1:0] train_records;
  /* verilator lint_on UNUSEDSIGNAL */

  gz_ftq #(
      .Cfg     (Cfg),
      .block_t (gz_fetch_req_t),
      .meta_t  (logic),
      .record_t(logic),
      .pred_t  (logic),
      .Records (Records)
  ) u_ftq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart_i),
      .restart_first_i    (restart_first_i),
      .restart_pos_i      (restart_pos_i),
      .restart_survive_i  (restart_survive_i),
      .restart_taken_i    (restart_taken_i),
      .restart_cfi_i      (restart_cfi_i),
      .restart_len_i      (CfiLen4),
      .restart_next_pc_i  (restart_next_pc_i),
      .restart_refetch_i  (restart_refetch_i),
      .restart_cut_i      (restart_cut_i),
      .restart_keep_i     (restart_keep_i),
      .restart_src_i      (2'b00),
      .restart_ahead_idx_i(restart_ahead_idx_i),
      .restart_ahead_hot_i(Entries'(1) << restart_ahead_idx_i),
      .restart_ahead_read_i(1'b0),
      .peek_idx_i         (read_idx_i),
      .peek_priv_o        (next_priv),
      .restart_line_o     (restart_line),
      .restart_meta_o     (restart_meta),
      .restart_pred_o     (restart_pred),
      .rewind_i           (rewind_i),
      .rewind_idx_i       (rewind_idx_i),
      .full_o             (full),
      .tail_o             (tail),
      .tail_lap_o         (tail_lap),
      .alloc_i            (alloc_i),
      .alloc_block_i      (alloc_block),
      .alloc_meta_i       (1'b0),
      .pred_write_i       (1'b0),
      .pred_idx_i         ('0),
      .pred_i             (1'b0),
      .bypass_o           (bypass),
      .fetch_idx_o        (fetch_idx),
      .fetch_block_o      (fetch_block),
      .take_i             (take_i),
      .read_idx_i         (read_idx_i),
      .read_line_o        (read_line),
      .record_valid_i     (record_valid_i),
      .record_idx_i       (record_idx_i),
      .record_i           (record_i),
      .commit_idx_i       (commit_idx_i),
      .train_ready_i      (train_ready_i),
      .train_pending_o    (train_pending),
      .train_valid_o      (train_valid),
      .train_idx_o        (train_idx),
      .train_block_o      (train_block),
      .train_meta_o       (train_meta),
      .train_pred_o       (train_pred),
      .train_src_o        (train_src),
      .train_cut_o        (train_cut),
      .train_record_used_o(train_record_used),
      .train_records_o    (train_records),
      .head_o             (head),
      .head_lap_o         (),
      .count_o            (count),
      .copy_valid_i       (1'b0),
      .copy_idx_i         ('0),
      .copy_lap_i         (1'b0)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic                                 model_started;
  gz_ftq_idx_t                          model_head;
  logic         [Entries-1:0]           model_valid;
  logic         [Entries-1:0]           model_fetched;
  logic         [ CountW-1:0]           model_count;
  logic         [ CountW-1:0]           model_fetched_count;
  logic         [Entries-1:0]           view_valid;
  logic         [Entries-1:0]           view_fetched;
  logic         [ CountW-1:0]           view_count;
  logic         [ CountW-1:0]           view_fetched_count;
  gz_ftq_idx_t                          view_tail;
  gz_ftq_idx_t                          view_fetch;
  logic                                 model_free;
  logic         [   TagW-1:0]           alloc_tag;
  logic         [   TagW-1:0]           expect_tag;
  logic         [Entries-1:0][TagW-1:0] model_tag;
  gz_half_off_t [Entries-1:0]           model_end;
  logic         [Entries-1:0]           model_cut;

  gz_ftq_model #(
      .Entries(Entries),
      .TagW   (TagW)
  ) u_model (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .restart_i           (restart_i),
      .restart_first_i     (restart_first_i),
      .restart_pos_i       (restart_pos_i),
      .restart_survive_i   (restart_survive_i),
      .restart_refetch_i   (restart_refetch_i),
      .restart_keep_i      (restart_keep_i),
      .rewind_i            (rewind_i),
      .rewind_idx_i        (rewind_idx_i),
      .alloc_i             (alloc_i),
      .alloc_end_i         (alloc_end_i),
      .take_i              (take_i),
      .commit_idx_i        (commit_idx_i),
      .train_ready_i       (train_ready_i),
      .started_o           (model_started),
      .head_o              (model_head),
      .valid_o             (model_valid),
      .fetched_o           (model_fetched),
      .count_o             (model_count),
      .fetched_count_o     (model_fetched_count),
      .view_valid_o        (view_valid),
      .view_fetched_o      (view_fetched),
      .view_count_o        (view_count),
      .view_fetched_count_o(view_fetched_count),
      .view_tail_o         (view_tail),
      .view_fetch_o        (view_fetch),
      .free_o              (model_free),
      .alloc_tag_o         (alloc_tag),
      .expect_tag_o        (expect_tag),
      .tag_o               (model_tag),
      .end_o               (model_end),
      .cut_o               (model_cut)
  );

  // Each block carries its allocation tag in the line bits of its start PC,
  // where truncation never writes.
  always_comb begin
    alloc_block                          = '0;
    alloc_block.valid                    = 1'b1;
    alloc_block.ftq_idx                  = tail;
    alloc_block.lap                      = tail_lap;
    alloc_block.start_pc[LineOffW+:TagW] = alloc_tag;
    alloc_block.end_offset               = alloc_end_i;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                     init_q = 1'b1;
  gz_ftq_idx_t              commit_prev_q;
  logic        [CountW-1:0] restart_range;
  logic        [CountW-1:0] commit_range;
  logic        [  TagW-1:0] taken_tag;
  gz_ftq_idx_t              youngest;
  logic                     drain_hold;
  logic        [  CountW:0] drain_cycles_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_prev_q <= '0;
    else commit_prev_q <= commit_idx_i;
  end

`ifdef GZ_FORMAL_RESTART_WIDE
  assign restart_range = model_count;
`else
  assign restart_range = model_fetched_count;
`endif

`ifdef GZ_FORMAL_COMMIT_WIDE
  assign commit_range = model_count;
`else
  assign commit_range = model_fetched_count;
`endif

  // the restart position is given to the FTQ a cycle ahead
  gz_ftq_idx_t restart_ahead_q;

  always_ff @(posedge clk_i) restart_ahead_q <= restart_ahead_idx_i;

  always_comb begin
    if (init_q) assume (!rst_ni);

    if (rst_ni) begin
      // first trap
      if (restart_first_i) assume (restart_i && !model_started);
      if (!model_started) assume (!restart_i || restart_first_i);

      // handshakes of the FTQ ports
      if (alloc_i) assume (!full && (model_started || restart_first_i));
      if (take_i) assume (!bypass || alloc_i);

      // Redirect positions name fetched entries, and an override or a cut an
      // allocated one. A cut may keep the next entry when it is allocated. A
      // rewind names a fetched entry, older than an override of the same
      // cycle or kept by a cut, and comes with no other restart.
      if (restart_refetch_i) assume (restart_i && !restart_first_i && !restart_cut_i);
      if (restart_cut_i) assume (restart_i && !restart_first_i);
      if (restart_keep_i) begin
        assume (restart_cut_i);
        assume (age(restart_pos_i.ftq_idx, model_head) + 1'b1 < wide_t'(model_count));
      end
      if (restart_i && !restart_first_i) begin
        assume (restart_pos_i.ftq_idx == restart_ahead_q);
        assume (restart_pos_i.ftq_idx < Entries);
        if (restart_refetch_i || restart_cut_i)
          assume (age(restart_pos_i.ftq_idx, model_head) < wide_t'(model_count));
        else assume (age(restart_pos_i.ftq_idx, model_head) < wide_t'(restart_range));
        assume (age(commit_idx_i, model_head) <= age(restart_pos_i.ftq_idx, model_head));
      end
      if (rewind_i) begin
        assume (model_started && !restart_first_i && rewind_idx_i < Entries);
        assume (age(rewind_idx_i, model_head) < wide_t'(model_fetched_count));
        assume (age(commit_idx_i, model_head) <= age(rewind_idx_i, model_head));
        if (restart_i) begin
          assume (restart_refetch_i || restart_cut_i);
          if (restart_refetch_i)
            assume (age(rewind_idx_i, model_head) < age(restart_pos_i.ftq_idx, model_head));
          else
            assume (age(rewind_idx_i, model_head) <=
                    age(restart_pos_i.ftq_idx, model_head) + wide_t'(restart_keep_i));
        end
      end

      // commit index
      if (model_count == '0) begin
        assume (commit_idx_i == model_head);
      end else begin
        assume (commit_idx_i < Entries);
        assume (age(commit_idx_i, model_head) < wide_t'(commit_range));
        assume (age(commit_idx_i, model_head) >= age(commit_prev_q, model_head));
      end

      assume (read_idx_i < Entries);
      for (int lane = 0; lane < 2; lane++) begin
        if (record_valid_i[lane]) assume (record_idx_i[lane] < Entries);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic refetch_own;

  assign taken_tag   = bypass ? alloc_tag : fetch_block.start_pc[LineOffW+:TagW];
  assign refetch_own = restart_i && restart_refetch_i && fetch_idx == restart_pos_i.ftq_idx;

  assign youngest = advance(model_head, model_count - 1'b1);
  assign drain_hold = train_ready_i && !restart_i && !alloc_i &&
                      model_count > 1 && commit_idx_i == youngest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_cycles_q <= '0;
    else drain_cycles_q <= drain_hold ? drain_cycles_q + 1'b1 : '0;
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      // pointer order
      p_head : assert (head == model_head);
      p_tail : assert (tail == view_tail);
      p_fetch : assert (fetch_idx == view_fetch);
      p_bypass : assert (bypass == (view_fetched_count == view_count));
      p_order : assert (model_fetched_count <= model_count && model_count <= Entries);

      // count and full
      p_count : assert (count == model_count && count <= Entries);
      p_full : assert (full == (view_count == Entries));
      p_alloc_free_entry : assert (!alloc_i || !view_valid[tail]);

      // restart
      if (restart_i && !restart_first_i) begin
        p_restart_tail :
        assert (tail == advance(restart_pos_i.ftq_idx, CountW'(1) + CountW'(restart_keep_i)));
        if (!restart_refetch_i && !restart_cut_i && !rewind_i) begin
          p_restart_fetch :
          assert (fetch_idx == advance(restart_pos_i.ftq_idx, CountW'(1)) && bypass);
        end
        p_restart_full :
        assert (full == (age(restart_pos_i.ftq_idx, head) + 1'b1 + wide_t'(restart_keep_i) ==
                         wide_t'(Entries)));
      end

      // freeing and the training read
      p_free_when_allowed : assert (train_valid == model_free);
      if (train_valid) begin
        p_free_rule :
        assert (train_ready_i && commit_idx_i != head && model_valid[head] && model_fetched[head]);
        p_train_entry :
        assert (train_idx == head && train_block.start_pc[LineOffW+:TagW] == model_tag[head]);
        p_train_cut :
        assert (train_cut == model_cut[head] && train_block.end_offset == model_end[head]);
      end

      // Fetch order. An overridden entry that fetch takes again in the
      // override cycle is presented by gz_nextpc from its stage register,
      // because the FTQ rewrites it on that edge.
      if (take_i && !refetch_own) begin
        p_fetch_next : assert (taken_tag == expect_tag && !view_fetched[view_fetch]);
        if (bypass) p_bypass_entry : assert (alloc_i && fetch_idx == tail);
      end
      if (!bypass && !refetch_own) begin
        p_fetch_block : assert (fetch_block.start_pc[LineOffW+:TagW] == model_tag[fetch_idx]);
      end
      if (model_valid[read_idx_i]) begin
        p_stored_block : assert (read_line[LineOffW+:TagW] == model_tag[read_idx_i]);
      end

      // progress
      p_drain : assert (drain_cycles_q < Entries);
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  always_comb begin
    if (rst_ni && !init_q) begin
      c_full : cover (full && !restart_i);
      c_wrapped_full : cover (full && !restart_i && head == gz_ftq_idx_t'(Entries - 1));
      c_restart_full_youngest :
      cover (restart_i && !restart_first_i && model_count == Entries && age(
          restart_pos_i.ftq_idx, head
      ) == wide_t'(Entries - 1));
      c_restart_take : cover (restart_i && !restart_first_i && take_i);
      c_restart_free : cover (restart_i && !restart_first_i && train_valid);
      c_train_cut : cover (train_valid && train_cut);
      c_drain : cover (drain_cycles_q == Entries - 1);
      c_refetch_own : cover (refetch_own && take_i);
      c_refetch_unfetched : cover (restart_i && restart_refetch_i && !refetch_own && !bypass);
      c_rewind : cover (rewind_i && take_i);
      c_rewind_override : cover (rewind_i && restart_i);
      c_cut_unfetched : cover (restart_i && restart_cut_i && !bypass);
      c_cut_keep : cover (restart_i && restart_keep_i && take_i);
    end
  end

endmodule
