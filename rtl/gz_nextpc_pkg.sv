// =============================================================================
// gz_nextpc_pkg.sv: FTQ entry fields and prediction helpers
// =============================================================================

package gz_nextpc_pkg;

  import gz_pkg::*;

  // ===========================================================================
  // FTQ entry fields
  // ===========================================================================

  localparam int unsigned Records = 3;

  // how the end of an FTQ entry was last set
  typedef enum logic [1:0] {
    EndPredicted = 2'd0,
    EndResolved  = 2'd1,
    EndCorrected = 2'd2,
    EndTrap      = 2'd3
  } gz_end_src_e;

  typedef struct packed {
    logic         valid;
    gz_half_off_t offset;
    logic         taken;
  } gz_cond_slot_t;

  typedef struct packed {
    gz_priv_e             priv;
    logic [RasPtrW-1:0]   top;
    logic [RasCountW-1:0] count;
    gz_vaddr_t            value;
    logic [RasEpochW-1:0] epoch;
  } gz_ras_ckpt_t;

  // written at P0
  typedef struct packed {
    gz_ras_ckpt_t ras;
    gz_domain_t   domain;
    logic         ubtb_hit;
    logic         ras_underflow;
  } gz_p0_meta_t;

  // written one cycle after P2
  typedef struct packed {
    gz_cond_slot_t [CondSlots-1:0] cond;
    logic [TageMetaW-1:0]          tage;
    logic [BtbMetaW-1:0]           btb;
    logic [IndMetaW-1:0]           ind;
    gz_hist_t                      hist;
    logic                          end_hit;
    gz_cfi_e                       end_kind;
    gz_half_off_t                  end_offset;
    logic                          ind_hit;
    logic                          ras_underflow;
    logic                          overridden;
    logic                          kept;
  } gz_pred_meta_t;

  // one resolution outcome inside a block
  typedef struct packed {
    gz_half_off_t offset;
    gz_cfi_e      kind;
    gz_cfi_len_e  len;
    logic         taken;
    logic         mispredict;
    gz_vaddr_t    target;
  } gz_record_t;

  // What a micro-BTB entry says about its block. The line offset of the
  // address after the block end, and whether it lies in the next line, are
  // kept from the write, so the return-stack link at P0 needs no add.
  typedef struct packed {
    gz_half_off_t        end_offset;
    logic                taken;
    gz_cfi_e             cfi;
    gz_cfi_len_e         len;
    logic                crosses;
    gz_vaddr_t           next_pc;
    logic                link_next;
    logic [LineOffW-1:0] link_low;
  } gz_ubtb_data_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The helpers take whole addresses and read only the line part of some.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic gz_vaddr_t gz_line_next(input gz_vaddr_t pc);
    return {pc[VaddrW-1:LineOffW] + 1'b1, LineOffW'(0)};
  endfunction

  function automatic gz_vaddr_t gz_pos_pc(input gz_vaddr_t line_pc, input gz_half_off_t offset);
    return {line_pc[VaddrW-1:LineOffW], offset, 1'b0};
  endfunction

  function automatic logic [3:0] gz_len_bytes(input gz_cfi_len_e len);
    case (len)
      CfiLen2: return 4'd2;
      CfiLen6: return 4'd6;
      CfiLen8: return 4'd8;
      default: return 4'd4;
    endcase
  endfunction

  // Address after the instruction at offset, which is the link of a call and
  // the fall-through of a conditional. A fused pair at the end of a line
  // reaches into the next line, whose start the caller has formed already.
  function automatic logic [LineOffW:0] gz_fall_through_sum(input gz_half_off_t offset,
                                                            input gz_cfi_len_e len);
    return {1'b0, offset, 1'b0} + (LineOffW + 1)'(gz_len_bytes(len));
  endfunction

  function automatic gz_vaddr_t gz_fall_through(input gz_vaddr_t line_pc,
                                                input gz_vaddr_t line_next,
                                                input gz_half_off_t offset, input gz_cfi_len_e len);
    logic [LineOffW:0] sum;
    sum = gz_fall_through_sum(offset, len);
    if (sum[LineOffW]) return {line_next[VaddrW-1:LineOffW], sum[LineOffW-1:0]};
    return {line_pc[VaddrW-1:LineOffW], sum[LineOffW-1:0]};
  endfunction

  function automatic gz_ras_op_e gz_ras_action(input gz_cfi_e cfi, input logic taken);
    if (!taken) return RasNone;
    case (cfi)
      CfiCall, CfiIndCall: return RasPush;
      CfiRet:              return RasPop;
      default:             return RasNone;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
