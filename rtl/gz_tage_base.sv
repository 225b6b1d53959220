// =============================================================================
// gz_tage_base.sv: bimodal TAGE base, a counter a halfword
// =============================================================================

// Each counter is written alone through the bit mask of the register file, so
// a training never rewrites the other counters of its row from an old copy.
module gz_tage_base #(
    parameter  type         btb_rsp_t = gz_pkg::gz_btb_rsp_t,
    parameter  int unsigned Lines     = 256,
    localparam int unsigned LineW     = $clog2(Lines),
    localparam int unsigned CtrW      = 2
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // P0 read of both regions of a line
    input logic             re_i,
    input logic [LineW-1:0] raddr_i,

    // P1: the row had been swept when it was read
    input logic p1_valid_i,
    input logic p1_swept_i,

    // P2 pick by the first two conditionals of the BTB answer
    input  gz_pkg::gz_half_off_t                                   start_offset_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind, offset and valid of each hit are used
    input  btb_rsp_t                                               btb_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 [gz_pkg::CondSlots-1:0]           seen_o,
    output gz_pkg::gz_half_off_t [gz_pkg::CondSlots-1:0]           offset_o,
    output logic                 [gz_pkg::CondSlots-1:0][CtrW-1:0] ctr_o,

    // training, or the sweep clearing a whole row
    input logic                                                   sweep_i,
    input logic                 [            LineW-1:0]           waddr_i,
    input logic                 [gz_pkg::CondSlots-1:0]           wslot_i,
    input gz_pkg::gz_half_off_t [gz_pkg::CondSlots-1:0]           woffset_i,
    input logic                 [gz_pkg::CondSlots-1:0][CtrW-1:0] wctr_i
);

  import gz_pkg::*;

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned Banks = 2;
  localparam int unsigned BankHalfs = LineHalfs / Banks;
  localparam int unsigned RowW = LineHalfs * CtrW;
  localparam int unsigned Hits = BtbHits;
  localparam int unsigned Slots = CondSlots;
  localparam logic [CtrW-1:0] CtrWeakNotTaken = CtrW'(1);

  if (LineHalfs != 32 || Slots != 2 || Hits % Banks != 0) begin : g_bad_shape
    $error("gz_tage_base: %0d halfwords a line and %0d slots are not supported", LineHalfs, Slots);
  end

  typedef logic [CtrW-1:0] ctr_t;

  // ===========================================================================
  // Row
  // ===========================================================================

  // One row holds both regions of the line, region 0 in the low half, so the
  // mask covers the two counters of a training in one write.
  logic [RowW-1:0] row_rdata;
  logic            row_we;
  logic [RowW-1:0] row_wmask;
  logic [RowW-1:0] row_wdata;

  always_comb begin
    row_wmask = '0;
    row_wdata = '0;
    for (int unsigned half = 0; half < LineHalfs; half++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (wslot_i[slot] && woffset_i[slot] == HalfOffW'(half)) begin
          row_wmask[half*CtrW+:CtrW] = '1;
          row_wdata[half*CtrW+:CtrW] = wctr_i[slot];
        end
      end
    end
    if (sweep_i) begin
      row_wmask = '1;
      row_wdata = {LineHalfs{CtrWeakNotTaken}};
    end
    row_we = sweep_i || (|wslot_i);
  end

  gz_ram_1r1w #(
      .Depth(Lines),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(row_rdata),
      .we_i   (row_we),
      .waddr_i(waddr_i),
      .wdata_i(row_wdata),
      .wmask_i(row_wmask)
  );

  // ===========================================================================
  // P1 to P2
  // ===========================================================================

  ctr_t [LineHalfs-1:0] p2_line_q;
  logic                 p2_swept_q;

  always_ff @(posedge clk_i) begin
    if (p1_valid_i) begin
      p2_line_q  <= row_rdata;
      p2_swept_q <= p1_swept_i;
    end
  end

  // ===========================================================================
  // P2: conditional ranks
  // ===========================================================================

  // The ranks follow the block rules of P2 in gz_nextpc: the first and second
  // conditional at or after the start offset, the index breaking a tie. The
  // BTB answers bank b in hits b * BankWays to b * BankWays + BankWays - 1,
  // each at an offset of its own region, so only hits of one bank are
  // compared. Each hit picks its counter from its region beside the compares,
  // and the rank only selects.
  localparam int unsigned BankWays = Hits / Banks;

  gz_half_off_t [Hits-1:0] offset;
  logic         [Hits-1:0] cond;
  ctr_t         [Hits-1:0] hit_ctr;
  logic         [Hits-1:0] first_cond;
  logic         [Hits-1:0] second_cond;

  always_comb begin
    for (int a = 0; a < Hits; a++) begin
      logic [HalfOffW-2:0] half;
      half = btb_rsp_i.slot[a].offset[HalfOffW-2:0];
      offset[a] = {1'(a / BankWays), half};
      cond[a] = btb_rsp_i.valid && btb_rsp_i.slot[a].valid &&
          btb_rsp_i.slot[a].kind == CfiCond && offset[a] >= start_offset_i;
      hit_ctr[a] = p2_swept_q ? p2_line_q[(a/BankWays)*BankHalfs+int'(half)] : CtrWeakNotTaken;
    end
    for (int a = 0; a < Hits; a++) begin
      logic [Hits-1:0] older_cond;
      for (int b = 0; b < Hits; b++) begin
        if (b / BankWays < a / BankWays) older_cond[b] = cond[b];
        else if (b / BankWays > a / BankWays || b == a) older_cond[b] = 1'b0;
        else
          older_cond[b] = cond[b] && (offset[b] < offset[a] || (offset[b] == offset[a] && b < a));
      end
      first_cond[a]  = cond[a] && older_cond == '0;
      second_cond[a] = cond[a] && gz_exactly_one_hit(older_cond);
    end
  end

  always_comb begin
    seen_o   = {|second_cond, |first_cond};
    offset_o = '0;
    ctr_o    = '0;
    for (int a = 0; a < Hits; a++) begin
      if (first_cond[a]) begin
        offset_o[0] = offset_o[0] | offset[a];
        ctr_o[0]    = ctr_o[0] | hit_ctr[a];
      end
      if (second_cond[a]) begin
        offset_o[1] = offset_o[1] | offset[a];
        ctr_o[1]    = ctr_o[1] | hit_ctr[a];
      end
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (!seen_o[slot]) ctr_o[slot] = CtrWeakNotTaken;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      first_cond
  ) && $onehot0(
      second_cond
  ))
  else $error("gz_tage_base: two hits share a conditional rank");

  a_ranks_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seen_o[1] |-> seen_o[0] && offset_o[0] <= offset_o[1])
  else $error("gz_tage_base: second conditional before the first");

  for (genvar a = 0; a < Hits; a++) begin : g_bank_check
    a_hit_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        btb_rsp_i.valid && btb_rsp_i.slot[a].valid |->
        btb_rsp_i.slot[a].offset[HalfOffW-1] == 1'(a / BankWays))
    else $error("gz_tage_base: BTB hit %0d outside the region of its bank", a);
  end

  a_one_counter_a_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sweep_i && (&wslot_i) |-> woffset_i[0] != woffset_i[1])
  else $error("gz_tage_base: both slots train one counter");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {re_i, sweep_i, wslot_i, p1_valid_i}
  ))
  else $error("gz_tage_base: control unknown");
`endif

endmodule
