// =============================================================================
// gz_taint.sv: register taint map, stage T
// =============================================================================

module gz_taint #(
    parameter  gz_pkg::gz_cfg_t Cfg       = gz_pkg::GzCfg,
    parameter  type             bundle_t  = gz_pkg::gz_bundle_t,
    parameter  type             restart_t = gz_pkg::gz_restart_t,
    parameter  type             policy_t  = gz_pkg::gz_policy_t,
    parameter  type             kill_t    = gz_pkg::gz_kill_t,
    parameter  int unsigned     RegCount  = 32,
    parameter  int unsigned     Offsets   = gz_pkg::LineHalfs,
    localparam int unsigned     MapW      = 2 * RegCount
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                flush_i,
    input kill_t               kill_i,
    input restart_t            restart_i,
    input policy_t             policy_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,

    input  bundle_t bundle_i,
    output logic    bundle_ready_o,

    output bundle_t                        bundle_o,
    output logic    [Cfg.DeliverWidth-1:0] rs1_taint_o,
    input  logic                           bundle_ready_i
);

  localparam int unsigned Lanes = Cfg.DeliverWidth;
  localparam int unsigned Entries = Cfg.FtqEntries;
  localparam int unsigned RegW = $clog2(RegCount);

  typedef logic [MapW-1:0] map_t;

  // ===========================================================================
  // Propagation
  // ===========================================================================

  map_t                map_q;
  map_t                map_now;
  logic    [Lanes-1:0] lane_taint;
  logic    [Lanes-1:0] lane_rs1_taint;
  logic    [Lanes-1:0] rs1_taint_q;
  logic    [Lanes-1:0] lane_force;
  bundle_t             tainted;

  // The merge stage drives its bundle from its register and leaves a kill of
  // this cycle to this stage, so the lanes that the kill covers are dropped
  // here. They are the youngest lanes, so no kept lane read their results.
  logic    [Lanes-1:0] live;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      live[lane] = bundle_i.valid[lane] && !gz_pkg::gz_ftq_killed(
          bundle_i.uop[lane].pos.ftq_idx, kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i);
    end
  end

  gz_taint_lanes #(
      .Cfg     (Cfg),
      .bundle_t(bundle_t),
      .RegCount(RegCount)
  ) u_lanes (
      .bundle_i   (bundle_i),
      .force_i    (lane_force),
      .map_i      (map_now),
      .taint_o    (lane_taint),
      .rs1_taint_o(lane_rs1_taint)
  );

  always_comb begin
    tainted       = bundle_i;
    tainted.valid = live;
    for (int lane = 0; lane < Lanes; lane++) tainted.uop[lane].taint = lane_taint[lane];
  end

  // ===========================================================================
  // Stage register
  // ===========================================================================

  logic    valid_q;
  bundle_t bundle_q;
  logic    load;
  logic    take;
  logic    restore_valid;
  map_t    restore_map;

  // The input waits while a restored map is computed.
  assign bundle_ready_o = rst_ni && !restore_valid && (!valid_q || bundle_ready_i);
  assign take           = bundle_ready_o && (|bundle_i.valid);
  assign load           = take && !flush_i && (|live);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else if (flush_i) valid_q <= 1'b0;
    else if (!valid_q || bundle_ready_i) valid_q <= load;
  end

  // The data registers ignore the flush, which reaches thousands of enables
  // late in the cycle. The valid bit and the record flag drop the bundle.
  always_ff @(posedge clk_i) begin
    if (take) begin
      bundle_q    <= tainted;
      rs1_taint_q <= lane_rs1_taint;
    end
  end

  assign rs1_taint_o = valid_q ? rs1_taint_q : '0;

  always_comb begin
    bundle_o       = bundle_q;
    bundle_o.valid = valid_q ? bundle_q.valid : '0;
  end

  // ===========================================================================
  // Map
  // ===========================================================================

  // The bundle taken in the previous cycle is folded into the map from the
  // output register, early in the cycle. This keeps the map update off the
  // path from the input bundle, which ends in the output register alone.
  // Each register takes the taint of its youngest writer in the bundle. The
  // writers are found side by side rather than by a chain of lane muxes, and
  // the write bits are registered with the bundle, so the fold starts from
  // flops alone.
  logic             record_q;
  logic [Lanes-1:0] fold_write_q;

  always_comb begin
    logic [Lanes-1:0] result;
    for (int lane = 0; lane < Lanes; lane++) result[lane] = bundle_q.uop[lane].taint;
    for (int index = 0; index < MapW; index++) begin
      logic [Lanes-1:0] hit;
      logic [Lanes-1:0] last;
      for (int lane = 0; lane < Lanes; lane++) begin
        hit[lane] = fold_write_q[lane] && ({
          bundle_q.uop[lane].rd.fp, bundle_q.uop[lane].rd.idx[RegW-1:0]
        } == index[RegW:0]);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        last[lane] = hit[lane] && ((hit >> (lane + 1)) == '0);
      end
      map_now[index] = (hit == '0) ? map_q[index] : ((last & result) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q        <= '0;
      record_q     <= 1'b0;
      fold_write_q <= '0;
    end else begin
      map_q    <= restore_valid ? restore_map : map_now;
      record_q <= load;
      for (int lane = 0; lane < Lanes; lane++) begin
        fold_write_q[lane] <= load && live[lane] && bundle_i.uop[lane].rd.valid &&
            (bundle_i.uop[lane].rd.fp || bundle_i.uop[lane].rd.idx != '0);
      end
    end
  end

  // ===========================================================================
  // Replay after a mistaint
  // ===========================================================================

  // A mistaint removes its load and restarts fetch at it in the next entry,
  // so the first micro-op taken in that entry is the load. Every redirect
  // clears the flags, because it names a micro-op that the back end has
  // received, which is older than the first micro-op of a flagged entry.
  //
  // Front-end kills and the head keep the flag. A kill covers a flagged entry
  // only to refetch it from the load, and with the FTQ full the new path
  // opens the oldest entry once the head has freed it.
  logic [Entries-1:0] force_q;
  logic [Entries-1:0] force_used;

  always_comb begin
    lane_force = '0;
    force_used = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (bundle_i.uop[lane].pos.ftq_idx == gz_pkg::gz_ftq_idx_t'(entry)) begin
          lane_force[lane] = force_q[entry];
          if (load && live[lane]) force_used[entry] = 1'b1;
        end
      end
      if (lane > 0 && bundle_i.uop[lane].pos.ftq_idx == bundle_i.uop[lane-1].pos.ftq_idx)
        lane_force[lane] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q <= '0;
    end else if (restart_i.valid) begin
      force_q <= '0;
      if (restart_i.mistaint) force_q[gz_pkg::gz_ftq_next(restart_i.pos.ftq_idx, Entries)] <= 1'b1;
    end else begin
      force_q <= force_q & ~force_used;
    end
  end

  // ===========================================================================
  // Checkpoints
  // ===========================================================================

  // The log is written in the cycle after a bundle is taken, which keeps the
  // per-lane checkpoints off the propagation path. A redirect can name that
  // bundle no earlier than two cycles later, once it has reached the back end.
  // A bundle flushed in its record cycle is still logged, because its entries
  // are opened again by the new path and its cells lie past the redirect.
  gz_taint_ckpt #(
      .Cfg      (Cfg),
      .bundle_t (bundle_t),
      .restart_t(restart_t),
      .policy_t (policy_t),
      .RegCount (RegCount),
      .Offsets  (Offsets)
  ) u_ckpt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_i       (record_q),
      .record_bundle_i(bundle_q),
      .record_map_i   (map_q),
      .ftq_head_i     (ftq_head_i),
      .restart_i      (restart_i),
      .policy_i       (policy_i),
      .map_i          (map_now),
      .restore_valid_o(restore_valid),
      .restore_map_o  (restore_map)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q && !bundle_ready_i && !flush_i |=> valid_q && $stable(
      bundle_q
  ))
  else $error("gz_taint: bundle changed before it was taken");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_q))
  else $error("gz_taint: valid unknown");

  a_flush_is_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i == restart_i.valid)
  else $error("gz_taint: flush without a restart report");

  a_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load |-> (bundle_i.valid & (bundle_i.valid + 1'b1)) == '0)
  else $error("gz_taint: bundle lanes not filled from lane 0");

  a_x0_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !map_now[0])
  else $error("gz_taint: x0 tainted");

  a_one_forced_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(force_q))
  else $error("gz_taint: more than one entry flagged for a replay");
`endif

endmodule
