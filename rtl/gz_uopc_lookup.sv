// =============================================================================
// gz_uopc_lookup.sv: micro-op cache line pick and hit checks in F1
// =============================================================================

module gz_uopc_lookup
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter type             look_t      = gz_uopc_pkg::gz_uopc_look_t
) (
    // for the assertions alone
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic lookup_valid_i,

    // The block's valid, index, mode and remaining prediction fields are
    // read by gz_uopc.
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input gz_domain_t domain_i,
    input logic       carry_i,

    // columns read in F0, with the valid bits of the set
    input logic          [Banks-1:0][Ways-1:0] valid_i,
    input gz_uopc_tag_t  [Banks-1:0][Ways-1:0] tag_i,
    input gz_uopc_data_t [Banks-1:0][Ways-1:0] data_i,

    // lines A to D and what F2 needs of them
    output look_t         look_o,
    output gz_uopc_data_t a_data_o,
    output gz_uopc_data_t b_data_o,
    output gz_uopc_data_t c_data_o,
    output gz_uopc_data_t d_data_o
);

  localparam int unsigned Cols = Banks * Ways;
  localparam int unsigned JumpW = ImmW;
  localparam int unsigned IcacheWays = 2 ** IcacheWayW;

  if (Cfg.UopcBanks != 2 || Cfg.UopcLineUops != 8) begin : g_bad_cfg
    $error("gz_uopc_lookup: built for two banks of 8-micro-op lines");
  end

  // ===========================================================================
  // Column checks
  // ===========================================================================

  // Each column (bank and way) is checked on its own against the block: its
  // tag, the columns it may follow, and the micro-ops the block keeps from
  // it. Lines A to D are then picked by one-hot selects, so that no compare
  // waits for the tag of the line before it.
  //
  // The delivery of a line is worked out twice, for the case that the line
  // holds the block end (its last kept micro-op ends a taken block or one
  // that stops at a branch predicted not taken) and for the case that it
  // does not, so that the lines only pick a variant.
  typedef struct packed {
    logic [LineUops-1:0] out;
    logic [LineUops-1:0] pred;
    logic [LineUops-1:0] fix_first;
    logic                fix;
  } line_flags_t;

  typedef struct packed {
    line_flags_t         at_slot;
    line_flags_t         before_slot;
    logic                any_kept;
    logic                split;
    logic                covers;
    logic                crosses;
    logic                jump;
    logic                ends_block;
    logic [LineUops:0]   count_onehot;
    logic [LineUops-1:0] lanes;
  } col_check_t;

  gz_uopc_tag_t  [Cols-1:0]           col_tag;
  gz_uopc_data_t [Cols-1:0]           col_data;
  col_check_t    [Cols-1:0]           col_check;
  logic          [Cols-1:0]           high_ok;
  logic          [Cols-1:0]           start_base;
  logic          [Cols-1:0]           start_one;
  logic          [Cols-1:0][Cols-1:0] follows;
  logic                               a_bank;

  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        col_tag[bank*Ways+way]  = tag_i[bank][way];
        col_data[bank*Ways+way] = data_i[bank][way];
      end
    end
  end

  assign a_bank = req_i.start_pc[5];

  // Line A starts at the block start, or one halfword later when the block
  // before it ends with an instruction that crosses into this line. Both
  // starts are compared, and the carry guess picks one at the end.
  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        int col;
        col = bank * Ways + way;
        high_ok[col] = valid_i[bank][way] &&
            col_tag[col].va_high == req_i.start_pc[VaddrW-1:TagLsb] &&
            col_tag[col].priv == req_i.priv && col_tag[col].domain == domain_i;
        start_base[col] = high_ok[col] && (bank == int'(a_bank)) && !col_tag[col].line_no &&
            col_tag[col].first == req_i.start_pc[4:1];
        start_one[col] = high_ok[col] && (bank == int'(a_bank)) && !col_tag[col].line_no &&
            col_tag[col].first == 4'd1;
      end
    end
  end

  // Column later follows column prior when it starts where prior ends, in the
  // same region with line number 1 after a full line that did not end its
  // block, and otherwise with line number 0. The relation reads the tags
  // alone, and the tag compare of the later column is applied after it.
  always_comb begin
    for (int prior_bank = 0; prior_bank < int'(Banks); prior_bank++) begin
      for (int prior_way = 0; prior_way < int'(Ways); prior_way++) begin
        for (int later_bank = 0; later_bank < int'(Banks); later_bank++) begin
          for (int later_way = 0; later_way < int'(Ways); later_way++) begin
            int              prior;
            int              later;
            logic [EndW-1:0] end_off;
            logic            line_no;
            prior = prior_bank * Ways + prior_way;
            later = later_bank * Ways + later_way;
            end_off = col_tag[prior].end_off;
            line_no = (col_tag[prior].count == CountW'(LineUops)) && !col_tag[prior].ends_block &&
                (later_bank == prior_bank);
            follows[prior][later] = (later_bank == int'(end_off[4])) && !end_off[5] &&
                col_tag[later].first == end_off[3:0] && col_tag[later].line_no == line_no;
          end
        end
      end
    end
  end

  // The branch checks read the compact form. A direct jump keeps its whole
  // offset in the 21 stored bits, and every micro-op of the block shares
  // the PC bits above bit 20, so a target is a short add and a choice of
  // three upper parts.
  logic [VaddrW-JumpW-1:0] f1_high;
  logic [       JumpW-1:0] f1_next_low;
  logic                    next_same;
  logic                    next_up;
  logic                    next_down;

  assign f1_high     = req_i.start_pc[VaddrW-1:JumpW];
  assign f1_next_low = req_i.next_pc[JumpW-1:0];
  assign next_same   = req_i.next_pc[VaddrW-1:JumpW] == f1_high;
  assign next_up     = req_i.next_pc[VaddrW-1:JumpW] == f1_high + 1'b1;
  assign next_down   = req_i.next_pc[VaddrW-1:JumpW] == f1_high - 1'b1;

  // micro-op checks of each column
  function automatic line_flags_t line_flags(input logic [LineUops-1:0] keep,
                                             input logic [LineUops-1:0] fix,
                                             input logic [LineUops-1:0] pred);
    line_flags_t flags;
    for (int slot = 0; slot < int'(LineUops); slot++) begin
      logic fix_before;
      fix_before            = (fix << (int'(LineUops) - slot)) != '0;
      flags.out[slot]       = keep[slot] && !fix_before;
      flags.fix_first[slot] = fix[slot] && !fix_before;
    end
    flags.pred = pred;
    flags.fix  = fix != '0;
    return flags;
  endfunction

  always_comb begin
    for (int col = 0; col < int'(Cols); col++) begin
      logic          [  CountW-1:0] count;
      gz_uopc_data_t                data;
      logic          [LineUops-1:0] keep;
      logic          [LineUops-1:0] last_kept;
      logic          [LineUops-1:0] direct;
      logic          [LineUops-1:0] exact;
      logic          [LineUops-1:0] ret_empty;
      logic          [LineUops-1:0] len_ok;
      logic          [LineUops-1:0] end_ok;
      logic          [   LaneW-1:0] last;
      gz_half_off_t                 last_off;
      logic          [   JumpW-1:0] last_imm;
      logic          [   JumpW-1:0] pc_low;
      logic          [   JumpW-1:0] carry;
      logic                         low_eq;
      logic                         target_ok;
      count          = col_tag[col].count;
      data           = col_data[col];
      col_check[col] = '0;
      for (int slot = 0; slot < int'(LineUops); slot++) begin
        gz_cfi_e      cfi;
        gz_half_off_t slot_off;
        // a fused auipc/jalr is predicted at its jalr
        slot_off = data[slot].offset;
        if (data[slot].op == OpAuipcJalr) begin
          slot_off = data[slot].offset + ((data[slot].instr[1:0] == 2'b11) ? 5'd2 : 5'd1);
        end
        cfi             = gz_uopc_cfi_of(data[slot].op, data[slot].rd.idx, data[slot].rs1.idx);
        keep[slot]      = slot < int'(count) && data[slot].offset <= req_i.end_offset;
        direct[slot]    = data[slot].op == OpJal;
        exact[slot]     = slot_off == req_i.end_offset && cfi == req_i.cfi;
        ret_empty[slot] = req_i.ras_empty && cfi == CfiRet;
        len_ok[slot]    = (data[slot].instr[1:0] == 2'b11) == (req_i.len != CfiLen2);
        if (ret_empty[slot] && !len_ok[slot]) exact[slot] = 1'b0;
        col_check[col].lanes[slot] = slot < int'(count);
      end

      // the last kept micro-op, whose target a predicted direct jump needs
      last_off = '0;
      last_imm = '0;
      for (int slot = 0; slot < int'(LineUops); slot++) begin
        last_kept[slot] = keep[slot] && (slot == int'(LineUops) - 1 || !keep[(slot+1)%LineUops]);
        if (last_kept[slot]) begin
          last_off = last_off | data[slot].offset;
          last_imm = last_imm | data[slot].imm;
        end
        if (keep[slot] && data[slot].fused &&
            ({1'b0, data[slot].offset} + ((data[slot].instr[1:0] == 2'b11) ? 6'd2 : 6'd1) >
             {1'b0, req_i.end_offset})) begin
          col_check[col].split = 1'b1;
        end
      end

      // The target is compared without its carry chain: the sum equals the
      // next PC when every bit agrees with the carry that the next PC needs.
      pc_low = {req_i.start_pc[JumpW-1:6], last_off, 1'b0};
      for (int bit_idx = 0; bit_idx < int'(JumpW); bit_idx++) begin
        carry[bit_idx] = (pc_low[bit_idx] && last_imm[bit_idx]) ||
            ((pc_low[bit_idx] || last_imm[bit_idx]) && !f1_next_low[bit_idx]);
      end
      low_eq = (pc_low ^ last_imm ^ f1_next_low) == {carry[JumpW-2:0], 1'b0};
      target_ok = low_eq && ((carry[JumpW-1] == last_imm[JumpW-1]) ? next_same :
                             carry[JumpW-1] ? next_up : next_down);

      // A micro-op at the slot must match the prediction, and a direct jump
      // anywhere else is an unpredicted jump. In a block that starts on an
      // empty stack, every other return meets the empty stack, so it is
      // corrected to itself and delivered predicted taken, as decode does.
      // A block that stops at a branch predicted not taken falls through by
      // the predicted length, so that branch must also have that length.
      // The target compare enters last, as it is the latest.
      end_ok = exact & ({LineUops{req_i.taken}} | len_ok) &
          ~(direct & {LineUops{req_i.taken}} & {LineUops{!target_ok}});
      col_check[col].at_slot = line_flags(
        keep,
        keep & ((last_kept & ~end_ok) | (~last_kept & (direct | ret_empty))),
        keep & (direct | ret_empty | (last_kept & exact & {LineUops{req_i.taken}}))
      );
      col_check[col].before_slot =
          line_flags(keep, keep & (direct | ret_empty), keep & (direct | ret_empty));
      col_check[col].any_kept = keep[0];

      last = LaneW'(count - 1'b1);
      col_check[col].covers = col_tag[col].end_off > EndW'(req_i.end_offset);
      col_check[col].crosses = col_tag[col].end_off > EndW'(32);
      col_check[col].jump = col_tag[col].ends_block && data[last].op == OpJal;
      col_check[col].ends_block = col_tag[col].ends_block;
      for (int value = 0; value <= int'(LineUops); value++) begin
        col_check[col].count_onehot[value] = int'(count) == value;
      end
    end
  end

  // Line B follows line A, C follows B and D follows C. C is two steps from
  // A and D two steps from B, so one two-step relation serves both and D
  // waits for no third step. Both starts of A are followed, and the carry
  // guess picks one at the end.
  logic [Cols-1:0][Cols-1:0] follows_two;
  logic [Cols-1:0]           b_base;
  logic [Cols-1:0]           c_base;
  logic [Cols-1:0]           d_base;
  logic [Cols-1:0]           b_one;
  logic [Cols-1:0]           c_one;
  logic [Cols-1:0]           d_one;

  always_comb begin
    for (int prior = 0; prior < int'(Cols); prior++) begin
      for (int later = 0; later < int'(Cols); later++) begin
        follows_two[prior][later] = 1'b0;
        for (int mid = 0; mid < int'(Cols); mid++) begin
          follows_two[prior][later] = follows_two[prior][later] ||
              (follows[prior][mid] && high_ok[mid] && follows[mid][later]);
        end
      end
    end
  end

  always_comb begin
    for (int later = 0; later < int'(Cols); later++) begin
      logic b_after_base;
      logic c_after_base;
      logic b_after_one;
      logic c_after_one;
      b_after_base = 1'b0;
      c_after_base = 1'b0;
      b_after_one  = 1'b0;
      c_after_one  = 1'b0;
      for (int prior = 0; prior < int'(Cols); prior++) begin
        b_after_base = b_after_base || (start_base[prior] && follows[prior][later]);
        c_after_base = c_after_base || (start_base[prior] && follows_two[prior][later]);
        b_after_one  = b_after_one || (start_one[prior] && follows[prior][later]);
        c_after_one  = c_after_one || (start_one[prior] && follows_two[prior][later]);
      end
      b_base[later] = high_ok[later] && b_after_base;
      c_base[later] = high_ok[later] && c_after_base;
      b_one[later]  = high_ok[later] && b_after_one;
      c_one[later]  = high_ok[later] && c_after_one;
    end
  end

  always_comb begin
    for (int later = 0; later < int'(Cols); later++) begin
      logic d_after_base;
      logic d_after_one;
      d_after_base = 1'b0;
      d_after_one  = 1'b0;
      for (int mid = 0; mid < int'(Cols); mid++) begin
        d_after_base = d_after_base || (b_base[mid] && follows_two[mid][later]);
        d_after_one  = d_after_one || (b_one[mid] && follows_two[mid][later]);
      end
      d_base[later] = high_ok[later] && d_after_base;
      d_one[later]  = high_ok[later] && d_after_one;
    end
  end

  // ===========================================================================
  // Hit conditions and corrections of the joined lines
  // ===========================================================================

  // The micro-ops of A to D form one sequence in program order, so the block
  // slot is the last one kept and a correction cuts at the first micro-op
  // that needs one. A block whose end lies in the second half of an
  // instruction begun in the block before keeps no micro-op and is not
  // covered, so decode corrects that instruction. A later line may not follow
  // a line that ended its own block, because decode did not fuse across that
  // end. A fused pair whose second instruction lies behind the block end
  // cannot be cut, as decode would deliver its first instruction alone. A
  // block predicted past a line that ended its own block at a direct jump is
  // also covered. It is delivered up to the jump with a correction, as decode
  // would do, so that a restart into a sequential prediction does not fall
  // back to the decode path.
  function automatic look_t look_control(
      input logic [Cols-1:0] a_cols, input logic [Cols-1:0] b_cols, input logic [Cols-1:0] c_cols,
      input logic [Cols-1:0] d_cols, input col_check_t [Cols-1:0] checks, input logic ends);
    look_t                      ctl;
    col_check_t                 a_check;
    col_check_t                 b_check;
    col_check_t                 c_check;
    col_check_t                 d_check;
    line_flags_t                a_flags;
    line_flags_t                b_flags;
    line_flags_t                c_flags;
    line_flags_t                d_flags;
    logic                       a_hit;
    logic                       b_hit;
    logic                       c_hit;
    logic                       d_hit;
    logic        [2*LineUops:0] ab_onehot;
    logic        [3*LineUops:0] abc_onehot;

    // line picks
    ctl     = '0;
    a_check = '0;
    b_check = '0;
    c_check = '0;
    d_check = '0;
    for (int col = 0; col < int'(Cols); col++) begin
      if (a_cols[col]) a_check = a_check | checks[col];
      if (b_cols[col]) b_check = b_check | checks[col];
      if (c_cols[col]) c_check = c_check | checks[col];
      if (d_cols[col]) d_check = d_check | checks[col];
    end
    a_hit = a_cols != '0;
    b_hit = b_cols != '0;
    c_hit = c_cols != '0;
    d_hit = d_cols != '0;

    // The end is in the last line that keeps a micro-op, and a correction
    // in one line cuts every later line.
    a_flags = (ends && !b_check.any_kept && !c_check.any_kept && !d_check.any_kept) ?
        a_check.at_slot : a_check.before_slot;
    b_flags = (ends && b_check.any_kept && !c_check.any_kept && !d_check.any_kept) ?
        b_check.at_slot : b_check.before_slot;
    c_flags = (ends && c_check.any_kept && !d_check.any_kept) ? c_check.at_slot :
        c_check.before_slot;
    d_flags = (ends && d_check.any_kept) ? d_check.at_slot : d_check.before_slot;
    if (a_flags.fix) begin
      b_flags.out       = '0;
      b_flags.fix_first = '0;
    end
    if (a_flags.fix || b_flags.fix) begin
      c_flags.out       = '0;
      c_flags.fix_first = '0;
    end
    if (a_flags.fix || b_flags.fix || c_flags.fix) begin
      d_flags.out       = '0;
      d_flags.fix_first = '0;
    end
    ctl.out = {d_flags.out, c_flags.out, b_flags.out, a_flags.out};
    ctl.pred = {d_flags.pred, c_flags.pred, b_flags.pred, a_flags.pred};
    ctl.fix_first = {d_flags.fix_first, c_flags.fix_first, b_flags.fix_first, a_flags.fix_first};
    ctl.fix = a_flags.fix || b_flags.fix || c_flags.fix || d_flags.fix;

    // cover
    ctl.covered = a_hit && a_check.any_kept && !a_check.split && !b_check.split &&
        !c_check.split && !d_check.split && (a_check.covers || a_check.jump ||
                           (b_hit && !a_check.ends_block && (b_check.covers || b_check.jump)) ||
                           (c_hit && !a_check.ends_block && !b_check.ends_block &&
                            (c_check.covers || c_check.jump)) ||
                           (d_hit && !a_check.ends_block && !b_check.ends_block &&
                            !c_check.ends_block && (d_check.covers || d_check.jump)));
    // A line that neither ends its block nor covers the block end is built
    // again exactly as it is, so long as every line before it was found.
    ctl.found[0] = a_hit && !a_check.ends_block && !a_check.covers;
    ctl.found[1] = ctl.found[0] && b_hit && !b_check.ends_block && !b_check.covers;
    ctl.found[2] = ctl.found[1] && c_hit && !c_check.ends_block && !c_check.covers;
    ctl.found[3] = ctl.found[2] && d_hit && !d_check.ends_block && !d_check.covers;
    ctl.crosses = a_hit && (a_check.covers ? a_check.crosses : b_check.covers ? b_check.crosses :
                            c_check.covers ? c_check.crosses : d_check.crosses);

    // one-hot picks of each lane of the joined block for the join in F2
    for (int total = 0; total <= int'(2 * LineUops); total++) begin
      ab_onehot[total] = 1'b0;
      for (int a_count = 0; a_count <= int'(LineUops); a_count++) begin
        if (total - a_count >= 0 && total - a_count <= int'(LineUops)) begin
          ab_onehot[total] = ab_onehot[total] ||
              (a_check.count_onehot[a_count] && b_check.count_onehot[total-a_count]);
        end
      end
    end
    for (int total = 0; total <= int'(3 * LineUops); total++) begin
      abc_onehot[total] = 1'b0;
      for (int ab_count = 0; ab_count <= int'(2 * LineUops); ab_count++) begin
        if (total - ab_count >= 0 && total - ab_count <= int'(LineUops)) begin
          abc_onehot[total] = abc_onehot[total] ||
              (ab_onehot[ab_count] && c_check.count_onehot[total-ab_count]);
        end
      end
    end
    ctl.a_pick = a_check.lanes;
    for (int lane = 0; lane < int'(SeqUops); lane++) begin
      for (int slot = 0; slot < int'(LineUops); slot++) begin
        ctl.b_pick[lane][slot] = lane >= slot && lane - slot <= int'(LineUops) &&
            b_check.lanes[slot] && a_check.count_onehot[(lane-slot)%(LineUops+1)];
        ctl.c_pick[lane][slot] = lane >= slot && lane - slot <= int'(2 * LineUops) &&
            c_check.lanes[slot] && ab_onehot[(lane-slot)%(2*LineUops+1)];
        ctl.d_pick[lane][slot] = lane >= slot && d_check.lanes[slot] &&
            abc_onehot[(lane-slot)%(3*LineUops+1)];
      end
    end
    return ctl;
  endfunction

  look_t                    ctl_base;
  look_t                    ctl_one;
  look_t                    ctl;
  logic          [Cols-1:0] a_match;
  logic          [Cols-1:0] b_match;
  logic          [Cols-1:0] c_match;
  logic          [Cols-1:0] d_match;
  logic          [Ways-1:0] a_way_match;
  gz_uopc_data_t            a_data;
  gz_uopc_data_t            b_data;
  gz_uopc_data_t            c_data;
  gz_uopc_data_t            d_data;
  logic                     ends;

  // A block ends at its predicted-taken branch, at a branch predicted not
  // taken, or at its line end, which needs no check.
  assign ends     = req_i.taken || (req_i.cfi != CfiNone);
  assign ctl_base = look_control(start_base, b_base, c_base, d_base, col_check, ends);
  assign ctl_one  = look_control(start_one, b_one, c_one, d_one, col_check, ends);
  assign ctl      = carry_i ? ctl_one : ctl_base;
  assign a_match  = carry_i ? start_one : start_base;
  assign b_match  = carry_i ? b_one : b_base;
  assign c_match  = carry_i ? c_one : c_base;
  assign d_match  = carry_i ? d_one : d_base;

  // lines for F2
  always_comb begin
    b_data = '0;
    c_data = '0;
    d_data = '0;
    for (int col = 0; col < int'(Cols); col++) begin
      if (b_match[col]) b_data = b_data | col_data[col];
      if (c_match[col]) c_data = c_data | col_data[col];
      if (d_match[col]) d_data = d_data | col_data[col];
    end
  end

  // Each line used must come from the I-cache way that the fetch result
  // names, and a crossing line also from the recorded way of the next line.
  // The allowed ways are kept as masks, which F2 indexes with the result.
  logic [IcacheWays-1:0] need_way;
  logic                  need_next;
  logic [IcacheWays-1:0] need_next_way;

  always_comb begin
    logic [Cols-1:0] used;
    used          = a_match | b_match | c_match | d_match;
    need_way      = '1;
    need_next     = 1'b0;
    need_next_way = '1;
    for (int col = 0; col < int'(Cols); col++) begin
      if (used[col]) begin
        need_way = need_way & (IcacheWays'(1) << col_tag[col].way);
        if (col_tag[col].crosses) begin
          need_next     = 1'b1;
          need_next_way = need_next_way & (IcacheWays'(1) << col_tag[col].next_way);
        end
      end
    end
  end

  // Line A always sits in the bank of the block start, which a flop selects
  // early.
  always_comb begin
    a_data = '0;
    for (int way = 0; way < int'(Ways); way++) begin
      a_way_match[way] = a_bank ? a_match[Ways+way] : a_match[way];
      if (a_way_match[way]) a_data = a_data | data_i[a_bank][way];
    end
  end

  always_comb begin
    look_o               = ctl;
    look_o.need_way      = need_way;
    look_o.need_next     = need_next;
    look_o.need_next_way = need_next_way;
  end
  assign a_data_o = a_data;
  assign b_data_o = b_data;
  assign c_data_o = c_data;
  assign d_data_o = d_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> (
      ctl.out[0+:LineUops] & (ctl.out[0+:LineUops] + 1'b1)) == '0 &&
      (ctl.out[LineUops+:LineUops] & (ctl.out[LineUops+:LineUops] + 1'b1)) == '0 &&
      (ctl.out[2*LineUops+:LineUops] & (ctl.out[2*LineUops+:LineUops] + 1'b1)) == '0 &&
      (ctl.out[3*LineUops+:LineUops] & (ctl.out[3*LineUops+:LineUops] + 1'b1)) == '0)
  else $error("gz_uopc_lookup: delivered micro-ops of a line are not a run from its first slot");

  a_a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> $onehot0(a_match))
  else $error("gz_uopc_lookup: two lines match the block start");

  a_b_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> $onehot0(b_match))
  else $error("gz_uopc_lookup: two lines follow line A");

  a_c_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> $onehot0(c_match))
  else $error("gz_uopc_lookup: two lines follow line B");

  a_d_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> $onehot0(d_match))
  else $error("gz_uopc_lookup: two lines follow line C");
`endif

endmodule
