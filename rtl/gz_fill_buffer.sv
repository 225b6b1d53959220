// =============================================================================
// gz_fill_buffer.sv: deferred fill buffer
// =============================================================================

module gz_fill_buffer #(
    parameter  gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    localparam int unsigned     Slots  = Cfg.FillBufLines,
    localparam int unsigned     Blocks = Cfg.FtqEntries,
    localparam int unsigned     LineW  = gz_pkg::L2LineW,
    localparam int unsigned     DataW  = gz_pkg::WindowBits
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the RAM request is gated with the reset itself
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic                            lookup_i,
    input  logic                            lookup_read_i,
    input  logic                [LineW-1:0] lookup_line_i,
    input  logic                            lookup_half_i,
    input  logic                            lookup_add_i,
    input  gz_pkg::gz_ftq_idx_t             lookup_user_i,
    output logic                            lookup_hit_o,
    output logic                [DataW-1:0] read_data_o,

    input  logic [LineW-1:0] probe_line_i,
    output logic             probe_hit_o,

    input logic [Blocks-1:0] drop_users_i,
    input logic [Blocks-1:0] commit_i,

    input logic             snoop_i,
    input logic [LineW-1:0] snoop_line_i,
    input logic             clear_i,

    input  logic                         move_valid_i,
    input  logic [ LineW-1:0]            move_line_i,
    input  logic [Blocks-1:0]            move_users_i,
    input  logic                         move_commit_i,
    input  logic [       1:0][DataW-1:0] move_data_i,
    input  logic                         move_close_i,
    output logic                         move_done_o,
    output logic                         write_valid_o,
    output logic [ LineW-1:0]            write_line_o,

    output logic                        stage_valid_o,
    output logic [LineW-1:0]            stage_line_o,
    output logic [      1:0][DataW-1:0] stage_data_o,
    output logic                        stage_kill_o,
    input  logic                        stage_done_i
);

  localparam int unsigned SlotW = $clog2(Slots);
  // the one 64-row macro, of which the lower 32 rows hold the lines
  localparam int unsigned Rows = 64;
  localparam int unsigned RowW = $clog2(Rows);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [Slots-1:0] mask_t;
  typedef logic [Blocks-1:0] users_t;

  function automatic slot_t lowest(input mask_t mask);
    slot_t slot;
    slot = '0;
    for (int i = int'(Slots) - 1; i >= 0; i--) begin
      if (mask[i]) slot = slot_t'(i);
    end
    return slot;
  endfunction

  function automatic slot_t onehot_slot(input mask_t onehot);
    slot_t slot;
    slot = '0;
    for (int i = 0; i < int'(Slots); i++) begin
      if (onehot[i]) slot = slot | slot_t'(i);
    end
    return slot;
  endfunction

  // ===========================================================================
  // Entries
  // ===========================================================================

  // An entry stays while it has a user that may still commit, or while a
  // commit waits to write it into the cache.
  mask_t              valid_q;
  mask_t              commit_q;
  logic   [LineW-1:0] line_q       [Slots];
  users_t             users_q      [Slots];
  // older_q[i][j]: entry i was written before entry j
  mask_t              older_q      [Slots];

  users_t             users_d      [Slots];
  mask_t              commit_d;
  mask_t              valid_d;
  mask_t              freed;
  mask_t              lookup_match;
  mask_t              probe_match;
  mask_t              snoop_match;
  mask_t              move_match;
  slot_t              lookup_slot;

  always_comb begin
    for (int i = 0; i < int'(Slots); i++) begin
      lookup_match[i] = valid_q[i] && line_q[i] == lookup_line_i;
      probe_match[i]  = valid_q[i] && line_q[i] == probe_line_i;
      snoop_match[i]  = valid_q[i] && snoop_i && line_q[i] == snoop_line_i;
      move_match[i]   = valid_q[i] && line_q[i] == move_line_i;
    end
  end

  assign lookup_slot  = onehot_slot(lookup_match);
  assign lookup_hit_o = lookup_i && lookup_match != '0;

  // a proposed prefetch of a buffered line is not sent
  assign probe_hit_o  = probe_match != '0;

  // ===========================================================================
  // Move from a miss entry
  // ===========================================================================

  typedef enum logic [1:0] {
    MoveIdle,
    MoveLow,
    MoveHigh
  } move_state_e;

  typedef enum logic [1:0] {
    StageIdle,
    StageLow,
    StageHigh,
    StageReady
  } stage_state_e;

  move_state_e  move_state_q;
  slot_t        move_slot_q;
  stage_state_e stage_state_q;
  slot_t        stage_slot_q;
  logic         stage_busy;
  logic         ready_valid_q;
  slot_t        ready_slot_q;
  mask_t        victim_ok;
  mask_t        oldest;
  slot_t        victim;
  logic         move_merge;
  logic         move_start;
  logic         move_abort;
  logic         move_write;
  logic         move_last;
  logic         move_cancel;
  logic         entry_write;
  logic         port_read;
  logic         stage_read;

  assign stage_busy = stage_state_q != StageIdle;

  // A full buffer drops its oldest entry. The entry being staged for the
  // cache is never the victim, so its rows cannot be overwritten mid-read.
  always_comb begin
    for (int i = 0; i < int'(Slots); i++) begin
      victim_ok[i] = valid_q[i] && !(stage_busy && stage_slot_q == slot_t'(i)) &&
          !(ready_valid_q && ready_slot_q == slot_t'(i));
    end
    for (int i = 0; i < int'(Slots); i++) begin
      oldest[i] = victim_ok[i];
      for (int j = 0; j < int'(Slots); j++) begin
        if (victim_ok[j] && older_q[j][i]) oldest[i] = 1'b0;
      end
    end
    victim = (valid_q != '1) ? lowest(~valid_q) : lowest(oldest);
  end

  // A line already buffered takes the users of the new copy, which is not
  // written, because an open miss entry holds data no older than it.
  assign move_merge = move_state_q == MoveIdle && move_valid_i && !move_close_i && move_match != '0;
  assign move_start = move_state_q == MoveIdle && move_valid_i && !move_close_i && move_match == '0;
  assign move_abort = move_state_q != MoveIdle && (move_close_i || clear_i);
  assign move_write = move_state_q != MoveIdle && !move_close_i && !port_read;
  assign move_last = move_write && move_state_q == MoveHigh;

  assign move_done_o = move_merge || move_last || move_abort ||
      (move_state_q == MoveIdle && move_valid_i && move_close_i);
  // A snoop or a clear in the last cycle of a move cancels the entry, not
  // the writes, so the snoop input reaches only the valid bit.
  assign move_cancel = clear_i || (snoop_i && snoop_line_i == move_line_i);
  assign entry_write = move_last && ((move_users_i & ~drop_users_i) != '0 || move_commit_i);
  assign write_valid_o = entry_write && !move_cancel;
  assign write_line_o = move_line_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_state_q <= MoveIdle;
      move_slot_q  <= '0;
    end else begin
      unique case (move_state_q)
        MoveIdle: begin
          if (move_start) begin
            move_state_q <= MoveLow;
            move_slot_q  <= victim;
          end
        end
        MoveLow: begin
          if (move_abort) move_state_q <= MoveIdle;
          else if (move_write) move_state_q <= MoveHigh;
        end
        MoveHigh: begin
          if (move_abort || move_write) move_state_q <= MoveIdle;
        end
        default: move_state_q <= MoveIdle;
      endcase
    end
  end

  // ===========================================================================
  // Staging for the cache
  // ===========================================================================

  // Committed entries are read half by half into the staging register, and
  // from there into the ready register that the cache install takes. The
  // next line is read while the install of the ready one runs, so lines
  // drain into the cache at the pace of the install. An entry is freed once
  // it is installed or found already present.
  logic                         stage_capture_q;
  logic                         stage_half_q;
  mask_t                        stage_pick;
  logic                         stage_cancel;
  logic                         ready_cancel;
  logic                         ready_free;
  logic                         promote;
  logic  [      1:0][DataW-1:0] stage_data_q;
  logic  [      1:0][DataW-1:0] ready_data_q;
  logic  [DataW-1:0]            ram_rdata;

  // The pick is taken from the registered state. An entry freed in the pick
  // cycle, for a move or by its users, is caught by the cancel that follows.
  always_comb begin
    stage_pick = valid_q & commit_q;
    if (ready_valid_q) stage_pick[ready_slot_q] = 1'b0;
  end

  // The staged and ready lines are kept in their own flops, so a snoop is
  // compared once with each instead of through the slot select. A staged or
  // ready slot is never a move victim, so its line cannot change under it.
  logic [LineW-1:0] stage_line_q;
  logic [LineW-1:0] ready_line_q;
  logic             stage_snooped;
  logic             ready_snooped;

  assign stage_snooped = snoop_i && snoop_line_i == stage_line_q;
  assign ready_snooped = snoop_i && snoop_line_i == ready_line_q;

  assign stage_cancel = stage_busy && (clear_i || stage_snooped || !valid_q[stage_slot_q]);
  assign stage_read = (stage_state_q == StageLow || stage_state_q == StageHigh) &&
      !port_read && move_state_q == MoveIdle;

  assign ready_cancel = ready_valid_q && (clear_i || ready_snooped || !valid_q[ready_slot_q]);
  assign ready_free = !ready_valid_q || stage_done_i || ready_cancel;
  assign promote = stage_state_q == StageReady && !stage_capture_q && !stage_cancel && ready_free;

  assign stage_valid_o = ready_valid_q;
  assign stage_line_o = ready_line_q;
  assign stage_data_o = ready_data_q;
  assign stage_kill_o = ready_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_state_q   <= StageIdle;
      stage_slot_q    <= '0;
      stage_capture_q <= 1'b0;
      stage_half_q    <= 1'b0;
      ready_valid_q   <= 1'b0;
      ready_slot_q    <= '0;
      stage_line_q    <= '0;
      ready_line_q    <= '0;
    end else begin
      stage_capture_q <= stage_read && !stage_cancel;
      stage_half_q    <= stage_state_q == StageHigh;
      if (stage_cancel) begin
        stage_state_q <= StageIdle;
      end else begin
        unique case (stage_state_q)
          StageIdle: begin
            if (stage_pick != '0) begin
              stage_state_q <= StageLow;
              stage_slot_q  <= lowest(stage_pick);
              stage_line_q  <= line_q[lowest(stage_pick)];
            end
          end
          StageLow: begin
            if (stage_read) stage_state_q <= StageHigh;
          end
          StageHigh: begin
            if (stage_read) stage_state_q <= StageReady;
          end
          StageReady: begin
            if (promote) stage_state_q <= StageIdle;
          end
          default: stage_state_q <= StageIdle;
        endcase
      end
      if (promote) begin
        ready_valid_q <= 1'b1;
        ready_slot_q  <= stage_slot_q;
        ready_line_q  <= stage_line_q;
      end else if (ready_free) begin
        ready_valid_q <= 1'b0;
      end
    end
  end

  // read data is taken in the cycle after the read
  always_ff @(posedge clk_i) begin
    if (stage_capture_q) stage_data_q[stage_half_q] <= ram_rdata;
    if (promote) ready_data_q <= stage_data_q;
  end

  // ===========================================================================
  // Data RAM
  // ===========================================================================

  // A fetch read takes the port first, then a move write, then a staging
  // read. Rows hold the two halves of each line.
  logic            ram_req;
  logic [RowW-1:0] ram_addr;

  assign port_read = lookup_read_i && lookup_hit_o;
  assign ram_req   = rst_ni && (port_read || move_write || stage_read);

  always_comb begin
    if (port_read) begin
      ram_addr = RowW'({lookup_slot, lookup_half_i});
    end else if (move_write) begin
      ram_addr = RowW'({move_slot_q, move_state_q == MoveHigh});
    end else begin
      ram_addr = RowW'({stage_slot_q, stage_state_q == StageHigh});
    end
  end

  gz_ram_sp #(
      .Depth(Rows),
      .Width(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (!port_read && move_write),
      .addr_i (ram_addr),
      .wdata_i(move_data_i[move_state_q==MoveHigh]),
      .rdata_o(ram_rdata)
  );

  assign read_data_o = ram_rdata;

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  // Users of a squashed block leave at the squash, and a committing user
  // marks its entries for the cache. A snoop or a clear wins over every
  // write of the same edge. The mark of a free entry is left stale, which
  // keeps the snoop compare off the mark flops, and a write sets it again.

  always_comb begin
    for (int i = 0; i < int'(Slots); i++) begin
      users_d[i]  = users_q[i] & ~drop_users_i;
      commit_d[i] = commit_q[i] || (users_q[i] & commit_i) != '0;
      if (move_merge && move_match[i]) begin
        users_d[i]  = users_d[i] | (move_users_i & ~drop_users_i);
        commit_d[i] = commit_d[i] || move_commit_i;
      end
      if (lookup_add_i && lookup_hit_o && lookup_match[i]) begin
        users_d[i][lookup_user_i] = 1'b1;
      end
      freed[i] = (stage_valid_o && stage_done_i && ready_slot_q == slot_t'(i)) ||
          (move_start && victim == slot_t'(i));
      valid_d[i] = valid_q[i] && !freed[i] && !snoop_match[i] && !clear_i &&
          (users_d[i] != '0 || commit_d[i]);
    end
    if (entry_write) valid_d[move_slot_q] = !move_cancel;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      commit_q <= '0;
      for (int i = 0; i < int'(Slots); i++) begin
        line_q[i]  <= '0;
        users_q[i] <= '0;
        older_q[i] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      for (int i = 0; i < int'(Slots); i++) begin
        users_q[i]  <= users_d[i];
        commit_q[i] <= commit_d[i];
      end
      if (entry_write) begin
        line_q[move_slot_q]   <= move_line_i;
        users_q[move_slot_q]  <= move_users_i & ~drop_users_i;
        commit_q[move_slot_q] <= move_commit_i;
        older_q[move_slot_q]  <= '0;
        for (int i = 0; i < int'(Slots); i++) begin
          if (slot_t'(i) != move_slot_q) older_q[i][move_slot_q] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match))
  else $error("gz_fill_buffer: line buffered twice");

  for (genvar i = 0; i < Slots; i++) begin : g_entry_checks
    a_entry_has_purpose :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] |-> users_q[i] != '0 || commit_q[i])
    else $error("gz_fill_buffer: entry %0d has no user and no commit", i);
  end

  a_stage_slot_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_o |-> valid_q[ready_slot_q])
  else $error("gz_fill_buffer: staged entry no longer valid");

  a_stage_line_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_busy && valid_q[stage_slot_q] |-> line_q[stage_slot_q] == stage_line_q)
  else $error("gz_fill_buffer: staged line changed under the staging read");

  a_ready_line_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_q && valid_q[ready_slot_q] |-> line_q[ready_slot_q] == ready_line_q)
  else $error("gz_fill_buffer: ready line changed before its install");

  a_move_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_state_q != MoveIdle |-> !valid_q[move_slot_q])
  else $error("gz_fill_buffer: slot of a move in use");
`endif

endmodule
