// =============================================================================
// gz_ftq_sva.sv: FTQ ordering properties as concurrent assertions
// =============================================================================

module gz_ftq_sva
  import gz_pkg::*;
#(
    parameter  int unsigned Entries = 4,
    parameter  int unsigned TagW    = 4,
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // FTQ ports
    input logic                      restart_i,
    input logic                      restart_first_i,
    input gz_pos_t                   restart_pos_i,
    input logic                      alloc_i,
    input logic                      take_i,
    input gz_ftq_idx_t               commit_idx_i,
    input logic                      train_ready_i,
    input gz_ftq_idx_t               read_idx_i,
    input logic                      full_i,
    input gz_ftq_idx_t               tail_i,
    input logic                      bypass_i,
    input gz_ftq_idx_t               fetch_idx_i,
    input logic         [  TagW-1:0] fetch_tag_i,
    input logic         [  TagW-1:0] read_tag_i,
    input logic                      train_valid_i,
    input gz_ftq_idx_t               train_idx_i,
    input logic         [  TagW-1:0] train_tag_i,
    input gz_half_off_t              train_end_i,
    input logic                      train_cut_i,
    input gz_ftq_idx_t               head_i,
    input logic         [CountW-1:0] count_i,

    // reference model
    input gz_ftq_idx_t                          model_head_i,
    input logic         [Entries-1:0]           model_valid_i,
    input logic         [Entries-1:0]           model_fetched_i,
    input logic         [ CountW-1:0]           model_count_i,
    input logic         [ CountW-1:0]           model_fetched_count_i,
    input logic         [Entries-1:0]           view_valid_i,
    input logic         [ CountW-1:0]           view_count_i,
    input logic         [ CountW-1:0]           view_fetched_count_i,
    input gz_ftq_idx_t                          view_tail_i,
    input gz_ftq_idx_t                          view_fetch_i,
    input logic                                 model_free_i,
    input logic         [   TagW-1:0]           alloc_tag_i,
    input logic         [   TagW-1:0]           expect_tag_i,
    input logic         [Entries-1:0][TagW-1:0] model_tag_i,
    input gz_half_off_t [Entries-1:0]           model_end_i,
    input logic         [Entries-1:0]           model_cut_i
);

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

  int unsigned            errors = 0;

  logic                   restart_at;
  logic        [TagW-1:0] taken_tag;
  gz_ftq_idx_t            youngest;
  logic                   drain_hold;

  assign restart_at = restart_i && !restart_first_i;
  assign taken_tag = bypass_i ? alloc_tag_i : fetch_tag_i;
  assign youngest = advance(model_head_i, model_count_i - 1'b1);
  assign drain_hold = train_ready_i && !restart_i && !alloc_i &&
                      model_count_i > 1 && commit_idx_i == youngest;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Pointer order
  // ===========================================================================

  p_head :
  assert property (head_i == model_head_i)
  else begin
    errors++;
    $error("p_head: head %0d, model %0d", head_i, model_head_i);
  end

  p_tail :
  assert property (tail_i == view_tail_i)
  else begin
    errors++;
    $error("p_tail: tail %0d, model %0d", tail_i, view_tail_i);
  end

  p_fetch :
  assert property (fetch_idx_i == view_fetch_i)
  else begin
    errors++;
    $error("p_fetch: fetch %0d, model %0d", fetch_idx_i, view_fetch_i);
  end

  p_bypass :
  assert property (bypass_i == (view_fetched_count_i == view_count_i))
  else begin
    errors++;
    $error("p_bypass: bypass %0d", bypass_i);
  end

  p_order :
  assert property (model_fetched_count_i <= model_count_i && model_count_i <= Entries)
  else begin
    errors++;
    $error("p_order: model counts out of order");
  end

  // ===========================================================================
  // Count and full
  // ===========================================================================

  p_count :
  assert property (count_i == model_count_i && count_i <= Entries)
  else begin
    errors++;
    $error("p_count: count %0d, model %0d", count_i, model_count_i);
  end

  p_full :
  assert property (full_i == (view_count_i == Entries))
  else begin
    errors++;
    $error("p_full: full %0d with %0d entries", full_i, view_count_i);
  end

  p_alloc_free_entry :
  assert property (alloc_i |-> !view_valid_i[tail_i])
  else begin
    errors++;
    $error("p_alloc_free_entry: entry %0d is allocated", tail_i);
  end

  // ===========================================================================
  // Restart
  // ===========================================================================

  p_restart_tail :
  assert property (restart_at |-> tail_i == advance(restart_pos_i.ftq_idx, CountW'(1)))
  else begin
    errors++;
    $error("p_restart_tail: tail %0d", tail_i);
  end

  p_restart_fetch :
  assert property (restart_at |-> fetch_idx_i == advance(
      restart_pos_i.ftq_idx, CountW'(1)
  ) && bypass_i)
  else begin
    errors++;
    $error("p_restart_fetch: fetch %0d", fetch_idx_i);
  end

  p_restart_full :
  assert property (restart_at |-> full_i == (age(
      restart_pos_i.ftq_idx, head_i
  ) + 1'b1 == wide_t'(Entries)))
  else begin
    errors++;
    $error("p_restart_full: full %0d", full_i);
  end

  // the entries left are the position's own and every older one
  p_restart_count :
  assert property (restart_at && !alloc_i && !train_valid_i |=> wide_t'(count_i) == $past(
      age(restart_pos_i.ftq_idx, head_i)
  ) + 1'b1)
  else begin
    errors++;
    $error("p_restart_count: count %0d", count_i);
  end

  // ===========================================================================
  // Freeing and the training read
  // ===========================================================================

  p_free_when_allowed :
  assert property (train_valid_i == model_free_i)
  else begin
    errors++;
    $error("p_free_when_allowed: train_valid %0d", train_valid_i);
  end

  p_free_rule :
  assert property (train_valid_i |-> train_ready_i && commit_idx_i != head_i &&
                   model_valid_i[head_i] && model_fetched_i[head_i])
  else begin
    errors++;
    $error("p_free_rule: entry %0d freed early", head_i);
  end

  p_head_moves :
  assert property (train_valid_i |=> head_i == advance($past(head_i), CountW'(1)))
  else begin
    errors++;
    $error("p_head_moves: head %0d", head_i);
  end

  p_head_holds :
  assert property (!train_valid_i |=> head_i == $past(head_i))
  else begin
    errors++;
    $error("p_head_holds: head %0d", head_i);
  end

  p_train_entry :
  assert property (train_valid_i |-> train_idx_i == head_i && train_tag_i == model_tag_i[head_i])
  else begin
    errors++;
    $error("p_train_entry: entry %0d", train_idx_i);
  end

  p_train_cut :
  assert property (train_valid_i |->
                   train_cut_i == model_cut_i[head_i] && train_end_i == model_end_i[head_i])
  else begin
    errors++;
    $error("p_train_cut: entry %0d", head_i);
  end

  // ===========================================================================
  // Fetch order
  // ===========================================================================

  p_fetch_next :
  assert property (take_i |-> taken_tag == expect_tag_i)
  else begin
    errors++;
    $error("p_fetch_next: tag %0d, expected %0d", taken_tag, expect_tag_i);
  end

  p_bypass_entry :
  assert property (take_i && bypass_i |-> alloc_i && fetch_idx_i == tail_i)
  else begin
    errors++;
    $error("p_bypass_entry: fetch %0d tail %0d", fetch_idx_i, tail_i);
  end

  p_fetch_block :
  assert property (!bypass_i |-> fetch_tag_i == model_tag_i[fetch_idx_i])
  else begin
    errors++;
    $error("p_fetch_block: entry %0d", fetch_idx_i);
  end

  p_stored_block :
  assert property (model_valid_i[read_idx_i] |-> read_tag_i == model_tag_i[read_idx_i])
  else begin
    errors++;
    $error("p_stored_block: entry %0d", read_idx_i);
  end

  // ===========================================================================
  // Progress
  // ===========================================================================

  p_drain :
  assert property (not (drain_hold [* Entries]))
  else begin
    errors++;
    $error("p_drain: no progress in %0d cycles", Entries);
  end

endmodule
