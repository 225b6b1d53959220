// =============================================================================
// tb_gz_ftq_props.sv: random FTQ stimulus for the proof properties
// =============================================================================

module ftq_props_bench
  import gz_pkg::*;
#(
    parameter int unsigned Entries = 4
) (
    input  logic        clk_i,
    input  int unsigned cycles_i,
    input  int unsigned commit_percent_i,
    input  int unsigned restart_percent_i,
    input  int unsigned reset_percent_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned missed_o
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  function automatic gz_cfg_t ftq_cfg(input int unsigned entries);
    gz_cfg_t cfg;
    cfg            = GzCfg;
    cfg.FtqEntries = entries;
    return cfg;
  endfunction

  localparam gz_cfg_t Cfg = ftq_cfg(Entries);
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned TagW = $clog2(2 * Entries) + 1;
  localparam int unsigned Lanes = Cfg.ResolveLanes;
  localparam int unsigned Records = 3;

  typedef logic [FtqIdxW:0] wide_t;

  function automatic wide_t age(input gz_ftq_idx_t idx, input gz_ftq_idx_t head);
    return (idx >= head) ? wide_t'(idx) - wide_t'(head) :
                           wide_t'(idx) + wide_t'(Entries) - wide_t'(head);
  endfunction

  function automatic gz_ftq_idx_t advance(input gz_ftq_idx_t idx, input int unsigned steps);
    return gz_ftq_idx_t'((int'(idx) + steps) % Entries);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                              rst_n;
  logic                              restart;
  logic                              restart_first;
  gz_pos_t                           restart_pos;
  logic                              restart_survive;
  logic                              restart_taken;
  gz_cfi_e                           restart_cfi;
  gz_vaddr_t                         restart_next_pc;
  gz_ftq_idx_t                       restart_ahead;
  logic                              full;
  gz_ftq_idx_t                       tail;
  logic                              alloc;
  gz_half_off_t                      alloc_end;
  gz_fetch_req_t                     alloc_block;
  logic                              tail_lap;
  logic                              bypass;
  gz_ftq_idx_t                       fetch_idx;
  gz_fetch_req_t                     fetch_block;
  logic                              take;
  gz_ftq_idx_t                       read_idx;
  logic          [VaddrW-1:LineOffW] read_line;
  logic          [        Lanes-1:0] record_valid;
  gz_ftq_idx_t   [        Lanes-1:0] record_idx;
  logic          [        Lanes-1:0] record;
  gz_ftq_idx_t                       commit_idx;
  logic                              train_ready;
  logic                              train_valid;
  gz_ftq_idx_t                       train_idx;
  gz_fetch_req_t                     train_block;
  logic                              train_meta;
  logic                              train_cut;
  logic          [      Records-1:0] train_record_used;
  logic          [      Records-1:0] train_records;
  gz_ftq_idx_t                       head;
  logic          [       CountW-1:0] count;

  gz_ftq #(
      .Cfg     (Cfg),
      .block_t (gz_fetch_req_t),
      .meta_t  (logic),
      .record_t(logic),
      .pred_t  (logic),
      .Records (Records)
  ) u_ftq (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .restart_i          (restart),
      .restart_first_i    (restart_first),
      .restart_pos_i      (restart_pos),
      .restart_survive_i  (restart_survive),
      .restart_taken_i    (restart_taken),
      .restart_cfi_i      (restart_cfi),
      .restart_len_i      (CfiLen4),
      .restart_next_pc_i  (restart_next_pc),
      .restart_refetch_i  (1'b0),
      .restart_cut_i      (1'b0),
      .restart_keep_i     (1'b0),
      .restart_src_i      (2'b00),
      .restart_ahead_idx_i(restart_ahead),
      .restart_ahead_hot_i(Entries'(1) << restart_ahead),
      .restart_ahead_read_i(1'b0),
      .peek_idx_i         (read_idx),
      .peek_priv_o        (),
      .restart_line_o     (),
      .restart_meta_o     (),
      .restart_pred_o     (),
      .rewind_i           (1'b0),
      .rewind_idx_i       ('0),
      .full_o             (full),
      .tail_o             (tail),
      .tail_lap_o         (tail_lap),
      .alloc_i            (alloc),
      .alloc_block_i      (alloc_block),
      .alloc_meta_i       (1'b0),
      .pred_write_i       (1'b0),
      .pred_idx_i         ('0),
      .pred_i             (1'b0),
      .bypass_o           (bypass),
      .fetch_idx_o        (fetch_idx),
      .fetch_block_o      (fetch_block),
      .take_i             (take),
      .read_idx_i         (read_idx),
      .read_line_o        (read_line),
      .record_valid_i     (record_valid),
      .record_idx_i       (record_idx),
      .record_i           (record),
      .commit_idx_i       (commit_idx),
      .train_ready_i      (train_ready),
      .train_pending_o    (),
      .train_valid_o      (train_valid),
      .train_idx_o        (train_idx),
      .train_block_o      (train_block),
      .train_meta_o       (train_meta),
      .train_pred_o       (),
      .train_src_o        (),
      .train_cut_o        (train_cut),
      .train_record_used_o(train_record_used),
      .train_records_o    (train_records),
      .head_o             (head),
      .head_lap_o         (),
      .count_o            (count),
      .copy_valid_i       (1'b0),
      .copy_idx_i         ('0),
      .copy_lap_i         (1'b0)
  );

  // ===========================================================================
  // Reference model and properties
  // ===========================================================================

  logic                                 model_started;
  gz_ftq_idx_t                          model_head;
  logic         [Entries-1:0]           model_valid;
  logic         [Entries-1:0]           model_fetched;
  logic         [ CountW-1:0]           model_count;
  logic         [ CountW-1:0]           model_fetched_count;
  logic         [Entries-1:0]           view_valid;
  logic         [Entries-1:0]           view_fetched;
  logic         [ CountW-1:0]           view_count;
  logic         [ CountW-1:0]           view_fetched_count;
  gz_ftq_idx_t                          view_tail;
  gz_ftq_idx_t                          view_fetch;
  logic                                 model_free;
  logic         [   TagW-1:0]           alloc_tag;
  logic         [   TagW-1:0]           expect_tag;
  logic         [Entries-1:0][TagW-1:0] model_tag;
  gz_half_off_t [Entries-1:0]           model_end;
  logic         [Entries-1:0]           model_cut;

  gz_ftq_model #(
      .Entries(Entries),
      .TagW   (TagW)
  ) u_model (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .restart_i           (restart),
      .restart_first_i     (restart_first),
      .restart_pos_i       (restart_pos),
      .restart_survive_i   (restart_survive),
      .restart_refetch_i   (1'b0),
      .restart_keep_i      (1'b0),
      .rewind_i            (1'b0),
      .rewind_idx_i        ('0),
      .alloc_i             (alloc),
      .alloc_end_i         (alloc_end),
      .take_i              (take),
      .commit_idx_i        (commit_idx),
      .train_ready_i       (train_ready),
      .started_o           (model_started),
      .head_o              (model_head),
      .valid_o             (model_valid),
      .fetched_o           (model_fetched),
      .count_o             (model_count),
      .fetched_count_o     (model_fetched_count),
      .view_valid_o        (view_valid),
      .view_fetched_o      (view_fetched),
      .view_count_o        (view_count),
      .view_fetched_count_o(view_fetched_count),
      .view_tail_o         (view_tail),
      .view_fetch_o        (view_fetch),
      .free_o              (model_free),
      .alloc_tag_o         (alloc_tag),
      .expect_tag_o        (expect_tag),
      .tag_o               (model_tag),
      .end_o               (model_end),
      .cut_o               (model_cut)
  );

  gz_ftq_sva #(
      .Entries(Entries),
      .TagW   (TagW)
  ) u_sva (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .restart_i            (restart),
      .restart_first_i      (restart_first),
      .restart_pos_i        (restart_pos),
      .alloc_i              (alloc),
      .take_i               (take),
      .commit_idx_i         (commit_idx),
      .train_ready_i        (train_ready),
      .read_idx_i           (read_idx),
      .full_i               (full),
      .tail_i               (tail),
      .bypass_i             (bypass),
      .fetch_idx_i          (fetch_idx),
      .fetch_tag_i          (fetch_block.start_pc[LineOffW+:TagW]),
      .read_tag_i           (read_line[LineOffW+:TagW]),
      .train_valid_i        (train_valid),
      .train_idx_i          (train_idx),
      .train_tag_i          (train_block.start_pc[LineOffW+:TagW]),
      .train_end_i          (train_block.end_offset),
      .train_cut_i          (train_cut),
      .head_i               (head),
      .count_i              (count),
      .model_head_i         (model_head),
      .model_valid_i        (model_valid),
      .model_fetched_i      (model_fetched),
      .model_count_i        (model_count),
      .model_fetched_count_i(model_fetched_count),
      .view_valid_i         (view_valid),
      .view_count_i         (view_count),
      .view_fetched_count_i (view_fetched_count),
      .view_tail_i          (view_tail),
      .view_fetch_i         (view_fetch),
      .model_free_i         (model_free),
      .alloc_tag_i          (alloc_tag),
      .expect_tag_i         (expect_tag),
      .model_tag_i          (model_tag),
      .model_end_i          (model_end),
      .model_cut_i          (model_cut)
  );

  always_comb begin
    alloc_block                          = '0;
    alloc_block.valid                    = 1'b1;
    alloc_block.ftq_idx                  = tail;
    alloc_block.lap                      = tail_lap;
    alloc_block.start_pc[LineOffW+:TagW] = alloc_tag;
    alloc_block.end_offset               = alloc_end;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Inputs change on the falling edge. Restart and commit are chosen first,
  // because full_o and bypass_o depend on the restart in the same cycle.
  function automatic logic chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  int unsigned cycle;
  int unsigned hold_commit;
  int unsigned draining;
  wide_t       commit_age;
  wide_t       restart_age;
  wide_t       ahead_age;

  initial begin
    rst_n           = 1'b0;
    restart         = 1'b0;
    restart_first   = 1'b0;
    restart_pos     = '0;
    restart_ahead   = '0;
    restart_survive = 1'b0;
    restart_taken   = 1'b0;
    restart_cfi     = CfiNone;
    restart_next_pc = '0;
    alloc           = 1'b0;
    alloc_end       = '0;
    take            = 1'b0;
    read_idx        = '0;
    record_valid    = '0;
    record_idx      = '0;
    record          = '0;
    commit_idx      = '0;
    train_ready     = 1'b0;
    done_o          = 1'b0;
    hold_commit     = 0;
    draining        = 0;

    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles_i; cycle++) begin
      @(negedge clk_i);

      if (chance(reset_percent_i)) begin
        rst_n = 1'b0;
        @(negedge clk_i);
        rst_n         = 1'b1;
        commit_idx    = '0;
        draining      = 0;
        restart_ahead = '0;
      end

      // A drain starts from a full queue: fetch catches up, then commit moves
      // to the youngest entry and training is held ready.
      if (draining == 0 && full && chance(10)) draining = 4 * Entries;
      if (draining > 0) draining--;
      if (model_count <= 1) draining = 0;

      // commit, sometimes held to fill the queue
      if (draining > 0) begin
        if (model_fetched_count == model_count) commit_idx = advance(model_head, model_count - 1);
      end else if (hold_commit > 0) begin
        hold_commit--;
      end else if (chance(2)) begin
        hold_commit = $urandom_range(Entries, 3 * Entries);
      end else if (model_fetched_count != 0 && chance(commit_percent_i)) begin
        commit_age = age(commit_idx, model_head);
        commit_age = wide_t'($urandom_range(int'(commit_age), int'(model_fetched_count) - 1));
        commit_idx = advance(model_head, commit_age);
      end
      if (model_count == 0) commit_idx = model_head;
      if (draining > 0) train_ready = model_fetched_count == model_count;
      else train_ready = chance(80);

      // redirect at or after the commit entry, inside the fetched range
      restart       = 1'b0;
      restart_first = 1'b0;
      if (!model_started) begin
        restart             = chance(30);
        restart_first       = restart;
        restart_pos.ftq_idx = restart_ahead;
      end else if (draining == 0 && model_fetched_count != 0 && chance(restart_percent_i)) begin
        commit_age  = age(commit_idx, model_head);
        restart_age = age(restart_ahead, model_head);
        if (restart_age >= commit_age && restart_age < wide_t'(model_fetched_count)) begin
          restart             = 1'b1;
          restart_pos.ftq_idx = restart_ahead;
        end
      end
      restart_pos.offset = HalfOffW'($urandom);

      // The FTQ takes the restart index a cycle ahead, as gz_nextpc registers
      // its next restart, so the index of the next cycle is drawn now.
      if (model_fetched_count != 0) begin
        ahead_age = wide_t'($urandom_range(int'(age(commit_idx, model_head)),
                                           int'(model_fetched_count) - 1));
        if (chance(50)) ahead_age = wide_t'(model_fetched_count) - 1'b1;
        restart_ahead = advance(model_head, ahead_age);
      end
      restart_survive    = 1'($urandom);
      restart_taken      = 1'($urandom);
      restart_cfi        = gz_cfi_e'($urandom_range(0, 6));
      restart_next_pc    = {$urandom, $urandom};

      #1;
      alloc     = !full && (model_started || restart_first) && draining == 0 && chance(70);
      alloc_end = HalfOffW'($urandom);
      #1;
      take     = (!bypass || alloc) && (draining > 0 || chance(60));

      read_idx = gz_ftq_idx_t'($urandom_range(0, Entries - 1));
      for (int lane = 0; lane < Lanes; lane++) begin
        record_valid[lane] = 1'($urandom);
        record_idx[lane]   = gz_ftq_idx_t'($urandom_range(0, Entries - 1));
        record[lane]       = 1'($urandom);
      end
    end

    @(negedge clk_i);
    restart     = 1'b0;
    alloc       = 1'b0;
    take        = 1'b0;
    train_ready = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  int unsigned seen_full;
  int unsigned seen_wrapped_full;
  int unsigned seen_restart_full_youngest;
  int unsigned seen_restart_take;
  int unsigned seen_restart_free;
  int unsigned seen_train_cut;
  int unsigned seen_drain;
  int unsigned drain_run;

  initial begin
    seen_full                  = 0;
    seen_wrapped_full          = 0;
    seen_restart_full_youngest = 0;
    seen_restart_take          = 0;
    seen_restart_free          = 0;
    seen_train_cut             = 0;
    seen_drain                 = 0;
    drain_run                  = 0;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (full && !restart) seen_full++;
      if (full && !restart && head == gz_ftq_idx_t'(Entries - 1)) seen_wrapped_full++;
      if (restart && !restart_first && model_count == Entries && age(
              restart_pos.ftq_idx, head
          ) == wide_t'(Entries - 1))
        seen_restart_full_youngest++;
      if (restart && !restart_first && take) seen_restart_take++;
      if (restart && !restart_first && train_valid) seen_restart_free++;
      if (train_valid && train_cut) seen_train_cut++;
      if (u_sva.drain_hold) drain_run++;
      else drain_run = 0;
      if (drain_run == Entries - 1) seen_drain++;
    end
  end

  always_comb begin
    errors_o = u_sva.errors;
    missed_o = int'(seen_full == 0) + int'(seen_wrapped_full == 0) +
               int'(seen_restart_full_youngest == 0) + int'(seen_restart_take == 0) +
               int'(seen_restart_free == 0) + int'(seen_train_cut == 0) + int'(seen_drain == 0);
  end

  final begin
    $display("ftq %0d entries: full %0d, wrapped full %0d, restart at youngest of full %0d",
             Entries, seen_full, seen_wrapped_full, seen_restart_full_youngest);
    $display("ftq %0d entries: restart with take %0d, with free %0d, cut trained %0d, drains %0d",
             Entries, seen_restart_take, seen_restart_free, seen_train_cut, seen_drain);
  end

endmodule

module tb_gz_ftq_props;

  logic        clk;
  int unsigned cycles;
  int unsigned commit_percent;
  int unsigned restart_percent;
  int unsigned reset_percent;
  logic        small_done;
  logic        large_done;
  int unsigned small_errors;
  int unsigned large_errors;
  int unsigned small_missed;
  int unsigned large_missed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("commit=%d", commit_percent)) commit_percent = 40;
    if (!$value$plusargs("restart=%d", restart_percent)) restart_percent = 5;
    if (!$value$plusargs("reset=%d", reset_percent)) reset_percent = 0;
  end

  ftq_props_bench #(
      .Entries(4)
  ) u_small (
      .clk_i            (clk),
      .cycles_i         (cycles),
      .commit_percent_i (commit_percent),
      .restart_percent_i(restart_percent),
      .reset_percent_i  (reset_percent),
      .done_o           (small_done),
      .errors_o         (small_errors),
      .missed_o         (small_missed)
  );

  ftq_props_bench #(
      .Entries(gz_pkg::GzCfg.FtqEntries)
  ) u_large (
      .clk_i            (clk),
      .cycles_i         (cycles),
      .commit_percent_i (commit_percent),
      .restart_percent_i(restart_percent),
      .reset_percent_i  (reset_percent),
      .done_o           (large_done),
      .errors_o         (large_errors),
      .missed_o         (large_missed)
  );

  initial begin
    wait (small_done && large_done);
    @(posedge clk);
    if (small_errors + large_errors != 0) begin
      $display("TEST FAILED: %0d property failures", small_errors + large_errors);
    end else if (small_missed + large_missed != 0) begin
      $display("TEST FAILED: %0d reach points never hit", small_missed + large_missed);
    end else begin
      $display("TEST PASSED: %0d cycles at 4 and %0d FTQ entries", cycles,
               gz_pkg::GzCfg.FtqEntries);
    end
    $finish;
  end

endmodule
