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

  localparam int unsigned FtqEntries = Cfg.FtqEntries;
  // the block table has a row for every FTQ index value
  localparam int unsigned IdxRows = 2 ** FtqIdxW;
  localparam int unsigned TagW = $bits(gz_uopc_tag_t);
  localparam int unsigned SigW = 7;
  localparam int unsigned JumpW = ImmW;
  localparam int unsigned IcacheWays = 2 ** IcacheWayW;

  typedef logic [SigW-1:0] sig_t;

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

  // Valid bits, replacement signatures and the I-cache lines each cache line
  // was built from sit in flops, so that an invalidation checks a whole set.
  logic           [Banks-1:0][Sets-1:0][Ways-1:0] valid_q;
  sig_t           [Banks-1:0][Sets-1:0][Ways-1:0] sig_q;
  logic           [Banks-1:0][Sets-1:0][Ways-1:0] va11_q;
  gz_icache_way_t [Banks-1:0][Sets-1:0][Ways-1:0] way_q;
  logic           [Banks-1:0][Sets-1:0][Ways-1:0] crosses_q;
  gz_icache_way_t [Banks-1:0][Sets-1:0][Ways-1:0] next_way_q;
  logic           [Banks-1:0][Sets-1:0][WayW-1:0] victim_q;

  logic           [Banks-1:0][Ways-1:0]           ram_write;
  logic           [Banks-1:0][Ways-1:0]           col_req;
  logic           [Banks-1:0][Ways-1:0]           col_we;
  logic           [Banks-1:0][Ways-1:0][SetW-1:0] col_set;
  gz_uopc_tag_t                                   ram_wtag;
  gz_uopc_data_t                                  ram_wdata;
  gz_uopc_tag_t   [Banks-1:0][Ways-1:0]           tag_rd;
  gz_uopc_data_t  [Banks-1:0][Ways-1:0]           data_rd;
  logic                                           accept;
  logic           [ SetW-1:0]                     wr_set_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar way = 0; way < Ways; way++) begin : g_way
      logic [ TagW-1:0] tag_raw;
      logic [LineW-1:0] data_raw;

      // The tags have a write port of their own, so the write enables of
      // their flops come from flops and not from the lookup handshake.
      gz_ram_1r1w #(
          .Depth(Sets),
          .Width(TagW)
      ) u_tag (
          .clk_i  (clk_i),
          .re_i   (accept),
          .raddr_i(fetch_req_i.start_pc[6+:SetW]),
          .rdata_o(tag_raw),
          .we_i   (col_we[bank][way]),
          .waddr_i(wr_set_q),
          .wdata_i(ram_wtag)
      );

      gz_ram_sp #(
          .Depth(Sets),
          .Width(LineW)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (col_req[bank][way]),
          .we_i   (col_we[bank][way]),
          .addr_i (col_set[bank][way]),
          .wdata_i(ram_wdata),
          .rdata_o(data_raw)
      );

      assign tag_rd[bank][way]  = gz_uopc_tag_t'(tag_raw);
      assign data_rd[bank][way] = gz_uopc_data_t'(data_raw);
    end
  end

  // ===========================================================================
  // Build buffer
  // ===========================================================================

  gz_uopc_block_t [IdxRows-1:0] block_q;
  gz_uopc_line_t                commit_line;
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
    fetch_req_t                        req;
    logic [IcacheWays-1:0]             need_way;
    logic                              need_next;
    logic [IcacheWays-1:0]             need_next_way;
    logic                              carry;
    logic                              masked;
    logic                              covered;
    logic                              crosses;
    logic                              fix;
    logic [SeqUops-1:0]                out;
    logic [SeqUops-1:0]                pred;
    logic [SeqUops-1:0]                fix_first;
    logic [PktLanes-1:0]               a_pick;
    logic [PktLanes-1:0][LineUops-1:0] b_pick;
    logic [PktLanes-1:0][LineUops-1:0] c_pick;
    gz_uopc_data_t                     a_data;
    gz_uopc_data_t                     b_data;
    gz_uopc_data_t                     c_data;
  } look_t;

  logic                         f1_valid_q;
  stage_t                       f1_q;
  // the column written in the cycle the block in F1 was taken
  logic   [Banks-1:0][Ways-1:0] f1_mask_q;
  logic   [ Sets-1:0]           f1_set_q;
  logic                         f2_valid_q;
  look_t                        f2_q;
  logic                         f2_seen_q;
  logic                         f2_done;
  logic                         f1_move;
  logic                         f1_killed;
  logic                         write_go;
  logic                         slot_q;
  logic                         wr_valid_q;

  // A write first closes F0 for a cycle and then waits for F1 to empty,
  // because the macros may change their outputs on a write. Its enable then
  // comes from flops alone, which keeps it off the lookup handshake.
  assign f1_move   = f1_valid_q && (!f2_valid_q || f2_done);
  assign f1_killed = f1_valid_q && killed_by(f1_q.req.ftq_idx, kill_i, ftq_head_i);
  assign write_go  = slot_q && !f1_valid_q && commit_valid && !clear && !flush_i;
  // A redirect never waits for a write or a stalled F2, and a write in its
  // cycle is dropped. A block taken in a write cycle reads every column but
  // the one written, which F1 then ignores.
  assign ready_o   = rst_ni && (flush_i || (!slot_q && (!f1_valid_q || f1_move || f1_killed)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_q <= 1'b0;
    else if (write_go || !commit_valid || flush_i || clear) slot_q <= 1'b0;
    else slot_q <= 1'b1;
  end
  // The block presented in a flush cycle belongs to the new path and is taken.
  assign accept = fetch_req_i.valid && fetch_req_ready_i && ready_o;

  // Write way: a line with the same signature is replaced, so a set never
  // holds two lines of one tag, then a free way, then the rotating victim.
  sig_t            write_sig;
  logic            write_bank;
  logic [SetW-1:0] write_set;
  logic [WayW-1:0] write_way;

  assign write_bank = commit_line.bank;
  assign write_set  = commit_line.va_set[SetW-1:0];
  assign write_sig  = {commit_line.tag.va_high[TagLsb+2:TagLsb], commit_line.tag.first};

  always_comb begin
    write_way = victim_q[write_bank][write_set];
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!valid_q[write_bank][write_set][way]) write_way = WayW'(way);
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (valid_q[write_bank][write_set][way] && sig_q[write_bank][write_set][way] == write_sig) begin
        write_way = WayW'(way);
      end
    end
  end

  // The chosen line is written one cycle later from flops. Its FTQ index
  // and last offset are read by the testbench alone.
  logic                     wr_bank_q;
  logic          [WayW-1:0] wr_way_q;
  sig_t                     wr_sig_q;
  /* verilator lint_off UNUSEDSIGNAL */
  gz_uopc_line_t            wr_line_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     wr_keep;
  logic                     wr_go;
  logic          [     5:0] wr_next_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_valid_q <= 1'b0;
    else wr_valid_q <= write_go;
  end

  always_ff @(posedge clk_i) begin
    if (write_go) begin
      wr_bank_q <= write_bank;
      wr_set_q  <= write_set;
      wr_way_q  <= write_way;
      wr_sig_q  <= write_sig;
      wr_line_q <= commit_line;
    end
  end

  // A line whose I-cache line is dropped in the write cycle is not made valid.
  assign wr_next_set = wr_line_q.va_set + 6'd1;
  assign wr_go = wr_valid_q;
  assign wr_keep = !clear && !(icache_inval_valid_i && (icache_inval_all_i ||
      (wr_line_q.va_set == icache_inval_set_i && wr_line_q.tag.way == icache_inval_way_i) ||
      (wr_line_q.tag.crosses && wr_next_set == icache_inval_set_i &&
       wr_line_q.tag.next_way == icache_inval_way_i)));

  always_comb begin
    ram_write                      = '0;
    ram_write[wr_bank_q][wr_way_q] = 1'b1;
  end

  assign commit_take = write_go;
  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        col_we[bank][way]  = wr_go && ram_write[bank][way];
        col_req[bank][way] = accept || col_we[bank][way];
        col_set[bank][way] = col_we[bank][way] ? wr_set_q : fetch_req_i.start_pc[6+:SetW];
      end
    end
  end
  assign ram_wtag  = wr_line_q.tag;
  assign ram_wdata = wr_line_q.data;

  // ===========================================================================
  // Valid bits and inclusion
  // ===========================================================================

  // The dropped I-cache line and the line before it, whose crossing
  // instructions reach into it, are decoded per set, so that every valid bit
  // compares its own way without a read by set.
  logic [Sets-1:0] inval_own;
  logic [Sets-1:0] inval_prev;
  logic            inval_prev_va11;

  always_comb begin
    for (int set = 0; set < int'(Sets); set++) begin
      inval_own[set]  = icache_inval_set_i[SetW-1:0] == SetW'(set);
      inval_prev[set] = icache_inval_set_i[SetW-1:0] == SetW'((set + 1) % Sets);
    end
  end
  assign inval_prev_va11 = icache_inval_set_i[5] ^ (icache_inval_set_i[SetW-1:0] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      if (wr_go) begin
        valid_q[wr_bank_q][wr_set_q][wr_way_q] <= wr_keep;
        victim_q[wr_bank_q][wr_set_q]          <= victim_q[wr_bank_q][wr_set_q] + 1'b1;
      end
      if (icache_inval_valid_i) begin
        for (int bank = 0; bank < int'(Banks); bank++) begin
          for (int set = 0; set < int'(Sets); set++) begin
            for (int way = 0; way < int'(Ways); way++) begin
              logic written;
              logic own_hit;
              logic prev_hit;
              // the way written in this cycle is settled by wr_keep
              written = wr_go && bank == int'(wr_bank_q) && set == int'(wr_set_q) &&
                  way == int'(wr_way_q);
              own_hit = inval_own[set] && va11_q[bank][set][way] == icache_inval_set_i[5] &&
                  way_q[bank][set][way] == icache_inval_way_i;
              prev_hit = inval_prev[set] && crosses_q[bank][set][way] &&
                  va11_q[bank][set][way] == inval_prev_va11 &&
                  next_way_q[bank][set][way] == icache_inval_way_i;
              if ((own_hit || prev_hit) && !written) valid_q[bank][set][way] <= 1'b0;
            end
          end
        end
      end
      if (clear || (icache_inval_valid_i && icache_inval_all_i)) valid_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_go) begin
      sig_q[wr_bank_q][wr_set_q][wr_way_q]      <= wr_sig_q;
      va11_q[wr_bank_q][wr_set_q][wr_way_q]     <= wr_line_q.va_set[5];
      way_q[wr_bank_q][wr_set_q][wr_way_q]      <= wr_line_q.tag.way;
      crosses_q[wr_bank_q][wr_set_q][wr_way_q]  <= wr_line_q.tag.crosses;
      next_way_q[wr_bank_q][wr_set_q][wr_way_q] <= wr_line_q.tag.next_way;
    end
  end

  // ===========================================================================
  // F1: pick the lines and check the block
  // ===========================================================================

  // Line A starts one halfword in when the block in F2 ends with an
  // instruction that crosses into the line base where this block starts.
  gz_uopc_look_t                       ctl;
  logic                                carry_guess;
  logic          [Banks-1:0][Ways-1:0] col_valid;
  gz_uopc_data_t                       a_data;
  gz_uopc_data_t                       b_data;
  gz_uopc_data_t                       c_data;

  assign carry_guess = f2_valid_q && f2_q.crosses && !f2_q.req.taken &&
      f2_q.req.next_pc == f1_q.req.start_pc && f1_q.req.start_pc[5:0] == '0;

  // valid bits of the set, read by the one-hot set of F1
  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        col_valid[bank][way] = 1'b0;
        for (int set = 0; set < int'(Sets); set++) begin
          col_valid[bank][way] = col_valid[bank][way] || (f1_set_q[set] && valid_q[bank][set][way]);
        end
        col_valid[bank][way] = col_valid[bank][way] && !f1_mask_q[bank][way];
      end
    end
  end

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
      .c_data_o      (c_data)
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
    end else begin
      if (accept) f1_valid_q <= 1'b1;
      else if (f1_move || f1_killed) f1_valid_q <= 1'b0;
      if (f1_move) f2_valid_q <= !killed_by(f1_q.req.ftq_idx, kill_i, ftq_head_i);
      else if (f2_done || (f2_valid_q && killed_by(f2_q.req.ftq_idx, kill_i, ftq_head_i)))
        f2_valid_q <= 1'b0;
    end
  end

  // The set of the block in F1 is kept one-hot for the read of the valid
  // bits.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int set = 0; set < int'(Sets); set++) begin
        f1_set_q[set] <= fetch_req_i.start_pc[6+:SetW] == SetW'(set);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f1_mask_q <= '0;
    else if (accept) f1_mask_q <= col_we;
    else if (f1_valid_q) f1_mask_q <= f1_mask_q | col_we;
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
    end
    if (f1_move) begin
      f2_q.req           <= f1_q.req;
      f2_q.need_way      <= ctl.need_way;
      f2_q.need_next     <= ctl.need_next;
      f2_q.need_next_way <= ctl.need_next_way;
      f2_q.carry         <= carry_guess;
      f2_q.masked        <= f1_mask_q != '0;
      f2_q.covered       <= ctl.covered;
      f2_q.crosses       <= ctl.crosses;
      f2_q.fix           <= ctl.fix;
      f2_q.out           <= ctl.out;
      f2_q.pred          <= ctl.pred;
      f2_q.fix_first     <= ctl.fix_first;
      f2_q.a_pick        <= ctl.a_pick;
      f2_q.b_pick        <= ctl.b_pick;
      f2_q.c_pick        <= ctl.c_pick;
      f2_q.a_data        <= a_data;
      f2_q.b_data        <= b_data;
      f2_q.c_data        <= c_data;
    end
  end

  // ===========================================================================
  // Fetch results by block
  // ===========================================================================

  // The build reads the block table when the decoded micro-ops arrive, which
  // may be long after F2, and a slow fetch may report a block after F2.
  logic f2_complete;
  logic f2_hit;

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
      end
      if (accept) begin
        block_q[fetch_req_i.ftq_idx].seen   <= 1'b0;
        block_q[fetch_req_i.ftq_idx].missed <= 1'b0;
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
      end
      // A lookup that could not read every way does not start a build, which
      // would write the same lines again into the ways it could not read.
      if (f2_complete && !f2_q.req.uopc_mode) begin
        block_q[f2_q.req.ftq_idx].missed <= !f2_hit && !f2_q.masked;
      end
    end
  end

  // ===========================================================================
  // F2: physical check and delivery
  // ===========================================================================

  // A block of any length is covered when its last instruction is in A, B
  // or C. A sequential block at a line base needs the end of the block
  // before it.
  typedef struct packed {
    logic      valid;
    logic      hit;
    logic      crosses;
    gz_vaddr_t next_pc;
  } prev_t;

  prev_t prev_q;
  logic  fi_fresh;
  logic  fi_ready;
  logic  phys_kept;
  logic  phys_fresh;
  logic  phys_ok;
  logic  seq_ok;

  // A result that arrives in this cycle is checked beside the stored one,
  // which keeps the fetch port short.
  assign fi_fresh = fetch_info_i.valid && fetch_info_i.ftq_idx == f2_q.req.ftq_idx;
  assign fi_ready = fi_fresh || f2_seen_q;
  assign phys_fresh = fetch_info_i.itlb_ok && fetch_info_i.hit &&
      f2_q.need_way[fetch_info_i.way] && (!f2_q.need_next ||
                                          (fetch_info_i.next_hit &&
                                           f2_q.need_next_way[fetch_info_i.next_way]));
  assign phys_kept = block_q[f2_q.req.ftq_idx].itlb_ok && block_q[f2_q.req.ftq_idx].hit &&
      f2_q.need_way[block_q[f2_q.req.ftq_idx].way] &&
      (!f2_q.need_next || (block_q[f2_q.req.ftq_idx].next_hit &&
                           f2_q.need_next_way[block_q[f2_q.req.ftq_idx].next_way]));
  assign phys_ok = fi_fresh ? phys_fresh : phys_kept;
  assign seq_ok = (f2_q.req.start_pc[5:0] != '0 || f2_q.req.redirect) ? !f2_q.carry :
      (prev_q.valid && prev_q.next_pc == f2_q.req.start_pc && prev_q.hit &&
       prev_q.crosses == f2_q.carry);
  assign f2_hit = f2_q.covered && phys_ok && seq_ok && fi_ready;

  // The lines are joined without gaps into the sixteen packet lanes, and
  // the micro-ops are rebuilt. Which lanes are delivered and predicted was
  // settled in F1.
  gz_cuop_t  [     SeqUops-1:0] f2_seq;
  gz_cuop_t  [    PktLanes-1:0] join_cuop;
  gz_uop_t   [    PktLanes-1:0] lane_uop;
  gz_vaddr_t [    PktLanes-1:0] lane_target;
  logic      [    PktLanes-1:0] lane_out;
  logic      [    PktLanes-1:0] lane_pred;
  logic      [VaddrW-JumpW-1:0] high_same;
  logic      [VaddrW-JumpW-1:0] high_up;
  logic      [VaddrW-JumpW-1:0] high_down;

  assign f2_seq    = {f2_q.c_data, f2_q.b_data, f2_q.a_data};
  assign high_same = f2_q.req.start_pc[VaddrW-1:JumpW];
  assign high_up   = high_same + 1'b1;
  assign high_down = high_same - 1'b1;

  always_comb begin
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      join_cuop[lane] = '0;
      lane_out[lane]  = 1'b0;
      lane_pred[lane] = 1'b0;
      if (lane < int'(LineUops) && f2_q.a_pick[lane]) begin
        join_cuop[lane] = f2_q.a_data[lane%LineUops];
        lane_out[lane]  = f2_q.out[lane%LineUops];
        lane_pred[lane] = f2_q.pred[lane%LineUops];
      end
      for (int slot = 0; slot < int'(LineUops); slot++) begin
        if (f2_q.b_pick[lane][slot]) begin
          join_cuop[lane] = join_cuop[lane] | f2_q.b_data[slot];
          lane_out[lane]  = lane_out[lane] | f2_q.out[LineUops+slot];
          lane_pred[lane] = lane_pred[lane] | f2_q.pred[LineUops+slot];
        end
        if (f2_q.c_pick[lane][slot]) begin
          join_cuop[lane] = join_cuop[lane] | f2_q.c_data[slot];
          lane_out[lane]  = lane_out[lane] | f2_q.out[2*LineUops+slot];
          lane_pred[lane] = lane_pred[lane] | f2_q.pred[2*LineUops+slot];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(PktLanes); lane++) begin
      gz_cuop_t             cuop;
      logic     [JumpW-1:0] low_pc;
      logic     [  JumpW:0] low_sum;
      cuop                 = join_cuop[lane];
      lane_uop[lane]       = gz_uopc_expand(cuop, f2_q.req.start_pc, f2_q.req.ftq_idx);
      lane_uop[lane].taint = f2_q.req.force_taint && cuop.offset == f2_q.req.start_pc[5:1];
      low_pc               = {f2_q.req.start_pc[JumpW-1:6], cuop.offset, 1'b0};
      low_sum              = {1'b0, low_pc} + {1'b0, cuop.imm};
      lane_target[lane]    = {high_same, low_sum[JumpW-1:0]};
      if (low_sum[JumpW] && !cuop.imm[JumpW-1]) lane_target[lane][VaddrW-1:JumpW] = high_up;
      if (!low_sum[JumpW] && cuop.imm[JumpW-1]) lane_target[lane][VaddrW-1:JumpW] = high_down;
      // A direct jump is predicted to its own target, which equals the next
      // PC when the block predicted it.
      if (lane_pred[lane]) begin
        lane_uop[lane].pred_taken  = 1'b1;
        lane_uop[lane].pred_target = (cuop.op == OpJal) ? lane_target[lane] : f2_q.req.next_pc;
      end
    end
  end

  // ===========================================================================
  // Steering
  // ===========================================================================

  // After a rewind or a correction the younger blocks are dropped here until
  // the kill that the next-PC unit sends for them.
  logic              wait_q;
  gz_ftq_idx_t       wait_idx_q;
  logic              wait_clear;
  logic              drop;
  logic              uopc_block;
  logic              switch_ok;
  logic              rewind_d;
  logic              rewind_mode_d;
  logic              pkt_room;
  logic        [1:0] pkt_count_q;
  pkt_t              pkt_q         [2];
  logic              pkt_head_q;
  logic              fix_valid;
  logic              f2_crosses;

  assign fix_valid = f2_q.fix;
  assign f2_crosses = f2_q.crosses;

  // The kill of a correction of this unit names the block after the
  // corrected one.
  assign wait_clear = kill_i.valid && (kill_i.ftq_idx == wait_idx_q ||
                                       kill_i.ftq_idx == gz_ftq_next(
      wait_idx_q, FtqEntries
  ) || killed_by(
      wait_idx_q, kill_i, ftq_head_i
  ));
  assign drop = wait_q || killed_by(f2_q.req.ftq_idx, kill_i, ftq_head_i);
  assign uopc_block = f2_q.req.uopc_mode;
  assign pkt_room = pkt_count_q < 2'd2;

  // A decode block that hits is delivered from the cache as well, and the
  // merge stage drops its decoded copy, so a hit right after a redirect
  // keeps the short latency. The blocks behind it are moved to cache mode
  // by a rewind of the block in F1, which decode has not seen yet. After a
  // return to decode a few blocks must complete first, so that lines
  // missing from a loop get built and the two paths cannot trade one block
  // back and forth.
  localparam int unsigned LegacyRun = 8;

  logic [$clog2(LegacyRun+1)-1:0] legacy_run_q;
  logic                           dual_hit;
  logic                           next_in_f1;
  logic                           legacy_run;

  // A decode block whose line needs a correction is left to decode, which
  // raises it, so the cache never runs ahead of that kill.
  assign dual_hit    = !uopc_block && f2_hit && !fix_valid;
  assign next_in_f1  = f1_valid_q && f1_q.req.ftq_idx == gz_ftq_next(f2_q.req.ftq_idx, FtqEntries);
  assign switch_ok   = Steer && dual_hit && next_in_f1 && !f2_crosses && !fix_valid && !legacy_run;
  assign legacy_run  = legacy_run_q != '0;

  // F2 waits for room downstream and for the fetch result, whatever the
  // lookup found, so the handshake stays off the compares. A kill clears F2
  // on its own.
  assign f2_done     = f2_valid_q && (wait_q || (order_ready_i && fi_ready && pkt_room));
  assign f2_complete = f2_done && !drop;

  // A block that ends with an instruction crossing into the next line is
  // held back until the block after it hits. When that one misses, the
  // crossing block is sent to decode as well, because the aligner cannot
  // join the second half of an instruction it never saw.
  logic        held_q;
  gz_ftq_idx_t held_idx_q;
  logic        held_miss;
  logic        held_set;
  gz_ftq_idx_t rewind_idx_d;

  // A second crossing block behind a held one also counts as a miss, since
  // a rewind to it would leave the aligner without the carry into it.
  assign held_miss     = held_q && f2_complete && !(uopc_block && f2_hit && !f2_crosses);
  assign rewind_d      = f2_complete && Steer && (held_miss || (uopc_block ? !f2_hit : switch_ok));
  assign rewind_mode_d = !uopc_block && !held_miss;
  assign rewind_idx_d  = held_miss ? held_idx_q : uopc_block ? f2_q.req.ftq_idx : f1_q.req.ftq_idx;


  // The corrected micro-op is picked in F2 by the one-hot position from F1
  // and kept with its block. The next cycle builds the correction from these
  // flops alone, with short adds, so corr_o leaves a register.
  gz_cuop_t                       fix_pick;
  logic                           fix_valid_q;
  gz_cuop_t                       fix_cuop_q;
  gz_vaddr_t                      fix_base_q;
  logic        [VaddrW-JumpW-1:0] fix_high_up_q;
  logic        [VaddrW-JumpW-1:0] fix_high_down_q;
  gz_ftq_idx_t                    fix_idx_q;
  gz_uop_t                        fix_uop;
  logic        [       JumpW-1:0] fix_pc_low;
  logic        [         JumpW:0] fix_link_sum;
  logic        [         JumpW:0] fix_low_sum;
  logic        [VaddrW-JumpW-1:0] fix_high;
  gz_vaddr_t                      fix_link;
  gz_vaddr_t                      fix_target;

  always_comb begin
    fix_pick = '0;
    for (int pos = 0; pos < int'(SeqUops); pos++) begin
      if (f2_q.fix_first[pos]) fix_pick = fix_pick | f2_seq[pos];
    end
  end

  // The upper parts one above and one below the block come from the F2
  // adds of the lane targets.
  always_ff @(posedge clk_i) begin
    if (f2_complete && uopc_block && fix_valid) begin
      fix_cuop_q      <= fix_pick;
      fix_base_q      <= f2_q.req.start_pc;
      fix_high_up_q   <= high_up;
      fix_high_down_q <= high_down;
      fix_idx_q       <= f2_q.req.ftq_idx;
    end
  end

  // correction fields
  assign fix_uop = gz_uopc_expand(fix_cuop_q, fix_base_q, fix_idx_q);
  assign fix_pc_low = {fix_base_q[JumpW-1:6], fix_cuop_q.offset, 1'b0};
  assign fix_link_sum = {1'b0, fix_pc_low} + (JumpW + 1)'(fix_uop.len);
  assign fix_link = {
    fix_link_sum[JumpW] ? fix_high_up_q : fix_base_q[VaddrW-1:JumpW], fix_link_sum[JumpW-1:0]
  };
  assign fix_low_sum = {1'b0, fix_pc_low} + {1'b0, fix_cuop_q.imm};
  always_comb begin
    fix_high = fix_base_q[VaddrW-1:JumpW];
    if (fix_low_sum[JumpW] && !fix_cuop_q.imm[JumpW-1]) fix_high = fix_high_up_q;
    if (!fix_low_sum[JumpW] && fix_cuop_q.imm[JumpW-1]) fix_high = fix_high_down_q;
  end
  assign fix_target = {fix_high, fix_low_sum[JumpW-1:0]};

  always_comb begin
    order_o           = '0;
    order_o.valid     = f2_complete;
    order_o.ftq_idx   = f2_q.req.ftq_idx;
    order_o.from_uopc = uopc_block || dual_hit;
    order_o.dual      = dual_hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= 1'b0;
      wait_idx_q  <= '0;
      rewind_o    <= '0;
      corr_o      <= '0;
      fix_valid_q <= 1'b0;
      prev_q      <= '0;
    end else begin
      rewind_o    <= '0;
      corr_o      <= '0;
      fix_valid_q <= 1'b0;
      // the correction leaves one cycle after its micro-op is picked
      if (fix_valid_q && !flush_i) begin
        corr_o.valid   <= 1'b1;
        corr_o.pos     <= fix_uop.pos;
        corr_o.cfi     <= gz_uopc_cfi(fix_uop);
        corr_o.ras_op  <= gz_uopc_ras(fix_uop);
        corr_o.link    <= fix_link;
        corr_o.next_pc <= (fix_uop.op == OpJal) ? fix_target : fix_link;
      end
      if (flush_i) begin
        wait_q <= 1'b0;
        prev_q <= '0;
      end else begin
        if (wait_clear) wait_q <= 1'b0;
        if (rewind_d) begin
          wait_q             <= 1'b1;
          wait_idx_q         <= rewind_idx_d;
          rewind_o.valid     <= 1'b1;
          rewind_o.ftq_idx   <= rewind_idx_d;
          rewind_o.uopc_mode <= rewind_mode_d;
        end else if (f2_complete && uopc_block && fix_valid) begin
          wait_q      <= 1'b1;
          wait_idx_q  <= f2_q.req.ftq_idx;
          fix_valid_q <= 1'b1;
        end
        if (f2_complete && !(rewind_d && (uopc_block || held_miss))) begin
          prev_q.valid   <= !f2_q.req.taken && !fix_valid;
          prev_q.hit     <= f2_hit;
          prev_q.crosses <= f2_crosses;
          prev_q.next_pc <= f2_q.req.next_pc;
        end
      end
    end
  end

  // ===========================================================================
  // Packet queue
  // ===========================================================================

  pkt_t pkt_d;
  logic pkt_push;
  logic pkt_pop;

  always_comb begin
    pkt_d            = '0;
    pkt_d.valid      = 1'b1;
    pkt_d.ftq_idx    = f2_q.req.ftq_idx;
    pkt_d.lane_valid = lane_out;
    pkt_d.uop        = lane_uop;
  end

  assign pkt_push = f2_complete && f2_hit && (uopc_block ? !rewind_d : dual_hit);
  assign held_set = pkt_push && uopc_block && f2_crosses && !fix_valid;

  // After a miss behind it, the held block stays hidden until its kill.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      held_idx_q <= '0;
    end else if (flush_i || (held_q && killed_by(held_idx_q, kill_i, ftq_head_i))) begin
      held_q <= 1'b0;
    end else if (held_set) begin
      held_q     <= 1'b1;
      held_idx_q <= f2_q.req.ftq_idx;
    end else if (f2_complete && !held_miss) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legacy_run_q <= '0;
    end else if (flush_i) begin
      legacy_run_q <= '0;
    end else if (rewind_d && !rewind_mode_d) begin
      legacy_run_q <= ($clog2(LegacyRun + 1))'(LegacyRun);
    end else if (f2_complete && !uopc_block && legacy_run_q != '0) begin
      legacy_run_q <= legacy_run_q - 1'b1;
    end
  end
  assign pkt_pop = pkt_ready_i && (pkt_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_count_q <= '0;
      pkt_head_q  <= 1'b0;
    end else if (flush_i) begin
      pkt_count_q <= '0;
      pkt_head_q  <= 1'b0;
    end else begin
      logic [1:0] count;
      logic       head;
      count = pkt_count_q;
      head  = pkt_head_q;
      if (pkt_pop) begin
        count = count - 1'b1;
        head  = !head;
      end
      // Queued packets of killed blocks are the younger end of the queue.
      if (count == 2'd2 && killed_by(pkt_q[!head].ftq_idx, kill_i, ftq_head_i)) count = 2'd1;
      if (count != '0 && killed_by(pkt_q[head].ftq_idx, kill_i, ftq_head_i)) count = '0;
      if (pkt_push) count = count + 1'b1;
      pkt_count_q <= count;
      pkt_head_q  <= head;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pkt_push) pkt_q[pkt_head_q^pkt_count_q[0]] <= pkt_d;
  end

  always_comb begin
    pkt_o       = pkt_q[pkt_head_q];
    pkt_o.valid = (pkt_count_q != '0) && !(held_q && pkt_q[pkt_head_q].ftq_idx == held_idx_q);
  end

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

  assign uopc_write_valid = wr_valid_q && wr_keep;
  assign uopc_write_bank  = wr_bank_q;
  assign uopc_write_set   = wr_set_q;
  assign uopc_write_way   = wr_way_q;
  assign uopc_write_addr  = {wr_line_q.tag.va_high, wr_set_q, wr_bank_q, wr_line_q.tag.first, 1'b0};
  assign uopc_hit_block   = pkt_push;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_order_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_o.valid |-> order_ready_i)
  else $error("gz_uopc: block order pushed without room");

  a_pkt_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_count_q <= 2'd2)
  else $error("gz_uopc: packet queue overflow");

  a_pkt_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pkt_push |-> ((lane_out + 1'b1) & lane_out) == '0 && lane_out != '0)
  else $error("gz_uopc: packet lanes %b", lane_out);

  a_rewind_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind_o.valid |=> !rewind_o.valid)
  else $error("gz_uopc: rewind held");
`endif

endmodule
