// =============================================================================
// gz_taint_model.sv: legal taint stimulus and reference map history
// =============================================================================

// Free choices are turned into a legal micro-op stream and legal redirects.
// The reference keeps the whole map before and after every position, so a
// redirect is answered by a lookup and never by a replay of a log.
module gz_taint_model
  import gz_pkg::*;
#(
    parameter  int unsigned Entries  = 4,
    parameter  int unsigned Lanes    = 2,
    parameter  int unsigned RegCount = 4,
    parameter  int unsigned Offsets  = 4,
    parameter  type         bundle_t = gz_bundle_t,
    localparam int unsigned MapW     = 2 * RegCount,
    localparam int unsigned RegW     = $clog2(RegCount),
    localparam int unsigned OffW     = $clog2(Offsets)
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices
    input logic [          Lanes-1:0]             in_valid_i,
    input logic [          Lanes-1:0]             new_block_i,
    input logic [          Lanes-1:0][  OffW-1:0] start_off_i,
    input logic [          Lanes-1:0][  OffW-1:0] step_i,
    input logic [          Lanes-1:0][       2:0] op_sel_i,
    input logic [          Lanes-1:0][       3:0] reg_valid_i,
    input logic [          Lanes-1:0][       3:0] reg_fp_i,
    input logic [          Lanes-1:0][RegW*4-1:0] reg_idx_i,
    input logic [          Lanes-1:0]             force_i,
    input logic                                   restart_req_i,
    input logic [$clog2(Entries)-1:0]             restart_idx_i,
    input logic [           OffW-1:0]             restart_off_i,
    input logic                                   restart_survive_i,
    input logic [                1:0]             restart_kind_i,
    input logic [                1:0]             priv_i,
    input logic [                1:0]             prev_priv_i,
    input logic                                   head_step_i,

    // stimulus
    input  logic        ready_i,
    input  logic        out_ready_i,
    input  gz_policy_t  policy_i,
    output bundle_t     bundle_o,
    output gz_restart_t restart_o,
    output logic        flush_o,
    output gz_ftq_idx_t head_o,

    // reference
    output logic    [ MapW-1:0] map_o,
    output logic                map_check_o,
    output logic    [Lanes-1:0] exp_valid_o,
    output logic    [Lanes-1:0] exp_taint_o,
    output gz_pos_t [Lanes-1:0] exp_pos_o
);

  localparam int unsigned IdxW = $clog2(Entries);

  typedef logic [MapW-1:0] map_t;
  typedef logic [IdxW-1:0] idx_t;
  typedef logic [IdxW:0] age_t;

  function automatic idx_t next_idx(input idx_t idx);
    return (int'(idx) + 1 == Entries) ? '0 : idx + 1'b1;
  endfunction

  function automatic age_t age(input idx_t idx, input idx_t head);
    return (idx >= head) ? age_t'(idx) - age_t'(head) : age_t'(idx) + age_t'(Entries) - age_t'(head);
  endfunction

  function automatic gz_op_e pick_op(input logic [2:0] sel);
    case (sel)
      3'd0:    return OpAdd;
      3'd1:    return OpLd;
      3'd2:    return OpLui;
      3'd3:    return OpJalr;
      3'd4:    return OpFmaddD;
      3'd5:    return OpSd;
      3'd6:    return OpAuipcJalr;
      default: return OpException;
    endcase
  endfunction

  function automatic logic never_tainted(input gz_op_e op);
    return op == OpLui || op == OpAuipc || op == OpLuiAddi || op == OpJal || op == OpJalr ||
        op == OpAuipcJalr;
  endfunction

  function automatic gz_priv_e to_priv(input logic [1:0] value);
    return (value == 2'd2) ? PrivM : gz_priv_e'(value);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic                               open_q;
  idx_t                               cur_idx_q;
  logic    [   OffW-1:0]              cur_off_q;
  idx_t                               tail_q;
  idx_t                               head_q;
  map_t                               map_q;
  logic    [Entries-1:0][Offsets-1:0] present_q;
  logic    [Entries-1:0][Offsets-1:0] delivered_q;
  map_t    [Entries-1:0][Offsets-1:0] before_q;
  map_t    [Entries-1:0][Offsets-1:0] after_q;
  logic    [  Lanes-1:0]              exp_valid_q;
  logic    [  Lanes-1:0]              exp_taint_q;
  gz_pos_t [  Lanes-1:0]              exp_pos_q;
  logic    [        1:0]              wait_q;
  logic                               carry_valid_q;
  idx_t                               carry_idx_q;
  logic    [   OffW-1:0]              carry_off_q;
  logic                               carry_survive_q;
  map_t                               carry_bits_q;

  // entry flagged by the last mistaint
  logic    [Entries-1:0]              force_q;

  // ===========================================================================
  // Micro-op lanes
  // ===========================================================================

  logic                               open_run;
  idx_t                               idx_run;
  logic    [   OffW-1:0]              off_run;
  idx_t                               tail_run;
  map_t                               map_run;
  logic    [  Lanes-1:0]              lane_new;
  idx_t    [  Lanes-1:0]              lane_idx;
  logic    [  Lanes-1:0][   OffW-1:0] lane_off;
  logic    [  Lanes-1:0]              lane_taint;
  map_t    [  Lanes-1:0]              lane_before;
  map_t    [  Lanes-1:0]              lane_after;
  logic    [Entries-1:0]              force_run;
  logic    [  Lanes-1:0]              lane_forced;

  always_comb begin
    force_run   = force_q;
    lane_forced = '0;
    bundle_o    = '0;
    open_run    = open_q;
    idx_run     = cur_idx_q;
    off_run     = cur_off_q;
    tail_run    = tail_q;
    map_run     = map_q;
    lane_new    = '0;
    lane_idx    = '0;
    lane_off    = '0;
    lane_taint  = '0;
    lane_before = '0;
    lane_after  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic    legal;
      logic    sources;
      logic    forced;
      gz_uop_t uop;

      if (!open_run || new_block_i[lane]) begin
        legal          = age(tail_run, head_q) < age_t'(Entries - 1);
        lane_new[lane] = 1'b1;
        lane_idx[lane] = tail_run;
        lane_off[lane] = start_off_i[lane];
      end else begin
        legal          = step_i[lane] != '0 && int'(off_run) + int'(step_i[lane]) < Offsets;
        lane_idx[lane] = idx_run;
        lane_off[lane] = off_run + step_i[lane];
      end
      if (lane > 0 && !bundle_o.valid[lane-1]) legal = 1'b0;

      uop = '0;
      uop.pos.ftq_idx = gz_ftq_idx_t'(lane_idx[lane]);
      uop.pos.offset = gz_half_off_t'(lane_off[lane]);
      uop.op = pick_op(op_sel_i[lane]);
      uop.exc_valid = uop.op == OpException;
      uop.taint = force_i[lane];
      uop.rd = '{reg_valid_i[lane][0], reg_fp_i[lane][0], RegIdxW'(reg_idx_i[lane][0*RegW+:RegW])};
      uop.rs1 = '{reg_valid_i[lane][1], reg_fp_i[lane][1], RegIdxW'(reg_idx_i[lane][1*RegW+:RegW])};
      uop.rs2 = '{reg_valid_i[lane][2], reg_fp_i[lane][2], RegIdxW'(reg_idx_i[lane][2*RegW+:RegW])};
      uop.rs3 = '{reg_valid_i[lane][3], reg_fp_i[lane][3], RegIdxW'(reg_idx_i[lane][3*RegW+:RegW])};

      bundle_o.valid[lane] = in_valid_i[lane] && legal;
      bundle_o.uop[lane] = uop;

      // serial reference taint
      lane_before[lane] = map_run;
      sources = 1'b0;
      if (uop.rs1.valid && (uop.rs1.fp || uop.rs1.idx != 0) && map_run[{uop.rs1.fp, uop.rs1.idx[RegW-1:0]}])
        sources = 1'b1;
      if (uop.rs2.valid && (uop.rs2.fp || uop.rs2.idx != 0) && map_run[{uop.rs2.fp, uop.rs2.idx[RegW-1:0]}])
        sources = 1'b1;
      if (uop.rs3.valid && (uop.rs3.fp || uop.rs3.idx != 0) && map_run[{uop.rs3.fp, uop.rs3.idx[RegW-1:0]}])
        sources = 1'b1;
      // the first micro-op of the flagged entry is the replayed load
      forced = bundle_o.valid[lane] && force_run[lane_idx[lane]];
      if (bundle_o.valid[lane]) force_run[lane_idx[lane]] = 1'b0;
      lane_forced[lane] = forced;
      lane_taint[lane] = bundle_o.valid[lane] &&
          (forced || (!never_tainted(uop.op) && sources));
      if (bundle_o.valid[lane] && uop.rd.valid && (uop.rd.fp || uop.rd.idx != 0))
        map_run[{uop.rd.fp, uop.rd.idx[RegW-1:0]}] = lane_taint[lane];
      lane_after[lane] = map_run;

      if (bundle_o.valid[lane]) begin
        if (lane_new[lane]) tail_run = next_idx(tail_run);
        open_run = 1'b1;
        idx_run  = lane_idx[lane];
        off_run  = lane_off[lane];
      end
    end
  end

  // ===========================================================================
  // Redirect and head
  // ===========================================================================

  logic             restart;
  logic             accept;
  logic             head_move;
  logic [Lanes-1:0] deliver;

  always_comb begin
    restart = restart_req_i && rst_ni && present_q[restart_idx_i][restart_off_i] &&
        delivered_q[restart_idx_i][restart_off_i];

    restart_o = '0;
    restart_o.valid = restart;
    restart_o.pos = '{gz_ftq_idx_t'(restart_idx_i), gz_half_off_t'(restart_off_i)};
    restart_o.survive = restart_survive_i;
    restart_o.trap = restart_kind_i == 2'd1;
    restart_o.xret = restart_kind_i == 2'd2;
    restart_o.mistaint = restart_kind_i == 2'd3;
    restart_o.priv = to_priv(priv_i);
    restart_o.prev_priv = to_priv(prev_priv_i);
    restart_o.target = 64'h4;
    flush_o = restart;

    accept = ready_i && |bundle_o.valid && !restart;
    head_move = head_step_i && head_q != tail_q && !(|present_q[head_q]) &&
        !(open_q && cur_idx_q == head_q);
    deliver = (exp_valid_q & {Lanes{out_ready_i}}) & {Lanes{!restart}};
  end

  assign head_o = gz_ftq_idx_t'(head_q);

  // ===========================================================================
  // Update
  // ===========================================================================

  // A surviving trap at a position older than the last redirect keeps that
  // redirect's argument taint, because the micro-op after it is the first one
  // of the earlier trap's target.
  map_t restored;
  map_t added;
  logic carry_hit;

  always_comb begin
    added = '0;
    if (restart_o.trap && restart_o.priv > restart_o.prev_priv && policy_i.taint_trap_args) begin
      for (int index = 1; index < RegCount; index++)
      if (policy_i.taint_arg_mask[index]) added[index] = 1'b1;
    end
    carry_hit = carry_valid_q && restart_o.trap && restart_survive_i &&
        (age(restart_idx_i, head_q) < age(carry_idx_q, head_q) ||
         (restart_idx_i == carry_idx_q &&
          (restart_off_i < carry_off_q || (restart_off_i == carry_off_q && carry_survive_q))));
    if (carry_hit) added = added | carry_bits_q;
    restored = restart_survive_i ? after_q[restart_idx_i][restart_off_i] :
                                   before_q[restart_idx_i][restart_off_i];
    restored = restored | added;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      cur_idx_q       <= '0;
      cur_off_q       <= '0;
      tail_q          <= '0;
      head_q          <= '0;
      map_q           <= '0;
      present_q       <= '0;
      delivered_q     <= '0;
      exp_valid_q     <= '0;
      exp_taint_q     <= '0;
      exp_pos_q       <= '0;
      wait_q          <= '0;
      carry_valid_q   <= 1'b0;
      carry_idx_q     <= '0;
      carry_off_q     <= '0;
      carry_survive_q <= 1'b0;
      carry_bits_q    <= '0;
      force_q         <= '0;
    end else begin
      if (wait_q != '0) wait_q <= wait_q - 1'b1;
      if (head_move && head_q == carry_idx_q) carry_valid_q <= 1'b0;

      for (int lane = 0; lane < Lanes; lane++) begin
        if (deliver[lane]) delivered_q[exp_pos_q[lane].ftq_idx][exp_pos_q[lane].offset] <= 1'b1;
      end

      if (head_move) begin
        head_q              <= next_idx(head_q);
        present_q[head_q]   <= '0;
        delivered_q[head_q] <= '0;
      end

      // A redirect drops the flag, and a mistaint flags the entry that the
      // new path opens.
      if (restart) begin
        force_q <= '0;
        if (restart_o.mistaint) force_q[next_idx(restart_idx_i)] <= 1'b1;
      end else if (accept) begin
        force_q <= force_run;
      end

      if (restart) begin
        for (int entry = 0; entry < Entries; entry++) begin
          for (int offset = 0; offset < Offsets; offset++) begin
            if (age(
                    idx_t'(entry), head_q
                ) > age(
                    restart_idx_i, head_q
                ) || (idx_t'(entry) == restart_idx_i &&
                      (offset > int'(restart_off_i) ||
                       (offset == int'(restart_off_i) && !restart_survive_i)))) begin
              present_q[entry][offset]   <= 1'b0;
              delivered_q[entry][offset] <= 1'b0;
            end
          end
        end
        map_q           <= restored;
        carry_valid_q   <= |added;
        carry_idx_q     <= restart_idx_i;
        carry_off_q     <= restart_off_i;
        carry_survive_q <= restart_survive_i;
        carry_bits_q    <= added;
        open_q          <= 1'b0;
        tail_q          <= next_idx(restart_idx_i);
        exp_valid_q     <= '0;
        wait_q          <= 2'd1;
      end else begin
        if (accept) begin
          map_q     <= map_run;
          open_q    <= open_run;
          cur_idx_q <= idx_run;
          cur_off_q <= off_run;
          tail_q    <= tail_run;
          for (int lane = 0; lane < Lanes; lane++) begin
            if (bundle_o.valid[lane]) begin
              if (lane_new[lane]) begin
                present_q[lane_idx[lane]]   <= '0;
                delivered_q[lane_idx[lane]] <= '0;
              end
            end
          end
          for (int lane = 0; lane < Lanes; lane++) begin
            if (bundle_o.valid[lane]) begin
              present_q[lane_idx[lane]][lane_off[lane]] <= 1'b1;
              before_q[lane_idx[lane]][lane_off[lane]]  <= lane_before[lane];
              after_q[lane_idx[lane]][lane_off[lane]]   <= lane_after[lane];
            end
          end
        end
        if (!(|exp_valid_q) || out_ready_i) begin
          exp_valid_q <= accept ? bundle_o.valid : '0;
          exp_taint_q <= lane_taint;
          for (int lane = 0; lane < Lanes; lane++) exp_pos_q[lane] <= bundle_o.uop[lane].pos;
        end
      end
    end
  end

  assign map_o       = map_q;
  assign map_check_o = wait_q == '0;
  assign exp_valid_o = exp_valid_q;
  assign exp_taint_o = exp_taint_q;
  assign exp_pos_o   = exp_pos_q;

endmodule
