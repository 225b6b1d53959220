// =============================================================================
// gz_ifetch_hit.sv: F1 tag compare, F2 register and report
// =============================================================================

module gz_ifetch_hit #(
    parameter  gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter  type             window_t = gz_pkg::gz_window_t,
    parameter  type             info_t   = gz_pkg::gz_fetch_info_t,
    localparam int unsigned     Ways     = Cfg.IcacheWays,
    localparam int unsigned     SetW     = $clog2(Cfg.IcacheSets),
    localparam int unsigned     WayW     = $clog2(Cfg.IcacheWays),
    localparam int unsigned     TagW     = gz_pkg::L2LineW - SetW,
    localparam int unsigned     PpnW     = gz_pkg::PpnW,
    localparam int unsigned     LineW    = gz_pkg::L2LineW,
    localparam int unsigned     DataW    = gz_pkg::WindowBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                drop_all_i,
    input logic                kill_i,
    input gz_pkg::gz_ftq_idx_t kill_idx_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,

    input  logic               f1_load_i,
    input  logic               f1_issue_i,
    input  window_t            f1_window_i,
    input  logic    [PpnW-1:0] f1_ppn_i,
    input  logic               f1_next_ok_i,
    input  logic    [PpnW-1:0] f1_next_ppn_i,
    input  logic               f1_uopc_i,
    output logic               f1_valid_o,

    input logic [Ways-1:0][ TagW-1:0] tag_read_i,
    input logic [Ways-1:0]            tag_valid_i,
    input logic [Ways-1:0][ TagW-1:0] next_tag_read_i,
    input logic [Ways-1:0]            next_tag_valid_i,
    input logic [Ways-1:0][DataW-1:0] data_read_i,

    input logic            inval_valid_i,
    input logic            inval_all_i,
    input logic [SetW-1:0] inval_set_i,
    input logic [WayW-1:0] inval_way_i,

    output logic                            fill_lookup_o,
    output logic                            fill_read_o,
    output logic                [LineW-1:0] fill_line_o,
    output logic                            fill_half_o,
    output logic                            fill_add_o,
    output gz_pkg::gz_ftq_idx_t             fill_user_o,
    input  logic                            fill_hit_i,
    input  logic                [DataW-1:0] fill_data_i,

    output logic            f2_valid_o,
    output logic            touch_o,
    output logic [SetW-1:0] touch_set_o,
    output logic [WayW-1:0] touch_way_o,

    output logic                push_valid_o,
    output logic                push_o,
    output window_t             push_window_o,
    output logic                push_miss_o,
    output logic    [LineW-1:0] push_line_o,

    output info_t fetch_info_o
);

  import gz_pkg::*;

  localparam int unsigned HalfBit = 5;

  function automatic logic killed(input gz_ftq_idx_t idx, input logic kill, input gz_ftq_idx_t head,
                                  input gz_ftq_idx_t limit);
    return kill && gz_ftq_at_or_after(idx, limit, head);
  endfunction

  // ===========================================================================
  // F1: tag compare and way select
  // ===========================================================================

  logic               f1_valid_q;
  window_t            f1_window_q;
  logic    [PpnW-1:0] f1_ppn_q;
  logic    [SetW-1:0] f1_set_q;
  logic               f1_uopc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q  <= 1'b0;
      f1_window_q <= '0;
      f1_ppn_q    <= '0;
      f1_set_q    <= '0;
      f1_uopc_q   <= 1'b0;
    end else begin
      // loaded without the port grant, which waits on the snoop compare
      f1_valid_q <= f1_issue_i;
      if (f1_load_i) begin
        f1_window_q <= f1_window_i;
        f1_ppn_q    <= f1_ppn_i;
        f1_set_q    <= f1_window_i.pc[LineOffW+SetW-1:LineOffW];
        f1_uopc_q   <= f1_uopc_i;
      end
    end
  end

  assign f1_valid_o = f1_valid_q;

  logic [ Ways-1:0] next_hit_way;
  logic [ Ways-1:0] next_same_page;
  logic [ Ways-1:0] next_next_page;
  logic             f1_next_hit;
  logic             f1_last_set;
  logic [ WayW-1:0] f1_next_way;
  logic [ Ways-1:0] hit_way;
  logic             f1_hit;
  logic [DataW-1:0] f1_data;
  logic [ WayW-1:0] f1_way;

  // The line after the last of a page is in the next page, which the ITLB
  // translates in this cycle from the page that F0 registered. The next
  // tags are compared with both frames and the result is selected, so the
  // late frame meets no mux before its compare.
  assign f1_last_set = f1_set_q == '1;

  always_comb begin
    f1_data     = '0;
    f1_way      = '0;
    f1_next_way = '0;
    for (int w = 0; w < int'(Ways); w++) begin
      hit_way[w] = tag_valid_i[w] && tag_read_i[w] == f1_ppn_q;
      next_same_page[w] = next_tag_read_i[w] == f1_ppn_q;
      next_next_page[w] = next_tag_read_i[w] == f1_next_ppn_i;
      next_hit_way[w] = next_tag_valid_i[w] && (f1_last_set ? next_next_page[w] : next_same_page[w]);
      if (hit_way[w]) begin
        f1_data = f1_data | data_read_i[w];
        f1_way  = f1_way | WayW'(w);
      end
      if (next_hit_way[w]) f1_next_way = f1_next_way | WayW'(w);
    end
  end

  assign f1_hit = f1_window_q.fault == FaultNone && hit_way != '0;
  assign f1_next_hit = f1_window_q.fault == FaultNone && next_hit_way != '0 &&
      (!f1_last_set || f1_next_ok_i);

  // A way invalidated after the tags were read still serves this window,
  // whose lookup began first, but is not reported to the micro-op cache.
  // Reports in the F0 and F1 cycles are caught here, and the one in the F2
  // cycle is the receiver's to match.
  logic            inval_q;
  logic            inval_all_q;
  logic [SetW-1:0] inval_set_q;
  logic [WayW-1:0] inval_way_q;
  logic            f1_stale;
  logic            f1_next_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q     <= 1'b0;
      inval_all_q <= 1'b0;
      inval_set_q <= '0;
      inval_way_q <= '0;
    end else begin
      inval_q     <= inval_valid_i;
      inval_all_q <= inval_all_i;
      inval_set_q <= inval_set_i;
      inval_way_q <= inval_way_i;
    end
  end

  function automatic logic names(input logic valid, input logic all, input logic [SetW-1:0] set,
                                 input logic [WayW-1:0] way, input logic [SetW-1:0] read_set,
                                 input logic [WayW-1:0] read_way);
    return valid && (all || (set == read_set && way == read_way));
  endfunction

  assign f1_stale = names(
      inval_q, inval_all_q, inval_set_q, inval_way_q, f1_set_q, f1_way
  ) || names(
      inval_valid_i, inval_all_i, inval_set_i, inval_way_i, f1_set_q, f1_way
  );
  assign f1_next_stale = names(
      inval_q, inval_all_q, inval_set_q, inval_way_q, f1_set_q + 1'b1, f1_next_way
  ) || names(
      inval_valid_i, inval_all_i, inval_set_i, inval_way_i, f1_set_q + 1'b1, f1_next_way
  );

  // ===========================================================================
  // F1: fill buffer lookup
  // ===========================================================================

  // The buffer is searched with the tags, and a hit reads its RAM in F1 for
  // the data in F2. A window served from it records its block as a user.
  logic f1_keep;

  assign f1_keep = f1_valid_q && !drop_all_i && !killed(
      f1_window_q.ftq_idx, kill_i, ftq_head_i, kill_idx_i
  );

  assign fill_lookup_o = f1_valid_q && f1_window_q.fault == FaultNone;
  assign fill_read_o = !f1_uopc_q;
  assign fill_line_o = {f1_ppn_q, f1_set_q};
  assign fill_half_o = f1_window_q.pc[HalfBit];
  assign fill_add_o = f1_keep && !f1_uopc_q && !f1_hit;
  assign fill_user_o = f1_window_q.ftq_idx;

  // ===========================================================================
  // F2: hit or miss into the queue
  // ===========================================================================

  logic                f2_valid_q;
  window_t             f2_window_q;
  logic                f2_hit_q;
  logic                f2_miss_q;
  logic    [LineW-1:0] f2_line_q;
  logic    [ WayW-1:0] f2_way_q;
  logic                f2_uopc_q;
  logic                f2_fill_q;
  logic                f2_next_hit_q;
  logic    [ WayW-1:0] f2_next_way_q;
  logic    [ PpnW-1:0] f2_next_ppn_q;
  logic                f2_report_hit_q;
  logic                f2_keep;

  assign f2_keep = f2_valid_q && !drop_all_i && !killed(
      f2_window_q.ftq_idx, kill_i, ftq_head_i, kill_idx_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q      <= 1'b0;
      f2_window_q     <= '0;
      f2_hit_q        <= 1'b0;
      f2_miss_q       <= 1'b0;
      f2_line_q       <= '0;
      f2_way_q        <= '0;
      f2_uopc_q       <= 1'b0;
      f2_fill_q       <= 1'b0;
      f2_next_hit_q   <= 1'b0;
      f2_next_way_q   <= '0;
      f2_next_ppn_q   <= '0;
      f2_report_hit_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_keep;
      if (f1_valid_q) begin
        f2_window_q      <= f1_window_q;
        f2_window_q.data <= f1_hit ? f1_data : '0;
        f2_hit_q         <= f1_hit;
        f2_miss_q        <= f1_window_q.fault == FaultNone && !f1_hit && !fill_hit_i;
        f2_line_q        <= {f1_ppn_q, f1_set_q};
        f2_way_q         <= f1_way;
        f2_uopc_q        <= f1_uopc_q;
        f2_fill_q        <= !f1_hit && fill_hit_i;
        f2_next_hit_q    <= f1_next_hit && !f1_next_stale;
        f2_next_way_q    <= f1_next_way;
        f2_next_ppn_q    <= f1_last_set ? f1_next_ppn_i : f1_ppn_q;
        f2_report_hit_q  <= f1_hit && !f1_stale;
      end
    end
  end

  assign f2_valid_o   = f2_valid_q;
  assign touch_o      = f2_valid_q && f2_hit_q;
  assign touch_set_o  = f2_line_q[SetW-1:0];
  assign touch_way_o  = f2_way_q;

  assign push_valid_o = f2_valid_q && !f2_uopc_q;
  assign push_o       = f2_keep && !f2_uopc_q;
  assign push_miss_o  = f2_miss_q;
  assign push_line_o  = f2_line_q;

  always_comb begin
    push_window_o = f2_window_q;
    if (f2_fill_q) push_window_o.data = fill_data_i;
  end

  // ===========================================================================
  // F2: report to the micro-op cache
  // ===========================================================================

  // one report a block, at F2 of its first window
  always_comb begin
    fetch_info_o             = '0;
    fetch_info_o.valid       = f2_keep && f2_window_q.block_first;
    fetch_info_o.ftq_idx     = f2_window_q.ftq_idx;
    fetch_info_o.itlb_ok     = f2_window_q.fault == FaultNone;
    fetch_info_o.hit         = f2_report_hit_q;
    fetch_info_o.way         = f2_way_q;
    fetch_info_o.next_hit    = f2_next_hit_q;
    fetch_info_o.next_way    = f2_next_way_q;
    fetch_info_o.fill_buffer = f2_fill_q;
    fetch_info_o.ppn         = f2_line_q[LineW-1:SetW];
    fetch_info_o.next_ppn    = f2_next_ppn_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the way select ORs the hit ways together
  a_one_hit_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_valid_q |-> $onehot0(
      hit_way
  ) && $onehot0(
      next_hit_way
  ))
  else $error("gz_ifetch_hit: line %h valid in more than one way", {f1_ppn_q, f1_set_q});
`endif

endmodule
