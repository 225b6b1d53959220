// =============================================================================
// gz_taint_ckpt.sv: taint checkpoints, destination log and restore
// =============================================================================

// The log is kept in flip-flops because up to eight lanes write it each cycle
// and a restore reads a whole entry at once, which no PDK macro offers.
module gz_taint_ckpt #(
    parameter  gz_pkg::gz_cfg_t Cfg       = gz_pkg::GzCfg,
    parameter  type             bundle_t  = gz_pkg::gz_bundle_t,
    parameter  type             restart_t = gz_pkg::gz_restart_t,
    parameter  type             policy_t  = gz_pkg::gz_policy_t,
    parameter  int unsigned     RegCount  = 32,
    parameter  int unsigned     Offsets   = gz_pkg::LineHalfs,
    localparam int unsigned     MapW      = 2 * RegCount
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // bundle taken in the previous cycle, with its result taints
    input logic                           record_i,
    input bundle_t                        record_bundle_i,
    input logic                [MapW-1:0] record_map_i,
    input gz_pkg::gz_ftq_idx_t            ftq_head_i,

    // repair
    // verilator lint_off UNUSEDSIGNAL
    // only the trap fields and the taint policy are read here
    input  restart_t            restart_i,
    input  policy_t             policy_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [MapW-1:0] map_i,
    output logic                restore_valid_o,
    output logic     [MapW-1:0] restore_map_o
);

  import gz_pkg::*;

  localparam int unsigned Lanes = Cfg.DeliverWidth;
  localparam int unsigned Entries = Cfg.FtqEntries;
  localparam int unsigned RegW = $clog2(RegCount);
  localparam int unsigned ArgRegs = (RegCount < 32) ? RegCount : 32;

  typedef logic [RegW:0] map_idx_t;
  typedef logic [MapW-1:0] map_t;

  typedef struct packed {
    map_idx_t dest;
    logic     taint;
  } log_t;

  function automatic logic tracked(input gz_reg_t register);
    return register.valid && (register.fp || register.idx != '0);
  endfunction

  function automatic map_idx_t map_index(input logic fp, input logic [RegIdxW-1:0] idx);
    return {fp, idx[RegW-1:0]};
  endfunction

  // ===========================================================================
  // Record lanes
  // ===========================================================================

  logic                     last_valid_q;
  gz_ftq_idx_t              last_idx_q;
  logic         [Lanes-1:0] lane_valid;
  logic         [Lanes-1:0] start;
  logic         [Lanes-1:0] writes;
  gz_ftq_idx_t  [Lanes-1:0] lane_idx;
  gz_half_off_t [Lanes-1:0] lane_off;
  log_t         [Lanes-1:0] lane_log;
  map_t         [Lanes-1:0] lane_map;
  logic                     record_any;
  gz_ftq_idx_t              record_last_idx;

  always_comb begin
    record_any      = 1'b0;
    record_last_idx = last_idx_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = record_i && record_bundle_i.valid[lane];
      lane_idx[lane] = record_bundle_i.uop[lane].pos.ftq_idx;
      lane_off[lane] = record_bundle_i.uop[lane].pos.offset;
      writes[lane] = lane_valid[lane] && tracked(record_bundle_i.uop[lane].rd);
      lane_log[lane].dest =
          map_index(record_bundle_i.uop[lane].rd.fp, record_bundle_i.uop[lane].rd.idx);
      lane_log[lane].taint = record_bundle_i.uop[lane].taint;

      if (lane == 0)
        start[lane] = lane_valid[lane] && (!last_valid_q || lane_idx[lane] != last_idx_q);
      else start[lane] = lane_valid[lane] && lane_idx[lane] != lane_idx[lane-1];

      if (lane_valid[lane]) begin
        record_any      = 1'b1;
        record_last_idx = lane_idx[lane];
      end
    end
  end

  // The map before each lane takes, for every register, the taint of the
  // youngest older lane that writes it. The lanes are searched side by side,
  // as a chain of lane muxes is too slow for the checkpoint registers.
  always_comb begin
    logic [Lanes-1:0] result;
    for (int lane = 0; lane < Lanes; lane++) result[lane] = lane_log[lane].taint;
    for (int index = 0; index < MapW; index++) begin
      logic [Lanes-1:0] hit;
      for (int lane = 0; lane < Lanes; lane++) begin
        hit[lane] = writes[lane] && (lane_log[lane].dest == map_idx_t'(index));
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [Lanes-1:0] older;
        logic [Lanes-1:0] last;
        older = hit & ((Lanes'(1) << lane) - Lanes'(1));
        for (int writer = 0; writer < Lanes; writer++) begin
          last[writer] = older[writer] && ((older >> (writer + 1)) == '0);
        end
        lane_map[lane][index] = (older == '0) ? record_map_i[index] : ((last & result) != '0);
      end
    end
  end

  // ===========================================================================
  // Checkpoints and log
  // ===========================================================================

  logic        [Entries-1:0]              entry_valid_q;
  map_t        [Entries-1:0]              ckpt_q;
  logic        [Entries-1:0][Offsets-1:0] log_valid_q;
  log_t        [Entries-1:0][Offsets-1:0] log_q;
  gz_ftq_idx_t                            head_q;
  logic        [Entries-1:0]              entry_start;
  logic        [Entries-1:0]              entry_free;
  logic        [Entries-1:0][Offsets-1:0] cell_write;
  log_t        [Entries-1:0][Offsets-1:0] cell_data;
  map_t        [Entries-1:0]              ckpt_data;

  always_comb begin
    entry_start = '0;
    ckpt_data   = ckpt_q;
    cell_write  = '0;
    cell_data   = log_q;
    for (int entry = 0; entry < Entries; entry++) begin
      entry_free[entry] = !gz_ftq_at_or_after(gz_ftq_idx_t'(entry), ftq_head_i, head_q);
      for (int lane = 0; lane < Lanes; lane++) begin
        if (start[lane] && lane_idx[lane] == gz_ftq_idx_t'(entry)) begin
          entry_start[entry] = 1'b1;
          ckpt_data[entry]   = lane_map[lane];
        end
      end
      for (int offset = 0; offset < Offsets; offset++) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (writes[lane] && lane_idx[lane] == gz_ftq_idx_t'(entry) &&
              lane_off[lane] == gz_half_off_t'(offset)) begin
            cell_write[entry][offset] = 1'b1;
            cell_data[entry][offset]  = lane_log[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      log_valid_q   <= '0;
      head_q        <= '0;
      last_valid_q  <= 1'b0;
      last_idx_q    <= '0;
    end else begin
      head_q <= ftq_head_i;
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_start[entry]) entry_valid_q[entry] <= 1'b1;
        else if (entry_free[entry]) entry_valid_q[entry] <= 1'b0;
        for (int offset = 0; offset < Offsets; offset++) begin
          if (cell_write[entry][offset]) log_valid_q[entry][offset] <= 1'b1;
          else if (entry_start[entry]) log_valid_q[entry][offset] <= 1'b0;
        end
      end
      // the new path after a redirect always opens a new entry
      if (restart_i.valid) last_valid_q <= 1'b0;
      else if (record_any) last_valid_q <= 1'b1;
      if (record_any) last_idx_q <= record_last_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    ckpt_q <= ckpt_data;
    log_q  <= cell_data;
  end

  // ===========================================================================
  // Restore, first cycle: read the entry
  // ===========================================================================

  logic               restore_q;
  logic               known_q;
  logic [       31:0] arg_bits_q;
  map_t               sel_ckpt_q;
  logic [Offsets-1:0] sel_valid_q;
  log_t [Offsets-1:0] sel_log_q;

  logic               sel_known;
  map_t               sel_ckpt;
  logic [Offsets-1:0] sel_valid;
  log_t [Offsets-1:0] sel_log;
  logic               trap_args;
  logic [       31:0] arg_bits;

  always_comb begin
    sel_known = 1'b0;
    sel_ckpt  = '0;
    sel_valid = '0;
    sel_log   = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (restart_i.pos.ftq_idx == gz_ftq_idx_t'(entry)) begin
        sel_known = entry_valid_q[entry];
        sel_ckpt  = ckpt_q[entry];
        sel_valid = log_valid_q[entry];
        sel_log   = log_q[entry];
      end
    end
    // older offsets, and the position itself when it survives
    for (int offset = 0; offset < Offsets; offset++) begin
      if (gz_half_off_t'(offset) > restart_i.pos.offset ||
          (gz_half_off_t'(offset) == restart_i.pos.offset && !restart_i.survive))
        sel_valid[offset] = 1'b0;
    end
    trap_args = restart_i.trap && restart_i.priv > restart_i.prev_priv && policy_i.taint_trap_args;
  end

  // ===========================================================================
  // Argument taint carried past a trap
  // ===========================================================================

  // An interrupt taken with nothing held survives at the youngest committed
  // micro-op, which can lie before a trap taken after it. The next micro-op
  // is still the first of that trap's target, so the argument bits of the
  // last redirect are kept and added again to a surviving trap at an older
  // position.
  logic           carry_valid_q;
  gz_pos_t        carry_pos_q;
  logic           carry_survive_q;
  logic    [31:0] carry_bits_q;
  logic           carry_freed;
  logic           carry_hit;

  always_comb begin
    logic same_entry;
    logic older_entry;
    // once the head passes the entry, the age compare no longer holds
    carry_freed = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (carry_pos_q.ftq_idx == gz_ftq_idx_t'(entry)) carry_freed = entry_free[entry];
    end
    same_entry = restart_i.pos.ftq_idx == carry_pos_q.ftq_idx;
    older_entry = !same_entry &&
        !gz_ftq_at_or_after(restart_i.pos.ftq_idx, carry_pos_q.ftq_idx, ftq_head_i);
    carry_hit = carry_valid_q && !carry_freed && restart_i.trap && restart_i.survive &&
        (older_entry || (same_entry && (restart_i.pos.offset < carry_pos_q.offset ||
                                        (restart_i.pos.offset == carry_pos_q.offset &&
                                         carry_survive_q))));
    arg_bits = '0;
    if (trap_args) arg_bits = policy_i.taint_arg_mask;
    if (carry_hit) arg_bits = arg_bits | carry_bits_q;
    arg_bits[0] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q     <= 1'b0;
      carry_valid_q <= 1'b0;
    end else begin
      restore_q <= restart_i.valid;
      if (restart_i.valid) carry_valid_q <= sel_known && (|arg_bits);
      else if (carry_freed) carry_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart_i.valid) begin
      known_q         <= sel_known;
      arg_bits_q      <= arg_bits;
      sel_ckpt_q      <= sel_ckpt;
      sel_valid_q     <= sel_valid;
      sel_log_q       <= sel_log;
      carry_pos_q     <= restart_i.pos;
      carry_survive_q <= restart_i.survive;
      carry_bits_q    <= arg_bits;
    end
  end

  // ===========================================================================
  // Restore, second cycle: replay the log over the checkpoint
  // ===========================================================================

  map_t replayed;

  always_comb begin
    for (int index = 0; index < MapW; index++) begin
      logic younger;
      logic value;
      younger = 1'b0;
      value   = 1'b0;
      for (int offset = Offsets - 1; offset >= 0; offset--) begin
        if (sel_valid_q[offset] && sel_log_q[offset].dest == map_idx_t'(index) && !younger)
          value = sel_log_q[offset].taint;
        if (sel_valid_q[offset] && sel_log_q[offset].dest == map_idx_t'(index)) younger = 1'b1;
      end
      replayed[index] = younger ? value : sel_ckpt_q[index];
    end
  end

  // An entry that was never written is named only by the first trap after
  // reset, whose position is not meaningful, so the map is kept.
  always_comb begin
    restore_map_o = known_q ? replayed : map_i;
    for (int index = 1; index < ArgRegs; index++) begin
      if (arg_bits_q[index]) restore_map_o[index] = 1'b1;
    end
    restore_map_o[0] = 1'b0;
  end

  assign restore_valid_o = restore_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_start_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      start
  ) == $countones(
      entry_start
  ))
  else $error("gz_taint_ckpt: one entry opened twice in a bundle");

  a_restart_names_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i.valid && |entry_valid_q |-> sel_known)
  else
    $error(
        "gz_taint_ckpt: redirect into entry %0d, which holds no checkpoint", restart_i.pos.ftq_idx
    );

  a_one_writer_per_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_i |-> $countones(
      cell_write
  ) == $countones(
      writes
  ))
  else $error("gz_taint_ckpt: two lanes wrote one log cell");
`endif

endmodule
