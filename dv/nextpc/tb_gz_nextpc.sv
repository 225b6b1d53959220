// =============================================================================
// tb_gz_nextpc.sv: next-PC unit testbench with an FTQ model
// =============================================================================

module tb_gz_nextpc;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Entries = GzCfg.FtqEntries;
  localparam int unsigned Lanes = GzCfg.ResolveLanes;
  localparam int unsigned DeliverDelay = 6;
  localparam int unsigned AlignWindow = 4;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Records = 3;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                      clk;
  logic                      rst_n;
  gz_trap_t                  trap;
  gz_resolve_t   [Lanes-1:0] resolve;
  gz_mistaint_t              mistaint;
  gz_commit_t                commit;
  gz_dec_corr_t              dec_corr;
  gz_fetch_req_t             fetch_req;
  logic                      fetch_ready;
  logic                      flush;
  gz_kill_t                  kill;
  logic                      trap_hold;
  gz_ftq_idx_t               ftq_head;

  // oldest decoded copy held by fetch, as the fetch unit reports it
  logic                      copy_valid = 1'b0;
  gz_ftq_idx_t               copy_idx = '0;
  logic                      copy_lap = 1'b0;
  gz_inval_t                 inval;
  gz_restart_t               restart;

  // predictors with no branches, and the return stack
  gz_rewind_t                         rewind;
  gz_dec_corr_t                       uopc_corr;
  gz_policy_t                         policy;
  gz_flush_req_t                      flush_req;
  gz_pred_req_t                       pred_req;
  logic                               pred_flush;
  gz_btb_rsp_t                        btb_rsp;
  gz_tage_rsp_t                       tage_rsp;
  logic                               tage_ready;
  gz_hist_update_t                    hist_update;
  gz_btb_train_t                      btb_train;
  logic                               btb_train_ready;
  gz_ind_train_t                      ind_train;
  logic                               ind_train_ready;
  gz_tage_train_t                     tage_train;
  logic                               tage_train_ready;
  logic                               ras_clear;
  logic                               ras_repair;
  gz_priv_e                           ras_repair_priv;
  logic           [    RasPtrW-1:0]   ras_repair_top;
  logic           [  RasCountW-1:0]   ras_repair_count;
  gz_vaddr_t                          ras_repair_value;
  logic [RasEpochW-1:0]         ras_repair_epoch;
  gz_ras_op_e                         ras_repair_op;
  gz_vaddr_t                          ras_repair_link;
  gz_priv_e                           ras_priv;
  logic                               ras_op_valid;
  gz_ras_op_e                         ras_op;
  gz_vaddr_t                          ras_link;
  logic           [    RasPtrW-1:0]   ras_top;
  logic           [  RasCountW-1:0]   ras_count;
  gz_vaddr_t                          ras_value;
  logic [RasEpochW-1:0]         ras_epoch;

  assign rewind    = '0;
  assign uopc_corr = '0;
  assign policy    = '0;
  assign flush_req = '0;

  gz_nextpc u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .trap_i            (trap),
      .resolve_i         (resolve),
      .mistaint_i        (mistaint),
      .commit_i          (commit),
      .dec_corr_i        (dec_corr),
      .uopc_corr_i       (uopc_corr),
      .rewind_i          (rewind),
      .lpad_stall_i      (1'b0),
      .policy_i          (policy),
      .flush_req_i       (flush_req),
      .fetch_req_o       (fetch_req),
      .fetch_req_ready_i (fetch_ready),
      .copy_valid_i      (copy_valid),
      .copy_idx_i        (copy_idx),
      .copy_lap_i        (copy_lap),
      .pred_req_o        (pred_req),
      .pred_flush_o      (pred_flush),
      .btb_rsp_i         (btb_rsp),
      .tage_rsp_i        (tage_rsp),
      .tage_ready_i      (tage_ready),
      .hist_update_o     (hist_update),
      .btb_train_o       (btb_train),
      .btb_train_ready_i (btb_train_ready),
      .ind_train_o       (ind_train),
      .ind_train_ready_i (ind_train_ready),
      .tage_train_o      (tage_train),
      .tage_train_ready_i(tage_train_ready),
      .ras_clear_o       (ras_clear),
      .ras_repair_o      (ras_repair),
      .ras_repair_priv_o (ras_repair_priv),
      .ras_repair_top_o  (ras_repair_top),
      .ras_repair_count_o(ras_repair_count),
      .ras_repair_value_o(ras_repair_value),
      .ras_repair_epoch_o(ras_repair_epoch),
      .ras_repair_op_o   (ras_repair_op),
      .ras_repair_link_o (ras_repair_link),
      .ras_priv_o        (ras_priv),
      .ras_op_valid_o    (ras_op_valid),
      .ras_op_o          (ras_op),
      .ras_link_o        (ras_link),
      .ras_top_i         (ras_top),
      .ras_count_i       (ras_count),
      .ras_value_i       (ras_value),
      .ras_epoch_i(ras_epoch),
      .flush_o           (flush),
      .kill_o            (kill),
      .cut_o             (),
      .trap_hold_o       (trap_hold),
      .ftq_head_o        (ftq_head),
      .inval_o           (inval),
      .restart_o         (restart)
  );

  tb_gz_pred_stub u_pred (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (pred_flush),
      .req_i            (pred_req),
      .btb_rsp_o        (btb_rsp),
      .tage_rsp_o       (tage_rsp),
      .tage_ready_o     (tage_ready),
      .hist_update_i    (hist_update),
      .btb_train_i      (btb_train),
      .btb_train_ready_o(btb_train_ready),
      .ind_train_i      (ind_train),
      .ind_train_ready_o(ind_train_ready),
      .tage_train_i     (tage_train),
      .tage_train_ready_o(tage_train_ready)
  );

  gz_ras u_ras (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (ras_clear),
      .repair_i      (ras_repair),
      .repair_priv_i (ras_repair_priv),
      .repair_top_i  (ras_repair_top),
      .repair_count_i(ras_repair_count),
      .repair_value_i(ras_repair_value),
      .repair_epoch_i(ras_repair_epoch),
      .repair_op_i   (ras_repair_op),
      .repair_link_i (ras_repair_link),
      .priv_i        (ras_priv),
      .op_valid_i    (ras_op_valid),
      .op_i          (ras_op),
      .link_i        (ras_link),
      .top_o         (ras_top),
      .count_o       (ras_count),
      .value_o(ras_value),
      .epoch_o(ras_epoch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Model state
  // ===========================================================================

  // one resolution outcome kept with its block
  typedef struct {
    gz_half_off_t offset;
    gz_cfi_e      kind;
    logic         taken;
    logic         mispredict;
    gz_vaddr_t    target;
  } outcome_t;

  // one fetched block that is still allocated, as training must read it
  typedef struct {
    gz_ftq_idx_t  idx;
    gz_vaddr_t    start_pc;
    gz_priv_e     priv;
    int           first_off;
    int           last_off;
    int unsigned  fetched_at;
    gz_half_off_t end_offset;
    logic         taken;
    gz_cfi_e      cfi;
    gz_vaddr_t    next_pc;
    logic         lap;
    logic         redirect;
    logic         cut;
    outcome_t     outcomes[Records];
    bit           outcome_used[Records];
    int unsigned  outcome_count;
  } block_t;

  // the next fetch request the model expects
  typedef struct {
    gz_ftq_idx_t idx;
    gz_vaddr_t   start_pc;
    gz_priv_e    priv;
    logic        lap;
    logic        redirect;
  } expect_t;

  block_t      blocks                    [$];
  expect_t     next_block;
  logic        running;
  logic        flush_expected;
  // the trap port's register: a trap competes on the edge after it arrives,
  // unless an older resolution or mistaint arrived with it
  gz_trap_t    trap_m;
  gz_dec_corr_t corr_pending;
  gz_inval_t   inval_expected;
  gz_restart_t restart_expected;
  gz_ftq_idx_t commit_prev;
  logic        record_pending[Lanes];
  gz_ftq_idx_t record_idx    [Lanes];
  outcome_t    record_value  [Lanes];
  int unsigned cycle;
  int unsigned errors;

  // event counts, so a test can show it reached its case
  int unsigned flushes;
  int unsigned kills;
  int unsigned corr_overtaken;
  int unsigned corr_dropped;
  int unsigned corr_older_second;
  int unsigned transfers;
  int unsigned full_stalls;
  int unsigned mistaint_wins;
  int unsigned traps_dropped;
  int unsigned redirect_blocks;
  int unsigned last_redirect_fetch_cycle;
  gz_ftq_idx_t last_redirect_idx;
  int unsigned train_reads;
  int unsigned train_cut_reads;
  int unsigned train_outcomes;
  int unsigned train_full_records;
  int unsigned records_freed;
  int unsigned restart_checks;
  int unsigned prev_from_entry;
  int unsigned prev_from_path;

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
  endfunction

  function automatic gz_ftq_idx_t idx_next(input gz_ftq_idx_t idx);
    return (32'(idx) == Entries - 1) ? '0 : idx + 1'b1;
  endfunction

  function automatic gz_vaddr_t line_next(input gz_vaddr_t pc);
    return {pc[VaddrW-1:LineOffW] + 1'b1, LineOffW'(0)};
  endfunction

  function automatic int find_block(input gz_ftq_idx_t idx);
    foreach (blocks[i]) if (blocks[i].idx == idx) return i;
    return -1;
  endfunction

  // position order is list order, then offset
  function automatic int age_key(input gz_pos_t pos);
    int at;
    at = find_block(pos.ftq_idx);
    if (at < 0) return -1;
    return at * 32 + int'(pos.offset);
  endfunction

  function automatic bit older_than(input gz_pos_t pos, input gz_pos_t limit);
    int key;
    key = age_key(pos);
    return key >= 0 && key < age_key(limit);
  endfunction

  // keep the block at a position and drop every younger one
  function automatic void truncate(input gz_pos_t pos, input logic survive, input logic taken,
                                   input gz_cfi_e cfi, input gz_vaddr_t target);
    int at;
    at = find_block(pos.ftq_idx);
    if (at < 0) begin
      fail($sformatf("redirect at entry %0d which the model does not hold", pos.ftq_idx));
      return;
    end
    while (blocks.size() > at + 1) void'(blocks.pop_back());
    blocks[at].last_off   = survive ? int'(pos.offset) : int'(pos.offset) - 1;
    blocks[at].end_offset = pos.offset;
    blocks[at].taken      = taken;
    blocks[at].cfi        = cfi;
    blocks[at].next_pc    = target;
    blocks[at].cut        = !survive;
  endfunction

  // the lap flips where allocation wraps to index 0
  function automatic logic lap_after(input gz_ftq_idx_t idx, input logic lap);
    return (idx_next(idx) == '0) ? !lap : lap;
  endfunction

  function automatic block_t new_block(input expect_t request);
    block_t block;
    block.idx           = request.idx;
    block.start_pc      = request.start_pc;
    block.priv          = request.priv;
    block.first_off     = int'(request.start_pc[LineOffW-1:1]);
    block.last_off      = LineHalfs - 1;
    block.fetched_at    = cycle;
    block.end_offset    = HalfOffW'(LineHalfs - 1);
    block.taken         = 1'b0;
    block.cfi           = CfiNone;
    block.next_pc       = line_next(request.start_pc);
    block.lap           = request.lap;
    block.redirect      = request.redirect;
    block.cut           = 1'b0;
    block.outcome_count = 0;
    foreach (block.outcomes[slot]) block.outcomes[slot] = '{offset: '0, kind: CfiNone, taken: 1'b0,
                                                            mispredict: 1'b0, target: '0};
    foreach (block.outcome_used[slot]) block.outcome_used[slot] = 1'b0;
    return block;
  endfunction

  // ===========================================================================
  // Training read
  // ===========================================================================

  // The training outputs are not ports of gz_nextpc, so they are read inside.
  function automatic void check_train(input block_t block);
    gz_fetch_req_t      got;
    logic [Records-1:0] used;
    foreach (block.outcome_used[slot]) used[slot] = block.outcome_used[slot];
    got  = u_dut.u_ftq_if.train_block;
    if (u_dut.u_ftq_if.train_valid !== 1'b1) begin
      fail($sformatf("entry %0d freed without a training read", block.idx));
      return;
    end
    train_reads++;
    if (block.cut) train_cut_reads++;
    if (block.outcome_count == Records) train_full_records++;
    if (u_dut.u_ftq_if.train_idx !== block.idx || got.valid !== 1'b1 || got.ftq_idx !== block.idx ||
        got.start_pc !== block.start_pc || got.end_offset !== block.end_offset ||
        got.taken !== block.taken || got.cfi !== block.cfi || got.next_pc !== block.next_pc ||
        got.priv !== block.priv || got.lap !== block.lap ||
        got.redirect !== block.redirect) begin
      fail($sformatf(
           {
             "training read idx %0d pc %h end %0d taken %b cfi %0d next %h priv %0d lap %b ",
             "redirect %b, model idx %0d pc %h end %0d taken %b cfi %0d next %h priv %0d ",
             "lap %b redirect %b"
           },
           u_dut.u_ftq_if.train_idx,
           got.start_pc,
           got.end_offset,
           got.taken,
           got.cfi,
           got.next_pc,
           got.priv,
           got.lap,
           got.redirect,
           block.idx,
           block.start_pc,
           block.end_offset,
           block.taken,
           block.cfi,
           block.next_pc,
           block.priv,
           block.lap,
           block.redirect
           ));
    end
    if (u_dut.u_ftq_if.train_cut !== block.cut) begin
      fail($sformatf("training read of entry %0d cut %b, model %b", block.idx, u_dut.u_ftq_if.train_cut,
                     block.cut));
    end
    if (u_dut.u_ftq_if.train_record_used !== used) begin
      fail($sformatf("training read of entry %0d records used %b, model %b", block.idx,
                     u_dut.u_ftq_if.train_record_used, used));
      return;
    end
    for (int slot = 0; slot < Records; slot++) begin
      outcome_t want;
      if (!block.outcome_used[slot]) continue;
      want = block.outcomes[slot];
      train_outcomes++;
      if (u_dut.u_ftq_if.train_records[slot].offset !== want.offset ||
          u_dut.u_ftq_if.train_records[slot].kind !== want.kind ||
          u_dut.u_ftq_if.train_records[slot].taken !== want.taken ||
          u_dut.u_ftq_if.train_records[slot].mispredict !== want.mispredict ||
          u_dut.u_ftq_if.train_records[slot].target !== want.target) begin
        fail($sformatf(
             {
               "training read of entry %0d record %0d: offset %0d kind %0d taken %b ",
               "mispredict %b target %h, model offset %0d kind %0d taken %b mispredict %b ",
               "target %h"
             },
             block.idx,
             slot,
             u_dut.u_ftq_if.train_records[slot].offset,
             u_dut.u_ftq_if.train_records[slot].kind,
             u_dut.u_ftq_if.train_records[slot].taken,
             u_dut.u_ftq_if.train_records[slot].mispredict,
             u_dut.u_ftq_if.train_records[slot].target,
             want.offset,
             want.kind,
             want.taken,
             want.mispredict,
             want.target
             ));
      end
    end
  endfunction

  // The FTQ head waits while the reported copy lags it by this many entries,
  // a whole lap less the margin kept for the stages below fetch.
  localparam int LapHold = 16;

  bit          lap_hold;
  bit          copy_seen;
  longint      pops;
  longint      copy_pops;
  int unsigned lap_holds;

  function automatic void model_reset();
    blocks.delete();
    running        = 1'b0;
    flush_expected = 1'b0;
    trap_m         = '0;
    corr_pending   = '0;
    inval_expected   = '0;
    restart_expected = '0;
    commit_prev    = '0;
    next_block     = '{idx: '0, start_pc: '0, priv: PrivM, lap: 1'b0, redirect: 1'b1};
    foreach (record_pending[lane]) record_pending[lane] = 1'b0;
    copy_seen      = 1'b0;
    pops           = 0;
    copy_pops      = 0;
  endfunction

  initial begin
    errors                    = 0;
    cycle                     = 0;
    flushes                   = 0;
    kills                     = 0;
    corr_overtaken            = 0;
    corr_dropped              = 0;
    corr_older_second         = 0;
    transfers                 = 0;
    full_stalls               = 0;
    mistaint_wins             = 0;
    lap_holds                 = 0;
    traps_dropped             = 0;
    redirect_blocks           = 0;
    last_redirect_fetch_cycle = 0;
    train_reads               = 0;
    train_cut_reads           = 0;
    train_outcomes            = 0;
    train_full_records        = 0;
    records_freed             = 0;
    restart_checks            = 0;
    prev_from_entry           = 0;
    prev_from_path            = 0;
    model_reset();
  end

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  // Steps follow the order in which the design sees them within a cycle: the
  // redirect accepted on the previous edge, the decode correction registered
  // on the previous edge, the fetch transfer, the commit free and then this
  // cycle's back-end inputs and decode correction.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      cycle++;

      // flush from the last edge
      if (flush !== flush_expected) begin
        fail($sformatf("flush %b, model expects %b", flush, flush_expected));
      end
      if (flush_expected) begin
        flushes++;
        if (inval.fence_i !== inval_expected.fence_i ||
            inval.sfence_vma !== inval_expected.sfence_vma ||
            (inval_expected.sfence_vma &&
             (inval.addr_valid !== inval_expected.addr_valid ||
              inval.asid_valid !== inval_expected.asid_valid ||
              (inval_expected.addr_valid && inval.addr !== inval_expected.addr) ||
              (inval_expected.asid_valid && inval.asid !== inval_expected.asid)))) begin
          fail("inval does not match the trap");
        end
      end else if (inval.fence_i || inval.sfence_vma) begin
        fail("inval outside a flush cycle");
      end

      // restart broadcast of the flush
      if (flush_expected) begin
        restart_checks++;
        if (restart !== restart_expected) begin
          fail($sformatf(
               {
                 "restart pos %0d/%0d survive %b trap %b xret %b mistaint %b priv %0d prev %0d ",
                 "target %h, model pos %0d/%0d survive %b trap %b xret %b mistaint %b priv %0d ",
                 "prev %0d target %h"
               },
               restart.pos.ftq_idx,
               restart.pos.offset,
               restart.survive,
               restart.trap,
               restart.xret,
               restart.mistaint,
               restart.priv,
               restart.prev_priv,
               restart.target,
               restart_expected.pos.ftq_idx,
               restart_expected.pos.offset,
               restart_expected.survive,
               restart_expected.trap,
               restart_expected.xret,
               restart_expected.mistaint,
               restart_expected.priv,
               restart_expected.prev_priv,
               restart_expected.target
               ));
        end
      end else if (restart.valid !== 1'b0) begin
        fail("restart outside a flush cycle");
      end

      // decode correction registered on the last edge, dropped in a flush cycle
      if (corr_pending.valid && !flush_expected) begin
        int at;
        at = find_block(corr_pending.pos.ftq_idx);
        if (!kill.valid || !kill.all || kill.ftq_idx !== corr_pending.pos.ftq_idx) begin
          fail("decode correction without its kill");
        end
        if (at >= 0) begin
          kills++;
          next_block = '{
              idx: idx_next(corr_pending.pos.ftq_idx),
              start_pc: corr_pending.next_pc,
              priv: blocks[at].priv,
              lap: lap_after(blocks[at].idx, blocks[at].lap),
              redirect: 1'b1
          };
          truncate(corr_pending.pos, 1'b1, corr_pending.cfi != CfiNone, corr_pending.cfi,
                   corr_pending.next_pc);
        end else begin
          fail("decode correction at an entry the model does not hold");
        end
      end else if (kill.valid) begin
        fail("kill without a decode correction to act on");
      end
      if (corr_pending.valid && flush_expected) corr_overtaken++;

      // This cycle's correction is registered unless a redirect acts now, or
      // an earlier correction at an older position, since it then lies on
      // the killed path.
      if (running && dec_corr.valid && !flush_expected &&
          (!corr_pending.valid || older_than(dec_corr.pos, corr_pending.pos))) begin
        if (corr_pending.valid) corr_older_second++;
        corr_pending = dec_corr;
      end else begin
        if (running && dec_corr.valid) corr_dropped++;
        corr_pending = '0;
      end

      // Outcomes accepted on the last edge. A mispredict first frees the
      // records of its block at higher offsets, as they stood before the
      // edge, then each lane takes the first free record in lane order.
      begin
        bit freed[Lanes][Records];
        for (int lane = 0; lane < Lanes; lane++) begin
          int at;
          foreach (freed[lane][slot]) freed[lane][slot] = 1'b0;
          at = record_pending[lane] ? find_block(record_idx[lane]) : -1;
          if (at >= 0 && record_value[lane].mispredict) begin
            for (int slot = 0; slot < Records; slot++) begin
              freed[lane][slot] = blocks[at].outcome_used[slot] &&
                  blocks[at].outcomes[slot].offset > record_value[lane].offset;
            end
          end
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          int at;
          at = record_pending[lane] ? find_block(record_idx[lane]) : -1;
          for (int slot = 0; slot < Records && at >= 0; slot++) begin
            if (freed[lane][slot]) begin
              blocks[at].outcome_used[slot] = 1'b0;
              blocks[at].outcome_count--;
              records_freed++;
            end
          end
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (record_pending[lane]) begin
            int at;
            at = find_block(record_idx[lane]);
            for (int slot = 0; slot < Records && at >= 0; slot++) begin
              if (!blocks[at].outcome_used[slot]) begin
                blocks[at].outcomes[slot]     = record_value[lane];
                blocks[at].outcome_used[slot] = 1'b1;
                blocks[at].outcome_count++;
                break;
              end
            end
          end
          record_pending[lane] = 1'b0;
        end
      end

      // P0 stalls exactly when every entry is allocated
      if (running) begin
        if (!fetch_req.valid && blocks.size() != Entries) begin
          fail($sformatf("no fetch request with %0d entries in use", blocks.size()));
        end
        if (fetch_req.valid && blocks.size() == Entries) fail("fetch request with a full FTQ");
        if (!fetch_req.valid) full_stalls++;
      end else if (fetch_req.valid) begin
        fail("fetch request before the first trap");
      end

      if (blocks.size() != 0 && ftq_head !== blocks[0].idx) begin
        fail($sformatf("ftq_head %0d, model head %0d", ftq_head, blocks[0].idx));
      end

      // fetch request against the expected block
      if (fetch_req.valid) begin
        if (fetch_req.ftq_idx !== next_block.idx ||
            fetch_req.start_pc !== next_block.start_pc ||
            fetch_req.end_offset !== HalfOffW'(LineHalfs - 1) ||
            fetch_req.taken !== 1'b0 || fetch_req.cfi !== CfiNone || fetch_req.crosses !== 1'b0 ||
            fetch_req.next_pc !== line_next(
                next_block.start_pc
            ) || fetch_req.priv !== next_block.priv || fetch_req.lap !== next_block.lap ||
            fetch_req.redirect !== next_block.redirect) begin
          fail($sformatf(
               {
                 "fetch idx %0d pc %h priv %0d lap %b redirect %b, model idx %0d ",
                 "pc %h priv %0d lap %b redirect %b"
               },
               fetch_req.ftq_idx,
               fetch_req.start_pc,
               fetch_req.priv,
               fetch_req.lap,
               fetch_req.redirect,
               next_block.idx,
               next_block.start_pc,
               next_block.priv,
               next_block.lap,
               next_block.redirect
               ));
        end
        if (fetch_ready) begin
          transfers++;
          if (next_block.redirect) begin
            redirect_blocks++;
            last_redirect_fetch_cycle = cycle;
            last_redirect_idx         = next_block.idx;
          end
          blocks.push_back(new_block(next_block));
          next_block.lap         = lap_after(next_block.idx, next_block.lap);
          next_block.idx         = idx_next(next_block.idx);
          next_block.start_pc    = line_next(next_block.start_pc);
          next_block.redirect    = 1'b0;
        end
      end

      // Commit from the last edge frees the head, which training reads,
      // unless the copy reported on the last edge lags by LapHold entries.
      lap_hold = copy_seen && pops - copy_pops >= LapHold;
      if (lap_hold && blocks.size() != 0 && blocks[0].idx != commit_prev) lap_holds++;
      if (blocks.size() != 0 && blocks[0].idx != commit_prev && !lap_hold) begin
        check_train(blocks[0]);
        void'(blocks.pop_front());
        pops++;
      end else if (u_dut.u_ftq_if.train_valid !== 1'b0) begin
        fail("training read while no entry is freed");
      end
      commit_prev = commit.ftq_idx;
      copy_seen   = copy_valid;

      // back-end redirects accepted on this edge
      begin
        int        best;
        int        best_key;
        gz_pos_t   src_pos    [2+Lanes];
        logic      src_valid  [2+Lanes];
        gz_vaddr_t src_target [2+Lanes];
        logic      src_survive[2+Lanes];
        logic      beaten;
        int        trap_key;

        if (trap_hold !== trap_m.valid) begin
          fail($sformatf("trap hold %b, model %b", trap_hold, trap_m.valid));
        end

        // an older resolution or mistaint drops the trap that arrives with it
        beaten   = 1'b0;
        trap_key = age_key(trap.pos);
        if (running && trap.valid && trap_key >= 0) begin
          if (mistaint.valid && age_key(mistaint.pos) >= 0 && age_key(mistaint.pos) < trap_key)
            beaten = 1'b1;
          for (int lane = 0; lane < Lanes; lane++) begin
            if (resolve[lane].valid && resolve[lane].mispredict &&
                age_key(resolve[lane].pos) >= 0 && age_key(resolve[lane].pos) < trap_key)
              beaten = 1'b1;
          end
        end

        src_valid[0]   = trap_m.valid;
        src_pos[0]     = trap_m.pos;
        src_target[0]  = trap_m.target;
        src_survive[0] = trap_m.survive;
        src_valid[1]   = running && mistaint.valid;
        src_pos[1]     = mistaint.pos;
        src_survive[1] = 1'b0;
        src_target[1]  = '0;
        if (src_valid[1]) begin
          int at;
          at = find_block(mistaint.pos.ftq_idx);
          if (at >= 0) begin
            src_target[1] = {blocks[at].start_pc[VaddrW-1:LineOffW], mistaint.pos.offset, 1'b0};
          end
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          src_valid[2+lane]   = running && resolve[lane].valid && resolve[lane].mispredict;
          src_pos[2+lane]     = resolve[lane].pos;
          src_target[2+lane]  = resolve[lane].target;
          src_survive[2+lane] = 1'b1;
        end

        best     = -1;
        best_key = 0;
        if (!running) begin
          if (trap_m.valid) best = 0;
        end else begin
          for (int src = 0; src < 2 + Lanes; src++) begin
            int key;
            if (!src_valid[src]) continue;
            key = age_key(src_pos[src]);
            if (key < 0) fail($sformatf("source %0d names an entry not held", src));
            if (best < 0 || key < best_key) begin
              best     = src;
              best_key = key;
            end
          end
        end

        // a lane records unless an older source won, the earlier source at one position
        for (int lane = 0; lane < Lanes; lane++) begin
          int key;
          key = age_key(resolve[lane].pos);
          record_pending[lane] = running && resolve[lane].valid && key >= 0;
          if (best >= 0 && best != 2 + lane &&
              (best_key < key || (best_key == key && best < 2 + lane))) begin
            record_pending[lane] = 1'b0;
          end
          record_idx[lane]   = resolve[lane].pos.ftq_idx;
          record_value[lane] = '{
              offset: resolve[lane].pos.offset,
              kind: resolve[lane].kind,
              taken: resolve[lane].taken,
              mispredict: resolve[lane].mispredict,
              target: resolve[lane].target
          };
        end

        flush_expected = best >= 0;
        inval_expected = '0;
        if (best == 0) begin
          inval_expected.fence_i    = trap_m.kind == TrapFenceI;
          inval_expected.sfence_vma = trap_m.kind == TrapSfenceVma;
          inval_expected.addr_valid = trap_m.sfence_addr_valid;
          inval_expected.addr       = trap_m.sfence_addr;
          inval_expected.asid_valid = trap_m.sfence_asid_valid;
          inval_expected.asid       = trap_m.sfence_asid;
        end

        // A redirect reports the privilege of the micro-op at its position as
        // the previous one. A surviving interrupt is taken after that
        // micro-op, at the privilege of the path fetched after it.
        restart_expected = '0;
        if (best >= 0) begin
          int at;
          restart_expected.valid    = 1'b1;
          restart_expected.pos      = src_pos[best];
          restart_expected.survive  = src_survive[best];
          restart_expected.trap     = best == 0 && trap_m.kind inside {TrapException, TrapInterrupt};
          restart_expected.xret     = best == 0 && trap_m.kind == TrapXret;
          restart_expected.mistaint = best == 1;
          restart_expected.target   = src_target[best];
          restart_expected.priv     = trap_m.priv;
          restart_expected.prev_priv = next_block.priv;
          at = find_block(src_pos[best].ftq_idx);
          if (running && at >= 0) begin
            if (best != 0) restart_expected.priv = blocks[at].priv;
            if (!(best == 0 && trap_m.kind == TrapInterrupt && trap_m.survive))
              restart_expected.prev_priv = blocks[at].priv;
            // cases in which the entry and the fetch privilege differ
            if (restart_expected.trap && blocks[at].priv != next_block.priv) begin
              if (restart_expected.survive) prev_from_path++;
              else prev_from_entry++;
            end
          end
        end

        if (best >= 0 && !running) begin
          blocks.delete();
          running = 1'b1;
          next_block = '{
              idx: '0,
              start_pc: trap_m.target,
              priv: trap_m.priv,
              lap: 1'b0,
              redirect: 1'b1
          };
        end else if (best >= 0) begin
          int at;
          at = find_block(src_pos[best].ftq_idx);
          if (best == 1) mistaint_wins++;
          next_block = '{
              idx: idx_next(src_pos[best].ftq_idx),
              start_pc: src_target[best],
              priv: (best == 0) ? trap_m.priv : blocks[at].priv,
              lap: (at >= 0) ? lap_after(blocks[at].idx, blocks[at].lap) : 1'b0,
              redirect: 1'b1
          };
          case (best)
            0: truncate(src_pos[0], src_survive[0], 1'b0, CfiNone, src_target[0]);
            1: truncate(src_pos[1], 1'b0, 1'b0, CfiNone, src_target[1]);
            default:
            truncate(src_pos[best], 1'b1, resolve[best-2].taken, resolve[best-2].kind,
                     src_target[best]);
          endcase
        end

        if (trap.valid && beaten) traps_dropped++;
        trap_m       = trap;
        trap_m.valid = trap.valid && !beaten;
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  int unsigned ready_percent;
  int unsigned commit_percent;
  gz_ftq_idx_t commit_idx;

  function automatic gz_vaddr_t random_pc();
    return {16'h0, 16'($urandom) & 16'h7fff, 32'($urandom)} & ~64'h1;
  endfunction

  function automatic gz_priv_e random_priv();
    case ($urandom_range(
        0, 2
    ))
      0:       return PrivU;
      1:       return PrivS;
      default: return PrivM;
    endcase
  endfunction

  function automatic void clear_inputs();
    trap           = '0;
    resolve        = '0;
    mistaint       = '0;
    dec_corr       = '0;
    commit.ftq_idx = commit_idx;
    fetch_ready    = $urandom_range(0, 99) < ready_percent;
  endfunction

  // list index of the commit block, or -1
  function automatic int commit_at();
    return find_block(commit_idx);
  endfunction

  // a block the back end has received, at or after the commit block
  function automatic int pick_delivered();
    int low;
    int candidates[$];
    low = commit_at();
    if (low < 0) low = 0;
    for (int i = low; i < blocks.size(); i++) begin
      if (blocks[i].fetched_at + DeliverDelay <= cycle && blocks[i].last_off >= blocks[i].first_off)
        candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // a block still in the aligner
  function automatic int pick_recent();
    int candidates[$];
    foreach (blocks[i]) begin
      if (blocks[i].fetched_at + AlignWindow >= cycle && blocks[i].fetched_at + 1 < cycle &&
          blocks[i].last_off >= blocks[i].first_off)
        candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // While a trap waits in its register, the back end reports nothing younger
  // than it and no second trap at its position.
  function automatic bit report_ok(input gz_pos_t pos, input bit is_trap);
    if (!trap_m.valid) return 1'b1;
    if (is_trap) return age_key(pos) < age_key(trap_m.pos);
    return age_key(pos) <= age_key(trap_m.pos);
  endfunction

  function automatic gz_pos_t pos_in(input int at);
    gz_pos_t pos;
    pos.ftq_idx = blocks[at].idx;
    pos.offset  = HalfOffW'($urandom_range(blocks[at].first_off, blocks[at].last_off));
    return pos;
  endfunction

  function automatic void drive_first_trap();
    trap.valid  = 1'b1;
    trap.kind   = TrapException;
    trap.target = random_pc();
    trap.priv   = random_priv();
    trap.pos    = gz_pos_t'($urandom);
  endfunction

  function automatic void drive_trap(input int at);
    trap.valid             = 1'b1;
    trap.kind              = gz_trap_e'($urandom_range(0, 5));
    trap.pos               = pos_in(at);
    trap.survive           = !(trap.kind inside {TrapException, TrapInterrupt});
    trap.target            = random_pc();
    trap.priv              = random_priv();
    trap.sfence_addr_valid = 1'($urandom);
    trap.sfence_addr       = random_pc();
    trap.sfence_asid_valid = 1'($urandom);
    trap.sfence_asid       = 16'($urandom);
  endfunction

  function automatic void drive_resolve(input int lane, input int at, input logic mispredict);
    resolve[lane].valid      = 1'b1;
    resolve[lane].pos        = pos_in(at);
    resolve[lane].kind       = ($urandom_range(0, 3) == 0) ? CfiInd : CfiCond;
    resolve[lane].taken      = 1'($urandom);
    resolve[lane].target     = random_pc();
    resolve[lane].mispredict = mispredict;
  endfunction

  function automatic void drive_dec_corr(input int at);
    dec_corr.valid   = 1'b1;
    dec_corr.pos     = pos_in(at);
    dec_corr.next_pc = random_pc();
    dec_corr.cfi     = ($urandom_range(0, 3) == 0) ? CfiNone : CfiJump;
    dec_corr.ras_op  = RasNone;
    dec_corr.link    = '0;
  endfunction

  // The back end moves its commit block forward over received blocks, and
  // not past the block of a trap that waits in its register.
  function automatic void advance_commit(input int steps);
    int at;
    int limit;
    at = commit_at();
    if (at < 0) return;
    limit = blocks.size() - 1;
    if (trap_m.valid && find_block(trap_m.pos.ftq_idx) >= 0) limit = find_block(trap_m.pos.ftq_idx);
    for (int i = 0; i < steps; i++) begin
      if (at + 1 <= limit && blocks[at+1].fetched_at + DeliverDelay <= cycle) at++;
    end
    commit_idx     = blocks[at].idx;
    commit.ftq_idx = commit_idx;
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic start_run();
    next_cycle();
    drive_first_trap();
    next_cycle();
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n      = 1'b0;
    commit_idx = '0;
    clear_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_blocks(input int unsigned count);
    int unsigned limit;
    limit = 0;
    while (blocks.size() < count || blocks[$].fetched_at + DeliverDelay > cycle) begin
      next_cycle();
      limit++;
      if (limit > 1000) begin
        fail($sformatf("FTQ did not reach %0d blocks", count));
        return;
      end
    end
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_traffic(input int unsigned cycles, input int unsigned redirect_percent);
    repeat (cycles) begin
      next_cycle();
      if (!running && !flush_expected && !trap_m.valid) begin
        drive_first_trap();
        continue;
      end
      if ($urandom_range(0, 99) < commit_percent) advance_commit($urandom_range(1, 3));

      for (int lane = 0; lane < Lanes; lane++) begin
        if ($urandom_range(0, 99) < 30) begin
          int at;
          at = pick_delivered();
          if (at >= 0) drive_resolve(lane, at, $urandom_range(0, 99) < redirect_percent);
          if (resolve[lane].valid && !report_ok(resolve[lane].pos, 1'b0)) resolve[lane] = '0;
        end
      end
      if ($urandom_range(0, 99) < redirect_percent / 3) begin
        int at;
        at = pick_delivered();
        if (at >= 0) begin
          mistaint.valid = 1'b1;
          mistaint.pos   = pos_in(at);
          if (!report_ok(mistaint.pos, 1'b0)) mistaint = '0;
        end
      end
      if ($urandom_range(0, 99) < redirect_percent / 4) begin
        int at;
        at = pick_delivered();
        if (at >= 0) drive_trap(at);
        if (trap.valid && !report_ok(trap.pos, 1'b1)) trap = '0;
      end
      if ($urandom_range(0, 99) < redirect_percent) begin
        int at;
        at = pick_recent();
        if (at >= 0) drive_dec_corr(at);
      end

      // a correction left in the aligner as a flush arrives must be ignored
      if (flush_expected && $urandom_range(0, 99) < 30) begin
        dec_corr.valid   = 1'b1;
        dec_corr.pos     = gz_pos_t'($urandom);
        dec_corr.next_pc = random_pc();
      end
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic test_dr2_full_ftq_redirect();
    int unsigned flush_cycle;
    int unsigned free_cycle;
    gz_ftq_idx_t old_head;

    ready_percent = 100;
    start_run();
    wait_blocks(Entries);
    if (blocks.size() != Entries) fail("FTQ not full before the redirect");
    old_head = blocks[0].idx;

    // mispredict in the youngest entry
    drive_resolve(0, blocks.size() - 1, 1'b1);
    next_cycle();
    flush_cycle = cycle;
    repeat (12) next_cycle();
    if (last_redirect_fetch_cycle > flush_cycle) fail("redirect block fetched into a full FTQ");

    // commit frees the head, and only then the new block may go
    free_cycle = cycle;
    advance_commit(1);
    repeat (6) next_cycle();
    if (last_redirect_fetch_cycle <= free_cycle) fail("redirect block not fetched after the free");
    if (last_redirect_idx != old_head) fail("redirect block did not take the freed head entry");
    ready_percent = 70;
    random_traffic(2000, 5);
  endtask

  task automatic test_two_lane_mispredict();
    ready_percent = 100;
    start_run();
    repeat (40) begin
      int older;
      int younger;
      wait_blocks(6);
      advance_commit($urandom_range(0, 2));
      older   = pick_delivered();
      younger = pick_delivered();
      if (older < 0 || younger < 0) continue;
      if (older > younger) begin
        int swap;
        swap    = older;
        older   = younger;
        younger = swap;
      end
      begin
        int lane_old;
        lane_old = $urandom_range(0, 1);
        drive_resolve(lane_old, older, 1'b1);
        drive_resolve(1 - lane_old, younger, 1'b1);
        // same entry: order the offsets
        if (older == younger && resolve[lane_old].pos.offset > resolve[1-lane_old].pos.offset) begin
          gz_half_off_t swap;
          swap                           = resolve[lane_old].pos.offset;
          resolve[lane_old].pos.offset   = resolve[1-lane_old].pos.offset;
          resolve[1-lane_old].pos.offset = swap;
        end
      end
      next_cycle();
      repeat ($urandom_range(0, 8)) next_cycle();
    end
  endtask

  task automatic test_mistaint_vs_mispredict();
    int unsigned wins_before;
    ready_percent = 100;
    start_run();
    wins_before = mistaint_wins;
    repeat (40) begin
      int load_at;
      int branch_at;
      wait_blocks(6);
      advance_commit($urandom_range(0, 2));
      load_at   = pick_delivered();
      branch_at = pick_delivered();
      if (load_at < 0 || branch_at < 0) continue;
      if (load_at > branch_at) begin
        int swap;
        swap      = load_at;
        load_at   = branch_at;
        branch_at = swap;
      end
      mistaint.valid = 1'b1;
      mistaint.pos   = pos_in(load_at);
      drive_resolve($urandom_range(0, 1), branch_at, 1'b1);
      // the branch at the load's position or younger
      if (load_at == branch_at) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (resolve[lane].valid && resolve[lane].pos.offset < mistaint.pos.offset)
            resolve[lane].pos.offset = mistaint.pos.offset;
        end
      end
      next_cycle();
      repeat ($urandom_range(0, 8)) next_cycle();
    end
    if (mistaint_wins - wins_before < 40) fail("mistaint did not win every case");
  endtask

  task automatic test_redirect_commit_same_cycle();
    ready_percent = 100;
    start_run();
    repeat (10) begin
      // full FTQ: the free and the redirect meet in one cycle
      wait_blocks(Entries);
      drive_resolve(0, blocks.size() - 1, 1'b1);
      advance_commit($urandom_range(1, 3));
      next_cycle();
      repeat (4) next_cycle();
      // free entries: both change the queue in one cycle
      wait_blocks(8);
      advance_commit($urandom_range(1, 3));
      if (pick_delivered() >= 0) drive_resolve(1, pick_delivered(), 1'b1);
      next_cycle();
      repeat (4) next_cycle();
      advance_commit(30);
      repeat (10) next_cycle();
      advance_commit(30);
      repeat (20) next_cycle();
    end
  endtask

  // A copy of the head block is reported while commit runs ahead, so the head
  // passes it and then waits 16 entries on, until the copy goes.
  task automatic test_lap_hold();
    ready_percent  = 100;
    commit_percent = 60;
    start_run();
    repeat (4) begin
      random_traffic(200, 0);
      wait_blocks(4);
      copy_idx   = blocks[0].idx;
      copy_lap   = blocks[0].lap;
      copy_pops  = pops;
      copy_valid = 1'b1;
      repeat (150) begin
        next_cycle();
        advance_commit($urandom_range(1, 3));
      end
      copy_valid = 1'b0;
      if (pops - copy_pops != LapHold) begin
        fail($sformatf("head moved %0d entries past the copy, expected %0d", pops - copy_pops,
                       LapHold));
      end
    end
    random_traffic(500, 5);
    if (lap_holds == 0) fail("the head never waited for a copy");
    $display("tb_gz_nextpc lap_hold: %0d cycles of a free held for a copy", lap_holds);
  endtask

  task automatic test_trap_first_cycle();
    ready_percent = 100;
    // the trap is presented in the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b1;
    clear_inputs();
    drive_first_trap();
    next_cycle();
    if (cycle != 1) fail("trap not in the first cycle after reset");
    // the trap acts from its register, a cycle later
    repeat (2) next_cycle();
    if (redirect_blocks != 1) fail("first block not fetched in the flush cycle");
    ready_percent = 80;
    random_traffic(1000, 5);
  endtask

  task automatic test_reset_mid_traffic();
    ready_percent = 80;
    start_run();
    repeat (6) begin
      random_traffic($urandom_range(50, 400), 5);
      apply_reset($urandom_range(1, 4));
      // nothing is fetched before the first trap, which comes later or at once
      clear_inputs();
      if ($urandom_range(0, 1) == 0) begin
        repeat ($urandom_range(1, 10)) next_cycle();
      end
    end
    random_traffic(500, 5);
  endtask

  // ===========================================================================
  // Privilege of a redirect after a younger trap
  // ===========================================================================

  // a delivered block of one privilege, at or after the commit block
  function automatic int pick_delivered_at(input gz_priv_e level);
    int low;
    int candidates[$];
    low = commit_at();
    if (low < 0) low = 0;
    for (int i = low; i < blocks.size(); i++) begin
      if (blocks[i].fetched_at + DeliverDelay <= cycle &&
          blocks[i].last_off >= blocks[i].first_off && blocks[i].priv == level)
        candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic void drive_trap_at(input gz_pos_t pos, input gz_trap_e kind,
                                        input logic survive, input gz_priv_e level);
    trap.valid   = 1'b1;
    trap.kind    = kind;
    trap.pos     = pos;
    trap.survive = survive;
    trap.target  = random_pc();
    trap.priv    = level;
  endfunction

  // a trap or return at a delivered block that moves fetch to a privilege
  task automatic move_to(input gz_priv_e level);
    int at;
    if (next_block.priv == level) return;
    wait_blocks(4);
    at = pick_delivered();
    if (at < 0) begin
      fail("no delivered block to move the privilege at");
      return;
    end
    if (level == PrivM) drive_trap_at(pos_in(at), TrapException, 1'b0, level);
    else drive_trap_at(pos_in(at), TrapXret, 1'b1, level);
    repeat (4) next_cycle();
    if (next_block.priv != level) fail($sformatf("fetch privilege not moved to %0d", level));
  endtask

  // two positions H before X, in the same block when same_block is set
  function automatic bit pick_pair(input bit same_block, input gz_priv_e level, output gz_pos_t h_pos,
                                   output gz_pos_t x_pos);
    int h_at;
    int x_at;
    h_at = pick_delivered_at(level);
    x_at = same_block ? h_at : pick_delivered_at(level);
    if (h_at < 0 || x_at < 0) return 1'b0;
    if (h_at > x_at) begin
      int swap;
      swap = h_at;
      h_at = x_at;
      x_at = swap;
    end
    h_pos = pos_in(h_at);
    x_pos = pos_in(x_at);
    if (h_at == x_at) begin
      if (blocks[h_at].first_off == blocks[h_at].last_off) return 1'b0;
      h_pos.offset = HalfOffW'($urandom_range(blocks[h_at].first_off, blocks[h_at].last_off - 1));
      x_pos.offset = HalfOffW'($urandom_range(int'(h_pos.offset) + 1, blocks[h_at].last_off));
    end
    return 1'b1;
  endfunction

  // In U mode, a trap into M at X in cycle t and in cycle t+1 to t+7 a
  // redirect at an older H: an interrupt or exception into M, a mistaint or
  // a mispredict. The second redirect leaves the privilege of H.
  task automatic test_older_after_trap();
    int unsigned rounds;
    int unsigned trap_rounds;
    int unsigned entry_before;
    ready_percent = 100;
    start_run();
    rounds       = 0;
    trap_rounds  = 0;
    entry_before = prev_from_entry;
    for (int round = 0; round < 112; round++) begin
      gz_pos_t h_pos;
      gz_pos_t x_pos;
      int      kind;
      int      delay;
      kind  = round % 4;
      delay = 1 + (round / 4) % 7;
      move_to(PrivU);
      wait_blocks(8);
      advance_commit($urandom_range(1, 3));
      if (!pick_pair($urandom_range(0, 3) == 0, PrivU, h_pos, x_pos)) begin
        next_cycle();
        advance_commit(3);
        continue;
      end

      drive_trap_at(x_pos, TrapException, 1'b0, PrivM);
      repeat (delay) next_cycle();
      case (kind)
        0: drive_trap_at(h_pos, TrapInterrupt, 1'b0, PrivM);
        1: drive_trap_at(h_pos, TrapException, 1'b0, PrivM);
        2: begin
          mistaint.valid = 1'b1;
          mistaint.pos   = h_pos;
        end
        default: begin
          int lane;
          lane                     = $urandom_range(0, Lanes - 1);
          resolve[lane].valid      = 1'b1;
          resolve[lane].pos        = h_pos;
          resolve[lane].kind       = CfiCond;
          resolve[lane].taken      = 1'($urandom);
          resolve[lane].target     = random_pc();
          resolve[lane].mispredict = 1'b1;
        end
      endcase
      repeat (6) next_cycle();
      rounds++;
      if (kind < 2) trap_rounds++;
      if (next_block.priv != ((kind < 2) ? PrivM : PrivU)) fail("fetch privilege after the older redirect");
    end
    if (rounds < 80) fail($sformatf("only %0d rounds placed", rounds));
    if (prev_from_entry - entry_before != trap_rounds) begin
      fail($sformatf("%0d of %0d older traps left a privilege other than the fetch privilege",
                     prev_from_entry - entry_before, trap_rounds));
    end
    $display("tb_gz_nextpc older_after_trap: %0d rounds, %0d with an older trap", rounds,
             trap_rounds);
    ready_percent = 80;
    random_traffic(1000, 5);
  endtask

  // An interrupt that survives at the youngest committed micro-op H, after a
  // return at H from M to U, or after a trap into M at a younger X of the same
  // block. It leaves the privilege of the path after H.
  task automatic test_interrupt_after_return();
    int unsigned rounds;
    int unsigned path_before;
    ready_percent = 100;
    start_run();
    rounds      = 0;
    path_before = prev_from_path;
    for (int round = 0; round < 60; round++) begin
      gz_pos_t h_pos;
      gz_pos_t x_pos;
      move_to((round % 2 == 0) ? PrivM : PrivU);
      wait_blocks(8);
      advance_commit($urandom_range(1, 3));
      if (!pick_pair(1'b1, next_block.priv, h_pos, x_pos)) begin
        next_cycle();
        advance_commit(3);
        continue;
      end
      commit_idx     = h_pos.ftq_idx;
      commit.ftq_idx = commit_idx;
      if (round % 2 == 0) drive_trap_at(h_pos, TrapXret, 1'b1, PrivU);
      else drive_trap_at(x_pos, TrapException, 1'b0, PrivM);
      repeat ($urandom_range(1, 7)) next_cycle();
      drive_trap_at(h_pos, TrapInterrupt, 1'b1, PrivM);
      repeat (6) next_cycle();
      rounds++;
    end
    if (rounds < 40) fail($sformatf("only %0d rounds placed", rounds));
    if (prev_from_path - path_before != rounds) begin
      fail($sformatf("%0d of %0d surviving interrupts followed a change of privilege",
                     prev_from_path - path_before, rounds));
    end
    $display("tb_gz_nextpc interrupt_after_return: %0d rounds", rounds);
    ready_percent = 80;
    random_traffic(1000, 5);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       name;
    int unsigned soak_cycles;

    ready_percent = 100;
    commit_idx    = '0;
    rst_n         = 1'b0;
    clear_inputs();
    if (!$value$plusargs("test=%s", name)) name = "soak";
    if (!$value$plusargs("cycles=%d", soak_cycles)) soak_cycles = 20000;
    if (!$value$plusargs("commit=%d", commit_percent)) commit_percent = 40;
    repeat (3) @(negedge clk);

    if (name == "trap_first_cycle") begin
      test_trap_first_cycle();
    end else begin
      rst_n = 1'b1;
      case (name)
        "dr2_full_ftq_redirect":      test_dr2_full_ftq_redirect();
        "two_lane_mispredict":        test_two_lane_mispredict();
        "mistaint_vs_mispredict":     test_mistaint_vs_mispredict();
        "redirect_commit_same_cycle": test_redirect_commit_same_cycle();
        "reset_mid_traffic":          test_reset_mid_traffic();
        "lap_hold":                   test_lap_hold();
        "older_after_trap":           test_older_after_trap();
        "interrupt_after_return":     test_interrupt_after_return();
        "soak": begin
          ready_percent = 75;
          start_run();
          random_traffic(soak_cycles, 8);
        end
        default:                      fail($sformatf("unknown test %s", name));
      endcase
    end
    repeat (4) next_cycle();

    $display("FIGURE nextpc %s: %0d transfers, %0d flushes, %0d kills, %0d full-stall cycles",
             name, transfers, flushes, kills, full_stalls);
    $display("FIGURE nextpc %s: %0d traps dropped behind an older redirect of their cycle", name,
             traps_dropped);
    $display("FIGURE nextpc %s: %0d training reads, %0d cut, %0d outcomes, %0d with every record",
             name, train_reads, train_cut_reads, train_outcomes, train_full_records);
    $display("FIGURE nextpc %s: %0d records freed by an older mispredict", name, records_freed);
    $display("tb_gz_nextpc %s: %0d corrections overtaken by a redirect, %0d dropped on arrival, %0d older ones taken while one acted",
             name, corr_overtaken, corr_dropped, corr_older_second);
    if (transfers == 0 || flushes == 0) fail("no traffic");
    if (train_reads == 0) fail("no training read checked");
    if (restart_checks != flushes) fail("a flush without its restart check");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

endmodule
