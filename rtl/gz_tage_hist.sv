// =============================================================================
// gz_tage_hist.sv: speculative histories and their folded forms
// =============================================================================

// The folded histories are kept in registers and moved by the few bits that
// each step shifts in and out, so a lookup never waits for a full XOR fold.
// Only a repair refolds the checkpoint, and that fold goes to the registers.
module gz_tage_hist #(
    parameter  int unsigned Tables        = 4,
    parameter  int unsigned IndexW        = 10,
    parameter  int unsigned TagW          = 9,
    parameter  type         hist_t        = gz_pkg::gz_hist_t,
    parameter  type         hist_update_t = gz_pkg::gz_hist_update_t,
    localparam int unsigned PathW         = gz_pkg::PathHistW
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hist_update_t update_i,

    // history before the block answered in this cycle
    output hist_t hist_o,

    // lookup histories of the block at P0
    output logic [Tables-1:0][IndexW-1:0] fold_index_o,
    output logic [Tables-1:0][  TagW-1:0] fold_tag_o,
    output logic [Tables-1:0][  TagW-2:0] fold_tag_short_o,
    output logic [Tables-1:0][IndexW-1:0] fold_path_o,
    output logic [ PathW-1:0]             lookup_path_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Lengths and folds
  // ===========================================================================

  // history lengths, roughly geometric from 8 to the full register
  function automatic int unsigned hist_len(input int unsigned table_idx);
    case (table_idx)
      0:       return 8;
      1:       return 20;
      2:       return 51;
      default: return GlobalHistW;
    endcase
  endfunction

  typedef struct packed {
    logic [IndexW-1:0] index;
    logic [TagW-1:0]   tag;
    logic [TagW-2:0]   tag_short;
  } folds_t;

  // bit i of the newest len bits goes to bit i mod width of each fold
  function automatic folds_t fold_all(input logic [GlobalHistW-1:0] hist, input int unsigned len);
    folds_t folds;
    folds = '0;
    for (int unsigned bit_idx = 0; bit_idx < GlobalHistW; bit_idx++) begin
      if (bit_idx < len) begin
        folds.index[bit_idx%IndexW] ^= hist[bit_idx];
        folds.tag[bit_idx%TagW] ^= hist[bit_idx];
        folds.tag_short[bit_idx%(TagW-1)] ^= hist[bit_idx];
      end
    end
    return folds;
  endfunction

  // One bit shifted in: every folded bit moves up by one place, the new bit
  // enters at 0 and the bit that leaves the window is removed where it lands.
  function automatic folds_t fold_push(input folds_t folds, input int unsigned len,
                                       input logic in_bit, input logic out_bit);
    folds_t next;
    for (int unsigned bit_idx = 0; bit_idx < IndexW; bit_idx++) begin
      next.index[(bit_idx+1)%IndexW] = folds.index[bit_idx];
    end
    for (int unsigned bit_idx = 0; bit_idx < TagW; bit_idx++) begin
      next.tag[(bit_idx+1)%TagW] = folds.tag[bit_idx];
    end
    for (int unsigned bit_idx = 0; bit_idx < TagW - 1; bit_idx++) begin
      next.tag_short[(bit_idx+1)%(TagW-1)] = folds.tag_short[bit_idx];
    end
    next.index[0] ^= in_bit;
    next.tag[0] ^= in_bit;
    next.tag_short[0] ^= in_bit;
    next.index[len%IndexW] ^= out_bit;
    next.tag[len%TagW] ^= out_bit;
    next.tag_short[len%(TagW-1)] ^= out_bit;
    return next;
  endfunction

  // the folds of a history after a step, from the folds before it
  function automatic folds_t fold_step(input folds_t folds, input logic [GlobalHistW-1:0] hist,
                                       input int unsigned len, input logic [1:0] cond_count,
                                       input logic last_taken);
    folds_t one_zero;
    case (cond_count)
      2'd1:    return fold_push(folds, len, last_taken, hist[len-1]);
      2'd2: begin
        one_zero = fold_push(folds, len, 1'b0, hist[len-1]);
        return fold_push(one_zero, len, last_taken, hist[len-2]);
      end
      default: return folds;
    endcase
  endfunction

  // ===========================================================================
  // Step
  // ===========================================================================

  // A block shifts in one bit for each conditional branch, and only the last
  // one can be taken. A taken block shifts the path history by two and mixes
  // in the target's low halfword bits.
  function automatic hist_t apply_step(input hist_t hist, input gz_hist_step_t step);
    hist_t next;
    next = hist;
    case (step.cond_count)
      2'd1:    next.global_hist = {hist.global_hist[GlobalHistW-2:0], step.last_taken};
      2'd2:    next.global_hist = {hist.global_hist[GlobalHistW-3:0], 1'b0, step.last_taken};
      default: ;
    endcase
    if (step.taken) begin
      next.path_hist = {hist.path_hist[PathW-3:0], 2'b00} ^ step.target[PathW:1];
    end
    return next;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  hist_t                      hist_q;
  logic          [ PathW-1:0] path_stepped;
  hist_t                      hist_start;
  gz_hist_step_t              step_live;
  folds_t        [Tables-1:0] folds_q;
  folds_t        [Tables-1:0] folds_next;
  folds_t        [Tables-1:0] folds_stepped;
  folds_t        [Tables-1:0] folds_repaired;
  folds_t        [Tables-1:0] folds_lookup;
  logic                       step_now;
  logic                       restore_now;

  assign path_stepped  = update_i.step.taken ?
      {hist_q.path_hist[PathW-3:0], 2'b00} ^ update_i.step.target[PathW:1] : hist_q.path_hist;
  assign step_now = update_i.valid && !update_i.restore;
  assign restore_now = update_i.valid && update_i.restore;

  for (genvar t = 0; t < Tables; t++) begin : g_fold
    localparam int unsigned Len = hist_len(t);
    folds_t restored;

    assign restored = fold_all(update_i.hist.global_hist, Len);
    assign folds_stepped[t] = fold_step(
        folds_q[t], hist_q.global_hist, Len, update_i.step.cond_count, update_i.step.last_taken
    );
    assign folds_repaired[t] = fold_step(
        restored, update_i.hist.global_hist, Len, update_i.step.cond_count, update_i.step.last_taken
    );
    assign folds_next[t] = restore_now ? folds_repaired[t] : folds_lookup[t];
  end

  // The registers load the outputs, so each select of the update drives one
  // multiplexer per bit and not a second one for the register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q  <= '0;
      folds_q <= '0;
    end else begin
      hist_q  <= hist_o;
      folds_q <= folds_next;
    end
  end

  // The update of a block arrives in the cycle after its answer, together
  // with the answer of the next block, so that answer includes it. The step
  // is applied after the start is chosen, so that each step field selects
  // one multiplexer a bit on this path, the latest of the unit.
  always_comb begin
    step_live = update_i.step;
    if (!update_i.valid) begin
      step_live.cond_count = '0;
      step_live.taken      = 1'b0;
    end
  end

  assign hist_start = restore_now ? update_i.hist : hist_q;
  assign hist_o     = apply_step(hist_start, step_live);

  // ===========================================================================
  // Lookup histories
  // ===========================================================================

  // A lookup sees the update of this cycle, except a repair, whose checkpoint
  // cannot be folded in time for the table address. That lookup uses the
  // history from before the repair.
  for (genvar t = 0; t < Tables; t++) begin : g_lookup
    assign folds_lookup[t]     = step_now ? folds_stepped[t] : folds_q[t];
    assign fold_index_o[t]     = folds_lookup[t].index;
    assign fold_tag_o[t]       = folds_lookup[t].tag;
    assign fold_tag_short_o[t] = folds_lookup[t].tag_short;
  end

  // The checkpoint is kept off this output, because the path from the port
  // to it is the latest of the unit at its port budgets.
  assign lookup_path_o = step_now ? path_stepped : hist_q.path_hist;

  for (genvar t = 0; t < Tables; t++) begin : g_path
    localparam int unsigned PathLen = (hist_len(t) < PathW) ? hist_len(t) : PathW;

    always_comb begin
      fold_path_o[t] = '0;
      for (int unsigned bit_idx = 0; bit_idx < PathLen; bit_idx++) begin
        fold_path_o[t][bit_idx%IndexW] ^= lookup_path_o[bit_idx];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar t = 0; t < Tables; t++) begin : g_fold_check
    a_fold_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) folds_q[t] == fold_all(
        hist_q.global_hist, hist_len(t)
    ))
    else $error("gz_tage_hist: folded history of table %0d differs from its register", t);
  end

  a_step_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_i.valid |-> update_i.step.cond_count <= 2'd2)
  else $error("gz_tage_hist: more than two conditional branches in a step");

  a_update_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {update_i.valid, update_i.valid && update_i.restore}
  ))
  else $error("gz_tage_hist: update control unknown");
`endif

endmodule
