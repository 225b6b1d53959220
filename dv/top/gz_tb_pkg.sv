// =============================================================================
// gz_tb_pkg.sv: shared memory, page walk and testbench state
// =============================================================================

package gz_tb_pkg;

  import gz_pkg::*;

  // ===========================================================================
  // Memory
  // ===========================================================================

  localparam logic [63:0] MemBase  = 64'h8000_0000;
  localparam int unsigned MemBytes = 32'h0100_0000;

  bit [7:0] memory[MemBytes];

  typedef struct {
    logic [63:0] addr;
    bit [7:0]    old_byte;
  } gz_undo_t;

  gz_undo_t undo_log[$];

  function automatic bit mem_in_range(input logic [63:0] addr, input int unsigned bytes);
    return addr >= MemBase && addr + bytes <= MemBase + MemBytes && addr + bytes > addr;
  endfunction

  function automatic bit [7:0] mem_read8(input logic [63:0] addr);
    if (!mem_in_range(addr, 1)) return 8'h00;
    return memory[addr-MemBase];
  endfunction

  function automatic logic [63:0] mem_read64(input logic [63:0] addr);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = mem_read8(addr + b);
    return value;
  endfunction

  function automatic logic [31:0] mem_read32(input logic [63:0] addr);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = mem_read8(addr + b);
    return value;
  endfunction

  // Every write is logged so that a mid-run reset can restore the image.
  function automatic void mem_write8(input logic [63:0] addr, input bit [7:0] value);
    if (!mem_in_range(addr, 1)) return;
    undo_log.push_back('{addr: addr, old_byte: memory[addr-MemBase]});
    memory[addr-MemBase] = value;
  endfunction

  function automatic void mem_restore();
    while (undo_log.size() > 0) begin
      gz_undo_t undo = undo_log.pop_back();
      memory[undo.addr-MemBase] = undo.old_byte;
    end
  endfunction

  // ===========================================================================
  // Page walk
  // ===========================================================================

  typedef struct {
    gz_fault_e   fault;
    logic [1:0]  level;
    logic [63:0] pte;
  } gz_walk_result_t;

  // Walks Sv39 or Sv48 from the current memory. Leaf permission, A and
  // superpage alignment are left to the ITLB, so only the structural faults of
  // the walk are raised here, as the privileged spec orders them.
  function automatic gz_walk_result_t page_walk(input logic [35:0] vpn, input gz_satp_mode_e mode,
                                                input logic [43:0] root_ppn);
    gz_walk_result_t result;
    logic [63:0] table_addr;
    logic [63:0] pte_addr;
    logic [63:0] pte;
    int levels;

    result = '{fault: FaultPage, level: 2'd0, pte: 64'd0};
    levels = (mode == SatpSv48) ? 4 : 3;
    table_addr = {8'd0, root_ppn, 12'd0};
    for (int level = levels - 1; level >= 0; level--) begin
      pte_addr = table_addr + 64'(vpn[9*level+:9]) * 8;
      if (!mem_in_range(pte_addr, 8)) begin
        result.fault = FaultAccess;
        return result;
      end
      pte = mem_read64(pte_addr);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) return result;
      if (pte[1] || pte[3]) begin
        result.fault = FaultNone;
        result.level = 2'(level);
        result.pte   = pte;
        return result;
      end
      if (pte[4] || pte[6] || pte[7]) return result;
      table_addr = {8'd0, pte[53:10], 12'd0};
    end
    return result;
  endfunction

  typedef struct {
    bit          ok;
    gz_fault_e   fault;
    logic [63:0] paddr;
  } gz_xlate_t;

  // full translation with the leaf checks of the ITLB, for the reference model
  function automatic gz_xlate_t translate(input logic [63:0] vaddr, input gz_priv_e priv,
                                          input logic [63:0] satp);
    gz_xlate_t result;
    gz_walk_result_t walk;
    gz_satp_mode_e mode;
    logic [63:0] pte;
    logic [63:0] ppn;
    int shift;

    result = '{ok: 1'b0, fault: FaultNone, paddr: 64'd0};
    mode = gz_satp_mode_e'(satp[63:60]);
    if (priv == PrivM || mode == SatpBare) begin
      result.paddr = vaddr;
      result.ok = vaddr[63:56] == 0;
      result.fault = result.ok ? FaultNone : FaultAccess;
      return result;
    end
    if ((mode == SatpSv39 && vaddr[63:38] != {26{vaddr[38]}}) ||
        (mode == SatpSv48 && vaddr[63:47] != {17{vaddr[47]}})) begin
      result.fault = FaultPage;
      return result;
    end
    walk = page_walk(vaddr[47:12], mode, satp[43:0]);
    if (walk.fault != FaultNone) begin
      result.fault = walk.fault;
      return result;
    end
    pte = walk.pte;
    shift = 12 + 9 * int'(walk.level);
    ppn = {20'd0, pte[53:10]};
    if (!pte[3] || !pte[6] || (priv == PrivU && !pte[4]) || (priv == PrivS && pte[4]) ||
        ((ppn << 12) & ((64'd1 << shift) - 1)) != 0) begin
      result.fault = FaultPage;
      return result;
    end
    result.ok = 1'b1;
    result.paddr = (ppn << 12) | (vaddr & ((64'd1 << shift) - 1));
    return result;
  endfunction

  // ===========================================================================
  // Shared model state
  // ===========================================================================

  // L2 error responses by physical line, and lines made good for a retry
  int unsigned l2_errors[logic [49:0]];
  bit          l2_immune[logic [49:0]];

  // beats (32-byte windows) of each line that came back with an error
  logic [1:0]  l2_error_beats[logic [49:0]];

  // whether the window of a physical address came back with an error
  function automatic bit l2_window_failed(input logic [55:0] paddr);
    return l2_error_beats.exists(paddr[55:6]) && l2_error_beats[paddr[55:6]][paddr[5]];
  endfunction

  // line that fails every response until its retry, from +l2_err_line
  bit          l2_poison_valid;
  logic [49:0] l2_poison_line;

  // lines to snoop, pushed by committed stores
  logic [49:0] snoop_queue[$];

  // last accepted snoop of each line that has not been requested since
  longint unsigned snoop_time[logic [49:0]];

  // last accepted request of each line
  longint unsigned request_time[logic [49:0]];

  // L2 activity seen by the back end at a redirect
  int unsigned l2_outstanding;
  bit          snoop_waiting;

  // walk outstanding at the walker, seen by the back end at a satp change
  bit          walk_outstanding;
  logic [35:0] walk_vpn;

  // lines of committed micro-ops, and whether DEFERRED_FILL was set at every
  // policy write since reset, for the deferred fill check
  bit          committed_lines[logic [49:0]];
  bit          deferred_fill_held;

  // PCs of committed instructions, for the commit-time training check
  bit          committed_pcs[logic [63:0]];

  // Code that another agent rewrites at +rewrite_site: the encoding of each
  // version, the cycle in which the first snoop of the line after its write
  // was accepted (0 before that), the last cycle in which fetch took a block
  // whose lines include the rewritten line and whether it was on the decode
  // path.
  bit              rewrite_valid;
  logic [63:0]     rewrite_site;
  logic [31:0]     rewrite_codes[$];
  longint unsigned rewrite_snooped[$];
  bit              rewrite_decode;
  bit              rewrite_fetch_now;
  bit              rewrite_fetch_decode_now;
  longint unsigned rewrite_fetch_cycle;
  bit              rewrite_fetch_decode;

  function automatic bit rewrite_line(input logic [49:0] line);
    return rewrite_valid && line == rewrite_site[55:6];
  endfunction

  // Version 0 is the program's own encoding. Later versions alternate
  // between addiw and xori on the same registers, with the version as the
  // immediate, so every version has an encoding of its own.
  function automatic logic [31:0] rewrite_code(input int version);
    logic [31:0] base;
    base = rewrite_codes[0];
    if (version == 0) return base;
    if (version[0]) return {12'(version), base[19:15], 3'b000, base[11:7], 7'b0011011};
    return {12'(version), base[19:15], 3'b100, base[11:7], 7'b0010011};
  endfunction

  function automatic int rewrite_version_of(input logic [31:0] instr);
    for (int version = rewrite_codes.size() - 1; version >= 0; version--)
      if (rewrite_codes[version] == instr) return version;
    return -1;
  endfunction

  // cover points by name
  int unsigned covers[string];

  function automatic void cover_hit(input string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
  endfunction

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int unsigned errors;
  longint unsigned cycle;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic string uop_text(input gz_uop_t uop);
    return $sformatf(
        "pc=%h instr=%h op=%0d(%s) rvc=%0d fused=%0d len=%0d rd=%h rs1=%h rs2=%h rs3=%h imm=%h rm=%0d aq=%0d rl=%0d taint=%0d exc=%0d/%0d/%h",
        uop.pc, uop.instr, uop.op, uop.op.name(), uop.rvc, uop.fused, uop.len, uop.rd, uop.rs1,
        uop.rs2, uop.rs3, uop.imm, uop.rm, uop.aq, uop.rl, uop.taint, uop.exc_valid, uop.exc_cause,
        uop.exc_tval);
  endfunction

  // ===========================================================================
  // Knobs
  // ===========================================================================

  function automatic int unsigned knob(input string name, input int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic logic [63:0] knob_hex(input string name, input logic [63:0] default_value);
    logic [63:0] value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return default_value;
  endfunction

  // ===========================================================================
  // Program symbols
  // ===========================================================================

  logic [63:0] symbols[string];
  bit          symbols_loaded;

  // reads the nm listing beside the program, when there is one
  function automatic void load_symbols();
    string prog;
    string text;
    string name;
    string kind;
    logic [63:0] addr;
    int file;
    if (symbols_loaded) return;
    symbols_loaded = 1;
    if (!$value$plusargs("prog=%s", prog)) return;
    file = $fopen({prog, "/symbols.txt"}, "r");
    if (file == 0) return;
    while ($fgets(text, file) != 0)
      if ($sscanf(text, "%h %s %s", addr, kind, name) == 3) symbols[name] = addr;
    $fclose(file);
  endfunction

  // a symbol of the program, a symbol plus a hex offset, or a hex address
  function automatic logic [63:0] address_of(input string text);
    logic [63:0] value;
    logic [63:0] offset;
    load_symbols();
    if (symbols.exists(text)) return symbols[text];
    for (int position = 1; position < text.len(); position++)
      if (text[position] == "+" && symbols.exists(text.substr(0, position - 1)) &&
          $sscanf(text.substr(position + 1, text.len() - 1), "%h", offset) == 1)
        return symbols[text.substr(0, position - 1)] + offset;
    if ($sscanf(text, "%h", value) != 1 || value == 0)
      fail($sformatf("address %s is not a symbol of the program", text));
    return value;
  endfunction

  // a knob of the form FROM:TO, each a symbol or a hex address
  function automatic bit knob_range(input string name, output logic [63:0] low, output logic [63:0] high);
    string text;
    int split;
    low = 0;
    high = 0;
    if (!$value$plusargs({name, "=%s"}, text)) return 0;
    split = -1;
    for (int position = 0; position < text.len(); position++) if (text[position] == ":") split = position;
    if (split <= 0) begin
      fail($sformatf("knob %s=%s is not FROM:TO", name, text));
      return 0;
    end
    low = address_of(text.substr(0, split - 1));
    high = address_of(text.substr(split + 1, text.len() - 1));
    return 1;
  endfunction

  function automatic bit knob_address(input string name, output logic [63:0] value);
    string text;
    value = 0;
    if (!$value$plusargs({name, "=%s"}, text)) return 0;
    value = address_of(text);
    return 1;
  endfunction

  // true with a probability of percent in 100
  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

endpackage
