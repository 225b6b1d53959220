// =============================================================================
// tb_gz_taint.sv: taint stage testbench with a serial map model
// =============================================================================

module tb_gz_taint;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Lanes = GzCfg.DeliverWidth;
  localparam int unsigned Entries = GzCfg.FtqEntries;
  localparam int unsigned Watchdog = 2000;

  int unsigned             target_uops;
  int unsigned             valid_rate;
  int unsigned             ready_rate;
  int unsigned             restart_rate;
  int unsigned             double_rate;
  int unsigned             reset_rate;
  int unsigned             commit_rate;
  int unsigned             narrow_regs;
  int unsigned             kill_rate;
  int unsigned             replay_rate;
  int unsigned             second_rate;
  int unsigned             x0_rate;
  int unsigned             full_rate;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    flush;
  gz_kill_t                kill;
  gz_restart_t             restart;
  gz_policy_t              policy;
  gz_ftq_idx_t             ftq_head;
  gz_bundle_t              bundle_in;
  logic                    bundle_in_ready;
  gz_bundle_t              bundle_out;
  logic        [Lanes-1:0] rs1_taint_out;
  logic                    bundle_out_ready;

  gz_taint u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .kill_i        (kill),
      .restart_i     (restart),
      .policy_i      (policy),
      .ftq_head_i    (ftq_head),
      .bundle_i      (bundle_in),
      .bundle_ready_o(bundle_in_ready),
      .bundle_o      (bundle_out),
      .rs1_taint_o   (rs1_taint_out),
      .bundle_ready_i(bundle_out_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Map model
  // ===========================================================================

  // A micro-op with the map of its path before and after it, and the taint
  // its result must carry.
  typedef struct {
    gz_uop_t     uop;
    logic [63:0] map_before;
    logic [63:0] map_after;
    logic        forced;
    logic        taint;
    logic        rs1_taint;
  } record_t;

  logic        [63:0] model_map;
  record_t            inflight              [$];
  record_t            delivered             [$];

  int unsigned        cycle;
  int unsigned        errors;
  int unsigned        idle;
  int unsigned        uops_in;
  int unsigned        uops_out;
  int unsigned        tainted_out;
  int unsigned        rs1_tainted_out;
  int unsigned        restarts;
  int unsigned        double_restarts;
  int unsigned        trap_arg_restarts;
  int unsigned        carried_restarts;
  int unsigned        interrupts_after_trap;
  int unsigned        replays;
  int unsigned        resets;
  int unsigned        stalls;
  int unsigned        kills;
  int unsigned        kills_lane0;
  int unsigned        kills_empty;
  int unsigned        killed_uops;
  int unsigned        replays_forced;
  int unsigned        replays_dropped     [5];
  int unsigned        replays_refetched;
  int unsigned        replays_x0;
  int unsigned        replays_full;
  int unsigned        full_mistaints;
  int unsigned        entry_taint_ignored;

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic int map_bit(input gz_reg_t register);
    if (!register.valid) return -1;
    if (!register.fp && register.idx == 0) return -1;
    return register.fp ? 32 + int'(register.idx) : int'(register.idx);
  endfunction

  function automatic bit result_never_tainted(input gz_op_e op);
    case (op)
      OpLui, OpAuipc, OpLuiAddi, OpJal, OpJalr, OpAuipcJalr: return 1;
      default:                                               return 0;
    endcase
  endfunction

  // one micro-op in program order
  function automatic void model_step(inout record_t item);
    bit sources;
    int index;
    item.map_before = model_map;
    sources         = 0;
    index           = map_bit(item.uop.rs1);
    item.rs1_taint  = index >= 0 && model_map[index];
    if (item.rs1_taint) sources = 1;
    index = map_bit(item.uop.rs2);
    if (index >= 0 && model_map[index]) sources = 1;
    index = map_bit(item.uop.rs3);
    if (index >= 0 && model_map[index]) sources = 1;
    item.taint = item.forced || (!result_never_tainted(item.uop.op) && sources);
    index      = map_bit(item.uop.rd);
    if (index >= 0) model_map[index] = item.taint;
    item.map_after = model_map;
  endfunction

  // ===========================================================================
  // Replay flags
  // ===========================================================================

  // A mistaint flags the entry after its position, and the first micro-op of
  // that entry taken live carries its taint set whatever its operation and
  // destination. Every redirect drops the flags before it sets its own, and
  // front-end kills and the head keep them. The kinds are those make_restart
  // draws.
  localparam string KindName[5] = '{"mispredict", "mistaint", "trap", "interrupt", "xret"};

  bit force_flag[Entries];
  bit force_full[Entries];
  bit ftq_full;
  int open_hold;

  function automatic void clear_flags();
    foreach (force_flag[entry]) begin
      force_flag[entry] = 0;
      force_full[entry] = 0;
    end
  endfunction

  // a redirect in the cycle it reaches the stage
  function automatic void flags_restart(input gz_restart_t report, input int kind);
    gz_ftq_idx_t next;
    if (!report.valid) return;
    foreach (force_flag[entry]) if (force_flag[entry]) replays_dropped[kind]++;
    clear_flags();
    if (!report.mistaint) return;
    next                      = next_idx(report.pos.ftq_idx);
    force_flag[next]          = 1;
    // with the FTQ full, the next entry is the oldest one, still in use
    force_full[next]          = next == ftq_head && ftq_full;
    if (force_full[next]) full_mistaints++;
  endfunction

  // the live lanes of one taken bundle, in order; returns the forced lanes
  function automatic logic [Lanes-1:0] flags_take(input gz_bundle_t bundle, input int unsigned live);
    logic [Lanes-1:0] forced;
    forced = '0;
    for (int lane = 0; lane < int'(live); lane++) begin
      gz_ftq_idx_t idx;
      idx = bundle.uop[lane].pos.ftq_idx;
      if (lane > 0 && idx == bundle.uop[lane-1].pos.ftq_idx) continue;
      if (!force_flag[idx]) continue;
      forced[lane] = 1'b1;
      replays_forced++;
      if (bundle.uop[lane].rd.valid && !bundle.uop[lane].rd.fp && bundle.uop[lane].rd.idx == 0)
        replays_x0++;
      if (force_full[idx]) replays_full++;
    end
    for (int lane = 0; lane < int'(live); lane++) begin
      force_flag[bundle.uop[lane].pos.ftq_idx] = 0;
      force_full[bundle.uop[lane].pos.ftq_idx] = 0;
    end
    return forced;
  endfunction

  // ===========================================================================
  // Micro-op stream
  // ===========================================================================

  gz_ftq_idx_t tail;
  logic        block_open;
  gz_ftq_idx_t block_idx;
  int unsigned block_off;
  int unsigned block_left;
  bit          replay_pending;
  logic [63:0] replay_pc;
  logic [63:0] replay_pcs     [$];
  bit          replay_copy;
  gz_uop_t     replay_uop;
  int          replay_lane;

  function automatic gz_ftq_idx_t next_idx(input gz_ftq_idx_t idx);
    return (int'(idx) + 1 == Entries) ? '0 : idx + 1'b1;
  endfunction

  function automatic int unsigned entries_used();
    if (ftq_full) return Entries;
    return int'(gz_ftq_age(tail, ftq_head, Entries));
  endfunction

  function automatic bit is_load(input gz_op_e op);
    return op inside {OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD};
  endfunction

  function automatic gz_reg_t pick_reg(input bit fp);
    gz_reg_t register;
    register.valid = 1'b1;
    register.fp = fp;
    register.idx = ($urandom_range(0, 9) == 0) ? 5'($urandom) :
        5'($urandom_range(0, narrow_regs - 1));
    return register;
  endfunction

  function automatic gz_uop_t make_uop(input gz_pos_t pos);
    gz_uop_t uop;
    uop       = '0;
    uop.pos   = pos;
    uop.pc    = {32'h8000_0000, 32'($urandom)};
    uop.instr = $urandom;
    uop.len   = 4'd4;
    // The stage sets the taint of every micro-op itself, so the entry
    // value is noise.
    uop.taint = ($urandom_range(0, 7) == 0);
    // The replayed load comes first on the new path. Loads at replayed
    // addresses come again later, as after a trap handler or a loop.
    if (replay_pending) begin
      uop.op  = ($urandom_range(0, 1) == 0) ? OpLd : OpFld;
      uop.pc  = replay_pc;
      uop.rd  = pick_reg(uop.op == OpFld);
      uop.rs1 = pick_reg(0);
      if (uop.op == OpLd && $urandom_range(1, 100) <= x0_rate) uop.rd.idx = '0;
      if (replay_copy) begin
        uop.op  = replay_uop.op;
        uop.rd  = replay_uop.rd;
        uop.rs1 = replay_uop.rs1;
      end
      return uop;
    end
    if (replay_pcs.size() != 0 && $urandom_range(1, 1000) <= replay_rate) begin
      uop.op  = ($urandom_range(0, 3) == 0) ? OpFld : OpLd;
      uop.pc  = replay_pcs[$urandom_range(0, replay_pcs.size() - 1)];
      uop.rd  = pick_reg(uop.op == OpFld);
      uop.rs1 = pick_reg(0);
      if (uop.op == OpLd && $urandom_range(1, 100) <= x0_rate) uop.rd.idx = '0;
      return uop;
    end
    case ($urandom_range(
        0, 18
    ))
      0, 1: begin
        uop.op  = OpAdd;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(0);
        uop.rs2 = pick_reg(0);
      end
      2, 3: begin
        uop.op  = OpAddi;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(0);
      end
      4: begin
        uop.op  = OpLd;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(0);
      end
      5: begin
        uop.op  = OpFld;
        uop.rd  = pick_reg(1);
        uop.rs1 = pick_reg(0);
      end
      6: begin
        uop.op  = OpSd;
        uop.rs1 = pick_reg(0);
        uop.rs2 = pick_reg(0);
      end
      7: begin
        uop.op  = OpBeq;
        uop.rs1 = pick_reg(0);
        uop.rs2 = pick_reg(0);
      end
      8: begin
        case ($urandom_range(
            0, 2
        ))
          0:       uop.op = OpLui;
          1:       uop.op = OpAuipc;
          default: uop.op = OpLuiAddi;
        endcase
        uop.rd = pick_reg(0);
      end
      9: begin
        uop.op = OpJal;
        uop.rd = pick_reg(0);
      end
      10: begin
        uop.op  = OpJalr;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(0);
      end
      11: begin
        uop.op    = OpAuipcJalr;
        uop.rd    = pick_reg(0);
        uop.len   = 4'd8;
        uop.fused = 1'b1;
      end
      12: begin
        uop.op  = OpFmaddD;
        uop.rd  = pick_reg(1);
        uop.rs1 = pick_reg(1);
        uop.rs2 = pick_reg(1);
        uop.rs3 = pick_reg(1);
      end
      13: begin
        uop.op  = OpFcvtWS;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(1);
      end
      14: begin
        uop.op  = OpFmvDX;
        uop.rd  = pick_reg(1);
        uop.rs1 = pick_reg(0);
      end
      15: begin
        uop.op        = OpException;
        uop.exc_valid = 1'b1;
        uop.exc_cause = CauseIllegal;
        uop.len       = '0;
      end
      16: begin
        uop.op  = OpLrD;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(0);
      end
      17: begin
        uop.op    = OpSlliSrli;
        uop.rd    = pick_reg(0);
        uop.rs1   = pick_reg(0);
        uop.len   = 4'd8;
        uop.fused = 1'b1;
      end
      default: begin
        uop.op  = OpCsrrw;
        uop.rd  = pick_reg(0);
        uop.rs1 = pick_reg(0);
      end
    endcase
    return uop;
  endfunction

  // next micro-op in program order, or none while the FTQ is full
  function automatic bit next_uop(output gz_uop_t uop);
    gz_pos_t pos;
    if (!block_open) begin
      if (open_hold != 0 || entries_used() >= ((full_rate != 0) ? Entries : Entries - 1)) return 0;
      block_open = 1'b1;
      block_idx  = tail;
      tail       = next_idx(tail);
      ftq_full   = tail == ftq_head;
      block_off  = $urandom_range(0, 20);
      block_left = $urandom_range(1, 12);
    end
    pos.ftq_idx = block_idx;
    pos.offset  = gz_half_off_t'(block_off);
    uop         = make_uop(pos);
    block_off += (uop.len == 4'd8) ? 4 : $urandom_range(1, 2);
    block_left--;
    if (block_left == 0 || block_off > 27) block_open = 1'b0;
    return 1;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  gz_bundle_t pending;

  function automatic void fill_pending();
    int unsigned count;
    gz_uop_t     uop;
    pending = '0;
    if ($urandom_range(1, 100) > valid_rate) return;
    count = $urandom_range(1, Lanes);
    for (int lane = 0; lane < int'(count); lane++) begin
      if (!next_uop(uop)) break;
      pending.valid[lane] = 1'b1;
      pending.uop[lane]   = uop;
      // only the first micro-op of the new path is the replayed load
      if (replay_pending) begin
        replay_pending = 0;
        replay_lane    = lane;
      end
    end
  endfunction

  // state of the kill stimulus
  int unsigned kill_from;
  logic        last_valid;
  gz_ftq_idx_t last_block;

  function automatic void new_path(input gz_ftq_idx_t idx);
    pending    = '0;
    block_open = 1'b0;
    tail       = next_idx(idx);
    ftq_full   = tail == ftq_head;
    last_valid = 1'b0;
    replay_lane = -1;
    inflight.delete();
  endfunction

  // A front-end kill arrives with the bundle it cuts and covers the blocks
  // from a block boundary in it. Micro-ops that already entered the stage
  // are never covered, so lane 0 is a boundary only when its block is new.
  // Without a boundary the kill names the next free entry and covers nothing.
  function automatic void pick_kill();
    int unsigned bounds[$];
    int unsigned lane;
    kills++;
    if (pending.valid[0] && (!last_valid || pending.uop[0].pos.ftq_idx != last_block))
      bounds.push_back(0);
    for (int index = 1; index < Lanes; index++) begin
      if (pending.valid[index] &&
          pending.uop[index].pos.ftq_idx != pending.uop[index-1].pos.ftq_idx)
        bounds.push_back(index);
    end
    // with the FTQ full the next free entry is the head, which no kill names
    if (bounds.size() == 0) begin
      if (ftq_full) return;
      kill = '{valid: 1'b1, all: 1'b0, ftq_idx: tail};
      kills_empty++;
      return;
    end
    lane      = bounds[$urandom_range(0, bounds.size() - 1)];
    kill_from = lane;
    if (lane == 0) kills_lane0++;
    // with all set the kill names the block before the first one it covers
    if (lane > 0 && $urandom_range(0, 1) == 0)
      kill = '{valid: 1'b1, all: 1'b1, ftq_idx: pending.uop[lane-1].pos.ftq_idx};
    else if (lane == 0 && last_valid && $urandom_range(0, 1) == 0)
      kill = '{valid: 1'b1, all: 1'b1, ftq_idx: last_block};
    else kill = '{valid: 1'b1, all: 1'b0, ftq_idx: pending.uop[lane].pos.ftq_idx};
    block_open = 1'b0;
    tail       = pending.uop[lane].pos.ftq_idx;
    ftq_full   = 1'b0;
    // a refetch fetches a killed replay again from the load
    if (replay_lane >= int'(lane)) begin
      replay_pending = 1;
      replays_refetched++;
    end
  endfunction

  // Argument taint of the last redirect, which a surviving trap at an older
  // delivered micro-op (index below carry_limit) keeps.
  logic [63:0] carry_bits;
  int          carry_limit;

  function automatic logic [63:0] arg_taint(input gz_restart_t report);
    logic [63:0] bits;
    bits = '0;
    if (report.trap && report.priv > report.prev_priv && policy.taint_trap_args)
      bits[31:1] = policy.taint_arg_mask[31:1];
    return bits;
  endfunction

  function automatic gz_priv_e pick_priv();
    case ($urandom_range(
        0, 2
    ))
      0:       return PrivU;
      1:       return PrivS;
      default: return PrivM;
    endcase
  endfunction

  // A redirect at a delivered micro-op, which the model answers from its own
  // history of maps.
  // An interrupt with nothing held names the youngest committed micro-op and
  // survives, so it can follow a trap at the micro-op after it.
  function automatic gz_restart_t make_restart(input int index, input bit interrupt = 0,
                                               input bit mistaint = 0);
    gz_restart_t        report;
    record_t            target;
    logic        [63:0] bits;
    target           = delivered[index];
    report           = '0;
    report.valid     = 1'b1;
    report.pos       = target.uop.pos;
    report.priv      = pick_priv();
    report.prev_priv = pick_priv();
    case (interrupt ? 3 : mistaint ? 1 : $urandom_range(
        0, 4
    ))
      0: report.survive = 1'b1;
      1: begin
        report.mistaint = 1'b1;
        report.target   = target.uop.pc;
      end
      2: report.trap = 1'b1;
      3: begin
        report.trap    = 1'b1;
        report.survive = 1'b1;
      end
      default: begin
        report.xret    = 1'b1;
        report.survive = 1'b1;
      end
    endcase

    bits = arg_taint(report);
    if (report.trap && report.survive && index < carry_limit) begin
      bits |= carry_bits;
      if (carry_bits != 0) carried_restarts++;
    end
    model_map = report.survive ? target.map_after : target.map_before;
    model_map |= bits;
    while (delivered.size() > index + (report.survive ? 1 : 0)) void'(delivered.pop_back());
    carry_bits  = bits;
    carry_limit = (bits != 0) ? delivered.size() : 0;
    new_path(report.pos.ftq_idx);
    replay_pending = report.mistaint;
    replay_copy = mistaint;
    replay_uop  = target.uop;
    if (report.mistaint) begin
      replay_pc = report.target;
      replay_pcs.push_back(report.target);
      if (replay_pcs.size() > 4) void'(replay_pcs.pop_front());
    end
    restarts++;
    if (arg_taint(report) != 0) trap_arg_restarts++;
    if (report.mistaint) replays++;
    return report;
  endfunction

  function automatic void random_policy();
    policy                 = '0;
    policy.taint_trap_args = ($urandom_range(0, 3) != 0);
    policy.taint_arg_mask  = ($urandom_range(0, 1) == 0) ? 32'h0003_FC00 : $urandom;
  endfunction

  function automatic int restart_kind(input gz_restart_t report);
    if (report.mistaint) return 1;
    if (report.trap) return report.survive ? 3 : 2;
    if (report.xret) return 4;
    return 0;
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  gz_restart_t next_restart;
  int          last_restart_index;

  // A delivered load into x0 with its taint clear, which the back end reports
  // when it reads an untrusted address, or -1.
  function automatic int untainted_x0_load();
    int found[$];
    foreach (delivered[index]) begin
      if (delivered[index].uop.op == OpLd && !delivered[index].taint &&
          delivered[index].uop.rd.valid && !delivered[index].uop.rd.fp &&
          delivered[index].uop.rd.idx == 0)
        found.push_back(index);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size() - 1)];
  endfunction

  // a delivered micro-op in the entry before the head, so that its redirect
  // leaves the FTQ full, or -1
  function automatic int youngest_entry_uop();
    int found[$];
    foreach (delivered[index])
      if (next_idx(delivered[index].uop.pos.ftq_idx) == ftq_head) found.push_back(index);
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size() - 1)];
  endfunction

  // Cycles until a redirect's map is restored. The map of the stage is
  // compared with the model in every other cycle.
  int unsigned restore_wait;

  task automatic cycle_edge();
    @(posedge clk);
    cycle++;
    idle++;

    if (rst_n && restore_wait == 0 && u_dut.map_now !== model_map)
      fail($sformatf("map %h, expected %h", u_dut.map_now, model_map));
    if (restore_wait != 0) restore_wait--;

    // Delivered micro-ops are checked against the model. Those taken with a
    // redirect are dropped, as the back end does.
    if (rst_n && bundle_out_ready && !flush) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        record_t item;
        if (!bundle_out.valid[lane]) continue;
        idle = 0;
        if (inflight.size() == 0) begin
          fail($sformatf(
               "lane %0d: micro-op at %0d.%0d not expected",
               lane,
               bundle_out.uop[lane].pos.ftq_idx,
               bundle_out.uop[lane].pos.offset
               ));
          continue;
        end
        item = inflight.pop_front();
        if (bundle_out.uop[lane].pos != item.uop.pos || bundle_out.uop[lane].pc != item.uop.pc ||
            bundle_out.uop[lane].op != item.uop.op || bundle_out.uop[lane].rd != item.uop.rd) begin
          fail($sformatf(
               "lane %0d: micro-op at %0d.%0d, expected %0d.%0d",
               lane,
               bundle_out.uop[lane].pos.ftq_idx,
               bundle_out.uop[lane].pos.offset,
               item.uop.pos.ftq_idx,
               item.uop.pos.offset
               ));
        end else if (bundle_out.uop[lane].taint !== item.taint) begin
          fail($sformatf(
               "lane %0d: %s at %0d.%0d taint %b, expected %b",
               lane,
               item.uop.op.name(),
               item.uop.pos.ftq_idx,
               item.uop.pos.offset,
               bundle_out.uop[lane].taint,
               item.taint
               ));
        end else if (rs1_taint_out[lane] !== item.rs1_taint) begin
          fail($sformatf(
               "lane %0d: %s at %0d.%0d rs1 taint %b, expected %b",
               lane,
               item.uop.op.name(),
               item.uop.pos.ftq_idx,
               item.uop.pos.offset,
               rs1_taint_out[lane],
               item.rs1_taint
               ));
        end
        uops_out++;
        if (item.taint) tainted_out++;
        if (item.rs1_taint) rs1_tainted_out++;
        delivered.push_back(item);
      end
    end

    // accepted micro-ops enter the model in program order
    if (rst_n && !flush && bundle_in_ready && |bundle_in.valid) begin
      logic        [Lanes-1:0] forced;
      int unsigned             live;
      live = 0;
      for (int lane = 0; lane < int'(kill_from); lane++) if (bundle_in.valid[lane]) live = lane + 1;
      forced = flags_take(bundle_in, live);
      if (live > 0) replay_lane = -1;
      for (int lane = 0; lane < Lanes; lane++) begin
        record_t item;
        if (!bundle_in.valid[lane]) continue;
        if (lane >= int'(kill_from)) begin
          killed_uops++;
          continue;
        end
        item.uop    = bundle_in.uop[lane];
        item.forced = forced[lane];
        if (item.uop.taint && !item.forced) entry_taint_ignored++;
        model_step(item);
        inflight.push_back(item);
        last_valid = 1'b1;
        last_block = item.uop.pos.ftq_idx;
        uops_in++;
      end
      pending = '0;
    end else if (rst_n && !flush && !bundle_in_ready && |bundle_in.valid) begin
      stalls++;
    end

    // the merge stage removes the killed lanes that wait
    for (int lane = int'(kill_from); lane < Lanes; lane++) begin
      pending.valid[lane] = 1'b0;
      pending.uop[lane]   = '0;
    end
  endtask

  task automatic drive();
    #1;
    if (!next_restart.valid && $urandom_range(0, 199) == 0) random_policy();

    // commit and head
    if (delivered.size() > 1 && $urandom_range(1, 100) <= commit_rate) begin
      void'(delivered.pop_front());
      if (carry_limit > 0) carry_limit--;
    end
    if (delivered.size() != 0 && ftq_head != delivered[0].uop.pos.ftq_idx) begin
      // the block that waited for the free entry takes a few cycles to
      // reach the stage
      if (ftq_full) open_hold = $urandom_range(1, 6);
      ftq_head = next_idx(ftq_head);
      ftq_full = 1'b0;
    end else if (open_hold != 0) begin
      open_hold--;
    end

    // redirect, sometimes a second older one in the next cycle
    restart = '0;
    flush   = 1'b0;
    if (next_restart.valid) begin
      restart      = next_restart;
      next_restart = '0;
    end else if (delivered.size() != 0 && $urandom_range(1, 1000) <= restart_rate) begin
      int x0_load;
      int full_index;
      x0_load            = (x0_rate != 0) ? untainted_x0_load() : -1;
      full_index         = (full_rate != 0) ? youngest_entry_uop() : -1;
      last_restart_index = $urandom_range(0, delivered.size() - 1);
      if (full_index >= 0 && $urandom_range(1, 100) <= full_rate) last_restart_index = full_index;
      if (x0_load >= 0 && $urandom_range(0, 1) == 0) begin
        last_restart_index = x0_load;
        restart            = make_restart(last_restart_index, 0, 1);
      end else begin
        restart = make_restart(last_restart_index);
      end
      if (carry_bits != 0 && carry_limit > 0 && $urandom_range(0, 1) == 0) begin
        next_restart = make_restart(carry_limit - 1, 1);
        interrupts_after_trap++;
      end else if (restart.mistaint && last_restart_index > 0 &&
                   $urandom_range(1, 100) <= second_rate) begin
        next_restart = make_restart($urandom_range(0, last_restart_index - 1));
        double_restarts++;
      end else if (last_restart_index > 0 && $urandom_range(1, 100) <= double_rate) begin
        next_restart = make_restart($urandom_range(0, last_restart_index - 1));
        double_restarts++;
      end
    end
    flush = restart.valid;
    if (flush) restore_wait = 2;
    flags_restart(restart, restart_kind(restart));

    bundle_out_ready = $urandom_range(1, 100) <= ready_rate;
    if (!flush && pending.valid == '0) fill_pending();
    kill      = '0;
    kill_from = Lanes;
    if (!flush && $urandom_range(1, 1000) <= kill_rate) pick_kill();
    bundle_in = flush ? '0 : pending;
    if (flush) pending = '0;
  endtask

  // reset in traffic, then the first trap or a bundle at once
  task automatic reset_unit(input bit first);
    rst_n     = 1'b0;
    model_map = '0;
    inflight.delete();
    delivered.delete();
    pending        = '0;
    next_restart   = '0;
    block_open     = 1'b0;
    tail           = '0;
    ftq_head       = '0;
    ftq_full       = 0;
    open_hold      = 0;
    replay_pending = 0;
    replay_copy    = 0;
    replay_lane    = -1;
    replay_pcs.delete();
    clear_flags();
    carry_bits     = '0;
    carry_limit    = 0;
    restart        = '0;
    flush          = 1'b0;
    kill           = '0;
    kill_from      = Lanes;
    last_valid     = 1'b0;
    bundle_in      = '0;
    restore_wait   = 0;
    repeat ($urandom_range(1, 3)) @(posedge clk);
    #2;
    rst_n = 1'b1;
    if (!first) resets++;
    if ($urandom_range(0, 1) == 0) begin
      restart.valid     = 1'b1;
      restart.trap      = 1'b1;
      restart.pos       = gz_pos_t'($urandom);
      restart.priv      = pick_priv();
      restart.prev_priv = PrivM;
      flush             = 1'b1;
      restore_wait      = 2;
    end else begin
      fill_pending();
      bundle_in = pending;
    end
    bundle_out_ready = 1'b1;
  endtask

  // ===========================================================================
  // Kill after the stage
  // ===========================================================================

  // No micro-op that the stage has taken may be covered by a later kill. The
  // youngest entry taken since the last redirect stands for all of them until
  // the FTQ head passes it. The inputs settle after the driver's delay, so
  // the check and the update run at the falling edge, for the rising edge
  // that follows.
  logic        taken_valid;
  gz_ftq_idx_t taken_idx;
  gz_ftq_idx_t taken_head;
  int unsigned kills_checked;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid = 1'b0;
      taken_idx   = '0;
      taken_head  = '0;
    end else begin
      if (taken_valid && !gz_ftq_at_or_after(taken_idx, ftq_head, taken_head)) taken_valid = 1'b0;
      taken_head = ftq_head;
      if (taken_valid && kill.valid) begin
        kills_checked++;
        if (gz_ftq_killed(taken_idx, kill.valid, kill.all, kill.ftq_idx, ftq_head))
          fail($sformatf("kill of entry %0d covers entry %0d, which the stage has taken",
                         kill.ftq_idx, taken_idx));
      end
      if (flush) taken_valid = 1'b0;
      else if (u_dut.load) begin
        taken_valid = 1'b1;
        for (int lane = 0; lane < Lanes; lane++)
        if (u_dut.live[lane]) taken_idx = bundle_in.uop[lane].pos.ftq_idx;
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    if (!$value$plusargs("uops=%d", target_uops)) target_uops = 20000;
    if (!$value$plusargs("valid=%d", valid_rate)) valid_rate = 80;
    if (!$value$plusargs("ready=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("restart=%d", restart_rate)) restart_rate = 30;
    if (!$value$plusargs("double=%d", double_rate)) double_rate = 20;
    if (!$value$plusargs("reset=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("commit=%d", commit_rate)) commit_rate = 30;
    if (!$value$plusargs("regs=%d", narrow_regs)) narrow_regs = 8;
    if (!$value$plusargs("kill=%d", kill_rate)) kill_rate = 0;
    if (!$value$plusargs("replay=%d", replay_rate)) replay_rate = 0;
    if (!$value$plusargs("second=%d", second_rate)) second_rate = 0;
    if (!$value$plusargs("x0=%d", x0_rate)) x0_rate = 0;
    if (!$value$plusargs("full=%d", full_rate)) full_rate = 0;

    cycle        = 0;
    errors       = 0;
    idle         = 0;
    next_restart = '0;
    random_policy();
    reset_unit(1);

    while (uops_out < target_uops && errors == 0) begin
      cycle_edge();
      if (idle > Watchdog) begin
        fail($sformatf("no micro-op delivered for %0d cycles", Watchdog));
        break;
      end
      if (reset_rate != 0 && $urandom_range(1, 10000) <= reset_rate) begin
        #1;
        reset_unit(0);
      end else begin
        drive();
      end
    end

    $display(
        "uops in %0d, out %0d, tainted %0d, tainted rs1 %0d, restarts %0d (double %0d, trap arguments %0d, carried %0d, interrupts after a trap %0d, replays %0d), resets %0d, stalls %0d",
        uops_in, uops_out, tainted_out, rs1_tainted_out, restarts, double_restarts,
        trap_arg_restarts, carried_restarts, interrupts_after_trap, replays, resets, stalls);
    $display("kills %0d (from lane 0 %0d, covering nothing %0d), killed micro-ops %0d", kills,
             kills_lane0, kills_empty, killed_uops);
    if (restart_rate != 0 && (restarts == 0 || tainted_out == 0 || replays == 0))
      fail("stimulus reached no restart, replay or tainted result");
    if (rs1_tainted_out == 0) fail("stimulus reached no tainted address register");
    if (restart_rate != 0 && carried_restarts == 0)
      fail("no interrupt kept the argument taint of a later trap");
    if (reset_rate != 0 && resets == 0) fail("no reset in traffic");
    $display("replayed loads forced %0d (into x0 %0d, into a full FTQ %0d), refetched %0d, mistaints with the FTQ full %0d, entry taints ignored %0d",
             replays_forced, replays_x0, replays_full, replays_refetched, full_mistaints,
             entry_taint_ignored);
    foreach (replays_dropped[kind])
      $display("replay flags dropped by a later redirect (%s) %0d", KindName[kind], replays_dropped[kind]);
    if (restart_rate != 0 && (replays_forced == 0 || entry_taint_ignored == 0))
      fail("no replayed load forced, or no entry taint ignored");
    if (second_rate != 0) begin
      foreach (replays_dropped[kind])
        if (replays_dropped[kind] == 0)
          fail($sformatf("no replay flag dropped by a later redirect (%s)", KindName[kind]));
    end
    if (replay_rate != 0 && kill_rate != 0 && replays_refetched == 0)
      fail("no replayed load killed and fetched again");
    if (x0_rate != 0 && replays_x0 == 0) fail("no replayed load into x0");
    if (full_rate != 0 && (full_mistaints == 0 || replays_full == 0))
      fail("no replayed load opened the oldest entry of a full FTQ");
    if (kill_rate != 0) $display("kills checked against taken entries %0d", kills_checked);
    if (kill_rate != 0 && (killed_uops == 0 || kills_lane0 == 0 || kills_empty == 0 || kills_checked == 0))
      fail("stimulus reached no kill of a lane, of a whole bundle or of no lane");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
