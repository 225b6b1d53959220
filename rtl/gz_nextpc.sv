// =============================================================================
// gz_nextpc.sv: next-PC select, FTQ and redirects
// =============================================================================

module gz_nextpc #(
    parameter  gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    parameter  type             fetch_req_t = gz_pkg::gz_fetch_req_t,
    parameter  type             trap_t      = gz_pkg::gz_trap_t,
    parameter  type             resolve_t   = gz_pkg::gz_resolve_t,
    parameter  type             mistaint_t  = gz_pkg::gz_mistaint_t,
    parameter  type             commit_t    = gz_pkg::gz_commit_t,
    parameter  type             dec_corr_t  = gz_pkg::gz_dec_corr_t,
    parameter  type             kill_t      = gz_pkg::gz_kill_t,
    parameter  type             inval_t     = gz_pkg::gz_inval_t,
    parameter  type             restart_t   = gz_pkg::gz_restart_t,
    localparam int unsigned     Lanes       = Cfg.ResolveLanes
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // back end
    input trap_t                 trap_i,
    input resolve_t  [Lanes-1:0] resolve_i,
    input mistaint_t             mistaint_i,
    input commit_t               commit_i,

    // The RAS action and link of a correction go to the return stack, which
    // this build does not have.
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_corr_t dec_corr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // fetch
    output fetch_req_t fetch_req_o,
    input  logic       fetch_req_ready_i,

    // global
    output logic                flush_o,
    output kill_t               kill_o,
    output gz_pkg::gz_ftq_idx_t ftq_head_o,
    output inval_t              inval_o,
    output gz_pkg::gz_priv_e    priv_o,
    output restart_t            restart_o
);

  import gz_pkg::*;

  // ===========================================================================
  // FTQ entry fields
  // ===========================================================================

  localparam int unsigned Records = 3;

  typedef struct packed {
    logic         valid;
    gz_half_off_t offset;
    logic         taken;
  } cond_slot_t;

  // per slot: provider table, alternate table, provider counter, weak bit
  typedef struct packed {logic [TageMetaW/CondSlots-1:0] tage;} tage_slot_t;

  typedef struct packed {
    gz_priv_e             priv;
    logic [RasPtrW-1:0]   top;
    logic [RasCountW-1:0] count;
    gz_vaddr_t            top_entry;
  } ras_ckpt_t;

  typedef struct packed {
    cond_slot_t [CondSlots-1:0] cond;
    tage_slot_t [CondSlots-1:0] tage;
    logic [BtbMetaW-1:0]        btb;
    logic [IndMetaW-1:0]        ind;
    logic [Cfg.TageMaxHist-1:0] ghist;
    logic [PathHistW-1:0]       phist;
    ras_ckpt_t                  ras;
    logic                       ind_start;
    logic                       ras_underflow;
  } meta_t;

  // one resolution outcome inside a block
  typedef struct packed {
    gz_half_off_t offset;
    gz_cfi_e      kind;
    logic         taken;
    logic         mispredict;
    gz_vaddr_t    target;
  } record_t;

  // ===========================================================================
  // Commit register
  // ===========================================================================

  gz_ftq_idx_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_q <= '0;
    else commit_q <= commit_i.ftq_idx;
  end

  // ===========================================================================
  // Back-end redirects
  // ===========================================================================

  logic                            run_q;
  gz_priv_e                        priv_q;
  gz_ftq_idx_t                     head;
  logic        [VaddrW-1:LineOffW] mistaint_line;

  logic                            redirect_valid;
  logic                            redirect_first;
  logic                            redirect_trap;
  gz_trap_e                        redirect_trap_kind;
  logic                            redirect_mistaint;
  gz_pos_t                         redirect_pos;
  logic                            redirect_survive;
  gz_vaddr_t                       redirect_target;
  gz_priv_e                        redirect_priv;
  logic                            redirect_taken;
  gz_cfi_e                         redirect_cfi;
  inval_t                          redirect_inval;
  logic        [        Lanes-1:0] record_valid;
  resolve_t    [        Lanes-1:0] record_resolve;

  gz_redirect_arb #(
      .Cfg       (Cfg),
      .trap_t    (trap_t),
      .resolve_t (resolve_t),
      .mistaint_t(mistaint_t),
      .inval_t   (inval_t)
  ) u_redirect_arb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (run_q),
      .head_i             (head),
      .trap_i             (trap_i),
      .resolve_i          (resolve_i),
      .mistaint_i         (mistaint_i),
      .mistaint_line_i    (mistaint_line),
      .redirect_valid_o   (redirect_valid),
      .redirect_first_o   (redirect_first),
      .redirect_trap_o    (redirect_trap),
      .redirect_trap_kind_o(redirect_trap_kind),
      .redirect_mistaint_o(redirect_mistaint),
      .redirect_pos_o     (redirect_pos),
      .redirect_survive_o (redirect_survive),
      .redirect_target_o  (redirect_target),
      .redirect_priv_o    (redirect_priv),
      .redirect_taken_o   (redirect_taken),
      .redirect_cfi_o     (redirect_cfi),
      .inval_o            (redirect_inval),
      .record_valid_o     (record_valid),
      .record_o           (record_resolve)
  );

  // ===========================================================================
  // Decode correction register
  // ===========================================================================

  // A correction is registered and acted on in the next cycle, with its kill,
  // which keeps the aligner's correction out of the fetch request path. One
  // that arrives with a redirect, or while an earlier correction is acted on,
  // belongs to the killed path and is dropped.
  logic      corr_accept;
  logic      corr_valid_q;
  gz_pos_t   corr_pos_q;
  gz_cfi_e   corr_cfi_q;
  gz_vaddr_t corr_next_pc_q;

  assign corr_accept = run_q && dec_corr_i.valid && !redirect_valid && !corr_valid_q;

  // The position is reset as well, because kill_o shows it in every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_q <= 1'b0;
      corr_pos_q   <= '0;
    end else begin
      corr_valid_q <= corr_accept;
      if (corr_accept) corr_pos_q <= dec_corr_i.pos;
    end
  end

  // payload, qualified by corr_valid_q
  always_ff @(posedge clk_i) begin
    if (corr_accept) begin
      corr_cfi_q     <= dec_corr_i.cfi;
      corr_next_pc_q <= dec_corr_i.next_pc;
    end
  end

  // ===========================================================================
  // Restart select
  // ===========================================================================

  // A back-end redirect wins over a decode correction in the same cycle.
  logic      correct;
  logic      restart;
  gz_pos_t   restart_pos;
  logic      restart_survive;
  logic      restart_taken;
  gz_cfi_e   restart_cfi;
  gz_vaddr_t restart_target;

  always_comb begin
    correct = corr_valid_q && !redirect_valid;
    restart = redirect_valid || correct;
    if (redirect_valid) begin
      restart_pos     = redirect_pos;
      restart_survive = redirect_survive;
      restart_taken   = redirect_taken;
      restart_cfi     = redirect_cfi;
      restart_target  = redirect_target;
    end else begin
      restart_pos     = corr_pos_q;
      restart_survive = 1'b1;
      restart_taken   = corr_cfi_q != CfiNone;
      restart_cfi     = corr_cfi_q;
      restart_target  = corr_next_pc_q;
    end
  end

  // ===========================================================================
  // P0 next-PC select
  // ===========================================================================

  // After a restart that found the FTQ full, the new block waits here with its
  // flags until commit frees an entry.
  gz_vaddr_t   pc_q;
  logic        redirect_pending_q;
  logic        force_taint_pending_q;

  gz_vaddr_t   p0_pc;
  gz_priv_e    p0_priv;
  logic        p0_redirect;
  logic        p0_force_taint;
  logic        p0_run;
  gz_vaddr_t   p0_line_next;
  fetch_req_t  p0_block;
  meta_t       p0_meta;

  gz_priv_e    restart_priv;
  logic        full;
  gz_ftq_idx_t tail;
  logic        alloc;

  always_comb begin
    p0_pc = restart ? restart_target : pc_q;
    // a trap sets the privilege, any other restart returns to its entry's
    if (redirect_valid && redirect_trap) p0_priv = redirect_priv;
    else if (restart) p0_priv = restart_priv;
    else p0_priv = priv_q;
    p0_redirect          = restart || redirect_pending_q;
    p0_force_taint       = redirect_valid ? redirect_mistaint : !correct && force_taint_pending_q;
    p0_run               = run_q || redirect_valid;
    p0_line_next         = {p0_pc[VaddrW-1:LineOffW] + 1'b1, LineOffW'(0)};

    // every block runs to its line end until the predictors are in
    p0_block             = '0;
    p0_block.valid       = 1'b1;
    p0_block.ftq_idx     = tail;
    p0_block.start_pc    = p0_pc;
    p0_block.end_offset  = HalfOffW'(LineHalfs - 1);
    p0_block.taken       = 1'b0;
    p0_block.cfi         = CfiNone;
    p0_block.crosses     = 1'b0;
    p0_block.next_pc     = p0_line_next;
    p0_block.priv        = p0_priv;
    p0_block.force_taint = p0_force_taint;
    p0_block.redirect    = p0_redirect;

    p0_meta              = '0;
    p0_meta.ras.priv     = p0_priv;

    alloc                = p0_run && !full;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q                 <= 1'b0;
      priv_q                <= PrivM;
      redirect_pending_q    <= 1'b0;
      force_taint_pending_q <= 1'b0;
    end else begin
      if (redirect_valid) run_q <= 1'b1;
      priv_q                <= p0_priv;
      redirect_pending_q    <= p0_redirect && !alloc;
      force_taint_pending_q <= p0_force_taint && !alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    pc_q <= alloc ? p0_line_next : p0_pc;
  end

  // ===========================================================================
  // FTQ
  // ===========================================================================

  localparam int unsigned CountW = $clog2(Cfg.FtqEntries + 1);

  logic                      bypass;
  gz_ftq_idx_t               fetch_idx;
  fetch_req_t                fetch_block;
  logic                      take;
  record_t     [  Lanes-1:0] record;
  gz_ftq_idx_t [  Lanes-1:0] record_idx;

  // Training reads one block a cycle at the head. Its data goes to the
  // predictors' commit ports, which this build does not have yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      train_valid;
  gz_ftq_idx_t               train_idx;
  fetch_req_t                train_block;
  meta_t                     train_meta;
  logic                      train_cut;
  logic        [Records-1:0] train_record_used;
  record_t     [Records-1:0] train_records;
  logic        [ CountW-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      record[lane].offset     = record_resolve[lane].pos.offset;
      record[lane].kind       = record_resolve[lane].kind;
      record[lane].taken      = record_resolve[lane].taken;
      record[lane].mispredict = record_resolve[lane].mispredict;
      record[lane].target     = record_resolve[lane].target;
      record_idx[lane]        = record_resolve[lane].pos.ftq_idx;
    end
  end

  gz_ftq #(
      .Cfg     (Cfg),
      .block_t (fetch_req_t),
      .meta_t  (meta_t),
      .record_t(record_t),
      .Records (Records)
  ) u_ftq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart),
      .restart_first_i    (redirect_valid && redirect_first),
      .restart_pos_i      (restart_pos),
      .restart_survive_i  (restart_survive),
      .restart_taken_i    (restart_taken),
      .restart_cfi_i      (restart_cfi),
      .restart_next_pc_i  (restart_target),
      .restart_priv_o     (restart_priv),
      .full_o             (full),
      .tail_o             (tail),
      .alloc_i            (alloc),
      .alloc_block_i      (p0_block),
      .alloc_meta_i       (p0_meta),
      .bypass_o           (bypass),
      .fetch_idx_o        (fetch_idx),
      .fetch_block_o      (fetch_block),
      .take_i             (take),
      .read_idx_i         (mistaint_i.pos.ftq_idx),
      .read_line_o        (mistaint_line),
      .record_valid_i     (record_valid),
      .record_idx_i       (record_idx),
      .record_i           (record),
      .commit_idx_i       (commit_q),
      .train_ready_i      (1'b1),
      .train_valid_o      (train_valid),
      .train_idx_o        (train_idx),
      .train_block_o      (train_block),
      .train_meta_o       (train_meta),
      .train_cut_o        (train_cut),
      .train_record_used_o(train_record_used),
      .train_records_o    (train_records),
      .head_o             (head),
      .count_o            (count)
  );

  // ===========================================================================
  // Fetch request
  // ===========================================================================

  // With no unfetched entry the block written at P0 goes to fetch directly.
  always_comb begin
    if (bypass) begin
      fetch_req_o       = p0_block;
      fetch_req_o.valid = alloc;
    end else begin
      fetch_req_o         = fetch_block;
      fetch_req_o.valid   = 1'b1;
      fetch_req_o.ftq_idx = fetch_idx;
    end
    take = fetch_req_o.valid && fetch_req_ready_i;
  end

  // ===========================================================================
  // Global outputs
  // ===========================================================================

  always_comb begin
    flush_o            = redirect_valid;
    kill_o.valid       = correct;
    kill_o.all         = 1'b1;
    kill_o.ftq_idx     = corr_pos_q.ftq_idx;
    inval_o            = redirect_inval;
    inval_o.fence_i    = redirect_valid && redirect_inval.fence_i;
    inval_o.sfence_vma = redirect_valid && redirect_inval.sfence_vma;
    ftq_head_o         = head;
    priv_o             = priv_q;

    restart_o           = '0;
    restart_o.valid     = redirect_valid;
    restart_o.pos       = redirect_pos;
    restart_o.survive   = redirect_survive;
    restart_o.trap      = redirect_trap && (redirect_trap_kind == TrapException ||
                                            redirect_trap_kind == TrapInterrupt);
    restart_o.xret      = redirect_trap && redirect_trap_kind == TrapXret;
    restart_o.mistaint  = redirect_mistaint;
    restart_o.priv      = p0_priv;
    restart_o.prev_priv = priv_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_restart_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(redirect_valid && correct))
  else $error("gz_nextpc: a redirect and a decode correction acted on together");

  a_correction_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_accept |=> redirect_valid || (kill_o.valid && restart))
  else $error("gz_nextpc: decode correction not acted on in the next cycle");

  a_fetch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_req_o.valid && !fetch_req_ready_i |=>
                   restart || (fetch_req_o.valid && $stable(
      fetch_req_o
  )))
  else $error("gz_nextpc: fetch request changed before it was taken");

  a_no_fetch_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !p0_run |-> !fetch_req_o.valid)
  else $error("gz_nextpc: fetch before the first trap");

  a_first_redirect_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart && alloc && bypass |-> fetch_req_o.redirect)
  else $error("gz_nextpc: first block after a redirect without its flag");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fetch_req_o.valid, flush_o, kill_o.valid, kill_o.ftq_idx, ftq_head_o}
  ))
  else $error("gz_nextpc: control output unknown");
`endif

endmodule
