// =============================================================================
// gz_ifetch.sv: instruction fetch, stages F0 to F2
// =============================================================================

module gz_ifetch #(
    parameter  gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter  type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter  type             window_t    = gz_pkg::gz_window_t,
    parameter  type             kill_t      = gz_pkg::gz_kill_t,
    parameter  type             inval_t     = gz_pkg::gz_inval_t,
    parameter  type             state_t     = gz_pkg::gz_state_t,
    parameter  type             policy_t    = gz_pkg::gz_policy_t,
    parameter  type             flush_req_t = gz_pkg::gz_flush_req_t,
    parameter  type             l2_req_t    = gz_pkg::gz_l2_req_t,
    parameter  type             l2_rsp_t    = gz_pkg::gz_l2_rsp_t,
    parameter  type             snoop_t     = gz_pkg::gz_snoop_t,
    parameter  type             walk_req_t  = gz_pkg::gz_walk_req_t,
    parameter  type             walk_rsp_t  = gz_pkg::gz_walk_rsp_t,
    parameter  type             restart_t   = gz_pkg::gz_restart_t,
    parameter  type             info_t      = gz_pkg::gz_fetch_info_t,
    localparam int unsigned     SetW        = $clog2(Cfg.IcacheSets),
    localparam int unsigned     WayW        = $clog2(Cfg.IcacheWays)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the ready outputs are gated with the reset itself
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                flush_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the position of the restart is needed
    input restart_t            restart_i,
    // verilator lint_on UNUSEDSIGNAL
    input kill_t               kill_i,
    input gz_pkg::gz_ftq_idx_t ftq_head_i,
    input logic                ftq_head_lap_i,

    input  fetch_req_t fetch_req_i,
    output logic       fetch_req_ready_o,

    output window_t window_o,
    input  logic    window_ready_i,
    output info_t   fetch_info_o,

    // oldest window held here, for the FTQ's lap bound
    output logic                copy_valid_o,
    output gz_pkg::gz_ftq_idx_t copy_idx_o,
    output logic                copy_lap_o,

    input inval_t     inval_i,
    // verilator lint_off UNUSEDSIGNAL
    // landing-pad enables, the other policy fields and the predictor flushes
    // belong to other units
    input state_t     state_i,
    input policy_t    policy_i,
    input flush_req_t flush_req_i,
    // verilator lint_on UNUSEDSIGNAL

    output l2_req_t l2_req_o,
    input  logic    l2_req_ready_i,
    input  l2_rsp_t l2_rsp_i,
    input  snoop_t  snoop_i,
    output logic    snoop_ready_o,

    output walk_req_t walk_req_o,
    input  logic      walk_req_ready_i,
    input  walk_rsp_t walk_rsp_i,

    output logic            icache_inval_valid_o,
    output logic            icache_inval_all_o,
    output logic [SetW-1:0] icache_inval_set_o,
    output logic [WayW-1:0] icache_inval_way_o
);

  import gz_pkg::*;

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned IdW = $clog2(Cfg.MissEntries);
  localparam int unsigned CountW = $clog2(2 * Cfg.MissEntries) + 1;
  localparam int unsigned TagW = L2LineW - SetW;

  // ===========================================================================
  // Flush and kill
  // ===========================================================================

  logic drop_all;
  logic kill_part;
  logic inval_stall;

  assign drop_all    = flush_i || (kill_i.valid && kill_i.all);
  assign kill_part   = kill_i.valid && !kill_i.all;
  assign inval_stall = inval_i.fence_i || inval_i.sfence_vma || flush_req_i.itlb;

  // ===========================================================================
  // F0: window select and translation
  // ===========================================================================

  logic                    fill_req;
  logic                    f1_valid;
  logic                    f2_valid;
  logic      [ CountW-1:0] queue_count;
  logic                    itlb_lookup;
  logic                    itlb_held;
  gz_vaddr_t               itlb_held_va;
  gz_priv_e                itlb_held_priv;
  gz_vaddr_t               itlb_req_va;
  logic                    itlb_held_done;
  logic                    itlb_req_done;
  gz_fault_e               itlb_fault;
  logic      [   PpnW-1:0] itlb_ppn;
  logic                    itlb_next_ok;
  logic      [   PpnW-1:0] itlb_next_ppn;
  logic                    itlb_walking;
  gz_vaddr_t               itlb_block_va;
  gz_vaddr_t               itlb_cross_va;
  gz_vaddr_t               itlb_next_va;
  logic                    itlb_cross;
  logic                    itlb_block_keep;
  logic                    itlb_block_from_next;
  logic                    itlb_next_keep;
  logic                    itlb_new_block;
  logic                    itlb_drop;
  logic                    tag_lookup;
  logic      [2**SetW-1:0] tag_lookup_set;
  logic                    read;
  logic      [   SetW-1:0] read_set;
  logic                    read_half;
  logic                    f1_load;
  logic                    f1_issue;
  window_t                 f1_window;
  logic                    f1_uopc;

  gz_ifetch_select #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .window_t   (window_t)
  ) u_select (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .drop_all_i        (drop_all),
      .kill_i            (kill_part),
      .kill_idx_i        (kill_i.ftq_idx),
      .ftq_head_i        (ftq_head_i),
      .fetch_req_i       (fetch_req_i),
      .fetch_req_ready_o (fetch_req_ready_o),
      .stall_i           (inval_stall),
      .queue_count_i     (queue_count),
      .f1_valid_i        (f1_valid),
      .f2_valid_i        (f2_valid),
      .fill_req_i        (fill_req),
      .lookup_o          (itlb_lookup),
      .lookup_held_o     (itlb_held),
      .lookup_held_va_o  (itlb_held_va),
      .lookup_held_priv_o(itlb_held_priv),
      .lookup_req_va_o   (itlb_req_va),
      .lookup_held_done_i(itlb_held_done),
      .lookup_req_done_i (itlb_req_done),
      .lookup_fault_i    (itlb_fault),
      .walking_i         (itlb_walking),
      .lookup_block_va_o (itlb_block_va),
      .lookup_cross_va_o (itlb_cross_va),
      .lookup_next_va_o  (itlb_next_va),
      .lookup_cross_o    (itlb_cross),
      .block_keep_o      (itlb_block_keep),
      .block_from_next_o (itlb_block_from_next),
      .next_keep_o       (itlb_next_keep),
      .new_block_o       (itlb_new_block),
      .drop_o            (itlb_drop),
      .tag_read_o        (tag_lookup),
      .tag_set_o         (tag_lookup_set),
      .read_o            (read),
      .read_set_o        (read_set),
      .read_half_o       (read_half),
      .f1_load_o         (f1_load),
      .f1_issue_o        (f1_issue),
      .f1_window_o       (f1_window),
      .f1_uopc_o         (f1_uopc)
  );

  gz_itlb #(
      .Cfg       (Cfg),
      .walk_req_t(walk_req_t),
      .walk_rsp_t(walk_rsp_t),
      .inval_t   (inval_t)
  ) u_itlb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_i          (itlb_lookup),
      .lookup_held_i     (itlb_held),
      .lookup_held_va_i  (itlb_held_va),
      .lookup_held_priv_i(itlb_held_priv),
      .lookup_req_va_i   (itlb_req_va),
      .lookup_req_priv_i (fetch_req_i.priv),
      .satp_i            (state_i.satp),
      .lookup_held_done_o(itlb_held_done),
      .lookup_req_done_o (itlb_req_done),
      .lookup_fault_o    (itlb_fault),
      .lookup_ppn_o      (itlb_ppn),
      .lookup_next_ok_o  (itlb_next_ok),
      .lookup_next_ppn_o (itlb_next_ppn),
      .walking_o         (itlb_walking),
      .lookup_block_va_i (itlb_block_va),
      .lookup_cross_va_i (itlb_cross_va),
      .lookup_next_va_i  (itlb_next_va),
      .lookup_cross_i    (itlb_cross),
      .block_keep_i      (itlb_block_keep),
      .block_from_next_i (itlb_block_from_next),
      .next_keep_i       (itlb_next_keep),
      .new_block_i       (itlb_new_block),
      .drop_i            (itlb_drop),
      .inval_i           (inval_i),
      .flush_all_i       (flush_req_i.itlb),
      .walk_req_o        (walk_req_o),
      .walk_req_ready_i  (walk_req_ready_i),
      .walk_rsp_i        (walk_rsp_i)
  );

  // ===========================================================================
  // F1 and F2: tag compare, queue push and report
  // ===========================================================================

  logic        [      Ways-1:0][      TagW-1:0] tag_read;
  logic        [      Ways-1:0]                 tag_valid;
  logic        [      Ways-1:0][      TagW-1:0] next_tag_read;
  logic        [      Ways-1:0]                 next_tag_valid;
  logic        [      Ways-1:0][WindowBits-1:0] data_read;
  logic                                         fill_lookup;
  logic                                         fill_lookup_read;
  logic        [   L2LineW-1:0]                 fill_lookup_line;
  logic                                         fill_lookup_half;
  logic                                         fill_lookup_add;
  gz_ftq_idx_t                                  fill_lookup_user;
  logic                                         fill_hit;
  logic        [WindowBits-1:0]                 fill_read_data;
  logic                                         touch;
  logic        [      SetW-1:0]                 touch_set;
  logic        [      WayW-1:0]                 touch_way;
  logic                                         push_valid;
  logic                                         push;
  window_t                                      push_window;
  logic                                         push_miss;
  logic        [   L2LineW-1:0]                 push_line;

  gz_ifetch_hit #(
      .Cfg     (Cfg),
      .window_t(window_t),
      .info_t  (info_t)
  ) u_hit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_all_i      (drop_all),
      .kill_i          (kill_part),
      .kill_idx_i      (kill_i.ftq_idx),
      .ftq_head_i      (ftq_head_i),
      .f1_load_i       (f1_load),
      .f1_issue_i      (f1_issue),
      .f1_window_i     (f1_window),
      .f1_ppn_i        (itlb_ppn),
      .f1_next_ok_i    (itlb_next_ok),
      .f1_next_ppn_i   (itlb_next_ppn),
      .f1_uopc_i       (f1_uopc),
      .f1_valid_o      (f1_valid),
      .tag_read_i      (tag_read),
      .tag_valid_i     (tag_valid),
      .next_tag_read_i (next_tag_read),
      .next_tag_valid_i(next_tag_valid),
      .data_read_i     (data_read),
      .inval_valid_i   (icache_inval_valid_o),
      .inval_all_i     (icache_inval_all_o),
      .inval_set_i     (icache_inval_set_o),
      .inval_way_i     (icache_inval_way_o),
      .fill_lookup_o   (fill_lookup),
      .fill_read_o     (fill_lookup_read),
      .fill_line_o     (fill_lookup_line),
      .fill_half_o     (fill_lookup_half),
      .fill_add_o      (fill_lookup_add),
      .fill_user_o     (fill_lookup_user),
      .fill_hit_i      (fill_hit),
      .fill_data_i     (fill_read_data),
      .f2_valid_o      (f2_valid),
      .touch_o         (touch),
      .touch_set_o     (touch_set),
      .touch_way_o     (touch_way),
      .push_valid_o    (push_valid),
      .push_o          (push),
      .push_window_o   (push_window),
      .push_miss_o     (push_miss),
      .push_line_o     (push_line),
      .fetch_info_o    (fetch_info_o)
  );

  // ===========================================================================
  // Cache arrays
  // ===========================================================================

  logic                  fill_grant;
  logic [      SetW-1:0] fill_set;
  logic                  fill_half;
  logic [      WayW-1:0] fill_way;
  logic [WindowBits-1:0] fill_data;
  logic                  inval_all;
  logic                  snoop_take;

  assign fill_grant    = rst_ni && fill_req && !read;
  assign inval_all     = inval_i.fence_i || inval_i.sfence_vma;
  assign snoop_ready_o = rst_ni;
  assign snoop_take    = snoop_i.valid && snoop_ready_o;

  gz_icache_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_set_i  (read_set),
      .read_half_i (read_half),
      .write_i     (fill_grant),
      .write_set_i (fill_set),
      .write_half_i(fill_half),
      .write_way_i (fill_way),
      .write_data_i(fill_data),
      .read_data_o (data_read)
  );

  logic [L2LineW-1:0] probe_line;
  logic               probe_hit;
  logic [   WayW-1:0] probe_victim;
  logic [L2LineW-1:0] prefetch_line;
  logic               prefetch_hit;
  logic               prefetch_buffered;
  logic               snoop_busy;
  logic               evict;
  logic [   SetW-1:0] evict_set;
  logic [   WayW-1:0] evict_way;
  logic               install;
  logic               install_tag;
  logic               install_touch;
  logic [L2LineW-1:0] install_line;
  logic [   WayW-1:0] install_way;

  gz_icache_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_i           (tag_lookup),
      .read_set_i       (tag_lookup_set),
      .read_tag_o       (tag_read),
      .read_valid_o     (tag_valid),
      .read_next_tag_o  (next_tag_read),
      .read_next_valid_o(next_tag_valid),
      .touch_i          (touch),
      .touch_set_i      (touch_set),
      .touch_way_i      (touch_way),
      .snoop_i          (snoop_take),
      .snoop_line_i     (snoop_i.line),
      .inval_all_i      (inval_all),
      .probe_line_i     (probe_line),
      .probe_hit_o      (probe_hit),
      .probe_victim_o   (probe_victim),
      .prefetch_line_i  (prefetch_line),
      .prefetch_hit_o   (prefetch_hit),
      .snoop_busy_o     (snoop_busy),
      .evict_i          (evict),
      .evict_set_i      (evict_set),
      .evict_way_i      (evict_way),
      .install_i        (install),
      .install_tag_i    (install_tag),
      .install_touch_i  (install_touch),
      .install_line_i   (install_line),
      .install_way_i    (install_way),
      .inval_valid_o    (icache_inval_valid_o),
      .inval_all_o      (icache_inval_all_o),
      .inval_set_o      (icache_inval_set_o),
      .inval_way_o      (icache_inval_way_o)
  );

  // ===========================================================================
  // Users of fetched lines
  // ===========================================================================

  // A block leaves the user sets when it is squashed or when the head passes
  // it. A flush and a decode correction keep their own block, which stays in
  // the FTQ, and a predictor kill drops its block as well. Both masks are
  // registered and applied one cycle late, which keeps the age compares of
  // the inputs off the user sets. A user added in that cycle is newer than
  // the mask and is kept.
  localparam int unsigned Blocks = Cfg.FtqEntries;

  logic        [Blocks-1:0] squash;
  logic        [Blocks-1:0] commit;
  logic        [Blocks-1:0] squash_q;
  logic        [Blocks-1:0] commit_q;
  logic        [Blocks-1:0] drop_users;
  gz_ftq_idx_t              head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      squash_q <= '0;
      commit_q <= '0;
    end else begin
      head_q   <= ftq_head_i;
      squash_q <= squash;
      commit_q <= commit;
    end
  end

  always_comb begin
    for (int b = 0; b < int'(Blocks); b++) begin
      gz_ftq_idx_t block;
      block     = gz_ftq_idx_t'(b);
      squash[b] = 1'b0;
      if (flush_i) begin
        squash[b] = !restart_i.valid || (block != restart_i.pos.ftq_idx && gz_ftq_at_or_after(
                                         block, restart_i.pos.ftq_idx, ftq_head_i));
      end
      if (gz_ftq_killed(block, kill_i.valid, kill_i.all, kill_i.ftq_idx, ftq_head_i)) begin
        squash[b] = 1'b1;
      end
      commit[b] = !gz_ftq_at_or_after(block, ftq_head_i, head_q);
    end
  end

  assign drop_users = squash_q | commit_q;

  // ===========================================================================
  // Fill buffer
  // ===========================================================================

  logic                               move_valid;
  logic [L2LineW-1:0]                 move_line;
  logic [ Blocks-1:0]                 move_users;
  logic                               move_commit;
  logic [        1:0][WindowBits-1:0] move_data;
  logic                               move_close;
  logic                               move_done;
  logic                               stage_valid;
  logic [L2LineW-1:0]                 stage_line;
  logic [        1:0][WindowBits-1:0] stage_data;
  logic                               stage_kill;
  logic                               stage_done;
  // verilator lint_off UNUSEDSIGNAL
  // probes read by the testbench only
  logic                               fill_buffer_write_valid;
  logic [L2LineW-1:0]                 fill_buffer_write_line;
  // verilator lint_on UNUSEDSIGNAL

  gz_fill_buffer #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_i     (fill_lookup),
      .lookup_read_i(fill_lookup_read),
      .lookup_line_i(fill_lookup_line),
      .lookup_half_i(fill_lookup_half),
      .lookup_add_i (fill_lookup_add),
      .lookup_user_i(fill_lookup_user),
      .lookup_hit_o (fill_hit),
      .read_data_o  (fill_read_data),
      .probe_line_i (prefetch_line),
      .probe_hit_o  (prefetch_buffered),
      .drop_users_i (drop_users),
      .commit_i     (commit_q),
      .snoop_i      (snoop_take),
      .snoop_line_i (snoop_i.line),
      .clear_i      (inval_all || flush_req_i.domain_switch),
      .move_valid_i (move_valid),
      .move_line_i  (move_line),
      .move_users_i (move_users),
      .move_commit_i(move_commit),
      .move_data_i  (move_data),
      .move_close_i (move_close),
      .move_done_o  (move_done),
      .write_valid_o(fill_buffer_write_valid),
      .write_line_o (fill_buffer_write_line),
      .stage_valid_o(stage_valid),
      .stage_line_o (stage_line),
      .stage_data_o (stage_data),
      .stage_kill_o (stage_kill),
      .stage_done_i (stage_done)
  );

  // ===========================================================================
  // Testbench probes
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // probes read by the testbench only
  logic               icache_install_valid;
  logic [   SetW-1:0] icache_install_set;
  logic [   WayW-1:0] icache_install_way;
  logic [L2LineW-1:0] icache_install_line;
  // verilator lint_on UNUSEDSIGNAL

  assign icache_install_valid = install;
  assign icache_install_set   = install_line[SetW-1:0];
  assign icache_install_way   = install_way;
  assign icache_install_line  = install_line;

  // ===========================================================================
  // Miss entries and window queue
  // ===========================================================================

  logic                         lookup_try;
  logic                         lookup;
  logic        [   L2LineW-1:0] lookup_line;
  logic                         lookup_half;
  gz_ftq_idx_t                  lookup_user;
  logic                         lookup_try_done;
  logic                         lookup_done;
  logic        [       IdW-1:0] lookup_id;
  logic                         lookup_ready;
  logic                         lookup_found;
  logic                         lookup_error;
  logic        [WindowBits-1:0] lookup_data;

  gz_imiss #(
      .Cfg     (Cfg),
      .l2_req_t(l2_req_t),
      .l2_rsp_t(l2_rsp_t)
  ) u_miss (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_try_i     (lookup_try),
      .lookup_i         (lookup),
      .lookup_line_i    (lookup_line),
      .lookup_half_i    (lookup_half),
      .lookup_user_i    (lookup_user),
      .deferred_i       (policy_i.deferred_fill),
      .drop_users_i     (drop_users),
      .commit_i         (commit_q),
      .lookup_try_done_o(lookup_try_done),
      .lookup_done_o    (lookup_done),
      .lookup_id_o      (lookup_id),
      .lookup_ready_o   (lookup_ready),
      .lookup_found_o   (lookup_found),
      .lookup_error_o   (lookup_error),
      .lookup_data_o    (lookup_data),
      .snoop_i          (snoop_take),
      .snoop_line_i     (snoop_i.line),
      .close_all_i      (inval_all || flush_req_i.domain_switch),
      .report_busy_i    (snoop_busy),
      .l2_req_o         (l2_req_o),
      .l2_req_ready_i   (l2_req_ready_i),
      .l2_rsp_i         (l2_rsp_i),
      .probe_line_o     (probe_line),
      .probe_hit_i      (probe_hit),
      .probe_victim_i   (probe_victim),
      .prefetch_line_o  (prefetch_line),
      .prefetch_hit_i   (prefetch_hit || prefetch_buffered),
      .fill_req_o       (fill_req),
      .fill_set_o       (fill_set),
      .fill_half_o      (fill_half),
      .fill_way_o       (fill_way),
      .fill_data_o      (fill_data),
      .fill_grant_i     (fill_grant),
      .evict_o          (evict),
      .evict_set_o      (evict_set),
      .evict_way_o      (evict_way),
      .install_o        (install),
      .install_tag_o    (install_tag),
      .install_touch_o  (install_touch),
      .install_line_o   (install_line),
      .install_way_o    (install_way),
      .move_valid_o     (move_valid),
      .move_line_o      (move_line),
      .move_users_o     (move_users),
      .move_commit_o    (move_commit),
      .move_data_o      (move_data),
      .move_close_o     (move_close),
      .move_done_i      (move_done),
      .stage_valid_i    (stage_valid),
      .stage_line_i     (stage_line),
      .stage_data_i     (stage_data),
      .stage_kill_i     (stage_kill),
      .stage_done_o     (stage_done)
  );

  logic        queue_oldest_valid;
  gz_ftq_idx_t queue_oldest_idx;
  logic        queue_oldest_lap;

  gz_ifetch_queue #(
      .Cfg     (Cfg),
      .window_t(window_t),
      .l2_rsp_t(l2_rsp_t)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (drop_all),
      .kill_i           (kill_part),
      .kill_idx_i       (kill_i.ftq_idx),
      .ftq_head_i       (ftq_head_i),
      .ftq_head_lap_i   (ftq_head_lap_i),
      .push_valid_i     (push_valid),
      .push_i           (push),
      .push_window_i    (push_window),
      .push_miss_i      (push_miss),
      .push_line_i      (push_line),
      .count_o          (queue_count),
      .lookup_try_o     (lookup_try),
      .lookup_o         (lookup),
      .lookup_line_o    (lookup_line),
      .lookup_half_o    (lookup_half),
      .lookup_user_o    (lookup_user),
      .lookup_try_done_i(lookup_try_done),
      .lookup_done_i    (lookup_done),
      .lookup_id_i      (lookup_id),
      .lookup_ready_i   (lookup_ready),
      .lookup_found_i   (lookup_found),
      .lookup_error_i   (lookup_error),
      .lookup_data_i    (lookup_data),
      .l2_rsp_i         (l2_rsp_i),
      .window_o         (window_o),
      .window_ready_i   (window_ready_i),
      .oldest_valid_o   (queue_oldest_valid),
      .oldest_idx_o     (queue_oldest_idx),
      .oldest_lap_o     (queue_oldest_lap)
  );

  // Windows are held in FTQ order, so the oldest is in the queue, else in
  // F2, else at the window select.
  always_comb begin
    if (queue_oldest_valid) begin
      copy_valid_o = 1'b1;
      copy_idx_o   = queue_oldest_idx;
      copy_lap_o   = queue_oldest_lap;
    end else if (push_valid) begin
      copy_valid_o = 1'b1;
      copy_idx_o   = push_window.ftq_idx;
      copy_lap_o   = push_window.lap;
    end else begin
      copy_valid_o = f1_load;
      copy_idx_o   = f1_window.ftq_idx;
      copy_lap_o   = f1_window.lap;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic        last_valid_q;
  logic        last_final_q;
  gz_ftq_idx_t last_idx_q;
  logic        deliver;

  assign deliver = window_o.valid && window_ready_i && !drop_all && !kill_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_final_q <= 1'b0;
      last_idx_q   <= '0;
    end else if (drop_all || kill_i.valid) begin
      last_valid_q <= 1'b0;
    end else if (deliver) begin
      last_valid_q <= 1'b1;
      last_final_q <= window_o.cross_extra || (window_o.block_last && !window_o.crosses);
      last_idx_q   <= window_o.ftq_idx;
    end
  end

  a_delivery_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deliver && last_valid_q |->
      (last_final_q ? window_o.block_first : window_o.ftq_idx == last_idx_q && !window_o.block_first))
  else $error("gz_ifetch: window of block %0d out of order", window_o.ftq_idx);

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !fetch_req_ready_o && !snoop_ready_o)
  else $error("gz_ifetch: ready asserted in reset");
`endif

endmodule
