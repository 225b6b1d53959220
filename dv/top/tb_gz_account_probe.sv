// =============================================================================
// tb_gz_account_probe.sv: cycle account of hot-loop kernels
// =============================================================================

`default_nettype none

module tb_gz_account_probe (
    input logic clk_i,
    input logic rst_ni
);

  import gz_pkg::*;
  import gz_uopc_pkg::*;
  import gz_tb_pkg::*;

  // ===========================================================================
  // Causes
  // ===========================================================================

  typedef enum int {
    CauseFull,
    CauseFtqEmpty,
    CauseF0Stall,
    CauseQueued,
    CauseShortPacket,
    CauseSwitch,
    CauseMiss,
    CauseMispredict,
    CauseMergeHold,
    CauseOverride,
    CauseDownstream,
    CauseBackEnd,
    CauseUnknown,
    CauseCount
  } cause_e;

  // Details of a cause: the miss reason of a miss cycle, what kept P0 from
  // supplying a block to an empty FTQ, what stalled F0, and where a block
  // taken by F0 still waits.
  typedef enum int {
    MissNotBuilt,
    MissRefused,
    MissShortLine,
    MissPageCross,
    MissWriteConflict,
    MissInclusion,
    MissSequence,
    MissWay,
    P0UbtbMiss,
    P0Override,
    P0Redirect,
    P0FtqFull,
    P0BlockEnd,
    F0FetchBusy,
    F0CacheReplay,
    F0CacheBusy,
    QueuedLookup,
    QueuedPacket,
    ShortTaken,
    ShortLineEnd,
    DetailNone,
    DetailCount
  } detail_e;

  // one cause a cycle, with its detail
  typedef struct packed {
    cause_e  cause;
    detail_e detail;
  } slot_t;

  localparam slot_t SlotFull = '{cause: CauseFull, detail: DetailNone};

  function automatic string cause_name(input cause_e cause);
    case (cause)
      CauseFull:        return "deliver 8";
      CauseFtqEmpty:    return "FTQ empty";
      CauseF0Stall:     return "F0 stalled";
      CauseQueued:      return "packet still in the queue";
      CauseShortPacket: return "short packet at a block end";
      CauseSwitch:      return "path switch";
      CauseMiss:        return "cache miss";
      CauseMispredict:  return "mispredict or correction";
      CauseMergeHold:   return "merge-stage hold";
      CauseOverride:    return "prediction override";
      CauseDownstream:  return "held after the merge stage";
      CauseBackEnd:     return "back end not ready";
      default:          return "unexplained";
    endcase
  endfunction

  function automatic string detail_name(input detail_e detail);
    case (detail)
      MissNotBuilt:      return "not built";
      MissRefused:       return "refused by the build buffer";
      MissShortLine:     return "short line";
      MissPageCross:     return "page crossing";
      MissWriteConflict: return "write conflict";
      MissInclusion:     return "inclusion drop";
      MissSequence:      return "sequence rule";
      MissWay:           return "I-cache way";
      P0UbtbMiss:        return "micro-BTB miss";
      P0Override:        return "override";
      P0Redirect:        return "redirect";
      P0FtqFull:         return "FTQ full";
      P0BlockEnd:        return "block-end rule";
      F0FetchBusy:       return "by fetch";
      F0CacheReplay:     return "by a cache replay";
      F0CacheBusy:       return "by the cache lookup";
      QueuedLookup:      return "in the lookup";
      QueuedPacket:      return "presented, not taken";
      ShortTaken:        return "after a taken branch";
      ShortLineEnd:      return "at a line end";
      default:           return "none";
    endcase
  endfunction

  // ===========================================================================
  // Line and block history
  // ===========================================================================

  // What last happened to the lines of a block, by its start address. A
  // lookup that misses reads it and starts the next build attempt.
  typedef enum int {
    FateNone,
    FateRefused,
    FatePageCross,
    FateEvicted,
    FateInclusion
  } fate_e;

  fate_e       fate         [logic [63:0]];
  logic [63:0] start_of     [2**FtqIdxW];
  detail_e     reason_of    [2**FtqIdxW];
  logic [63:0] line_block   [logic [64:0]];
  logic [64:0] occupant     [Banks][Sets][Ways];
  logic        occupied     [Banks][Sets][Ways];

  bit trace;

  initial trace = knob("account_trace", 0) != 0;

  function automatic logic [64:0] line_key(input gz_uopc_line_t line);
    return {line.tag.line_no, 64'({line.tag.va_high, line.va_set[SetW-1:0], line.bank, line.tag.first, 1'b0})};
  endfunction

  function automatic void set_fate(input logic [63:0] start, input fate_e value);
    fate[start] = value;
  endfunction

  function automatic detail_e classify_miss();
    logic [63:0] start;
    start = u_uopc.f2_q.req.start_pc;
    if (u_uopc.f2_q.ctl.covered && !u_uopc.seq_ok) return MissSequence;
    if (u_uopc.f2_q.ctl.covered) return MissWay;
    if (u_uopc.f2_q.masked) return MissWriteConflict;
    if (fate.exists(start)) begin
      case (fate[start])
        FateRefused:   return MissRefused;
        FatePageCross: return MissPageCross;
        FateEvicted:   return MissWriteConflict;
        FateInclusion: return MissInclusion;
        default:       ;
      endcase
    end
    if (u_uopc.f2_q.ctl.need_way != '1) return MissShortLine;
    return MissNotBuilt;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_uopc.f2_complete) begin
        start_of[u_uopc.f2_q.req.ftq_idx] = u_uopc.f2_q.req.start_pc;
        if (trace)
          $display("cycle %0d: lookup %h idx %0d mode %0d hit %0d covered %0d masked %0d seq %0d phys %0d ways %h fate %0d",
                   gz_tb_pkg::cycle, u_uopc.f2_q.req.start_pc, u_uopc.f2_q.req.ftq_idx, u_uopc.f2_q.req.uopc_mode,
                   u_uopc.f2_hit, u_uopc.f2_q.ctl.covered, u_uopc.f2_q.masked, u_uopc.seq_ok, u_uopc.phys_ok,
                   u_uopc.f2_q.ctl.need_way, fate.exists(u_uopc.f2_q.req.start_pc) ? fate[u_uopc.f2_q.req.start_pc] : FateNone);
        if (!u_uopc.f2_hit) begin
          reason_of[u_uopc.f2_q.req.ftq_idx] = classify_miss();
          fate[u_uopc.f2_q.req.start_pc] = FateNone;
        end
      end

      if (trace && !u_uopc.accept)
        $display("cycle %0d: no take, request %0d %h, fetch ready %0d, cache ready %0d, again %0d, replay %0d, f1 %0d, f2 %0d done %0d",
                 gz_tb_pkg::cycle, u_uopc.fetch_req_i.valid, u_uopc.fetch_req_i.start_pc, u_uopc.fetch_req_ready_i,
                 u_uopc.ready_o, u_uopc.again, u_uopc.replay_q, u_uopc.f1_valid_q, u_uopc.f2_valid_q, u_uopc.f2_done);

      // builds
      for (int emit = 0; emit < 2; emit++) begin
        if (trace && u_uopc.u_build.emit_valid[emit])
          $display("cycle %0d: line %h of block %0d closed, %s", gz_tb_pkg::cycle,
                   line_key(u_uopc.u_build.emit_line[emit]) & 65'hFFFF_FFFF_FFFF_FFFF,
                   u_uopc.u_build.emit_line[emit].ftq_idx, u_uopc.u_build.drop_open ? "dropped" :
                   u_uopc.u_build.push[emit] ? "pushed" : "refused");
        if (u_uopc.u_build.emit_valid[emit] && !u_uopc.u_build.drop_open) begin
          if (u_uopc.u_build.push[emit])
            line_block[line_key(u_uopc.u_build.emit_line[emit])] = start_of[u_uopc.u_build.emit_line[emit].ftq_idx];
          else set_fate(start_of[u_uopc.u_build.emit_line[emit].ftq_idx], FateRefused);
        end
      end
      for (int lane = 0; lane < DecodeLanes; lane++) begin
        gz_uop_t uop;
        uop = u_uopc.u_build.in_uop_q[lane];
        if (trace && u_uopc.u_build.lane_live[lane] && !u_uopc.u_build.lane_ok[lane])
          $display("cycle %0d: not built %h missed %0d seen %0d itlb %0d hit %0d fill %0d fits %0d next_hit %0d",
                   gz_tb_pkg::cycle, uop.pc, u_uopc.u_build.lane_block[lane].missed, u_uopc.u_build.lane_block[lane].seen,
                   u_uopc.u_build.lane_block[lane].itlb_ok, u_uopc.u_build.lane_block[lane].hit,
                   u_uopc.u_build.lane_block[lane].fill_buffer, u_uopc.u_build.in_fits_q[lane],
                   u_uopc.u_build.lane_block[lane].next_hit);
        if (u_uopc.u_build.lane_live[lane] && !u_uopc.u_build.lane_ok[lane] && uop.pc[11:6] == 6'h3F &&
            {1'b0, uop.pos.offset} + 6'(uop.len >> 1) > 6'd32)
          set_fate(start_of[uop.pos.ftq_idx], FatePageCross);
      end

      // writes and invalidations of the store
      for (int bank = 0; bank < Banks; bank++)
        for (int set = 0; set < Sets; set++)
          for (int way = 0; way < Ways; way++) begin
            logic written;
            written = u_uopc.wr_go && u_uopc.wr_keep && bank == int'(u_uopc.wr_bank_q) && set == int'(u_uopc.wr_set_q) &&
                way == int'(u_uopc.wr_way_q);
            if (written) begin
              if (occupied[bank][set][way] && occupant[bank][set][way] != line_key(u_uopc.wr_line_q) &&
                  line_block.exists(occupant[bank][set][way]))
                set_fate(line_block[occupant[bank][set][way]], FateEvicted);
              if (trace) $display("cycle %0d: write %h line %0d count %0d end %0d in %0d/%0d/%0d", gz_tb_pkg::cycle,
                                  line_key(u_uopc.wr_line_q) & 65'hFFFF_FFFF_FFFF_FFFF, u_uopc.wr_line_q.tag.line_no,
                                  u_uopc.wr_line_q.tag.count, u_uopc.wr_line_q.tag.end_off, bank, set, way);
              occupant[bank][set][way] = line_key(u_uopc.wr_line_q);
              occupied[bank][set][way] = 1;
            end else if (occupied[bank][set][way] && !u_uopc.valid_q[bank][set][way]) begin
              if (line_block.exists(occupant[bank][set][way]))
                set_fate(line_block[occupant[bank][set][way]], FateInclusion);
              occupied[bank][set][way] = 0;
            end
          end
    end
  end

  // ===========================================================================
  // F0 and P0
  // ===========================================================================

  // What F0 did in each cycle, as the cause of a missing block at the merge
  // stage. An empty FTQ is charged to the last P0 event of the cycles before
  // it: an override (a micro-BTB miss when the overridden lookup missed the
  // micro-BTB), a redirect or a full FTQ. Without such an event P0 supplied
  // a block a cycle and the blocks ran out at their ends.
  localparam int unsigned FetchLag   = 3;
  localparam int unsigned P0Lookback = 4;
  localparam int unsigned P2Lag      = 2;

  slot_t           f0_slot     [longint unsigned];
  longint unsigned f0_taken_at [gz_ftq_idx_t];
  longint unsigned lag_seen    [int unsigned];
  bit              ubtb_hit_at [longint unsigned];
  detail_e         p0_event_at [longint unsigned];

  // the block in F2, for the miss count
  logic [FtqIdxW+63:0] open_lookup;
  bit                  open_valid;
  bit                  open_hit;
  bit                  open_complete;

  function automatic detail_e p0_reason();
    for (int back = 0; back <= P0Lookback; back++) begin
      longint unsigned at;
      if (gz_tb_pkg::cycle < back) break;
      at = gz_tb_pkg::cycle - back;
      if (p0_event_at.exists(at)) return p0_event_at[at];
    end
    return P0BlockEnd;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      longint unsigned now;
      now = gz_tb_pkg::cycle;

      // P0 events
      ubtb_hit_at[now] = u_nextpc.u_p0.u_ubtb.hit_o;
      if (u_nextpc.u_ftq_if.override_i)
        p0_event_at[now] = (now >= P2Lag && ubtb_hit_at.exists(now - P2Lag) && !ubtb_hit_at[now-P2Lag]) ?
            P0UbtbMiss : P0Override;
      else if (u_nextpc.u_ftq_if.restart_i) p0_event_at[now] = P0Redirect;
      else if (u_nextpc.u_ftq_if.full_o) p0_event_at[now] = P0FtqFull;

      // F0, and the lag of the merge stage's first take of each block, which
      // checks FetchLag
      if (u_nextpc.fetch_req_o.valid && u_nextpc.fetch_req_ready_i)
        f0_taken_at[u_nextpc.fetch_req_o.ftq_idx] = now;
      for (int lane = 0; lane < PktLanes; lane++)
        if (u_merge.in_live[lane] && f0_taken_at.exists(u_merge.in_uop[lane].pos.ftq_idx)) begin
          int unsigned taken_lag;
          taken_lag = int'(now - f0_taken_at[u_merge.in_uop[lane].pos.ftq_idx]);
          if (lag_seen.exists(taken_lag)) lag_seen[taken_lag]++;
          else lag_seen[taken_lag] = 1;
          f0_taken_at.delete(u_merge.in_uop[lane].pos.ftq_idx);
        end
      if (!u_nextpc.fetch_req_o.valid) f0_slot[now] = '{cause: CauseFtqEmpty, detail: p0_reason()};
      else if (!u_uopc.ready_o)
        f0_slot[now] = '{cause: CauseF0Stall, detail: (u_uopc.again || u_uopc.replay_q) ? F0CacheReplay : F0CacheBusy};
      else if (!u_ifetch.fetch_req_ready_o) f0_slot[now] = '{cause: CauseF0Stall, detail: F0FetchBusy};
      else f0_slot[now] = '{cause: CauseQueued, detail: QueuedLookup};

      if (now >= 64) begin
        if (f0_slot.exists(now - 64)) f0_slot.delete(now - 64);
        if (ubtb_hit_at.exists(now - 64)) ubtb_hit_at.delete(now - 64);
        if (p0_event_at.exists(now - 64)) p0_event_at.delete(now - 64);
      end

      // A block that completed F2 without a cache packet (uopc_hit_block)
      // is a miss, counted once when it leaves F2. A read repeated after a
      // write conflict counts only on its second pass through F2, and a tag
      // hit that sends no packet is a miss.
      begin
        logic [FtqIdxW+63:0] lookup;
        bit                  present;
        lookup  = {u_uopc.f2_q.req.ftq_idx, u_uopc.f2_q.req.start_pc};
        present = u_uopc.f2_valid_q && !u_uopc.again;
        if (open_valid && !(present && lookup == open_lookup)) begin
          if (open_complete && !open_hit) gz_tb_predict_pkg::uopc_misses++;
          open_valid = 0;
        end
        if (present) begin
          if (!open_valid) begin
            open_valid    = 1;
            open_lookup   = lookup;
            open_hit      = 0;
            open_complete = 0;
          end
          if (u_uopc.uopc_hit_block) open_hit = 1;
          if (u_uopc.f2_complete) open_complete = 1;
        end
      end
    end
  end

  // ===========================================================================
  // Merge-stage intake
  // ===========================================================================

  // The output register of the merge stage holds in cycle m + 1 what it took
  // in cycle m, so the cause of a short output is read from the intake one
  // cycle earlier. A redirect leaves its cause until the merge stage takes a
  // micro-op of the block it restarts at.
  slot_t       recovery;
  bit          recovering;
  bit          recover_all;
  gz_ftq_idx_t recover_idx;
  int unsigned corr_age;
  int unsigned rewind_age;
  bit          rewind_to_uopc;
  gz_ftq_idx_t rewind_idx;

  slot_t       merge_slot   [longint unsigned];
  longint unsigned merge_seen [logic [63:0]];

  // With no block or packet at the merge stage, the cause is what F0 did
  // FetchLag cycles earlier, when it would have taken the missing block.
  function automatic slot_t intake_slot();
    gz_ftq_idx_t head_idx;
    longint unsigned looked;
    head_idx = u_merge.order_peek[0].ftq_idx;
    looked = gz_tb_pkg::cycle > FetchLag ? gz_tb_pkg::cycle - FetchLag : 0;
    if (!u_merge.advance) return '{cause: CauseDownstream, detail: DetailNone};
    if (u_merge.halt_now) return '{cause: CauseMergeHold, detail: DetailNone};
    if (u_merge.order_count_q == '0 || (u_merge.head_uopc && !u_merge.take_pkt && !u_uopc.pkt_o.valid)) begin
      if (recovering) return recovery;
      if (f0_slot.exists(looked)) return f0_slot[looked];
      return '{cause: CauseQueued, detail: QueuedLookup};
    end
    if (u_merge.head_uopc && !u_merge.take_pkt)
      return recovering ? recovery : '{cause: CauseQueued, detail: QueuedPacket};
    if (u_merge.head_uopc) begin
      for (int lane = 0; lane < PktLanes; lane++)
        if (u_merge.in_live[lane] && u_merge.in_uop[lane].pred_taken)
          return '{cause: CauseShortPacket, detail: ShortTaken};
      return '{cause: CauseShortPacket, detail: ShortLineEnd};
    end
    return '{cause: CauseMiss, detail: reason_of[head_idx]};
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      recovering = 0;
      corr_age   = 100;
      rewind_age = 100;
    end else begin
      slot_t      out_slot;
      int unsigned out_count;

      // the output register of the next cycle
      out_count = 0;
      for (int lane = 0; lane < BundleLanes; lane++) if (u_merge.out_lane_d[lane]) out_count++;
      out_slot = (out_count >= 8) ? SlotFull : intake_slot();
      merge_slot[gz_tb_pkg::cycle+1] = out_slot;
      if (merge_slot.exists(gz_tb_pkg::cycle - 4096)) merge_slot.delete(gz_tb_pkg::cycle - 4096);
      if (u_merge.out_valid_q && u_merge.bundle_ready_i)
        for (int lane = 0; lane < BundleLanes; lane++)
          if (u_merge.out_lane_q[lane]) merge_seen[u_merge.out_uop_q[lane].pc] = gz_tb_pkg::cycle;

      // a take of the restart block ends the recovery
      if (recovering)
        for (int lane = 0; lane < PktLanes; lane++)
          if (u_merge.in_live[lane] && (recover_all || u_merge.in_uop[lane].pos.ftq_idx == recover_idx))
            recovering = 0;

      // redirects
      if (trace && (u_uopc.rewind_o.valid || u_uopc.kill_i.valid || u_uopc.flush_i))
        $display("cycle %0d: rewind %0d idx %0d to the cache %0d, kill %0d idx %0d all %0d, flush %0d",
                 gz_tb_pkg::cycle, u_uopc.rewind_o.valid, u_uopc.rewind_o.ftq_idx, u_uopc.rewind_o.uopc_mode,
                 u_uopc.kill_i.valid, u_uopc.kill_i.ftq_idx, u_uopc.kill_i.all, u_uopc.flush_i);
      if (u_uopc.corr_o.valid || u_align.dec_corr_o.valid) corr_age = 0;
      else if (corr_age < 100) corr_age++;
      if (u_uopc.rewind_o.valid) begin
        rewind_age     = 0;
        rewind_to_uopc = u_uopc.rewind_o.uopc_mode;
        rewind_idx     = u_uopc.rewind_o.ftq_idx;
      end else if (rewind_age < 100) rewind_age++;
      if (u_uopc.flush_i) begin
        recovering  = 1;
        recover_all = 1;
        recovery    = '{cause: CauseMispredict, detail: DetailNone};
      end else if (u_uopc.kill_i.valid) begin
        recovering  = 1;
        recover_all = u_uopc.kill_i.all;
        recover_idx = u_uopc.kill_i.ftq_idx;
        if (rewind_age <= 4 && rewind_idx == u_uopc.kill_i.ftq_idx)
          recovery = rewind_to_uopc ? '{cause: CauseSwitch, detail: DetailNone} :
              '{cause: CauseMiss, detail: reason_of[rewind_idx]};
        else if (corr_age <= 4) recovery = '{cause: CauseMispredict, detail: DetailNone};
        else recovery = '{cause: CauseOverride, detail: DetailNone};
      end
    end
  end

  // ===========================================================================
  // Back-end cycles
  // ===========================================================================

  // Each cycle at the back end takes the cause of the merge-stage output it
  // follows, found by the lag of its micro-ops behind that output.
  slot_t           account    [longint unsigned];
  longint unsigned lag;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      int unsigned taken;
      slot_t       slot;
      taken = 0;
      if (u_uq.uop_ready_i)
        for (int lane = 0; lane < BundleLanes; lane++) if (u_uq.uop_o.valid[lane]) taken++;
      for (int lane = 0; lane < BundleLanes; lane++)
        if (u_uq.uop_o.valid[lane] && merge_seen.exists(u_uq.uop_o.uop[lane].pc)) begin
          lag = gz_tb_pkg::cycle - merge_seen[u_uq.uop_o.uop[lane].pc];
          break;
        end
      if (taken >= 8) slot = SlotFull;
      else if (!u_uq.uop_ready_i) slot = '{cause: CauseBackEnd, detail: DetailNone};
      else if (!merge_slot.exists(gz_tb_pkg::cycle - lag)) slot = '{cause: CauseUnknown, detail: DetailNone};
      else begin
        slot = merge_slot[gz_tb_pkg::cycle-lag];
        if (slot.cause == CauseFull) slot.cause = CauseDownstream;
      end
      account[gz_tb_pkg::cycle] = slot;
    end
  end

  // ===========================================================================
  // Kernel windows
  // ===========================================================================

  longint unsigned first_of[int];
  longint unsigned last_of [int];

  always @(negedge clk_i) begin
    int index;
    index = gz_tb_predict_pkg::active;
    if (index >= 0 && gz_tb_predict_pkg::iteration >= gz_tb_predict_pkg::warm)
      first_of[index] = gz_tb_predict_pkg::window_first;
    if (index >= 0 && gz_tb_predict_pkg::iteration > gz_tb_predict_pkg::warm)
      last_of[index] = gz_tb_predict_pkg::closed_last;
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  // The back end prints its verdict before the final blocks run, so a
  // failed account adds a failing verdict line of its own.
  final begin
    int unsigned bad;
    bad = 0;
    foreach (gz_tb_predict_pkg::kernels[index]) begin
      gz_tb_predict_pkg::kernel_t kernel;
      longint unsigned            counts   [CauseCount];
      longint unsigned            details  [CauseCount][DetailCount];
      longint unsigned            cycles;
      longint unsigned            sum;
      string                      text;
      kernel = gz_tb_predict_pkg::kernels[index];
      if (!kernel.done) continue;
      if (!first_of.exists(index) || !last_of.exists(index)) begin
        $display("ERROR account: kernel %s has no window", kernel.name);
        bad++;
        continue;
      end
      foreach (counts[cause]) counts[cause] = 0;
      foreach (details[cause, detail]) details[cause][detail] = 0;
      cycles = last_of[index] - first_of[index] + 1;
      for (longint unsigned at = first_of[index]; at <= last_of[index]; at++) begin
        if (!account.exists(at)) counts[CauseUnknown]++;
        else begin
          counts[account[at].cause]++;
          details[account[at].cause][account[at].detail]++;
        end
      end
      sum = 0;
      foreach (counts[cause]) sum += counts[cause];
      text = $sformatf("ACCOUNT kernel %s: bound %0.2f, figure %0.2f, %0d cycles:", kernel.name,
                       kernel.bound, kernel.ipc, cycles);
      for (int cause = 0; cause < CauseCount; cause++) begin
        if (cause == CauseUnknown && counts[cause] == 0) continue;
        text = {text, $sformatf(" %s %0d", cause_name(cause_e'(cause)), counts[cause])};
        if (counts[cause] != 0 && details[cause][DetailNone] != counts[cause]) begin
          text = {text, " ("};
          for (int detail = 0; detail < DetailCount; detail++)
            if (details[cause][detail] != 0)
              text = {text, $sformatf("%s %0d, ", detail_name(detail_e'(detail)), details[cause][detail])};
          text = {text.substr(0, text.len() - 3), ")"};
        end
        text = {text, ","};
      end
      $display("%s", text.substr(0, text.len() - 2));
      if (sum != cycles || counts[CauseUnknown] != 0) begin
        $display("ERROR account: kernel %s has %0d cycles, the causes give %0d, %0d unexplained", kernel.name,
                 cycles, sum, counts[CauseUnknown]);
        bad++;
      end
    end
    begin
      string text;
      text = "";
      foreach (lag_seen[taken_lag])
        if (taken_lag <= 2 * FetchLag) text = {text, $sformatf(" %0d:%0d", taken_lag, lag_seen[taken_lag])};
      $display("ACCOUNT blocks by cycles from F0 to their first take at the merge stage, up to %0d:%s (FetchLag %0d)",
               2 * FetchLag, text, FetchLag);
    end
    if (bad != 0) $display("TEST FAILED (cycle account of %0d kernels)", bad);
  end

endmodule

bind gz_uopc tb_gz_account_probe u_account_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

`default_nettype wire
