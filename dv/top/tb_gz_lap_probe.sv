// =============================================================================
// tb_gz_lap_probe.sv: lap of every decoded copy against the FTQ
// =============================================================================

`default_nettype none

// A copy on the decode path reads either as passed, with an index other
// than the head's, or as in flight, and then the FTQ holds its entry with
// the same lap. Both hold exactly while the copy lags the head by less than
// one lap. The check skips the cycle of a kill or flush and the one after,
// in which the stages drop the copies that the FTQ has already freed.
module tb_gz_lap_probe
  import gz_pkg::*;
  import gz_align_pkg::*;
#(
    localparam int unsigned Entries    = GzCfg.FtqEntries,
    localparam int unsigned QueueDepth = 2 * GzCfg.MissEntries,
    localparam int unsigned CountW     = $clog2(GzCfg.FtqEntries + 1)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          flush,
    input gz_kill_t      kill,
    input gz_ftq_idx_t   head,
    input logic          head_lap,
    input gz_dec_group_t dec_group,
    input gz_dec_out_t   dec_bundle
);

  import gz_tb_pkg::*;

  // ===========================================================================
  // FTQ view
  // ===========================================================================

  logic [CountW-1:0] count;
  logic              entry_lap [Entries];

  assign count = u_nextpc.u_ftq_if.u_ftq.count_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    assign entry_lap[entry] = u_nextpc.u_ftq_if.u_ftq.lap_model_q[entry];
  end

  function automatic bit copy_ok(input gz_ftq_idx_t idx, input logic lap);
    int unsigned age;
    if (gz_ftq_passed(idx, lap, head, head_lap)) return idx != head;
    age = (int'(idx) + Entries - int'(head)) % Entries;
    return int'(idx) < Entries && age < int'(count) && entry_lap[idx] == lap;
  endfunction

  // ===========================================================================
  // Copies held on the decode path
  // ===========================================================================

  logic [QueueDepth-1:0] queue_bad;
  logic [BufWindows-1:0] slot_bad;
  logic [DecodeLanes-1:0] group_bad;
  logic [DecodeLanes-1:0] bundle_bad;

  for (genvar i = 0; i < QueueDepth; i++) begin : g_queue
    assign queue_bad[i] = u_ifetch.u_queue.valid_q[i] &&
        !copy_ok(u_ifetch.u_queue.window_q[i].ftq_idx, u_ifetch.u_queue.window_q[i].lap);
  end

  for (genvar i = 0; i < BufWindows; i++) begin : g_slot
    assign slot_bad[i] = u_align.live_q[i] &&
        !copy_ok(u_align.slot_q[i].ftq_idx, u_align.slot_q[i].lap);
  end

  for (genvar i = 0; i < DecodeLanes; i++) begin : g_lane
    assign group_bad[i] = dec_group.valid[i] &&
        !copy_ok(dec_group.inst[i].pos.ftq_idx, dec_group.inst[i].lap);
    assign bundle_bad[i] = dec_bundle.valid[i] &&
        !copy_ok(dec_bundle.uop[i].pos.ftq_idx, dec_bundle.uop[i].lap);
  end

  logic settled;

  assign settled = !flush && !kill.valid;

  a_copy_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   settled && $past(settled) && $past(rst_ni) |->
                   queue_bad == '0 && slot_bad == '0 && group_bad == '0 && bundle_bad == '0)
  else
    $error(
        "tb_gz_lap_probe: copy out of lap, head %0d lap %0d, queue %b slots %b group %b bundle %b",
        head,
        head_lap,
        queue_bad,
        slot_bad,
        group_bad,
        bundle_bad
    );

  // copies seen passed and head moves held for a copy, for the log
  int unsigned passed_seen;
  int unsigned head_holds;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_seen <= 0;
      head_holds  <= 0;
    end else begin
      if (u_nextpc.u_ftq_if.u_ftq.lap_hold) head_holds <= head_holds + 1;
      for (int i = 0; i < QueueDepth; i++) begin
        if (u_ifetch.u_queue.valid_q[i] && gz_ftq_passed(
                u_ifetch.u_queue.window_q[i].ftq_idx, u_ifetch.u_queue.window_q[i].lap, head,
                head_lap))
          passed_seen <= passed_seen + 1;
      end
    end
  end

  final
    $display(
        "lap probe: %0d cycles of a passed window in the fetch queue, %0d of the FTQ head held for one",
        passed_seen,
        head_holds
    );

endmodule

bind gz_ifu tb_gz_lap_probe u_lap_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush     (flush),
    .kill      (kill),
    .head      (ftq_head),
    .head_lap  (ftq_head_lap),
    .dec_group (dec_group),
    .dec_bundle(dec_bundle)
);

`default_nettype wire
