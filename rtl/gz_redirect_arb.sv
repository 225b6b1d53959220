// =============================================================================
// gz_redirect_arb.sv: back-end redirect arbiter and input register
// =============================================================================

// The winner is registered on the accepting edge and acted on in the next
// cycle. Ages are taken against the FTQ head of the accepting cycle, which
// only moves towards the redirect position before it is acted on.
module gz_redirect_arb #(
    parameter  gz_pkg::gz_cfg_t Cfg        = gz_pkg::GzCfg,
    parameter  type             trap_t     = gz_pkg::gz_trap_t,
    parameter  type             resolve_t  = gz_pkg::gz_resolve_t,
    parameter  type             mistaint_t = gz_pkg::gz_mistaint_t,
    parameter  type             inval_t    = gz_pkg::gz_inval_t,
    localparam int unsigned     Lanes      = Cfg.ResolveLanes
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                running_i,
    input gz_pkg::gz_ftq_idx_t head_i,

    input trap_t                                         trap_i,
    input resolve_t  [                        Lanes-1:0] resolve_i,
    input mistaint_t                                     mistaint_i,
    input logic      [gz_pkg::VaddrW-1:gz_pkg::LineOffW] mistaint_line_i,

    output logic                          redirect_valid_o,
    output logic                          redirect_first_o,
    output logic                          redirect_trap_o,
    output gz_pkg::gz_trap_e              redirect_trap_kind_o,
    output logic                          redirect_mistaint_o,
    output gz_pkg::gz_pos_t               redirect_pos_o,
    output logic                          redirect_survive_o,
    output gz_pkg::gz_vaddr_t             redirect_target_o,
    output gz_pkg::gz_priv_e              redirect_priv_o,
    output logic                          redirect_taken_o,
    output gz_pkg::gz_cfi_e               redirect_cfi_o,
    output inval_t                        inval_o,
    output logic              [Lanes-1:0] record_valid_o,
    output resolve_t          [Lanes-1:0] record_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Sources
  // ===========================================================================

  localparam int unsigned SrcTrap = 0;
  localparam int unsigned SrcMistaint = 1;
  localparam int unsigned SrcLane = 2;
  localparam int unsigned Sources = SrcLane + Lanes;
  localparam int unsigned KeyW = FtqIdxW + HalfOffW;

  typedef logic [KeyW-1:0] key_t;

  logic    [Sources-1:0] request;
  gz_pos_t [Sources-1:0] position;
  key_t    [Sources-1:0] key;

  always_comb begin
    request[SrcTrap]      = trap_i.valid;
    position[SrcTrap]     = trap_i.pos;
    request[SrcMistaint]  = running_i && mistaint_i.valid;
    position[SrcMistaint] = mistaint_i.pos;
    for (int lane = 0; lane < Lanes; lane++) begin
      request[SrcLane+lane]  = running_i && resolve_i[lane].valid && resolve_i[lane].mispredict;
      position[SrcLane+lane] = resolve_i[lane].pos;
    end
    for (int src = 0; src < Sources; src++) begin
      key[src] = {gz_ftq_age(position[src].ftq_idx, head_i, Cfg.FtqEntries), position[src].offset};
    end
  end

  // ===========================================================================
  // Oldest position wins
  // ===========================================================================

  // All pairs are compared at once to keep the select one compare deep. A
  // source beats a later-listed source at the same position.
  logic [Sources-1:0][Sources-1:0] beats;
  logic [Sources-1:0]              win;
  logic                            any_win;

  always_comb begin
    for (int a = 0; a < Sources; a++) begin
      for (int b = 0; b < Sources; b++) begin
        beats[a][b] = (key[a] < key[b]) || ((key[a] == key[b]) && (a < b));
      end
    end
    for (int a = 0; a < Sources; a++) begin
      win[a] = request[a];
      for (int b = 0; b < Sources; b++) begin
        if (b != a && request[b] && !beats[a][b]) win[a] = 1'b0;
      end
    end

    // the first trap names only a PC and a privilege
    if (!running_i) win = Sources'(trap_i.valid) << SrcTrap;
    any_win = |win;
  end

  // ===========================================================================
  // Winner fields
  // ===========================================================================

  gz_pos_t   win_pos;
  logic      win_survive;
  gz_vaddr_t win_target;
  gz_priv_e  win_priv;
  logic      win_taken;
  gz_cfi_e   win_cfi;
  inval_t    win_inval;

  always_comb begin
    win_pos     = '0;
    win_survive = 1'b0;
    win_target  = '0;
    win_priv    = trap_i.priv;
    win_taken   = 1'b0;
    win_cfi     = CfiNone;
    win_inval   = '0;

    if (win[SrcTrap]) begin
      win_pos              = trap_i.pos;
      win_survive          = trap_i.survive;
      win_target           = trap_i.target;
      win_inval.fence_i    = trap_i.kind == TrapFenceI;
      win_inval.sfence_vma = trap_i.kind == TrapSfenceVma;
      win_inval.addr_valid = trap_i.kind == TrapSfenceVma && trap_i.sfence_addr_valid;
      win_inval.addr       = trap_i.sfence_addr;
      win_inval.asid_valid = trap_i.kind == TrapSfenceVma && trap_i.sfence_asid_valid;
      win_inval.asid       = trap_i.sfence_asid;
    end

    // replay from the load itself
    if (win[SrcMistaint]) begin
      win_pos    = mistaint_i.pos;
      win_target = {mistaint_line_i, mistaint_i.pos.offset, 1'b0};
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      if (win[SrcLane+lane]) begin
        win_pos     = resolve_i[lane].pos;
        win_survive = 1'b1;
        win_target  = resolve_i[lane].target;
        win_taken   = resolve_i[lane].taken;
        win_cfi     = resolve_i[lane].kind;
      end
    end
  end

  // ===========================================================================
  // Outcome records
  // ===========================================================================

  // A lane behind an older winner names a micro-op that the redirect removes.
  logic [Lanes-1:0] record;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      record[lane] = running_i && resolve_i[lane].valid;
      for (int src = 0; src < Sources; src++) begin
        if (src != SrcLane + lane && win[src] && beats[src][SrcLane+lane]) record[lane] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_valid_o <= 1'b0;
      redirect_first_o <= 1'b0;
      record_valid_o   <= '0;
    end else begin
      redirect_valid_o <= any_win;
      redirect_first_o <= !running_i;
      record_valid_o   <= record;
    end
  end

  always_ff @(posedge clk_i) begin
    redirect_trap_o      <= win[SrcTrap];
    redirect_trap_kind_o <= trap_i.kind;
    redirect_mistaint_o  <= win[SrcMistaint];
    redirect_pos_o       <= win_pos;
    redirect_survive_o   <= win_survive;
    redirect_target_o    <= win_target;
    redirect_priv_o      <= win_priv;
    redirect_taken_o     <= win_taken;
    redirect_cfi_o       <= win_cfi;
    inval_o              <= win_inval;
    record_o             <= resolve_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win))
  else $error("gz_redirect_arb: more than one redirect source won");

  a_winner_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_i && |request |-> any_win)
  else $error("gz_redirect_arb: a redirect request was lost");

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {trap_i.valid, mistaint_i.valid, request}
  ))
  else $error("gz_redirect_arb: request valid unknown");
`endif

endmodule
