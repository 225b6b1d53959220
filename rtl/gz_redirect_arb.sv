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

    // the trap's privilege is read in gz_nextpc
    /* verilator lint_off UNUSEDSIGNAL */
    input trap_t                                         trap_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input resolve_t  [                        Lanes-1:0] resolve_i,
    input mistaint_t                                     mistaint_i,
    input logic      [gz_pkg::VaddrW-1:gz_pkg::LineOffW] mistaint_line_i,

    // winner before the register, for the selects of the next cycle
    output logic                            win_valid_o,
    output logic                            win_trap_o,
    output logic                            win_mistaint_o,
    output logic                [Lanes-1:0] win_lane_o,
    output gz_pkg::gz_ftq_idx_t             win_idx_o,
    output gz_pkg::gz_vaddr_t               win_target_o,
    output gz_pkg::gz_vaddr_t               win_mistaint_target_o,

    output logic                            redirect_valid_o,
    output logic                            redirect_first_o,
    output logic                            redirect_trap_o,
    output gz_pkg::gz_trap_e                redirect_trap_kind_o,
    output logic                            redirect_mistaint_o,
    output gz_pkg::gz_pos_t                 redirect_pos_o,
    output logic                            redirect_survive_o,
    output gz_pkg::gz_vaddr_t               redirect_target_o,
    output logic                            redirect_taken_o,
    output gz_pkg::gz_cfi_e                 redirect_cfi_o,
    output gz_pkg::gz_cfi_len_e             redirect_len_o,
    output inval_t                          inval_o,
    output logic                [Lanes-1:0] record_valid_o,
    output resolve_t            [Lanes-1:0] record_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Sources
  // ===========================================================================

  localparam int unsigned SrcTrap = 0;
  localparam int unsigned SrcMistaint = 1;
  localparam int unsigned SrcLane = 2;
  localparam int unsigned Sources = SrcLane + Lanes;

  logic    [Sources-1:0] request;
  gz_pos_t [Sources-1:0] position;

  always_comb begin
    request[SrcTrap]      = trap_i.valid;
    position[SrcTrap]     = trap_i.pos;
    request[SrcMistaint]  = running_i && mistaint_i.valid;
    position[SrcMistaint] = mistaint_i.pos;
    for (int lane = 0; lane < Lanes; lane++) begin
      request[SrcLane+lane]  = running_i && resolve_i[lane].valid && resolve_i[lane].mispredict;
      position[SrcLane+lane] = resolve_i[lane].pos;
    end
  end

  // ===========================================================================
  // Oldest position wins
  // ===========================================================================

  // All pairs are compared at once to keep the select one compare deep. A
  // source beats a later-listed source at the same position. Entry order is
  // taken from the wrap against the head and a plain compare, which avoids
  // the age subtract.
  logic [Sources-1:0][Sources-1:0] beats;
  logic [Sources-1:0]              win;
  logic                            any_win;

  always_comb begin
    for (int a = 0; a < Sources; a++) begin
      for (int b = 0; b < Sources; b++) begin
        beats[a][b] = !gz_ftq_at_or_after(position[a].ftq_idx, position[b].ftq_idx, head_i) ||
            (position[a].ftq_idx == position[b].ftq_idx &&
             (position[a].offset < position[b].offset ||
              (position[a].offset == position[b].offset && a < b)));
      end
    end
    for (int a = 0; a < Sources; a++) begin
      win[a] = request[a];
      for (int b = 0; b < Sources; b++) begin
        if (b != a && request[b] && !beats[a][b]) win[a] = 1'b0;
      end
    end

    // Before the first trap only the trap port requests, so it wins alone.
    any_win = |win;
  end

  // ===========================================================================
  // Winner fields
  // ===========================================================================

  gz_pos_t     win_pos;
  logic        win_survive;
  gz_vaddr_t   win_target;
  gz_vaddr_t   other_target;
  gz_vaddr_t   mistaint_target;
  logic        win_taken;
  gz_cfi_e     win_cfi;
  gz_cfi_len_e win_len;
  inval_t      win_inval;

  // The winner is one-hot, so its position and target are AND-OR selects.
  // The mistaint target needs the FTQ read of its line, so it is selected
  // last, after the others are ORed, which keeps the read off the OR tree.
  always_comb begin
    win_pos = gz_pos_t'((trap_i.pos & {$bits(gz_pos_t) {win[SrcTrap]}}) |
                        (mistaint_i.pos & {$bits(gz_pos_t) {win[SrcMistaint]}}));
    mistaint_target = {mistaint_line_i, mistaint_i.pos.offset, 1'b0};
    other_target = trap_i.target & {VaddrW{win[SrcTrap]}};
    for (int lane = 0; lane < Lanes; lane++) begin
      win_pos = gz_pos_t'(win_pos | (resolve_i[lane].pos & {$bits(gz_pos_t) {win[SrcLane+lane]}}));
      other_target = other_target | (resolve_i[lane].target & {VaddrW{win[SrcLane+lane]}});
    end
    win_target = win[SrcMistaint] ? mistaint_target : other_target;
  end

  always_comb begin
    win_survive = 1'b0;
    win_taken   = 1'b0;
    win_cfi     = CfiNone;
    win_len     = CfiLen4;
    win_inval   = '0;

    if (win[SrcTrap]) begin
      win_survive          = trap_i.survive;
      win_inval.fence_i    = trap_i.kind == TrapFenceI;
      win_inval.sfence_vma = trap_i.kind == TrapSfenceVma;
      win_inval.addr_valid = trap_i.kind == TrapSfenceVma && trap_i.sfence_addr_valid;
      win_inval.addr       = trap_i.sfence_addr;
      win_inval.asid_valid = trap_i.kind == TrapSfenceVma && trap_i.sfence_asid_valid;
      win_inval.asid       = trap_i.sfence_asid;
    end

    // a mistaint replays from the load itself, at the position's address
    for (int lane = 0; lane < Lanes; lane++) begin
      if (win[SrcLane+lane]) begin
        win_survive = 1'b1;
        win_taken   = resolve_i[lane].taken;
        win_cfi     = resolve_i[lane].kind;
        win_len     = resolve_i[lane].len;
      end
    end
  end

  assign win_valid_o           = any_win;
  assign win_trap_o            = win[SrcTrap];
  assign win_mistaint_o        = win[SrcMistaint];
  assign win_lane_o            = win[SrcLane+:Lanes];
  assign win_idx_o             = win_pos.ftq_idx;
  assign win_target_o          = other_target;
  assign win_mistaint_target_o = mistaint_target;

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
    redirect_taken_o     <= win_taken;
    redirect_cfi_o       <= win_cfi;
    redirect_len_o       <= win_len;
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

  a_trap_alone_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !running_i |-> win == Sources'(Sources'(trap_i.valid) << SrcTrap))
  else $error("gz_redirect_arb: a source other than the trap won before the first trap");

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
