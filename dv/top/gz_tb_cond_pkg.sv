// =============================================================================
// gz_tb_cond_pkg.sv: predicted targets of taken conditional branches
// =============================================================================

package gz_tb_cond_pkg;

  import gz_pkg::*;
  import gz_tb_pkg::*;
  import gz_ref_model_pkg::*;

  localparam int unsigned ShowCases = 8;

  // A block predicted before the training write of a committed branch can
  // still carry the old target. At most 23 blocks younger than the branch's
  // own share the FTQ with it when its write is taken, and the lookups of
  // the next two cycles can still answer from the state before the write.
  localparam int unsigned DefaultGrace = 25;

  typedef struct {
    logic [63:0]     target;
    bit              paddr_ok;
    logic [55:0]     paddr;
    int unsigned     bytes;
    longint unsigned runs;
    longint unsigned cycle;
  } armed_t;

  bit              knobs_read;
  bit              enabled;
  int unsigned     grace;
  int unsigned     checked_min;

  armed_t          armed         [logic [95:0]];
  longint unsigned runs;
  bit              run_seen;
  gz_ftq_idx_t     run_index;

  longint unsigned arms;
  longint unsigned clears;
  longint unsigned checked;
  longint unsigned wrong;
  longint unsigned not_taken;
  longint unsigned in_grace;
  longint unsigned in_grace_other;
  longint unsigned in_grace_other_max;
  longint unsigned stale_before;

  // wrong deliveries by branch, with the last target seen
  longint unsigned wrong_count   [logic [95:0]];
  logic [63:0]     wrong_target  [logic [95:0]];

  // probe counts
  bit              probe_bound;
  longint unsigned corrections_in_range;
  longint unsigned btb_cond_writes;
  longint unsigned btb_cond_fall_through;

  function automatic void read_knobs();
    knobs_read  = 1;
    enabled     = knob("cond_target", 0) != 0;
    grace       = knob("cond_target_grace", DefaultGrace);
    checked_min = knob("cond_target_min", 1);
  endfunction

  function automatic logic [95:0] key_of(input logic [63:0] pc, input logic [31:0] instr);
    return {pc, instr};
  endfunction

  // ===========================================================================
  // Encodings
  // ===========================================================================

  // B-type, or c.beqz and c.bnez
  function automatic bit cond_offset(input logic [31:0] instr, output logic [63:0] offset);
    offset = '0;
    if (instr[1:0] == 2'b11) begin
      if (instr[6:0] != 7'b1100011 || instr[14:13] == 2'b01) return 0;
      offset = {{52{instr[31]}}, instr[7], instr[30:25], instr[11:8], 1'b0};
      return 1;
    end
    if (instr[31:16] != '0 || instr[1:0] != 2'b01 || instr[15:14] != 2'b11) return 0;
    offset = {{56{instr[12]}}, instr[6:5], instr[2], instr[11:10], instr[4:3], 1'b0};
    return 1;
  endfunction

  function automatic int unsigned instr_bytes(input logic [31:0] instr);
    return instr[1:0] == 2'b11 ? 4 : 2;
  endfunction

  // ===========================================================================
  // Delivery
  // ===========================================================================

  // Blocks are counted as runs of one FTQ index on the micro-op port.
  function automatic void uop_seen(input gz_uop_t uop);
    if (run_seen && uop.pos.ftq_idx == run_index) return;
    run_seen  = 1;
    run_index = uop.pos.ftq_idx;
    runs++;
  endfunction

  function automatic void delivered(input gz_uop_t uop, input logic [31:0] instr);
    logic [63:0] offset;
    logic [63:0] target;
    logic [95:0] key;

    if (!knobs_read) read_knobs();
    if (!enabled || uop.exc_valid || !cond_offset(instr, offset)) return;
    target = uop.pc + offset;
    key = key_of(uop.pc, instr);

    if (!armed.exists(key)) begin
      if (uop.pred_taken && uop.pred_target != target) begin
        stale_before++;
        cover_hit("cond_target_stale_before");
      end
      return;
    end

    if (runs - armed[key].runs <= longint'(grace)) begin
      in_grace++;
      if (uop.pred_taken && uop.pred_target != target) begin
        in_grace_other++;
        if (runs - armed[key].runs > in_grace_other_max) in_grace_other_max = runs - armed[key].runs;
      end
      return;
    end
    if (!uop.pred_taken) begin
      not_taken++;
      return;
    end
    checked++;
    cover_hit("cond_target_checked");
    if (uop.pred_target == target) return;
    wrong++;
    wrong_count[key] = wrong_count.exists(key) ? wrong_count[key] + 1 : 1;
    wrong_target[key] = uop.pred_target;
    if (wrong <= ShowCases)
      fail($sformatf("conditional at %h (%h) predicted taken to %h, its taken target is %h; resolved taken and committed in cycle %0d, %0d blocks before",
                     uop.pc, instr, uop.pred_target, target, armed[key].cycle, runs - armed[key].runs));
  endfunction

  // ===========================================================================
  // Commit
  // ===========================================================================

  function automatic void clear_all();
    if (armed.size() != 0) clears++;
    armed.delete();
  endfunction

  function automatic void clear_bytes(input logic [55:0] paddr, input int unsigned bytes);
    logic [95:0] hit[$];
    foreach (armed[key])
      if (armed[key].paddr_ok && paddr < armed[key].paddr + armed[key].bytes &&
          armed[key].paddr < paddr + bytes)
        hit.push_back(key);
    foreach (hit[index]) armed.delete(hit[index]);
    if (hit.size() != 0) clears++;
  endfunction

  // A branch is armed by its first taken resolution that commits. Code
  // changes disarm it: fence.i, sfence.vma, a satp write, or a store to its
  // bytes.
  function automatic void committed_entry(input gz_ref_model model, input gz_ref_entry_t entry,
                                          input bit resolved_taken);
    logic [63:0] offset;
    logic [95:0] key;

    if (!knobs_read) read_knobs();
    if (entry.action inside {ActFenceI, ActSfence}) clear_all();
    for (int c = entry.csr_first; c < entry.csr_first + entry.csr_count; c++)
      if (model.csr_writes[c].csr == 12'h180) clear_all();
    for (int s = entry.store_first; s < entry.store_first + entry.store_count; s++)
      clear_bytes(model.stores[s].paddr, model.stores[s].bytes);

    if (!enabled || !resolved_taken || entry.uop.exc_valid || !cond_offset(entry.uop.instr, offset)) return;
    key = key_of(entry.uop.pc, entry.uop.instr);
    if (armed.exists(key)) return;
    armed[key] = '{target: entry.uop.pc + offset, paddr_ok: entry.paddr_ok, paddr: entry.paddr,
                   bytes: instr_bytes(entry.uop.instr), runs: runs, cycle: cycle};
    arms++;
    cover_hit("cond_target_armed");
  endfunction

  function automatic void reset();
    armed.delete();
    run_seen = 0;
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report();
    if (!knobs_read) read_knobs();
    if (probe_bound)
      $display("cond probe: %0d corrections to the +cond_corr range, %0d conditional BTB writes, %0d of them to the fall-through",
               corrections_in_range, btb_cond_writes, btb_cond_fall_through);
    if (!enabled) return;
    $display("cond target: %0d branches armed, %0d disarmings, %0d deliveries predicted taken checked, %0d to a wrong target",
             arms, clears, checked, wrong);
    $display("cond target: %0d deliveries within the grace of %0d blocks (%0d to another target, the latest %0d blocks after arming), %0d predicted not taken, %0d stale targets before arming",
             in_grace, grace, in_grace_other, in_grace_other_max, not_taken, stale_before);
    foreach (wrong_count[key])
      $display("cond target: %0d wrong deliveries of the conditional at %h (%h), the last to %h", wrong_count[key],
               key[95:32], key[31:0], wrong_target[key]);
    $display("FIGURE cond_target_checked %0d", checked);
    $display("FIGURE cond_target_wrong %0d", wrong);
    if (checked < checked_min)
      fail($sformatf("%0d deliveries of armed conditionals predicted taken were checked, %0d needed", checked,
                     checked_min));
  endfunction

endpackage
