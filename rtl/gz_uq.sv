// =============================================================================
// gz_uq.sv: micro-op queue, back-end port and policy CSRs
// =============================================================================

// The queue is made of one bank for each lane, so slot s sits in bank s mod 8
// at row s / 8. Because the depth is a multiple of the lane count, a write or
// read of up to one bundle touches each bank at most once, and the bundle is
// lined up with the banks by one rotation.
module gz_uq #(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             bundle_t    = gz_pkg::gz_bundle_t,
    parameter type             uop_t       = gz_pkg::gz_uop_t,
    parameter type             csr_req_t   = gz_pkg::gz_csr_req_t,
    parameter type             csr_rsp_t   = gz_pkg::gz_csr_rsp_t,
    parameter type             policy_t    = gz_pkg::gz_policy_t,
    parameter type             flush_req_t = gz_pkg::gz_flush_req_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // global
    input logic                flush_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,

    // decode
    input  bundle_t dec_bundle_i,
    output logic    dec_bundle_ready_o,

    // back end, with nothing presented while a registered trap waits
    output bundle_t uop_o,
    input  logic    uop_ready_i,
    input  logic    trap_hold_i,

    // policy CSRs
    input  csr_req_t   csr_req_i,
    output logic       csr_req_ready_o,
    output csr_rsp_t   csr_rsp_o,
    output policy_t    policy_o,
    output flush_req_t flush_req_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.DeliverWidth;
  localparam int unsigned Entries = Cfg.UqEntries;
  localparam int unsigned Rows = Entries / Lanes;
  localparam int unsigned BankW = $clog2(Lanes);
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);

  if (Entries % Lanes != 0 || Lanes != 2 ** BankW || Rows < 2) begin : g_bad_shape
    $error("gz_uq: %0d entries do not split into %0d banks", Entries, Lanes);
  end

  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;

  function automatic row_t row_next(input row_t row);
    return (row == row_t'(Rows - 1)) ? '0 : row + 1'b1;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  bank_t                  wr_bank_q;
  row_t                   wr_row_q;
  bank_t                  rd_bank_q;
  row_t                   rd_row_q;
  logic  [    CountW-1:0] count_q;
  uop_t                   store_q     [Lanes][Rows];
  logic  [     Lanes-1:0] out_valid_q;
  uop_t  [     Lanes-1:0] out_uop_q;

  // ===========================================================================
  // Input
  // ===========================================================================

  // Ready needs room for a whole bundle and does not look at this cycle's
  // read, to keep the back-end ready out of the decode handshake. A flush
  // does not gate the write, because the flush clears the count and the
  // output register, so whatever is written in that cycle is never read.
  logic                   in_take;
  logic  [LaneCountW-1:0] in_lanes;
  logic  [LaneCountW-1:0] in_count;

  // the valid lanes are a thermometer code, so the count is its top lane
  always_comb begin
    logic [Lanes:0] valid;
    valid    = {1'b0, dec_bundle_i.valid};
    in_lanes = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (valid[lane] && !valid[lane+1]) in_lanes = in_lanes | LaneCountW'(lane + 1);
    end
  end

  always_comb begin
    dec_bundle_ready_o = count_q <= CountW'(Entries - Lanes);
    in_take            = dec_bundle_i.valid[0] && dec_bundle_ready_o;
    in_count           = in_take ? in_lanes : '0;
  end

  // input lane k goes to bank (write bank + k), a row further on past the wrap
  uop_t [Lanes-1:0] bank_wdata;
  logic [Lanes-1:0] bank_we;
  row_t [Lanes-1:0] bank_wrow;

  always_comb begin
    for (int bank = 0; bank < Lanes; bank++) begin
      bank_t lane;
      lane             = bank_t'(bank) - wr_bank_q;
      bank_wdata[bank] = dec_bundle_i.uop[lane];
      bank_we[bank]    = in_take && dec_bundle_i.valid[lane];
      bank_wrow[bank]  = (bank_t'(bank) < wr_bank_q) ? row_next(wr_row_q) : wr_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Lanes; bank++) begin
      if (bank_we[bank]) store_q[bank][bank_wrow[bank]] <= bank_wdata[bank];
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  // Read lane k takes slot (read pointer + k). A slot past the stored count
  // holds this cycle's input, which is taken from the write data instead, so
  // an empty queue adds no cycle.
  // The output count is the stored count plus the input, clamped to a
  // bundle. Below a bundle the stored count fits the bank field, so the
  // clamp needs only a short sum.
  logic                     out_free;
  logic                     stored_bundle;
  logic    [LaneCountW-1:0] short_avail;
  logic    [LaneCountW-1:0] out_count;
  uop_t    [     Lanes-1:0] bank_rdata;
  bundle_t                  out_next;

  always_comb begin
    out_free      = !out_valid_q[0] || (uop_ready_i && !trap_hold_i);
    stored_bundle = count_q >= CountW'(Lanes);
    short_avail   = LaneCountW'(count_q[BankW-1:0]) + in_count;
    if (!out_free) out_count = '0;
    else if (stored_bundle || short_avail >= LaneCountW'(Lanes)) out_count = LaneCountW'(Lanes);
    else out_count = short_avail;

    for (int bank = 0; bank < Lanes; bank++) begin
      bank_t lane;
      row_t  row;
      uop_t  stored;
      lane   = bank_t'(bank) - rd_bank_q;
      row    = (bank_t'(bank) < rd_bank_q) ? row_next(rd_row_q) : rd_row_q;
      stored = '0;
      for (int index = 0; index < Rows; index++) begin
        if (row == row_t'(index)) stored = store_q[bank][index];
      end
      bank_rdata[bank] = (CountW'(lane) < count_q) ? stored : bank_wdata[bank];
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      out_next.uop[lane]   = bank_rdata[bank_t'(lane)+rd_bank_q];
      out_next.valid[lane] = LaneCountW'(lane) < out_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= '0;
    end else if (out_free) begin
      out_valid_q <= out_next.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) out_uop_q <= out_next.uop;
  end

  always_comb begin
    uop_o.uop   = out_uop_q;
    uop_o.valid = (flush_i || trap_hold_i) ? '0 : out_valid_q;
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  function automatic logic [BankW+RowW-1:0] advance(input bank_t bank, input row_t row,
                                                    input logic [LaneCountW-1:0] step);
    logic [BankW:0] sum;
    sum = {1'b0, bank} + (BankW + 1)'(step);
    return {sum[BankW] ? row_next(row) : row, sum[BankW-1:0]};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bank_q <= '0;
      wr_row_q  <= '0;
      rd_bank_q <= '0;
      rd_row_q  <= '0;
      count_q   <= '0;
    end else begin
      if (flush_i) begin
        wr_bank_q <= '0;
        wr_row_q  <= '0;
        rd_bank_q <= '0;
        rd_row_q  <= '0;
        count_q   <= '0;
      end else begin
        {wr_row_q, wr_bank_q} <= advance(wr_bank_q, wr_row_q, in_count);
        {rd_row_q, rd_bank_q} <= advance(rd_bank_q, rd_row_q, out_count);
        count_q               <= count_q + CountW'(in_count) - CountW'(out_count);
      end
    end
  end

  // ===========================================================================
  // Policy CSRs
  // ===========================================================================

  gz_uq_csr #(
      .Cfg        (Cfg),
      .csr_req_t  (csr_req_t),
      .csr_rsp_t  (csr_rsp_t),
      .policy_t   (policy_t),
      .flush_req_t(flush_req_t)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_req_i      (csr_req_i),
      .csr_req_ready_o(csr_req_ready_o),
      .csr_rsp_o      (csr_rsp_o),
      .policy_o       (policy_o),
      .flush_req_o    (flush_req_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic logic [FtqIdxW+HalfOffW-1:0] age_key(input gz_pos_t pos);
    return {gz_ftq_age(pos.ftq_idx, ftq_head_i, Cfg.FtqEntries), pos.offset};
  endfunction

  function automatic logic packed_lanes(input logic [Lanes-1:0] valid);
    return ((valid + 1'b1) & valid) == '0;
  endfunction

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(in_count) <= Entries)
  else $error("gz_uq: overflow, %0d stored and %0d written", count_q, in_count);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count) <= 32'(count_q) + 32'(in_count))
  else $error("gz_uq: underflow");

  a_rows_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wr_row_q) < Rows && 32'(rd_row_q) < Rows)
  else $error("gz_uq: row pointer past the last row");

  a_input_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_lanes) == $countones(
      dec_bundle_i.valid
  ))
  else $error("gz_uq: input count %0d for lanes %b", in_lanes, dec_bundle_i.valid);

  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |uop_o.valid && !uop_ready_i |=> $stable(
      out_valid_q
  ) && $stable(
      out_uop_q
  ))
  else $error("gz_uq: output bundle changed before it was taken");

  a_output_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packed_lanes(uop_o.valid))
  else $error("gz_uq: output lanes with a gap %b", uop_o.valid);

  a_input_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packed_lanes(dec_bundle_i.valid))
  else $error("gz_uq: input lanes with a gap %b", dec_bundle_i.valid);

  for (genvar lane = 1; lane < Lanes; lane++) begin : g_order_check
    a_program_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) uop_o.valid[lane] |-> age_key(
        uop_o.uop[lane-1].pos
    ) <= age_key(
        uop_o.uop[lane].pos
    ))
    else $error("gz_uq: lane %0d older than lane %0d", lane, lane - 1);
  end
`endif

endmodule
