// =============================================================================
// gz_imiss.sv: I-cache miss entries, line buffers and fills
// =============================================================================

module gz_imiss #(
    parameter  gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter  type             l2_req_t = gz_pkg::gz_l2_req_t,
    parameter  type             l2_rsp_t = gz_pkg::gz_l2_rsp_t,
    localparam int unsigned     Misses   = Cfg.MissEntries,
    localparam int unsigned     IdW      = $clog2(Misses),
    localparam int unsigned     Sets     = Cfg.IcacheSets,
    localparam int unsigned     SetW     = $clog2(Sets),
    localparam int unsigned     WayW     = $clog2(Cfg.IcacheWays),
    localparam int unsigned     LineW    = gz_pkg::L2LineW,
    localparam int unsigned     DataW    = gz_pkg::WindowBits,
    localparam int unsigned     Blocks   = Cfg.FtqEntries
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                             lookup_try_i,
    input  logic                             lookup_i,
    input  logic                [ LineW-1:0] lookup_line_i,
    input  logic                             lookup_half_i,
    input  gz_pkg::gz_ftq_idx_t              lookup_user_i,
    input  logic                             deferred_i,
    input  logic                [Blocks-1:0] drop_users_i,
    input  logic                [Blocks-1:0] commit_i,
    output logic                             lookup_done_o,
    output logic                             lookup_try_done_o,
    output logic                [   IdW-1:0] lookup_id_o,
    output logic                             lookup_ready_o,
    output logic                             lookup_found_o,
    output logic                             lookup_error_o,
    output logic                [ DataW-1:0] lookup_data_o,

    input logic             snoop_i,
    input logic [LineW-1:0] snoop_line_i,
    input logic             close_all_i,
    input logic             report_busy_i,

    output l2_req_t l2_req_o,
    input  logic    l2_req_ready_i,
    input  l2_rsp_t l2_rsp_i,

    output logic [LineW-1:0] probe_line_o,
    input  logic             probe_hit_i,
    input  logic [ WayW-1:0] probe_victim_i,
    output logic [LineW-1:0] prefetch_line_o,
    input  logic             prefetch_hit_i,

    output logic             fill_req_o,
    output logic [ SetW-1:0] fill_set_o,
    output logic             fill_half_o,
    output logic [ WayW-1:0] fill_way_o,
    output logic [DataW-1:0] fill_data_o,
    input  logic             fill_grant_i,

    output logic             evict_o,
    output logic [ SetW-1:0] evict_set_o,
    output logic [ WayW-1:0] evict_way_o,
    output logic             install_o,
    output logic             install_tag_o,
    output logic             install_touch_o,
    output logic [LineW-1:0] install_line_o,
    output logic [ WayW-1:0] install_way_o,

    output logic                         move_valid_o,
    output logic [ LineW-1:0]            move_line_o,
    output logic [Blocks-1:0]            move_users_o,
    output logic                         move_commit_o,
    output logic [       1:0][DataW-1:0] move_data_o,
    output logic                         move_close_o,
    input  logic                         move_done_i,

    input  logic                        stage_valid_i,
    input  logic [LineW-1:0]            stage_line_i,
    input  logic [      1:0][DataW-1:0] stage_data_i,
    input  logic                        stage_kill_i,
    output logic                        stage_done_o
);

  localparam int unsigned Halves = 2;

  typedef logic [IdW-1:0] id_t;
  typedef logic [LineW-1:0] line_t;

  // ===========================================================================
  // Entries
  // ===========================================================================

  // An entry holds its L2 ID from allocation until its line is written into
  // the cache or dropped. A closed entry still delivers its beats to windows
  // that already wait on it, but is never installed.
  logic  [Misses-1:0]                        valid_q;
  logic  [Misses-1:0]                        sent_q;
  logic  [Misses-1:0]                        closed_q;
  logic  [Misses-1:0]                        prefetch_q;
  logic  [Misses-1:0][Halves-1:0]            arrived_q;
  logic  [Misses-1:0][Halves-1:0]            error_q;
  line_t [Misses-1:0]                        line_q;
  logic  [Misses-1:0][Halves-1:0][DataW-1:0] data_q;
  logic  [Misses-1:0]                        deferred_q;
  logic  [Misses-1:0][Blocks-1:0]            users_q;
  logic  [Misses-1:0]                        committed_q;

  logic  [Misses-1:0]                        closing;
  logic  [Misses-1:0]                        open_match;
  logic  [Misses-1:0]                        prefetch_match;
  logic  [Misses-1:0]                        free;
  id_t                                       free_id;
  logic                                      any_free;
  logic  [     IdW:0]                        free_count;

  always_comb begin
    free_id    = '0;
    free_count = '0;
    for (int i = int'(Misses) - 1; i >= 0; i--) begin
      closing[i]        = valid_q[i] && (close_all_i || (snoop_i && snoop_line_i == line_q[i]));
      open_match[i]     = valid_q[i] && !closed_q[i] && line_q[i] == lookup_line_i;
      prefetch_match[i] = valid_q[i] && !closed_q[i] && line_q[i] == prefetch_line_o;
      free[i]           = !valid_q[i];
      if (free[i]) free_id = id_t'(i);
    end
    for (int i = 0; i < int'(Misses); i++) begin
      free_count = free_count + (IdW + 1)'(free[i]);
    end
  end

  assign any_free = free != '0;

  // ===========================================================================
  // Join or allocate
  // ===========================================================================

  id_t               join_id;
  logic              join_try;
  logic              alloc_try;
  logic [Misses-1:0] add_try;
  logic              joined;
  logic              allocate;
  logic              rsp_now;

  always_comb begin
    join_id = '0;
    for (int i = 0; i < int'(Misses); i++) begin
      if (open_match[i]) join_id = id_t'(i);
    end
  end

  // Everything but the valid bits and the user sets is decided from the
  // pick alone, and the kill of this cycle, in lookup_i, is applied last.
  assign join_try          = lookup_try_i && open_match != '0;
  assign alloc_try         = lookup_try_i && open_match == '0 && any_free;
  assign joined            = join_try && lookup_i;
  assign allocate          = alloc_try && lookup_i;
  assign lookup_done_o     = joined || allocate;
  assign lookup_try_done_o = join_try || alloc_try;
  assign lookup_id_o       = join_try ? join_id : free_id;

  always_comb begin
    for (int i = 0; i < int'(Misses); i++) begin
      add_try[i] = (join_try || alloc_try) && lookup_id_o == id_t'(i);
    end
  end

  // the beat may return in the cycle of the join
  assign rsp_now = l2_rsp_i.valid && l2_rsp_i.id == join_id && l2_rsp_i.beat == lookup_half_i;

  always_comb begin
    lookup_found_o = 1'b0;
    lookup_error_o = 1'b0;
    lookup_data_o  = data_q[join_id][lookup_half_i];
    if (open_match != '0) begin
      if (arrived_q[join_id][lookup_half_i]) begin
        lookup_found_o = 1'b1;
        lookup_error_o = error_q[join_id][lookup_half_i];
      end else if (rsp_now) begin
        lookup_found_o = 1'b1;
        lookup_error_o = l2_rsp_i.error;
        lookup_data_o  = l2_rsp_i.data;
      end
    end
  end

  // the data is offered without the lookup valid, which waits on the kill
  assign lookup_ready_o = joined && lookup_found_o;

  // ===========================================================================
  // Next-line prefetch
  // ===========================================================================

  // A demand allocation proposes the next line of the same page. The proposal
  // waits for a cycle without a demand allocation and with two free entries,
  // so it never takes the entry a demand miss needs. A newer demand miss
  // replaces it, and a demand lookup of the same line drops it.
  logic  prefetch_pending_q;
  line_t prefetch_line_q;
  logic  prefetch_alloc;
  logic  prefetch_drop;
  logic  prefetch_base_drop;
  logic  load_lookup;

  assign prefetch_line_o = prefetch_line_q;
  assign prefetch_base_drop = close_all_i || prefetch_hit_i || prefetch_match != '0 ||
      (snoop_i && snoop_line_i == prefetch_line_q);
  assign prefetch_drop = prefetch_base_drop || (lookup_i && lookup_line_i == prefetch_line_q);
  assign prefetch_alloc = prefetch_pending_q && !prefetch_drop && !allocate &&
      free_count >= (IdW + 1)'(2);

  // A free entry loads the pick's fields whenever the pick would allocate,
  // unless a kill would let the prefetch have the entry, so the kill is the
  // last term of the select.
  assign load_lookup = alloc_try && (lookup_i || !(prefetch_pending_q && !prefetch_base_drop &&
      free_count >= (IdW + 1)'(2)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_pending_q <= 1'b0;
      prefetch_line_q    <= '0;
    end else if (allocate && lookup_line_i[SetW-1:0] != '1) begin
      prefetch_pending_q <= 1'b1;
      prefetch_line_q    <= lookup_line_i + 1'b1;
    end else if (prefetch_alloc || prefetch_drop) begin
      prefetch_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // L2 request
  // ===========================================================================

  logic [Misses-1:0] unsent;
  logic              send;
  id_t               send_id;

  always_comb begin
    unsent  = valid_q & ~sent_q;
    send_id = '0;
    for (int i = int'(Misses) - 1; i >= 0; i--) begin
      if (unsent[i] && prefetch_q[i]) send_id = id_t'(i);
    end
    for (int i = int'(Misses) - 1; i >= 0; i--) begin
      if (unsent[i] && !prefetch_q[i]) send_id = id_t'(i);
    end
  end

  assign send = unsent != '0 && (!l2_req_o.valid || l2_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_req_o <= '0;
    end else if (send) begin
      l2_req_o.valid    <= 1'b1;
      l2_req_o.id       <= send_id;
      l2_req_o.line     <= line_q[send_id];
      l2_req_o.prefetch <= prefetch_q[send_id];
    end else if (l2_req_ready_i) begin
      l2_req_o.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Install
  // ===========================================================================

  // One line at a time, in three steps. The victim is evicted from
  // registered state alone, so the invalidation report does not wait on the
  // data port or on any input. Then the low half is written, and last the
  // high half with the tag and valid bit.
  typedef enum logic [1:0] {
    InstallIdle,
    InstallLow,
    InstallHigh
  } install_state_e;

  install_state_e              install_state_q;
  id_t                         install_id_q;
  logic                        install_stage_q;
  logic                        install_entry;
  logic                        stage_ok;
  logic                        start_stage_q;
  logic                        probe_stage_q;
  logic           [  WayW-1:0] install_way_q;
  logic                        installing;
  logic           [Misses-1:0] complete;
  logic                        start_ready;
  id_t                         start_next;
  id_t                         start_id_q;
  logic                        start_duplicate;
  logic                        start_evict;
  logic                        install_abort;
  logic                        install_early_abort;
  logic                        install_late_abort;
  logic                        last_write;
  logic                        write_done;
  logic                        install_done;
  logic           [Misses-1:0] release_entry;

  assign installing    = install_state_q != InstallIdle;
  assign install_entry = installing && !install_stage_q;
  assign stage_ok      = stage_valid_i && !(installing && install_stage_q);

  // A staged fill-buffer line goes ahead of the miss entries. Its start does
  // not wait on a snoop of the same cycle, which keeps the snoop input off
  // the invalidation report. That snoop aborts the writes instead.
  always_comb begin
    for (int i = 0; i < int'(Misses); i++) begin
      complete[i] = valid_q[i] && arrived_q[i] == '1 && !closed_q[i] && error_q[i] == '0 &&
          !deferred_q[i] && !(install_entry && install_id_q == id_t'(i));
    end
    start_next = '0;
    for (int i = int'(Misses) - 1; i >= 0; i--) begin
      if (complete[i]) start_next = id_t'(i);
    end
  end

  // The entry to install is picked one cycle, probes the tags the next and
  // starts the third, so the eviction and its report come from flops. The
  // pick is registered ahead of the probe to keep the install-state compare
  // and the priority pick off the tag compare. A probe taken in a cycle that
  // set or cleared a valid bit is not used.
  id_t             probe_id_q;
  logic            probe_hit_q;
  logic [WayW-1:0] probe_victim_q;
  logic            probe_fresh_q;

  assign probe_line_o = start_stage_q ? stage_line_i : line_q[start_id_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stage_q  <= 1'b0;
      probe_stage_q  <= 1'b0;
      start_id_q     <= '0;
      probe_id_q     <= '0;
      probe_hit_q    <= 1'b0;
      probe_victim_q <= '0;
      probe_fresh_q  <= 1'b0;
    end else begin
      start_stage_q  <= stage_ok;
      probe_stage_q  <= start_stage_q;
      start_id_q     <= start_next;
      probe_id_q     <= start_id_q;
      probe_hit_q    <= probe_hit_i;
      probe_victim_q <= probe_victim_i;
      probe_fresh_q  <= !last_write && !start_evict && !report_busy_i && !close_all_i;
    end
  end

  // A snoop being matched owns the report. A close in the eviction cycle
  // aborts the writes that follow.
  logic  [SetW-1:0] probe_source_set;
  line_t            install_source_line;

  assign probe_source_set = probe_stage_q ? stage_line_i[SetW-1:0] : line_q[probe_id_q][SetW-1:0];
  assign install_source_line = install_stage_q ? stage_line_i : line_q[install_id_q];

  assign start_ready = !installing && probe_fresh_q && !report_busy_i &&
      (probe_stage_q ? stage_ok : complete[probe_id_q]);
  assign start_duplicate = start_ready && probe_hit_q;
  assign start_evict = start_ready && !probe_hit_q;
  // A snoop or clear of this cycle aborts the install late. Its write still
  // takes the port, into the victim way that the eviction left invalid, and
  // only the valid bit and the report wait for the snoop compare. That keeps
  // the snoop off the port grant, the fetch read and the tag write enables.
  assign install_early_abort = installing &&
      (install_stage_q ? !stage_valid_i : closed_q[install_id_q]);
  assign install_late_abort = installing &&
      (install_stage_q ? stage_kill_i : closing[install_id_q]);
  assign install_abort = install_early_abort || install_late_abort;
  assign write_done = fill_req_o && fill_grant_i;
  assign last_write = write_done && install_state_q == InstallHigh;
  assign install_done = last_write && !install_late_abort;
  assign stage_done_o = (start_duplicate && probe_stage_q) || (last_write && install_stage_q);

  always_comb begin
    fill_req_o  = installing && !install_early_abort;
    fill_set_o  = install_source_line[SetW-1:0];
    fill_half_o = install_state_q == InstallHigh;
    fill_way_o  = install_way_q;
    fill_data_o = install_stage_q ? stage_data_i[fill_half_o] : data_q[install_id_q][fill_half_o];
  end

  assign evict_o         = start_evict;
  assign evict_set_o     = probe_source_set;
  assign evict_way_o     = probe_victim_q;
  assign install_o       = install_done;
  assign install_tag_o   = installing && install_state_q == InstallHigh;
  assign install_touch_o = last_write;
  assign install_line_o  = install_source_line;
  assign install_way_o   = install_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_state_q <= InstallIdle;
      install_id_q    <= '0;
      install_stage_q <= 1'b0;
      install_way_q   <= '0;
    end else begin
      unique case (install_state_q)
        // A staged line cancelled in its start cycle may be replaced by the
        // next one in that same cycle, so its writes never start.
        InstallIdle: begin
          if (start_evict) begin
            install_state_q <= (probe_stage_q && stage_kill_i) ? InstallIdle : InstallLow;
            install_id_q    <= probe_id_q;
            install_stage_q <= probe_stage_q;
            install_way_q   <= probe_victim_q;
          end
        end
        InstallLow: begin
          if (install_abort) install_state_q <= InstallIdle;
          else if (write_done) install_state_q <= InstallHigh;
        end
        InstallHigh: begin
          if (install_abort || write_done) install_state_q <= InstallIdle;
        end
        default: install_state_q <= InstallIdle;
      endcase
    end
  end

  // ===========================================================================
  // Move into the fill buffer
  // ===========================================================================

  // An entry allocated with deferred fill hands its line to the fill buffer
  // instead of the cache, with the blocks that used it. A committing user
  // leaves the set at once, because its FTQ index can be reused before the
  // line returns, and marks the line for the cache instead. A line whose
  // users were all squashed is dropped. The move and the drop take the users
  // without a lookup of the same cycle, which keeps the lookup compare off
  // the fill buffer. An entry that a lookup tries to join in that cycle is
  // kept instead of released or dropped, and moves again, so the fill buffer
  // merges the late user into the copy it holds. A join that the kill stops
  // only costs that second move.
  logic                          move_active_q;
  id_t                           move_id_q;
  logic [Misses-1:0]             movable;
  logic [Misses-1:0]             unused_line;
  logic [Misses-1:0][Blocks-1:0] users_kept;
  logic [Misses-1:0][Blocks-1:0] users_d;
  logic [Misses-1:0]             committed_d;

  always_comb begin
    for (int i = 0; i < int'(Misses); i++) begin
      users_kept[i] = users_q[i] & ~drop_users_i;
      users_d[i]    = users_kept[i];
      if (add_try[i] && lookup_i) users_d[i][lookup_user_i] = 1'b1;
      committed_d[i] = committed_q[i] || (users_q[i] & commit_i) != '0;
      movable[i] = valid_q[i] && deferred_q[i] && arrived_q[i] == '1 && !closed_q[i] &&
          error_q[i] == '0 && !(move_active_q && move_id_q == id_t'(i));
      unused_line[i] = movable[i] && users_kept[i] == '0 && !committed_d[i] && !add_try[i];
    end
  end

  assign move_valid_o  = move_active_q;
  assign move_line_o   = line_q[move_id_q];
  assign move_users_o  = users_kept[move_id_q];
  assign move_commit_o = committed_d[move_id_q];
  assign move_data_o   = data_q[move_id_q];
  assign move_close_o  = closed_q[move_id_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_active_q <= 1'b0;
      move_id_q     <= '0;
    end else if (move_active_q) begin
      if (move_done_i) move_active_q <= 1'b0;
    end else if ((movable & ~unused_line) != '0) begin
      move_active_q <= 1'b1;
      for (int i = int'(Misses) - 1; i >= 0; i--) begin
        if (movable[i] && !unused_line[i]) move_id_q <= id_t'(i);
      end
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < int'(Misses); i++) begin
      release_entry[i] = 1'b0;
    end
    if (start_duplicate && !probe_stage_q) release_entry[probe_id_q] = 1'b1;
    if ((install_done || install_abort) && !install_stage_q) release_entry[install_id_q] = 1'b1;
    if (move_active_q && move_done_i && !add_try[move_id_q]) release_entry[move_id_q] = 1'b1;
  end

  logic [Misses-1:0][Halves-1:0] arrived_d;
  logic [Misses-1:0][Halves-1:0] error_d;
  logic [Misses-1:0]             closed_d;
  logic [Misses-1:0]             leave;

  // a closed or errored line leaves as soon as its last beat is in
  always_comb begin
    for (int i = 0; i < int'(Misses); i++) begin
      arrived_d[i] = arrived_q[i];
      error_d[i]   = error_q[i];
      closed_d[i]  = closed_q[i] || closing[i];
      if (l2_rsp_i.valid && l2_rsp_i.id == id_t'(i)) begin
        arrived_d[i][l2_rsp_i.beat] = 1'b1;
        error_d[i][l2_rsp_i.beat]   = l2_rsp_i.error;
      end
      leave[i] = release_entry[i] || unused_line[i] ||
          (valid_q[i] && arrived_d[i] == '1 && (closed_d[i] || error_d[i] != '0) &&
           !(install_entry && install_id_q == id_t'(i)) &&
           !(move_active_q && move_id_q == id_t'(i)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      sent_q      <= '0;
      closed_q    <= '0;
      prefetch_q  <= '0;
      arrived_q   <= '0;
      error_q     <= '0;
      line_q      <= '0;
      deferred_q  <= '0;
      users_q     <= '0;
      committed_q <= '0;
    end else begin
      users_q     <= users_d;
      committed_q <= committed_d;
      arrived_q   <= arrived_d;
      error_q     <= error_d;
      closed_q    <= closed_d;
      valid_q     <= valid_q & ~leave;
      if (send) sent_q[send_id] <= 1'b1;

      // The fields of a free entry may load for a pick that the kill stops,
      // since only its valid bit makes them count.
      if (load_lookup) begin
        if (lookup_i) valid_q[free_id] <= 1'b1;
        sent_q[free_id]      <= 1'b0;
        closed_q[free_id]    <= close_all_i || (snoop_i && snoop_line_i == lookup_line_i);
        prefetch_q[free_id]  <= 1'b0;
        arrived_q[free_id]   <= '0;
        error_q[free_id]     <= '0;
        line_q[free_id]      <= lookup_line_i;
        deferred_q[free_id]  <= deferred_i;
        users_q[free_id]     <= Blocks'(1) << lookup_user_i;
        committed_q[free_id] <= 1'b0;
      end else if (prefetch_alloc) begin
        valid_q[free_id]     <= 1'b1;
        sent_q[free_id]      <= 1'b0;
        closed_q[free_id]    <= 1'b0;
        prefetch_q[free_id]  <= 1'b1;
        arrived_q[free_id]   <= '0;
        error_q[free_id]     <= '0;
        line_q[free_id]      <= prefetch_line_q;
        deferred_q[free_id]  <= deferred_i;
        users_q[free_id]     <= '0;
        committed_q[free_id] <= 1'b0;
      end
    end
  end

  // errored beats are never buffered
  always_ff @(posedge clk_i) begin
    if (l2_rsp_i.valid && !l2_rsp_i.error) begin
      data_q[l2_rsp_i.id][l2_rsp_i.beat] <= l2_rsp_i.data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_l2_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_req_o.valid && !l2_req_ready_i |=> l2_req_o.valid && $stable(
      l2_req_o
  ))
  else $error("gz_imiss: L2 request changed before it was accepted");

  a_id_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (allocate || prefetch_alloc) |-> !valid_q[free_id])
  else $error("gz_imiss: ID %0d reused while pending", free_id);

  a_rsp_for_sent_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_rsp_i.valid |-> valid_q[l2_rsp_i.id] && sent_q[l2_rsp_i.id] &&
      !arrived_q[l2_rsp_i.id][l2_rsp_i.beat])
  else $error("gz_imiss: unexpected beat %0d for ID %0d", l2_rsp_i.beat, l2_rsp_i.id);

  for (genvar i = 0; i < Misses; i++) begin : g_entry_checks
    for (genvar j = i + 1; j < Misses; j++) begin : g_pair
      a_one_open_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[i] && valid_q[j] && !closed_q[i] && !closed_q[j] && line_q[i] == line_q[j]))
      else $error("gz_imiss: entries %0d and %0d both open for one line", i, j);
    end
  end

  a_no_install_closed_or_errored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_o && !install_stage_q |-> !closed_q[install_id_q] && !closing[install_id_q] &&
      error_q[install_id_q] == '0 && arrived_q[install_id_q] == '1)
  else $error("gz_imiss: closed or errored line installed");

  a_no_install_prefetch_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_evict && !probe_stage_q |-> error_q[probe_id_q] == '0 && !closed_q[probe_id_q])
  else $error("gz_imiss: install started for a closed or errored line");
`endif

endmodule
