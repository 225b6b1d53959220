// =============================================================================
// gz_pkg.sv: configuration, micro-op and port types
// =============================================================================

package gz_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned FtqEntries;
    int unsigned UqEntries;
    int unsigned ItlbEntries;
    int unsigned IcacheSets;
    int unsigned IcacheWays;
    int unsigned LineBytes;
    int unsigned MissEntries;
    int unsigned FillBufLines;
    int unsigned UopcBanks;
    int unsigned UopcSets;
    int unsigned UopcWays;
    int unsigned UopcLineUops;
    int unsigned BtbBanks;
    int unsigned BtbSets;
    int unsigned BtbWays;
    int unsigned IndEntries;
    int unsigned TageTables;
    int unsigned TageMaxHist;
    int unsigned RasDepth;
    int unsigned UbtbEntries;
    int unsigned DecodeWidth;
    int unsigned DeliverWidth;
    int unsigned ResolveLanes;
  } gz_cfg_t;

  // verilog_format: off
  localparam gz_cfg_t GzCfgFull = '{
      FtqEntries:   24,
      UqEntries:    48,
      ItlbEntries:  48,
      IcacheSets:   64,
      IcacheWays:   8,
      LineBytes:    64,
      MissEntries:  8,
      FillBufLines: 16,
      UopcBanks:    2,
      UopcSets:     32,
      UopcWays:     8,
      UopcLineUops: 8,
      BtbBanks:     2,
      BtbSets:      512,
      BtbWays:      4,
      IndEntries:   512,
      TageTables:   4,
      TageMaxHist:  128,
      RasDepth:     32,
      UbtbEntries:  32,
      DecodeWidth:  4,
      DeliverWidth: 8,
      ResolveLanes: 2
  };

  // Layout size of the units past 40,000 cells. It keeps every port, lane
  // count and address mapping of the product and has fewer entries only. The
  // FTQ, the BTB sets and the I-cache and micro-op cache ways stay, because
  // the unit benches model them at the product size. With 64 indirect entries
  // the target array is built from flops instead of a register file macro.
  localparam gz_cfg_t GzCfgReduced = '{
      FtqEntries:   24,
      UqEntries:    16,
      ItlbEntries:  8,
      IcacheSets:   64,
      IcacheWays:   8,
      LineBytes:    64,
      MissEntries:  8,
      FillBufLines: 4,
      UopcBanks:    2,
      UopcSets:     32,
      UopcWays:     8,
      UopcLineUops: 8,
      BtbBanks:     2,
      BtbSets:      512,
      BtbWays:      4,
      IndEntries:   64,
      TageTables:   4,
      TageMaxHist:  128,
      RasDepth:     8,
      UbtbEntries:  8,
      DecodeWidth:  4,
      DeliverWidth: 8,
      ResolveLanes: 2
  };
  // verilog_format: on

  // The reduced size is chosen by defining GZ_CFG_REDUCED for every tool.
`ifdef GZ_CFG_REDUCED
  localparam gz_cfg_t GzCfg = GzCfgReduced;
`else
  localparam gz_cfg_t GzCfg = GzCfgFull;
`endif

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned XLen = 64;
  localparam int unsigned VaddrW = 64;
  localparam int unsigned PaddrW = 56;
  localparam int unsigned AsidW = 16;
  localparam int unsigned PpnW = 44;
  localparam int unsigned DomainW = 4;
  localparam int unsigned PrivW = 2;
  localparam int unsigned InstrW = 32;
  localparam int unsigned CsrAddrW = 12;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned WindowBytes = 32;
  localparam int unsigned WindowBits = WindowBytes * 8;
  localparam int unsigned WindowHalfs = WindowBytes / 2;
  localparam int unsigned LineHalfs = 32;
  localparam int unsigned HalfOffW = 5;
  localparam int unsigned FtqIdxW = $clog2(GzCfg.FtqEntries);
  localparam int unsigned L2IdW = $clog2(GzCfg.MissEntries);
  localparam int unsigned L2LineW = PaddrW - LineOffW;
  localparam int unsigned VpnW = 36;
  localparam int unsigned RegIdxW = 5;
  localparam int unsigned LenW = 4;
  localparam int unsigned CauseW = 5;
  localparam int unsigned DecodeLanes = GzCfg.DecodeWidth;
  localparam int unsigned BundleLanes = GzCfg.DeliverWidth;
  localparam int unsigned ResolveW = GzCfg.ResolveLanes;

  typedef logic [VaddrW-1:0] gz_vaddr_t;
  typedef logic [PaddrW-1:0] gz_paddr_t;
  typedef logic [L2LineW-1:0] gz_pline_t;
  typedef logic [FtqIdxW-1:0] gz_ftq_idx_t;
  typedef logic [HalfOffW-1:0] gz_half_off_t;
  typedef logic [DomainW-1:0] gz_domain_t;
  typedef logic [AsidW-1:0] gz_asid_t;

  // ===========================================================================
  // Privilege, causes and small enumerations
  // ===========================================================================

  typedef enum logic [PrivW-1:0] {
    PrivU = 2'd0,
    PrivS = 2'd1,
    PrivM = 2'd3
  } gz_priv_e;

  localparam logic [CauseW-1:0] CauseFetchAccess = 5'd1;
  localparam logic [CauseW-1:0] CauseIllegal = 5'd2;
  localparam logic [CauseW-1:0] CauseFetchPage = 5'd12;

  typedef enum logic [1:0] {
    FaultNone   = 2'd0,
    FaultPage   = 2'd1,
    FaultAccess = 2'd2
  } gz_fault_e;

  // control-flow kind of a branch slot
  typedef enum logic [2:0] {
    CfiNone    = 3'd0,
    CfiCond    = 3'd1,
    CfiJump    = 3'd2,
    CfiCall    = 3'd3,
    CfiRet     = 3'd4,
    CfiInd     = 3'd5,
    CfiIndCall = 3'd6
  } gz_cfi_e;

  // length of a branch instruction, a fused auipc/jalr pair counting as one
  typedef enum logic [1:0] {
    CfiLen2 = 2'd0,
    CfiLen4 = 2'd1,
    CfiLen8 = 2'd2,
    CfiLen6 = 2'd3
  } gz_cfi_len_e;

  typedef enum logic [1:0] {
    RasNone    = 2'd0,
    RasPush    = 2'd1,
    RasPop     = 2'd2,
    RasPopPush = 2'd3
  } gz_ras_op_e;

  // policy fence kind, also the kind of an injected fence
  typedef enum logic [1:0] {
    FenceOff     = 2'd0,
    FenceNoAlloc = 2'd1,
    FenceSerial  = 2'd2
  } gz_fence_e;

  typedef enum logic [3:0] {
    SatpBare = 4'd0,
    SatpSv39 = 4'd8,
    SatpSv48 = 4'd9
  } gz_satp_mode_e;

  // ===========================================================================
  // Micro-op operations
  // ===========================================================================

  typedef enum logic [7:0] {
    // RV64I
    OpLui,
    OpAuipc,
    OpJal,
    OpJalr,
    OpBeq,
    OpBne,
    OpBlt,
    OpBge,
    OpBltu,
    OpBgeu,
    OpLb,
    OpLh,
    OpLw,
    OpLd,
    OpLbu,
    OpLhu,
    OpLwu,
    OpSb,
    OpSh,
    OpSw,
    OpSd,
    OpAddi,
    OpSlti,
    OpSltiu,
    OpXori,
    OpOri,
    OpAndi,
    OpSlli,
    OpSrli,
    OpSrai,
    OpAdd,
    OpSub,
    OpSll,
    OpSlt,
    OpSltu,
    OpXor,
    OpSrl,
    OpSra,
    OpOr,
    OpAnd,
    OpAddiw,
    OpSlliw,
    OpSrliw,
    OpSraiw,
    OpAddw,
    OpSubw,
    OpSllw,
    OpSrlw,
    OpSraw,
    OpFence,
    OpEcall,
    OpEbreak,
    // Zifencei and Zicsr
    OpFenceI,
    OpCsrrw,
    OpCsrrs,
    OpCsrrc,
    OpCsrrwi,
    OpCsrrsi,
    OpCsrrci,
    // M
    OpMul,
    OpMulh,
    OpMulhsu,
    OpMulhu,
    OpDiv,
    OpDivu,
    OpRem,
    OpRemu,
    OpMulw,
    OpDivw,
    OpDivuw,
    OpRemw,
    OpRemuw,
    // A
    OpLrW,
    OpScW,
    OpAmoswapW,
    OpAmoaddW,
    OpAmoxorW,
    OpAmoandW,
    OpAmoorW,
    OpAmominW,
    OpAmomaxW,
    OpAmominuW,
    OpAmomaxuW,
    OpLrD,
    OpScD,
    OpAmoswapD,
    OpAmoaddD,
    OpAmoxorD,
    OpAmoandD,
    OpAmoorD,
    OpAmominD,
    OpAmomaxD,
    OpAmominuD,
    OpAmomaxuD,
    // F
    OpFlw,
    OpFsw,
    OpFmaddS,
    OpFmsubS,
    OpFnmsubS,
    OpFnmaddS,
    OpFaddS,
    OpFsubS,
    OpFmulS,
    OpFdivS,
    OpFsqrtS,
    OpFsgnjS,
    OpFsgnjnS,
    OpFsgnjxS,
    OpFminS,
    OpFmaxS,
    OpFcvtWS,
    OpFcvtWuS,
    OpFmvXW,
    OpFeqS,
    OpFltS,
    OpFleS,
    OpFclassS,
    OpFcvtSW,
    OpFcvtSWu,
    OpFmvWX,
    OpFcvtLS,
    OpFcvtLuS,
    OpFcvtSL,
    OpFcvtSLu,
    // D
    OpFld,
    OpFsd,
    OpFmaddD,
    OpFmsubD,
    OpFnmsubD,
    OpFnmaddD,
    OpFaddD,
    OpFsubD,
    OpFmulD,
    OpFdivD,
    OpFsqrtD,
    OpFsgnjD,
    OpFsgnjnD,
    OpFsgnjxD,
    OpFminD,
    OpFmaxD,
    OpFcvtSD,
    OpFcvtDS,
    OpFeqD,
    OpFltD,
    OpFleD,
    OpFclassD,
    OpFcvtWD,
    OpFcvtWuD,
    OpFcvtDW,
    OpFcvtDWu,
    OpFcvtLD,
    OpFcvtLuD,
    OpFmvXD,
    OpFcvtDL,
    OpFcvtDLu,
    OpFmvDX,
    // privileged and Zicfilp
    OpSret,
    OpMret,
    OpWfi,
    OpSfenceVma,
    OpLpad,
    // fused pairs
    OpLuiAddi,
    OpAuipcJalr,
    OpSlliSrli,
    // injected by the front end
    OpFenceNoAlloc,
    OpFenceSerial,
    OpException
  } gz_op_e;

  typedef struct packed {
    logic               valid;
    logic               fp;
    logic [RegIdxW-1:0] idx;
  } gz_reg_t;

  // position of an instruction: FTQ entry and halfword offset in its line
  typedef struct packed {
    gz_ftq_idx_t  ftq_idx;
    gz_half_off_t offset;
  } gz_pos_t;

  // Cut of a block at a return on an empty stack. From the cycle it is
  // published until the next kill or flush, every micro-op whose position is
  // after that of the last kept instruction is dropped.
  typedef struct packed {
    logic    valid;
    gz_pos_t last;
  } gz_cut_t;

  typedef struct packed {
    gz_pos_t           pos;
    logic              lap;
    gz_vaddr_t         pc;
    logic [InstrW-1:0] instr;
    logic              rvc;
    logic              fused;
    logic [LenW-1:0]   len;
    gz_op_e            op;
    gz_reg_t           rd;
    gz_reg_t           rs1;
    gz_reg_t           rs2;
    gz_reg_t           rs3;
    logic [XLen-1:0]   imm;
    logic [2:0]        rm;
    logic              aq;
    logic              rl;
    logic              pred_taken;
    gz_vaddr_t         pred_target;
    logic              taint;
    logic              exc_valid;
    logic [CauseW-1:0] exc_cause;
    logic [XLen-1:0]   exc_tval;
  } gz_uop_t;

  typedef struct packed {
    logic [BundleLanes-1:0]    valid;
    gz_uop_t [BundleLanes-1:0] uop;
  } gz_bundle_t;

  // ===========================================================================
  // Back-end port groups
  // ===========================================================================

  typedef struct packed {
    logic        valid;
    gz_pos_t     pos;
    gz_cfi_e     kind;
    gz_cfi_len_e len;
    logic        taken;
    gz_vaddr_t   target;
    logic        mispredict;
  } gz_resolve_t;

  typedef struct packed {
    logic    valid;
    gz_pos_t pos;
  } gz_mistaint_t;

  typedef struct packed {gz_ftq_idx_t ftq_idx;} gz_commit_t;

  typedef enum logic [2:0] {
    TrapException = 3'd0,
    TrapInterrupt = 3'd1,
    TrapXret      = 3'd2,
    TrapFenceI    = 3'd3,
    TrapSfenceVma = 3'd4,
    TrapRefetch   = 3'd5
  } gz_trap_e;

  typedef struct packed {
    logic      valid;
    gz_trap_e  kind;
    gz_pos_t   pos;
    logic      survive;
    gz_vaddr_t target;
    gz_priv_e  priv;
    logic      sfence_addr_valid;
    gz_vaddr_t sfence_addr;
    logic      sfence_asid_valid;
    gz_asid_t  sfence_asid;
  } gz_trap_t;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [CsrAddrW-1:0] addr;
    logic [XLen-1:0]     wdata;
  } gz_csr_req_t;

  typedef struct packed {
    logic            valid;
    logic            error;
    logic [XLen-1:0] rdata;
  } gz_csr_rsp_t;

  typedef struct packed {
    logic [XLen-1:0] satp;
    logic            lpad_en_u;
    logic            lpad_en_s;
    logic            lpad_en_m;
  } gz_state_t;

  // ===========================================================================
  // L2 and walker ports
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic [L2IdW-1:0] id;
    gz_pline_t        line;
    logic             prefetch;
  } gz_l2_req_t;

  typedef struct packed {
    logic                  valid;
    logic [L2IdW-1:0]      id;
    logic                  beat;
    logic                  error;
    logic [WindowBits-1:0] data;
  } gz_l2_rsp_t;

  typedef struct packed {
    logic      valid;
    gz_pline_t line;
  } gz_snoop_t;

  typedef struct packed {
    logic            valid;
    logic [VpnW-1:0] vpn;
    gz_satp_mode_e   mode;
    gz_asid_t        asid;
    logic [PpnW-1:0] root_ppn;
  } gz_walk_req_t;

  typedef struct packed {
    logic        valid;
    gz_fault_e   fault;
    logic [1:0]  level;
    logic [63:0] pte;
  } gz_walk_rsp_t;

  // ===========================================================================
  // Policy
  // ===========================================================================

  localparam logic [CsrAddrW-1:0] CsrPolicy = 12'h5C0;
  localparam logic [CsrAddrW-1:0] CsrDomain = 12'h5C1;
  localparam logic [CsrAddrW-1:0] CsrTaintArg = 12'h5C2;
  localparam logic [CsrAddrW-1:0] CsrFlush = 12'h5C3;

  typedef struct packed {
    gz_fence_e   fence_u;
    gz_fence_e   fence_s;
    gz_fence_e   fence_m;
    logic        taint_trap_args;
    logic        taint_untrusted_load;
    logic        deferred_fill;
    logic        flush_pred_on_switch;
    logic        flush_uopc_on_switch;
    gz_domain_t  domain;
    logic [31:0] taint_arg_mask;
  } gz_policy_t;

  // one-cycle pulses from a domain switch or a gzflush write
  typedef struct packed {
    logic domain_switch;
    logic uopc;
    logic pred;
    logic itlb;
  } gz_flush_req_t;

  // ===========================================================================
  // Unit to unit
  // ===========================================================================

  // a fetch block from the FTQ to fetch
  typedef struct packed {
    logic         valid;
    gz_ftq_idx_t  ftq_idx;
    logic         lap;
    gz_vaddr_t    start_pc;
    gz_half_off_t end_offset;
    logic         taken;
    gz_cfi_e      cfi;
    gz_cfi_len_e  len;
    logic         crosses;
    gz_vaddr_t    next_pc;
    gz_priv_e     priv;
    logic         redirect;
    logic         uopc_mode;
    logic         ras_empty;
  } gz_fetch_req_t;

  // one 32-byte window from fetch to the aligner
  typedef struct packed {
    logic                  valid;
    gz_ftq_idx_t           ftq_idx;
    logic                  lap;
    gz_vaddr_t             pc;
    logic [3:0]            first_half;
    logic [3:0]            last_half;
    logic [WindowBits-1:0] data;
    gz_fault_e             fault;
    logic                  block_first;
    logic                  block_last;
    logic                  cross_extra;
    gz_vaddr_t             start_pc;
    gz_half_off_t          end_offset;
    logic                  taken;
    gz_cfi_e               cfi;
    logic                  crosses;
    gz_vaddr_t             next_pc;
    gz_priv_e              priv;
    logic                  ras_empty;
    gz_cfi_len_e           len;
  } gz_window_t;

  // one instruction from the aligner to a decoder
  typedef struct packed {
    logic              valid;
    gz_pos_t           pos;
    logic              lap;
    gz_vaddr_t         pc;
    logic [InstrW-1:0] instr;
    logic              rvc;
    gz_fault_e         fault;
    gz_vaddr_t         fault_addr;
    logic              pred_taken;
    gz_vaddr_t         pred_target;
  } gz_inst_t;

  typedef struct packed {
    logic [DecodeLanes-1:0]     valid;
    logic [DecodeLanes-1:0]     block_end;
    gz_inst_t [DecodeLanes-1:0] inst;
  } gz_dec_group_t;

  // decode correction raised by the aligner or the micro-op cache
  typedef struct packed {
    logic        valid;
    gz_pos_t     pos;
    gz_vaddr_t   next_pc;
    gz_cfi_e     cfi;
    gz_cfi_len_e len;
    gz_ras_op_e  ras_op;
    gz_vaddr_t   link;
  } gz_dec_corr_t;

  // kill to the fetch pipeline: everything, or a block and all younger
  typedef struct packed {
    logic        valid;
    logic        all;
    gz_ftq_idx_t ftq_idx;
  } gz_kill_t;

  // cache maintenance taken from the trap port
  typedef struct packed {
    logic      fence_i;
    logic      sfence_vma;
    logic      addr_valid;
    gz_vaddr_t addr;
    logic      asid_valid;
    gz_asid_t  asid;
  } gz_inval_t;

  // ===========================================================================
  // Prediction
  // ===========================================================================

  localparam int unsigned CondSlots = 2;
  localparam int unsigned BtbHits = GzCfg.BtbBanks * GzCfg.BtbWays;
  localparam int unsigned PathHistW = 16;
  localparam int unsigned GlobalHistW = GzCfg.TageMaxHist;
  localparam int unsigned TageMetaW = 160;
  localparam int unsigned BtbMetaW = 16;
  localparam int unsigned IndMetaW = 16;
  localparam int unsigned RasPtrW = $clog2(GzCfg.RasDepth);
  localparam int unsigned RasCountW = $clog2(GzCfg.RasDepth + 1);
  localparam int unsigned RasEpochW = 2;

  // P0 lookup of the main predictors, answered two cycles later at P2
  typedef struct packed {
    logic       valid;
    gz_vaddr_t  pc;
    gz_priv_e   priv;
    gz_domain_t domain;
  } gz_pred_req_t;

  // one BTB hit: a branch of the looked-up line
  typedef struct packed {
    logic         valid;
    gz_half_off_t offset;
    gz_cfi_e      kind;
    gz_cfi_len_e  len;
    gz_vaddr_t    target;
  } gz_btb_slot_t;

  typedef struct packed {
    logic                       valid;
    gz_btb_slot_t [BtbHits-1:0] slot;
    logic                       ind_hit;
    gz_vaddr_t                  ind_target;
    logic [BtbMetaW-1:0]        meta;
    logic [IndMetaW-1:0]        ind_meta;
  } gz_btb_rsp_t;

  // commit-time write of one branch
  typedef struct packed {
    logic                valid;
    gz_vaddr_t           pc;
    gz_cfi_e             kind;
    gz_cfi_len_e         len;
    gz_vaddr_t           target;
    gz_priv_e            priv;
    gz_domain_t          domain;
    logic                remove;
    logic [BtbMetaW-1:0] meta;
  } gz_btb_train_t;

  typedef struct packed {
    logic                 valid;
    gz_vaddr_t            block_pc;
    gz_vaddr_t            target;
    gz_priv_e             priv;
    gz_domain_t           domain;
    logic [PathHistW-1:0] path_hist;
    logic                 mispredict;
    logic [IndMetaW-1:0]  meta;
  } gz_ind_train_t;

  typedef struct packed {
    logic [GlobalHistW-1:0] global_hist;
    logic [PathHistW-1:0]   path_hist;
  } gz_hist_t;

  // what one block adds to the histories
  typedef struct packed {
    logic [1:0] cond_count;
    logic       last_taken;
    logic       taken;
    gz_vaddr_t  target;
  } gz_hist_step_t;

  typedef struct packed {
    logic                 valid;
    logic [CondSlots-1:0] taken;
    logic [TageMetaW-1:0] meta;
    gz_hist_t             hist;
  } gz_tage_rsp_t;

  // P2 update, or restart repair from an FTQ checkpoint plus the cut block
  typedef struct packed {
    logic          valid;
    logic          restore;
    gz_hist_t      hist;
    gz_hist_step_t step;
  } gz_hist_update_t;

  typedef struct packed {
    logic                         valid;
    gz_vaddr_t                    pc;
    logic [CondSlots-1:0]         slot_valid;
    logic [CondSlots-1:0]         slot_taken;
    logic [CondSlots-1:0]         slot_mispredict;
    gz_half_off_t [CondSlots-1:0] slot_offset;
    logic [TageMetaW-1:0]         meta;
  } gz_tage_train_t;

  // ===========================================================================
  // Micro-op cache steering
  // ===========================================================================

  localparam int unsigned IcacheWayW = $clog2(GzCfg.IcacheWays);

  // F2 translation and tag result of a block, for the physical hit check
  typedef struct packed {
    logic                  valid;
    gz_ftq_idx_t           ftq_idx;
    logic                  itlb_ok;
    logic                  hit;
    logic [IcacheWayW-1:0] way;
    logic                  next_hit;
    logic [IcacheWayW-1:0] next_way;
    logic                  fill_buffer;
    logic [PpnW-1:0]       ppn;
    logic [PpnW-1:0]       next_ppn;
  } gz_fetch_info_t;

  // return fetch to a block, delivered from the micro-op cache or decoded
  typedef struct packed {
    logic        valid;
    gz_ftq_idx_t ftq_idx;
    logic        uopc_mode;
  } gz_rewind_t;

  // one decode group with the block ends the merge stage needs
  typedef struct packed {
    logic [DecodeLanes-1:0]    valid;
    logic [DecodeLanes-1:0]    block_end;
    gz_uop_t [DecodeLanes-1:0] uop;
  } gz_dec_out_t;

  // ===========================================================================
  // Restart broadcast
  // ===========================================================================

  // every back-end redirect, in the cycle flush is asserted
  typedef struct packed {
    logic      valid;
    gz_pos_t   pos;
    logic      survive;
    logic      trap;
    logic      xret;
    logic      mistaint;
    gz_priv_e  priv;
    gz_priv_e  prev_priv;
    gz_vaddr_t target;
  } gz_restart_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // distance of an FTQ index from the oldest entry
  function automatic gz_ftq_idx_t gz_ftq_age(input gz_ftq_idx_t idx, input gz_ftq_idx_t head,
                                             input int unsigned entries);
    if (idx >= head) return idx - head;
    return gz_ftq_idx_t'(entries - int'(head) + int'(idx));
  endfunction

  // The age of idx from head is at least that of limit. Indices below the
  // head have wrapped, which avoids a subtract on the kill paths.
  function automatic logic gz_ftq_at_or_after(input gz_ftq_idx_t idx, input gz_ftq_idx_t limit,
                                              input gz_ftq_idx_t head);
    logic idx_wrapped;
    logic limit_wrapped;
    idx_wrapped   = idx < head;
    limit_wrapped = limit < head;
    if (idx_wrapped == limit_wrapped) return idx >= limit;
    return idx_wrapped;
  endfunction

  // A front-end kill removes its block and every younger one. With all set
  // it follows a decode correction, which keeps the corrected block.
  function automatic logic gz_ftq_killed(input gz_ftq_idx_t idx, input logic kill_valid,
                                         input logic kill_all, input gz_ftq_idx_t kill_idx,
                                         input gz_ftq_idx_t head);
    if (!kill_valid) return 1'b0;
    if (kill_all && idx == kill_idx) return 1'b0;
    return gz_ftq_at_or_after(idx, kill_idx, head);
  endfunction

  function automatic gz_ftq_idx_t gz_ftq_next(input gz_ftq_idx_t idx, input int unsigned entries);
    return (int'(idx) + 1 == entries) ? '0 : idx + 1'b1;
  endfunction

  // ===========================================================================
  // Laps
  // ===========================================================================

  // The lap bit of an entry flips each time allocation wraps to index 0, and
  // that of the head each time the head wraps. An index that the FTQ holds
  // has the head's lap from the head on and the other one below it.
  function automatic logic gz_ftq_lap_of(input gz_ftq_idx_t idx, input gz_ftq_idx_t head,
                                         input logic head_lap);
    return (idx >= head) ? head_lap : !head_lap;
  endfunction

  // The entry has been freed, so its index reads as older than the head. This
  // holds while the head is at most one lap past the entry.
  function automatic logic gz_ftq_passed(input gz_ftq_idx_t idx, input logic lap,
                                         input gz_ftq_idx_t head, input logic head_lap);
    return (lap == head_lap) ? (idx < head) : (idx >= head);
  endfunction

  // a kill by age that spares an entry the head has passed
  function automatic logic gz_ftq_killed_lap(
      input gz_ftq_idx_t idx, input logic lap, input logic kill_valid, input logic kill_all,
      input gz_ftq_idx_t kill_idx, input gz_ftq_idx_t head, input logic head_lap);
    return !gz_ftq_passed(idx, lap, head, head_lap) &&
        gz_ftq_killed(idx, kill_valid, kill_all, kill_idx, head);
  endfunction

  // ===========================================================================
  // Cut
  // ===========================================================================

  // A younger block lies behind the cut as a whole, and the cut block from
  // the halfword after its last kept instruction.
  function automatic logic gz_past_cut(input gz_pos_t pos, input logic cut_valid,
                                       input gz_pos_t cut_last, input gz_ftq_idx_t head);
    if (!cut_valid) return 1'b0;
    if (pos.ftq_idx == cut_last.ftq_idx) return pos.offset > cut_last.offset;
    return gz_ftq_at_or_after(pos.ftq_idx, cut_last.ftq_idx, head);
  endfunction

  // one bit of a BTB answer's hits set, found by a tree of any and several
  function automatic logic gz_exactly_one_hit(input logic [BtbHits-1:0] bits);
    logic [BtbHits-1:0] any;
    logic [BtbHits-1:0] several;
    any     = bits;
    several = '0;
    for (int stride = 1; stride < BtbHits; stride = 2 * stride) begin
      for (int low = 0; low + stride < BtbHits; low += 2 * stride) begin
        several[low] = several[low] || several[low+stride] || (any[low] && any[low+stride]);
        any[low]     = any[low] || any[low+stride];
      end
    end
    return any[0] && !several[0];
  endfunction

endpackage
