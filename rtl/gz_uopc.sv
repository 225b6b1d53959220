// =============================================================================
// gz_uopc.sv: micro-op cache lookup, fill and steering
// =============================================================================

module gz_uopc
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg          = gz_pkg::GzCfg,
    parameter type             fetch_req_t  = gz_pkg::gz_fetch_req_t,
    parameter type             fetch_info_t = gz_pkg::gz_fetch_info_t,
    parameter type             rewind_t     = gz_pkg::gz_rewind_t,
    parameter type             dec_corr_t   = gz_pkg::gz_dec_corr_t,
    parameter type             dec_t        = gz_pkg::gz_dec_out_t,
    parameter type             kill_t       = gz_pkg::gz_kill_t,
    parameter type             inval_t      = gz_pkg::gz_inval_t,
    parameter type             restart_t    = gz_pkg::gz_restart_t,
    parameter type             policy_t     = gz_pkg::gz_policy_t,
    parameter type             flush_req_t  = gz_pkg::gz_flush_req_t,
    parameter type             pkt_t        = gz_uopc_pkg::gz_uopc_pkt_t,
    parameter type             order_t      = gz_uopc_pkg::gz_uopc_order_t,
    // Rewinds are sent only when the next-PC unit acts on them.
    parameter bit              Steer        = 1'b1
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        flush_i,
    input kill_t       kill_i,
    input gz_ftq_idx_t ftq_head_i,
    input restart_t    restart_i,
    // Only the cache maintenance bits, the domain and the flush requests
    // of the micro-op cache are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input inval_t      inval_i,
    input policy_t     policy_i,
    input flush_req_t  flush_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // blocks from the FTQ, taken together with fetch
    input  fetch_req_t  fetch_req_i,
    input  logic        fetch_req_ready_i,
    output logic        ready_o,
    input  fetch_info_t fetch_info_i,

    // I-cache invalidations
    input logic                  icache_inval_valid_i,
    input logic                  icache_inval_all_i,
    input logic [           5:0] icache_inval_set_i,
    input logic [IcacheWayW-1:0] icache_inval_way_i,

    // I-cache tag check of committed lines, and accepted L2 snoops
    output gz_pline_t                  check_line_o,
    output gz_pline_t                  check_next_line_o,
    input  logic                       check_hit_i,
    input  logic      [IcacheWayW-1:0] check_way_i,
    input  logic                       check_next_hit_i,
    input  logic      [IcacheWayW-1:0] check_next_way_i,
    input  logic                       snoop_valid_i,

    // decoded micro-ops taken by the merge stage
    input dec_t build_i,

    // to the merge stage
    output order_t order_o,
    input  logic   order_ready_i,
    output pkt_t   pkt_o,
    input  logic   pkt_ready_i,

    // to the next-PC unit
    output rewind_t   rewind_o,
    output dec_corr_t corr_o
);

  // the block table has a row for every FTQ index value
  localparam int unsigned IdxRows = 2 ** FtqIdxW;
  localparam int unsigned JumpW = ImmW;

  if (Cfg.UopcBanks != 2 || Cfg.UopcLineUops != 8 || Cfg.LineBytes != 64) begin : g_bad_cfg
    $error("gz_uopc: built for two banks of 8-micro-op lines in 64-byte lines");
  end

  // ===========================================================================
  // Kill by age
  // ===========================================================================

  function automatic logic killed_by(input gz_ftq_idx_t idx, input kill_t kill,
                                     input gz_ftq_idx_t head);
    return gz_ftq_killed(idx, kill.valid, kill.all, kill.ftq_idx, head);
  endfunction

  logic clear;

  assign clear = inval_i.fence_i || inval_i.sfence_vma || flush_req_i.uopc ||
      (flush_req_i.domain_switch && policy_i.flush_uopc_on_switch);

  // ===========================================================================
  // Arrays
  // ===========================================================================

  logic                                          accept;
  gz_uopc_prev_t                                 prev;
  logic                                          read_any;
  logic          [ SetW-1:0]                     read_set;
  logic                                          choose_dup;
  logic                                          f1_valid_q;
  logic                                          f1_masked;
  logic          [Banks-1:0][Ways-1:0]           col_valid;
  gz_uopc_tag_t  [Banks-1:0][Ways-1:0]           tag_rd;
  gz_uopc_data_t [Banks-1:0][Ways-1:0]           data_rd;
  gz_uopc_line_t                                 commit_line;
  logic          [ WayW-1:0]                     write_way;
  logic                                          wr_go;
  logic                                          wr_keep;
  logic                                          wr_bank_q;
  logic          [ SetW-1:0]                     wr_set_q;
  logic          [ WayW-1:0]                     wr_way_q;
  gz_uopc_line_t                                 wr_line_q;
  // the valid bits of the store, under the name the testbench reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [Banks-1:0][Sets-1:0][Ways-1:0] valid_q;
  /* verilator lint_on UNUSEDSIGNAL */

  gz_uopc_store #(
      .Cfg   (Cfg),
      .line_t(gz_uopc_line_t)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear),
      .icache_inval_valid_i(icache_inval_valid_i),
      .icache_inval_all_i  (icache_inval_all_i),
      .icache_inval_set_i  (icache_inval_set_i),
      .icache_inval_way_i  (icache_inval_way_i),
      .read_i              (read_any),
      .read_set_i          (read_set),
      .look_valid_i        (f1_valid_q),
      .col_valid_o         (col_valid),
      .masked_o            (f1_masked),
      .tag_o               (tag_rd),
      .data_o              (data_rd),
      .choose_line_i       (commit_line),
      .choose_way_o        (write_way),
      .choose_dup_o        (choose_dup),
      .write_i             (wr_go),
      .write_keep_i        (wr_keep),
      .write_bank_i        (wr_bank_q),
      .write_set_i         (wr_set_q),
      .write_way_i         (wr_way_q),
      .write_line_i        (wr_line_q),
      .valid_o             (valid_q)
  );

  // ===========================================================================
  // Build buffer
  // ===========================================================================

  gz_uopc_block_t [IdxRows-1:0] block_q;
  logic                         commit_valid;
  logic                         commit_take;

  gz_uopc_build #(
      .Cfg      (Cfg),
      .dec_t    (dec_t),
      .kill_t   (kill_t),
      .restart_t(restart_t)
  ) u_build (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush_i),
      .kill_i              (kill_i),
      .ftq_head_i          (ftq_head_i),
      .restart_i           (restart_i),
      .clear_i             (clear),
      .domain_i            (policy_i.domain),
      .icache_inval_valid_i(icache_inval_valid_i),
      .icache_inval_all_i  (icache_inval_all_i),
      .icache_inval_set_i  (icache_inval_set_i),
      .icache_inval_way_i  (icache_inval_way_i),
      .check_line_o        (check_line_o),
      .check_next_line_o   (check_next_line_o),
      .check_hit_i         (check_hit_i),
      .check_way_i         (check_way_i),
      .check_next_hit_i    (check_next_hit_i),
      .check_next_way_i    (check_next_way_i),
      .snoop_i             (snoop_valid_i),
      .build_i             (build_i),
      .block_i             (block_q),
      .line_o              (commit_line),
      .line_valid_o        (commit_valid),
      .line_ready_i        (commit_take)
  );

  // ===========================================================================
  // F0: take a block, or write a committed line
  // ===========================================================================

  typedef struct packed {
    fetch_req_t req;
    gz_domain_t domain;
  } stage_t;

  typedef struct packed {
    fetch_req_t    req;
    logic          carry;
    logic          masked;
    gz_uopc_look_t ctl;
    gz_uopc_data_t a_data;
    gz_uopc_data_t b_data;
    gz_uopc_data_t c_data;
    gz_uopc_data_t d_data;
  } look_t;

  stage_t f1_q;
  logic   f2_valid_q;
  look_t  f2_q;
  logic   f2_seen_q;
  logic   f2_done;
  logic   f1_move;
  logic   f1_killed;
  logic   f2_phase_q;
  logic   f2_solo_q;
  logic   f2_next_phase;
  logic   f2_split;

  // ===========================================================================
  // F0: lookup read and replays
  // ===========================================================================

  // A block in F2 that missed while a write held one of its columns is read
  // again with every column. It goes back to F1, and the block in F1, whose
  // read this replay overwrites, waits one cycle in the replay register and
  // is read again in the next cycle. Neither cycle takes a new block or
  // writes a line.
  logic   again;
  logic   replay_q;
  stage_t replay_stage_q;

  assign again = f2_valid_q && !f2_phase_q && f2_q.masked && !f2_q.ctl.covered;
  assign f1_move = f1_valid_q && (!f2_valid_q || f2_done);
  assign f1_killed = f1_valid_q && killed_by(f1_q.req.ftq_idx, kill_i, ftq_head_i);
  // A redirect never waits for a replay, a write or a stalled F2.
  assign ready_o   = rst_ni && (flush_i || (!again && !replay_q &&
                                            (!f1_valid_q || f1_move || f1_killed)));
  // The block presented in a flush cycle belongs to the new path and is taken.
  assign accept = fetch_req_i.valid && fetch_req_ready_i && ready_o;
  assign read_any = accept || (!flush_i && (again || replay_q));

  always_comb begin
    read_set = fetch_req_i.start_pc[6+:SetW];
    if (!flush_i && again) read_set = f2_q.req.start_pc[6+:SetW];
    else if (!flush_i && replay_q) read_set = replay_stage_q.req.start_pc[6+:SetW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) replay_q <= 1'b0;
    else replay_q <= !flush_i && again && f1_valid_q && !f1_killed;
  end

  always_ff @(posedge clk_i) begin
    if (again) replay_stage_q <= f1_q;
  end

  // ===========================================================================
  // Line write
  // ===========================================================================

  // The committed line at the buffer head gets its way from the valid bits
  // and signatures (W0), and is written in a later cycle from flops (W1).
  // The write takes its column ahead of the lookup read, which then reads
  // every other column. It waits only in a cycle whose read needs every
  // column: the first lookup after a redirect and the two replay reads. A
  // line already valid in its set is dropped at W0.
  logic wr_valid_q;
  logic wr_hold;
  logic wr_free;
  logic wr_same_set;
  logic wr_load;
  logic wr_drop;
  assign wr_hold = flush_i || again || replay_q;
  assign wr_go = wr_valid_q && !wr_hold;
  assign wr_free = !wr_valid_q || wr_go;
  // A line of the set being written waits a cycle, so two writes never
  // choose the same free way.
  assign wr_same_set = wr_valid_q && commit_line.bank == wr_bank_q &&
      commit_line.va_set[SetW-1:0] == wr_set_q;
  assign wr_drop = commit_valid && !wr_same_set && choose_dup && !clear;
  assign wr_load = commit_valid && !wr_same_set && !choose_dup && wr_free && !clear;
  assign commit_take = wr_load || wr_drop;

  // A waiting line whose I-cache line is dropped, or which a clear removes,
  // is not written.
  logic [5:0] wr_next_set;
  logic       wr_included;

  assign wr_next_set = wr_line_q.va_set + 6'd1;
  assign wr_included = icache_inval_valid_i && (icache_inval_all_i ||
      (wr_line_q.va_set == icache_inval_set_i && wr_line_q.tag.way == icache_inval_way_i) ||
      (wr_line_q.tag.crosses && wr_next_set == icache_inval_set_i &&
       wr_line_q.tag.next_way == icache_inval_way_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_valid_q <= 1'b0;
    else if (wr_load) wr_valid_q <= 1'b1;
    else if (wr_go || clear || wr_included) wr_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      wr_bank_q <= commit_line.bank;
      wr_set_q  <= commit_line.va_set[SetW-1:0];
      wr_way_q  <= write_way;
      wr_line_q <= commit_line;
    end
  end

  // A line whose I-cache line is dropped in the write cycle is not made valid.
  assign wr_keep = !clear && !wr_included;

  // ===========================================================================
  // F1: pick the lines and check the block
  // ===========================================================================

  // Line A starts one halfword in when the block in F2 ends with an
  // instruction that crosses into the line base where this block starts.
  gz_uopc_look_t ctl;
  logic          carry_guess;
  gz_uopc_data_t a_data;
  gz_uopc_data_t b_data;
  gz_uopc_data_t c_data;
  gz_uopc_data_t d_data;

  // With F2 empty, the end of the last block that completed F2 is used.
  assign carry_guess = f1_q.req.start_pc[5:0] == '0 &&
      (f2_valid_q ? (f2_q.ctl.crosses && !f2_q.req.taken && f2_q.req.next_pc == f1_q.req.start_pc) :
                    (prev.valid && prev.crosses && !prev.taken && prev.next_pc == f1_q.req.start_pc));

  gz_uopc_lookup #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .look_t     (gz_uopc_look_t)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(f1_valid_q),
      .req_i         (f1_q.req),
      .domain_i      (f1_q.domain),
      .carry_i       (carry_guess),
      .valid_i       (col_valid),
      .tag_i         (tag_rd),
      .data_i        (data_rd),
      .look_o        (ctl),
      .a_data_o      (a_data),
      .b_data_o      (b_data),
      .c_data_o      (c_data),
      .d_data_o      (d_data)
  );

  // ===========================================================================
  // F1 and F2 registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else if (flush_i) begin
      f1_valid_q <= accept;
      f2_valid_q <= 1'b0;
    end else if (again) begin
      f1_valid_q <= !killed_by(f2_q.req.ftq_idx, kill_i, ftq_head_i);
      f2_valid_q <= 1'b0;
    end else begin
      if (replay_q) f1_valid_q <= !killed_by(replay_stage_q.req.ftq_idx, kill_i, ftq_head_i);
      else if (accept) f1_valid_q <= 1'b1;
      else if (f1_move || f1_killed) f1_valid_q <= 1'b0;
      if (f1_move) f2_valid_q <= !killed_by(f1_q.req.ftq_idx, kill_i, ftq_head_i);
      else if (f2_done || (f2_valid_q && killed_by(f2_q.req.ftq_idx, kill_i, ftq_head_i)))
        f2_valid_q <= 1'b0;
    end
  end

  // A block of more than sixteen micro-ops stays in F2 for its second
  // packet.
  // A block that decode builds as well sends its last micro-op in a packet
  // of its own, which the merge stage holds until the decoded copy has been
  // dropped. The block therefore never commits while its copy is still on
  // the decode path, where the FTQ age compares would take it for a young
  // block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_phase_q <= 1'b0;
      f2_solo_q  <= 1'b0;
    end else if (flush_i || f1_move) begin
      f2_phase_q <= 1'b0;
      f2_solo_q  <= 1'b0;
    end else if (f2_next_phase) begin
      f2_phase_q <= 1'b1;
      f2_solo_q  <= f2_split;
    end
  end

  // The fetch result of the block in F2 has arrived, kept here so that the
  // F2 handshake does not read the block table.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f2_seen_q <= 1'b0;
    else if (f1_move) begin
      f2_seen_q <= block_q[f1_q.req.ftq_idx].seen ||
          (fetch_info_i.valid && fetch_info_i.ftq_idx == f1_q.req.ftq_idx);
    end else if (fetch_info_i.valid && fetch_info_i.ftq_idx == f2_q.req.ftq_idx) begin
      f2_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      f1_q.req    <= fetch_req_i;
      f1_q.domain <= policy_i.domain;
    end else if (again) begin
      f1_q.req    <= f2_q.req;
      f1_q.domain <= policy_i.domain;
    end else if (replay_q) begin
      f1_q <= replay_stage_q;
    end
    if (f1_move) begin
      f2_q.req    <= f1_q.req;
      f2_q.ctl    <= ctl;
      f2_q.carry  <= carry_guess;
      f2_q.masked <= f1_masked;
      f2_q.a_data <= a_data;
      f2_q.b_data <= b_data;
      f2_q.c_data <= c_data;
      f2_q.d_data <= d_data;
    end
  end

  // ===========================================================================
  // Fetch results by block
  // ===========================================================================

  // The build reads the block table when the decoded micro-ops arrive, which
  // may be long after F2, and a slow fetch may report a block after F2.
  logic f2_complete;
  logic f2_hit;
  logic phys_ok;
  logic seq_ok;

  // A snoop or a drop of the whole I-cache may change a line that fetch
  // read from the fill buffer or a refill.
  logic stale_event;

  assign stale_event = snoop_valid_i || (icache_inval_valid_i && icache_inval_all_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else begin
      // Decoded micro-ops of a block whose I-cache line is dropped are no
      // longer built, as the line may be refilled with other code.
      for (int idx = 0; idx < int'(IdxRows); idx++) begin
        if (icache_inval_valid_i && (icache_inval_all_i ||
            (block_q[idx].va_set == icache_inval_set_i && block_q[idx].way == icache_inval_way_i))) begin
          block_q[idx].hit <= 1'b0;
        end
        if (icache_inval_valid_i && (icache_inval_all_i ||
            (block_q[idx].va_set + 6'd1 == icache_inval_set_i &&
             block_q[idx].next_way == icache_inval_way_i))) begin
          block_q[idx].next_hit <= 1'b0;
        end
        if (stale_event) block_q[idx].stale <= 1'b1;
      end
      if (accept) begin
        block_q[fetch_req_i.ftq_idx].seen   <= 1'b0;
        block_q[fetch_req_i.ftq_idx].missed <= 1'b0;
        block_q[fetch_req_i.ftq_idx].found  <= '0;
        // Fetch may read the old line for a block accepted in the cycle of
        // a snoop or a drop, so that snoop or drop marks it too.
        block_q[fetch_req_i.ftq_idx].stale  <= stale_event;
        block_q[fetch_req_i.ftq_idx].priv   <= fetch_req_i.priv;
        block_q[fetch_req_i.ftq_idx].va_set <= fetch_req_i.start_pc[11:6];
      end
      if (fetch_info_i.valid) begin
        block_q[fetch_info_i.ftq_idx].seen <= 1'b1;
        block_q[fetch_info_i.ftq_idx].itlb_ok <= fetch_info_i.itlb_ok;
        block_q[fetch_info_i.ftq_idx].hit         <= fetch_info_i.hit && !(icache_inval_valid_i &&
            (icache_inval_all_i || (block_q[fetch_info_i.ftq_idx].va_set == icache_inval_set_i &&
                                    fetch_info_i.way == icache_inval_way_i)));
        block_q[fetch_info_i.ftq_idx].way <= fetch_info_i.way;
        block_q[fetch_info_i.ftq_idx].next_hit    <= fetch_info_i.next_hit && !(icache_inval_valid_i &&
            (icache_inval_all_i || (block_q[fetch_info_i.ftq_idx].va_set + 6'd1 == icache_inval_set_i &&
                                    fetch_info_i.next_way == icache_inval_way_i)));
        block_q[fetch_info_i.ftq_idx].next_way <= fetch_info_i.next_way;
        block_q[fetch_info_i.ftq_idx].fill_buffer <= fetch_info_i.fill_buffer;
        block_q[fetch_info_i.ftq_idx].hit_fetch <= fetch_info_i.hit;
        block_q[fetch_info_i.ftq_idx].next_hit_fetch <= fetch_info_i.next_hit;
        block_q[fetch_info_i.ftq_idx].ppn <= fetch_info_i.ppn;
        block_q[fetch_info_i.ftq_idx].next_ppn <= fetch_info_i.next_ppn;
      end
      // A lookup that could not read every way does not start a build, which
      // would write the same lines again into the ways it could not read.
      // Lines found from the right start and with the right ways are not
      // built again, so that they take no room in the build buffer.
      if (f2_complete && !f2_q.req.uopc_mode) begin
        block_q[f2_q.req.ftq_idx].missed <= !f2_hit && !f2_q.masked;
        block_q[f2_q.req.ftq_idx].found  <= (phys_ok && seq_ok) ? f2_q.ctl.found : '0;
      end
    end
  end

  // ===========================================================================
  // F2: physical check
  // ===========================================================================

  // A block of any length is covered when its last instruction is in A, B
  // or C. A sequential block at a line base needs the end of the block
  // before it.
  logic fi_fresh;
  logic fi_ready;
  logic phys_kept;
  logic phys_fresh;

  // A result that arrives in this cycle is checked beside the stored one,
  // which keeps the fetch port short.
  assign fi_fresh = fetch_info_i.valid && fetch_info_i.ftq_idx == f2_q.req.ftq_idx;
  assign fi_ready = fi_fresh || f2_seen_q;
  assign phys_fresh = fetch_info_i.itlb_ok && fetch_info_i.hit &&
      f2_q.ctl.need_way[fetch_info_i.way] && (!f2_q.ctl.need_next ||
                                          (fetch_info_i.next_hit &&
                                           f2_q.ctl.need_next_way[fetch_info_i.next_way]));
  assign phys_kept = block_q[f2_q.req.ftq_idx].itlb_ok && block_q[f2_q.req.ftq_idx].hit &&
      f2_q.ctl.need_way[block_q[f2_q.req.ftq_idx].way] &&
      (!f2_q.ctl.need_next || (block_q[f2_q.req.ftq_idx].next_hit &&
                           f2_q.ctl.need_next_way[block_q[f2_q.req.ftq_idx].next_way]));
  assign phys_ok = fi_fresh ? phys_fresh : phys_kept;
  assign seq_ok = (f2_q.req.start_pc[5:0] != '0 || f2_q.req.redirect) ? !f2_q.carry :
      (prev.valid && prev.next_pc == f2_q.req.start_pc &&
       (prev.taken ? !f2_q.carry : (prev.hit && prev.crosses == f2_q.carry)));
  assign f2_hit = f2_q.ctl.covered && phys_ok && seq_ok && fi_ready;

  // ===========================================================================
  // F2: join and delivery
  // ===========================================================================

  gz_cuop_t                                     fix_pick;
  logic        [VaddrW-JumpW-1:0]               high_up;
  logic        [VaddrW-JumpW-1:0]               high_down;
  logic                                         pkt_push;
  logic                                         pkt_room;
  logic                                         pkt_stuck;
  logic                                         held;
  gz_ftq_idx_t                                  held_idx;
  logic                                         fix_take;
  logic                                         fix_start;

  // the packet lanes of the first or the second packet
  logic        [    LineUops-1:0]               join_a_pick;
  logic        [    PktLanes-1:0][LineUops-1:0] join_b_pick;
  logic        [    PktLanes-1:0][LineUops-1:0] join_c_pick;
  logic        [    PktLanes-1:0][LineUops-1:0] join_d_pick;

  // The solo packet takes no lane of the picks.
  always_comb begin
    join_a_pick = f2_q.ctl.a_pick;
    join_b_pick = f2_q.ctl.b_pick[PktLanes-1:0];
    join_c_pick = f2_q.ctl.c_pick[PktLanes-1:0];
    join_d_pick = f2_q.ctl.d_pick[PktLanes-1:0];
    if (f2_phase_q) begin
      join_a_pick = '0;
      join_b_pick = f2_solo_q ? '0 : f2_q.ctl.b_pick[SeqUops-1:PktLanes];
      join_c_pick = f2_solo_q ? '0 : f2_q.ctl.c_pick[SeqUops-1:PktLanes];
      join_d_pick = f2_solo_q ? '0 : f2_q.ctl.d_pick[SeqUops-1:PktLanes];
    end
  end

  // packet of the block in F2, in the stored form
  gz_uopc_cpkt_t               pkt_join;
  gz_uopc_cpkt_t               pkt_d;
  logic                        f2_second;
  logic                        f2_multi;
  logic          [SeqUops-1:0] f2_final_one;

  assign f2_second    = gz_uopc_second(f2_q.ctl.out);
  assign f2_multi     = gz_uopc_multi(f2_q.ctl.out);
  assign f2_final_one = gz_uopc_final_one(f2_q.ctl.out);

  gz_uopc_join #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .pkt_t      (gz_uopc_cpkt_t)
  ) u_join (
      .req_i      (f2_q.req),
      .a_data_i   (f2_q.a_data),
      .b_data_i   (f2_q.b_data),
      .c_data_i   (f2_q.c_data),
      .d_data_i   (f2_q.d_data),
      .a_pick_i   (join_a_pick),
      .b_pick_i   (join_b_pick),
      .c_pick_i   (join_c_pick),
      .d_pick_i   (join_d_pick),
      .out_i      (f2_q.ctl.out),
      .pred_i     (f2_q.ctl.pred),
      .fix_first_i(f2_q.ctl.fix_first),
      .last_i     (f2_phase_q || !(f2_second || f2_split)),
      .solo_i     (f2_solo_q),
      .final_one_i(f2_final_one),
      .pkt_o      (pkt_join),
      .fix_cuop_o (fix_pick),
      .high_up_o  (high_up),
      .high_down_o(high_down)
  );

  // The first packet of a split block leaves out its last micro-op.
  always_comb begin
    pkt_d = pkt_join;
    if (f2_split && !f2_phase_q)
      pkt_d.lane_valid = pkt_join.lane_valid & (pkt_join.lane_valid >> 1);
  end

  // The fetch result of the block in F1 has arrived, so the aligner may
  // already hold it.
  logic f1_seen;

  assign f1_seen = block_q[f1_q.req.ftq_idx].seen ||
      (fetch_info_i.valid && fetch_info_i.ftq_idx == f1_q.req.ftq_idx);

  gz_uopc_steer #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .kill_t     (kill_t),
      .rewind_t   (rewind_t),
      .order_t    (order_t),
      .prev_t     (gz_uopc_prev_t),
      .Steer      (Steer)
  ) u_steer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .kill_i       (kill_i),
      .ftq_head_i   (ftq_head_i),
      .f2_valid_i   (f2_valid_q && !again),
      .f2_req_i     (f2_q.req),
      .f2_hit_i     (f2_hit),
      .f2_crosses_i (f2_q.ctl.crosses),
      .f2_fix_i     (f2_q.ctl.fix),
      .f2_second_i  (f2_second),
      .f2_multi_i   (f2_multi),
      .f2_phase_i   (f2_phase_q),
      .f2_result_i  (fi_ready),
      .f1_valid_i   (f1_valid_q),
      .f1_idx_i     (f1_q.req.ftq_idx),
      .f1_seen_i    (f1_seen),
      .order_ready_i(order_ready_i),
      .pkt_room_i   (pkt_room),
      .pkt_stuck_i  (pkt_stuck),
      .order_o      (order_o),
      .done_o       (f2_done),
      .complete_o   (f2_complete),
      .prev_o       (prev),
      .push_o       (pkt_push),
      .next_phase_o (f2_next_phase),
      .split_o      (f2_split),
      .held_o       (held),
      .held_idx_o   (held_idx),
      .fix_take_o   (fix_take),
      .fix_start_o  (fix_start),
      .rewind_o     (rewind_o)
  );

  gz_uopc_corr #(
      .Cfg       (Cfg),
      .dec_corr_t(dec_corr_t),
      .kill_t    (kill_t)
  ) u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .kill_i     (kill_i),
      .ftq_head_i (ftq_head_i),
      .take_i     (fix_take),
      .start_i    (fix_start),
      .cuop_i     (fix_pick),
      .base_i     (f2_q.req.start_pc),
      .high_up_i  (high_up),
      .high_down_i(high_down),
      .ftq_idx_i  (f2_q.req.ftq_idx),
      .taken_i    (f2_q.req.taken),
      .ras_empty_i(f2_q.req.ras_empty),
      .corr_o     (corr_o)
  );

  gz_uopc_queue #(
      .Cfg   (Cfg),
      .kill_t(kill_t),
      .cpkt_t(gz_uopc_cpkt_t),
      .pkt_t (pkt_t)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .kill_i     (kill_i),
      .ftq_head_i (ftq_head_i),
      .push_i     (pkt_push),
      .pkt_i      (pkt_d),
      .room_o     (pkt_room),
      .hide_i     (held),
      .hide_idx_i (held_idx),
      .pkt_o      (pkt_o),
      .pkt_ready_i(pkt_ready_i),
      .stuck_o    (pkt_stuck)
  );

  // ===========================================================================
  // Probes
  // ===========================================================================

  // read by the testbench through a bind
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 uopc_write_valid;
  logic                 uopc_write_bank;
  logic      [SetW-1:0] uopc_write_set;
  logic      [WayW-1:0] uopc_write_way;
  gz_vaddr_t            uopc_write_addr;
  logic                 uopc_hit_block;
  /* verilator lint_on UNUSEDSIGNAL */

  assign uopc_write_valid = wr_go && wr_keep;
  assign uopc_write_bank  = wr_bank_q;
  assign uopc_write_set   = wr_set_q;
  assign uopc_write_way   = wr_way_q;
  assign uopc_write_addr  = {wr_line_q.tag.va_high, wr_set_q, wr_bank_q, wr_line_q.tag.first, 1'b0};
  assign uopc_hit_block   = pkt_push && !f2_phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_f2_totals :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_valid_q |-> f2_second == ($countones(
      f2_q.ctl.out
  ) > PktLanes) && f2_multi == ($countones(
      f2_q.ctl.out
  ) > 1) && $onehot0(
      f2_final_one
  ) && (f2_final_one & f2_q.ctl.out) == f2_final_one &&
      (f2_q.ctl.out & ~((f2_final_one << 1) - 1'b1)) == '0)
  else $error("gz_uopc: packet count or last micro-op disagrees with the delivered lanes");

  // The oldest committed line waits for the write stage at most four cycles
  // that carry no redirect.
  localparam int unsigned WriteWait = 4;

  logic [3:0] commit_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_wait_q <= '0;
    else if (!commit_valid || commit_take) commit_wait_q <= '0;
    else if (!flush_i) commit_wait_q <= commit_wait_q + 1'b1;
  end

  a_write_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_wait_q <= 4'(WriteWait))
  else $error("gz_uopc: committed line waits %0d cycles for the write", commit_wait_q);

  a_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_go |-> !read_any || !again)
  else $error("gz_uopc: line written beside a replay read");

  a_replay_f1_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_q && !flush_i |-> !f1_valid_q || f1_move || f1_killed)
  else $error("gz_uopc: replayed block finds F1 busy");
`endif

endmodule
