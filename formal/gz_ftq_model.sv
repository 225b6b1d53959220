// =============================================================================
// gz_ftq_model.sv: FTQ reference model for proofs and benches
// =============================================================================

// The model keeps one allocated and one fetched bit per entry and numbers
// every allocation with a tag, so the checks can name the entry and the block
// that each port must show. The view outputs hold the state after a restart of
// the current cycle, which is what allocation and fetch see.
module gz_ftq_model #(
    parameter  int unsigned Entries = 4,
    parameter  int unsigned TagW    = 4,
    localparam int unsigned CountW  = $clog2(Entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 restart_i,
    input logic                 restart_first_i,
    input gz_pkg::gz_pos_t      restart_pos_i,
    input logic                 restart_survive_i,
    input logic                 restart_refetch_i,
    input logic                 restart_keep_i,
    input logic                 rewind_i,
    input gz_pkg::gz_ftq_idx_t  rewind_idx_i,
    input logic                 alloc_i,
    input gz_pkg::gz_half_off_t alloc_end_i,
    input logic                 take_i,
    input gz_pkg::gz_ftq_idx_t  commit_idx_i,
    input logic                 train_ready_i,

    output logic                                         started_o,
    output gz_pkg::gz_ftq_idx_t                          head_o,
    output logic                 [Entries-1:0]           valid_o,
    output logic                 [Entries-1:0]           fetched_o,
    output logic                 [ CountW-1:0]           count_o,
    output logic                 [ CountW-1:0]           fetched_count_o,
    output logic                 [Entries-1:0]           view_valid_o,
    output logic                 [Entries-1:0]           view_fetched_o,
    output logic                 [ CountW-1:0]           view_count_o,
    output logic                 [ CountW-1:0]           view_fetched_count_o,
    output gz_pkg::gz_ftq_idx_t                          view_tail_o,
    output gz_pkg::gz_ftq_idx_t                          view_fetch_o,
    output logic                                         free_o,
    output logic                 [   TagW-1:0]           alloc_tag_o,
    output logic                 [   TagW-1:0]           expect_tag_o,
    output logic                 [Entries-1:0][TagW-1:0] tag_o,
    output gz_pkg::gz_half_off_t [Entries-1:0]           end_o,
    output logic                 [Entries-1:0]           cut_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Index helpers
  // ===========================================================================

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

  function automatic logic [CountW-1:0] ones(input logic [Entries-1:0] bits);
    logic [CountW-1:0] total;
    total = '0;
    for (int entry = 0; entry < Entries; entry++) total = total + CountW'(bits[entry]);
    return total;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic                                 started_q;
  gz_ftq_idx_t                          head_q;
  logic         [Entries-1:0]           valid_q;
  logic         [Entries-1:0]           fetched_q;
  logic         [   TagW-1:0]           next_tag_q;
  logic         [Entries-1:0][TagW-1:0] tag_q;
  gz_half_off_t [Entries-1:0]           end_q;
  logic         [Entries-1:0]           cut_q;

  // ===========================================================================
  // View after a restart
  // ===========================================================================

  // An override fetches its own entry again and a rewind every entry from
  // its own on, so the fetched set stays a run from the head. A cut that
  // keeps the next entry frees from the one after it. The next block taken is
  // the oldest unfetched entry, or the one allocated now.

  logic         [Entries-1:0]           view_valid;
  logic         [Entries-1:0]           view_fetched;
  logic         [   TagW-1:0]           view_expect;
  logic                                 free;

  always_comb begin
    view_valid   = valid_q;
    view_fetched = fetched_q;
    if (restart_i && restart_first_i) begin
      view_valid   = '0;
      view_fetched = '0;
    end else if (restart_i) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (age(gz_ftq_idx_t'(entry), head_q) >
            age(restart_pos_i.ftq_idx, head_q) + wide_t'(restart_keep_i)) begin
          view_valid[entry]   = 1'b0;
          view_fetched[entry] = 1'b0;
        end
      end
      if (restart_refetch_i) view_fetched[restart_pos_i.ftq_idx] = 1'b0;
    end
    if (rewind_i) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (age(gz_ftq_idx_t'(entry), head_q) >= age(rewind_idx_i, head_q)) begin
          view_fetched[entry] = 1'b0;
        end
      end
    end
    if (ones(view_fetched) == ones(view_valid)) view_expect = next_tag_q;
    else view_expect = tag_q[advance(head_q, ones(view_fetched))];

    free = train_ready_i && valid_q[head_q] && (commit_idx_i != head_q);
  end

  assign started_o            = started_q;
  assign head_o               = head_q;
  assign valid_o              = valid_q;
  assign fetched_o            = fetched_q;
  assign count_o              = ones(valid_q);
  assign fetched_count_o      = ones(fetched_q);
  assign view_valid_o         = view_valid;
  assign view_fetched_o       = view_fetched;
  assign view_count_o         = ones(view_valid);
  assign view_fetched_count_o = ones(view_fetched);
  assign view_tail_o          = advance(head_q, ones(view_valid));
  assign view_fetch_o         = advance(head_q, ones(view_fetched));
  assign free_o               = free;
  assign alloc_tag_o          = next_tag_q;
  assign expect_tag_o         = view_expect;
  assign tag_o                = tag_q;
  assign end_o                = end_q;
  assign cut_o                = cut_q;

  // ===========================================================================
  // Update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      head_q     <= '0;
      valid_q    <= '0;
      fetched_q  <= '0;
      next_tag_q <= '0;
    end else begin
      logic [Entries-1:0] valid_next;
      logic [Entries-1:0] fetched_next;
      valid_next   = view_valid;
      fetched_next = view_fetched;

      if (free) begin
        valid_next[head_q]   = 1'b0;
        fetched_next[head_q] = 1'b0;
        head_q <= advance(head_q, CountW'(1));
      end

      if (alloc_i) begin
        valid_next[view_tail_o] = 1'b1;
        next_tag_q <= next_tag_q + 1'b1;
      end

      if (take_i) fetched_next[view_fetch_o] = 1'b1;

      valid_q   <= valid_next;
      fetched_q <= fetched_next;
      if (restart_i && restart_first_i) started_q <= 1'b1;
    end
  end

  // Tags, end offsets and cut flags matter only while an entry is allocated.
  always_ff @(posedge clk_i) begin
    if (restart_i && !restart_first_i) begin
      end_q[restart_pos_i.ftq_idx] <= restart_pos_i.offset;
      cut_q[restart_pos_i.ftq_idx] <= !restart_survive_i;
    end
    if (restart_i && restart_keep_i) end_q[advance(restart_pos_i.ftq_idx, CountW'(1))] <= '0;
    if (alloc_i) begin
      tag_q[view_tail_o] <= next_tag_q;
      end_q[view_tail_o] <= alloc_end_i;
      cut_q[view_tail_o] <= 1'b0;
    end
  end

endmodule
