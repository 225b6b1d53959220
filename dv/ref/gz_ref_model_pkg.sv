// =============================================================================
// gz_ref_model_pkg.sv: expected micro-ops from a commit trace
// =============================================================================

package gz_ref_model_pkg;

  import gz_pkg::*;
  import gz_tb_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum int {
    ActNone,
    ActException,
    ActInterrupt,
    ActXret,
    ActFenceI,
    ActSfence,
    ActRefetch
  } gz_ref_action_e;

  typedef struct {
    logic [55:0] paddr;
    int unsigned bytes;
    logic [63:0] data;
  } gz_ref_store_t;

  typedef struct {
    logic [11:0] csr;
    logic [63:0] value;
  } gz_ref_csr_t;

  // one expected micro-op of the correct path
  typedef struct {
    gz_uop_t        uop;
    gz_priv_e       priv;
    bit             next_known;
    logic [63:0]    next_pc;
    gz_ref_action_e action;
    logic [63:0]    trap_target;
    gz_priv_e       trap_priv;
    logic [63:0]    trap_cause;
    bit             paddr_ok;
    logic [55:0]    paddr;
    bit             crosses_line;
    bit             paddr_second_ok;
    logic [55:0]    paddr_second;
    bit             is_branch;
    gz_cfi_e        cfi;
    bit             is_load;
    int             store_first;
    int             store_count;
    int             csr_first;
    int             csr_count;
    int             line;
    gz_uop_t        first_half;
    gz_uop_t        second_half;
    bit             load_addr_valid;
    logic [63:0]    load_addr;
  } gz_ref_entry_t;

  // taint map and fence state of the path at one micro-op
  typedef struct packed {
    logic [31:0] int_taint;
    logic [31:0] fp_taint;
    gz_fence_e   block_fence;
  } gz_ref_state_t;

  // ===========================================================================
  // Operation classes
  // ===========================================================================

  function automatic bit op_is_cond(input gz_op_e op);
    return op inside {OpBeq, OpBne, OpBlt, OpBge, OpBltu, OpBgeu};
  endfunction

  function automatic bit op_is_reg_jump(input gz_op_e op);
    return op inside {OpJalr, OpAuipcJalr};
  endfunction

  function automatic bit op_is_control(input gz_op_e op);
    return op_is_cond(op) || op_is_reg_jump(op) || op == OpJal;
  endfunction

  function automatic bit op_is_load(input gz_op_e op);
    return op inside {OpLb, OpLh, OpLw, OpLd, OpLbu, OpLhu, OpLwu, OpFlw, OpFld, OpLrW, OpLrD};
  endfunction

  function automatic bit op_never_tainted(input gz_op_e op);
    return op inside {OpLui, OpAuipc, OpLuiAddi, OpJal, OpJalr, OpAuipcJalr};
  endfunction

  function automatic bit op_is_csr(input gz_op_e op);
    return op inside {OpCsrrw, OpCsrrs, OpCsrrc, OpCsrrwi, OpCsrrsi, OpCsrrci};
  endfunction

  function automatic bit is_link(input gz_reg_t register);
    return register.valid && !register.fp && (register.idx == 5'd1 || register.idx == 5'd5);
  endfunction

  // resolution kind of a jump through a register, from the RAS hints
  function automatic gz_cfi_e jump_kind(input gz_uop_t uop);
    if (uop.op == OpAuipcJalr) return is_link(uop.rd) ? CfiIndCall : CfiInd;
    if (is_link(uop.rd)) return CfiIndCall;
    if (is_link(uop.rs1)) return CfiRet;
    return CfiInd;
  endfunction

  // length code of a resolved branch (interface section 5.1): a fused
  // auipc/jalr pair is CfiLen8, or CfiLen6 with a compressed jalr, at the
  // auipc's position
  function automatic gz_cfi_len_e cfi_len(input gz_uop_t uop);
    if (uop.op == OpAuipcJalr) return (uop.len == 6) ? CfiLen6 : CfiLen8;
    return uop.rvc ? CfiLen2 : CfiLen4;
  endfunction

  function automatic gz_fence_e fence_kind(input logic [63:0] policy, input gz_priv_e priv);
    logic [1:0] field;
    case (priv)
      PrivU:   field = policy[1:0];
      PrivS:   field = policy[3:2];
      default: field = policy[5:4];
    endcase
    return (field == 2'd3) ? FenceOff : gz_fence_e'(field);
  endfunction

  // ===========================================================================
  // Decoder access
  // ===========================================================================

  function automatic gz_uop_t decode(input logic [63:0] pc, input logic [31:0] instr);
    gz_uop_t uop;
    uop = gz_ref_decode_pkg::gz_ref_decode(instr, pc);
    uop.pos = '0;
    uop.pred_taken = 1'b0;
    uop.pred_target = '0;
    return uop;
  endfunction

  function automatic bit fuse(input gz_uop_t first, input gz_uop_t second, output gz_uop_t fused);
    bit result;
    result = gz_ref_decode_pkg::gz_ref_fuse(first, second, fused);
    fused.pos = '0;
    fused.pred_taken = 1'b0;
    fused.pred_target = '0;
    return result;
  endfunction

  function automatic gz_uop_t fetch_fault(input logic [63:0] pc, input logic [4:0] cause,
                                          input logic [63:0] tval);
    gz_uop_t uop;
    uop = '0;
    uop.pc = pc;
    uop.op = OpException;
    uop.exc_valid = 1'b1;
    uop.exc_cause = cause;
    uop.exc_tval = tval;
    return uop;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  typedef struct {
    bit          trap;
    gz_priv_e    priv;
    logic [63:0] pc;
    logic [31:0] instr;
    logic [63:0] cause;
    logic [63:0] tval;
    gz_priv_e    new_priv;
    logic [63:0] handler;
    logic [63:0] satp;
    int          store_first;
    int          store_count;
    int          csr_first;
    int          csr_count;
    int          line;
    bit          load_addr_valid;
    logic [63:0] load_addr;
  } gz_ref_record_t;

  class gz_ref_model;

    gz_ref_entry_t  entries[$];
    gz_ref_store_t  stores[$];
    gz_ref_csr_t    csr_writes[$];
    gz_ref_record_t records[$];
    int unsigned    warnings;

    // -------------------------------------------------------------------------
    // Trace reading
    // -------------------------------------------------------------------------

    function automatic bit load(input string path);
      int file;
      string text;
      string tag;
      string instr_text;
      int line_number;
      bit ended;
      logic [63:0] satp;
      gz_priv_e priv;
      logic [63:0] fields[5];
      gz_ref_record_t record;

      file = $fopen(path, "r");
      if (file == 0) begin
        fail($sformatf("reference model: cannot open trace %s", path));
        return 0;
      end
      satp = '0;
      priv = PrivM;
      line_number = 0;
      ended = 0;
      while (!$feof(file) && !ended) begin
        text = "";
        if ($fgets(text, file) == 0) break;
        line_number++;
        if (text.len() == 0 || text == "\n") continue;
        tag = "";
        void'($sscanf(text, "%s", tag));
        case (tag)
          "I": begin
            if ($sscanf(text, "I %h %h %s", fields[0], fields[1], instr_text) != 3 ||
                !(instr_text.len() inside {4, 8})) begin
              fail($sformatf("trace line %0d not parsed: %s", line_number, text));
              $fclose(file);
              return 0;
            end
            record = '{trap: 0, priv: gz_priv_e'(fields[0][1:0]), pc: fields[1],
                       instr: 32'(instr_text.atohex()), cause: '0, tval: '0, new_priv: PrivM,
                       handler: '0, satp: satp, store_first: stores.size(), store_count: 0,
                       csr_first: csr_writes.size(), csr_count: 0, line: line_number,
                       load_addr_valid: 0, load_addr: '0};
            priv = record.priv;
            records.push_back(record);
          end
          "L": begin
            if ($sscanf(text, "L %h", fields[0]) != 1 || records.size() == 0 || records[$].trap) begin
              fail($sformatf("trace line %0d not parsed: %s", line_number, text));
              $fclose(file);
              return 0;
            end
            if (!records[$].load_addr_valid) begin
              records[$].load_addr_valid = 1;
              records[$].load_addr = fields[0];
            end
          end
          "M": begin
            gz_ref_store_t store;
            gz_xlate_t xlate;
            if ($sscanf(text, "M %h %h %h", fields[0], fields[1], fields[2]) != 3 ||
                records.size() == 0 || records[$].trap) begin
              fail($sformatf("trace line %0d not parsed: %s", line_number, text));
              $fclose(file);
              return 0;
            end
            xlate = translate(fields[0], records[$].priv, records[$].satp);
            store = '{paddr: xlate.paddr[55:0], bytes: int'(fields[1]), data: fields[2]};
            if (!xlate.ok) begin
              warnings++;
              $display("WARNING reference model: store at %h (trace line %0d) does not translate",
                       fields[0], line_number);
            end else begin
              for (int b = 0; b < store.bytes && b < 8; b++)
                mem_write8(64'(store.paddr) + b, store.data[8*b+:8]);
            end
            stores.push_back(store);
            records[$].store_count++;
          end
          "C": begin
            if ($sscanf(text, "C %h %h", fields[0], fields[1]) != 2 || records.size() == 0 ||
                records[$].trap) begin
              fail($sformatf("trace line %0d not parsed: %s", line_number, text));
              $fclose(file);
              return 0;
            end
            csr_writes.push_back('{csr: fields[0][11:0], value: fields[1]});
            records[$].csr_count++;
            if (fields[0][11:0] == 12'h180) satp = fields[1];
          end
          "X": begin
            if ($sscanf(text, "X %h %h %h %h %h", fields[0], fields[1], fields[2], fields[3],
                        fields[4]) != 5) begin
              fail($sformatf("trace line %0d not parsed: %s", line_number, text));
              $fclose(file);
              return 0;
            end
            // The trace gives no old privilege, so the faulting instruction
            // runs at the privilege of the last event before it.
            record = '{trap: 1, priv: priv, pc: fields[1], instr: '0, cause: fields[0],
                       tval: fields[2], new_priv: gz_priv_e'(fields[3][1:0]), handler: fields[4],
                       satp: satp, store_first: stores.size(), store_count: 0,
                       csr_first: csr_writes.size(), csr_count: 0, line: line_number,
                       load_addr_valid: 0, load_addr: '0};
            priv = record.new_priv;
            records.push_back(record);
          end
          "E": ended = 1;
          default: begin
            fail($sformatf("trace line %0d not parsed: %s", line_number, text));
            $fclose(file);
            return 0;
          end
        endcase
      end
      $fclose(file);
      if (!ended) begin
        fail($sformatf("trace %s has no end line", path));
        return 0;
      end
      build();

      // the back end applies the stores again as they commit
      mem_restore();
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // Expected micro-ops
    // -------------------------------------------------------------------------

    function automatic gz_uop_t second_of(input gz_ref_record_t record);
      return decode(record.pc, record.instr);
    endfunction

    function automatic void set_paddr(inout gz_ref_entry_t entry, input logic [63:0] satp);
      gz_xlate_t xlate;
      logic [63:0] line_end;
      xlate = translate(entry.uop.pc, entry.priv, satp);
      entry.paddr_ok = xlate.ok;
      entry.paddr = xlate.paddr[55:0];
      line_end = {entry.uop.pc[63:6], 6'd0} + 64;
      entry.crosses_line = !entry.uop.exc_valid && entry.uop.pc + entry.uop.len > line_end;
      if (entry.crosses_line) begin
        xlate = translate(line_end, entry.priv, satp);
        entry.paddr_second_ok = xlate.ok;
        entry.paddr_second = xlate.paddr[55:0];
      end
    endfunction

    function automatic void build();
      // Each record is replayed on the memory in trace order, so that an
      // instruction read at a trap sees the stores before it.
      mem_restore();
      for (int index = 0; index < records.size(); index++) begin
        gz_ref_record_t record;
        gz_ref_entry_t entry;
        int consumed;
        record = records[index];
        entry = '{uop: '0, priv: record.priv, next_known: 0, next_pc: '0, action: ActNone,
                  trap_target: '0, trap_priv: PrivM, trap_cause: '0, paddr_ok: 0, paddr: '0,
                  crosses_line: 0, paddr_second_ok: 0, paddr_second: '0, is_branch: 0,
                  cfi: CfiNone, is_load: 0, store_first: record.store_first,
                  store_count: record.store_count, csr_first: record.csr_first,
                  csr_count: record.csr_count, line: record.line, first_half: '0,
                  second_half: '0, load_addr_valid: record.load_addr_valid,
                  load_addr: record.load_addr};
        consumed = 1;
        if (record.trap) begin
          bit interrupt;
          interrupt = record.cause[63];
          if (!interrupt && record.cause[4:0] inside {CauseFetchAccess, CauseFetchPage} &&
              record.cause[62:5] == 0) begin
            entry.uop = fetch_fault(record.pc, record.cause[4:0], record.tval);
          end else begin
            gz_xlate_t xlate;
            logic [31:0] instr;
            xlate = translate(record.pc, record.priv, record.satp);
            instr = xlate.ok ? mem_read32(xlate.paddr) : 32'd0;
            if (!interrupt && record.cause == 64'd2 && record.tval != 0) instr = record.tval[31:0];
            if (instr[1:0] != 2'b11) instr[31:16] = '0;
            entry.uop = decode(record.pc, instr);
          end
          entry.action = interrupt ? ActInterrupt : ActException;
          entry.trap_target = record.handler;
          entry.trap_priv = record.new_priv;
          entry.trap_cause = record.cause;
        end else begin
          gz_uop_t first;
          gz_uop_t fused;
          first = decode(record.pc, record.instr);
          entry.uop = first;
          if (first.exc_valid) begin
            warnings++;
            $display("WARNING reference model: trace line %0d commits %h, which decode calls illegal",
                     record.line, record.instr);
          end
          if (index + 1 < records.size() && !records[index+1].trap && record.store_count == 0 &&
              record.csr_count == 0 && records[index+1].pc[63:6] == record.pc[63:6] &&
              records[index+1].pc == record.pc + first.len &&
              fuse(first, second_of(records[index+1]), fused)) begin
            // both halves kept for a pair that a block boundary splits
            entry.uop = fused;
            entry.first_half = first;
            entry.second_half = second_of(records[index+1]);
            entry.store_count = records[index+1].store_count;
            entry.store_first = records[index+1].store_first;
            entry.csr_count = records[index+1].csr_count;
            entry.csr_first = records[index+1].csr_first;
            consumed = 2;
          end
        end

        if (index + consumed < records.size()) begin
          entry.next_known = 1;
          entry.next_pc = records[index+consumed].pc;
        end
        if (!record.trap) begin
          bit policy_write;
          policy_write = 0;
          for (int c = entry.csr_first; c < entry.csr_first + entry.csr_count; c++)
            if (csr_writes[c].csr == 12'h180 || csr_writes[c].csr inside {[12'h5C0 : 12'h5C3]})
              policy_write = 1;
          case (entry.uop.op)
            OpMret, OpSret: entry.action = ActXret;
            OpFenceI:       entry.action = ActFenceI;
            OpSfenceVma:    entry.action = ActSfence;
            default:        entry.action = policy_write ? ActRefetch : ActNone;
          endcase
          if (entry.action != ActNone) begin
            entry.trap_target = entry.next_known ? entry.next_pc : entry.uop.pc + entry.uop.len;
            entry.trap_priv = (index + consumed < records.size() && !records[index+consumed].trap) ?
                records[index+consumed].priv : record.priv;
          end
        end
        entry.is_branch = !entry.uop.exc_valid &&
            (op_is_cond(entry.uop.op) || op_is_reg_jump(entry.uop.op));
        entry.cfi = op_is_cond(entry.uop.op) ? CfiCond :
            op_is_reg_jump(entry.uop.op) ? jump_kind(entry.uop) : CfiNone;
        entry.is_load = !entry.uop.exc_valid && op_is_load(entry.uop.op);
        set_paddr(entry, record.satp);
        entries.push_back(entry);

        // replay the memory effects of the records taken
        for (int r = index; r < index + consumed; r++)
          for (int s = records[r].store_first; s < records[r].store_first + records[r].store_count; s++)
            for (int b = 0; b < stores[s].bytes && b < 8; b++)
              mem_write8(64'(stores[s].paddr) + b, stores[s].data[8*b+:8]);
        index += consumed - 1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Taint and fences
    // -------------------------------------------------------------------------

    static function automatic logic source_taint(input gz_ref_state_t state, input gz_reg_t register);
      if (!register.valid) return 1'b0;
      if (register.fp) return state.fp_taint[register.idx];
      return register.idx != 0 && state.int_taint[register.idx];
    endfunction

    // Gives the fence expected before the micro-op and its taint, and moves
    // the state past it.
    static function automatic void step(input gz_uop_t uop, input gz_priv_e priv,
                                        input logic [63:0] policy, input bit replay,
                                        inout gz_ref_state_t state, output gz_fence_e fence,
                                        output logic taint);
      logic sources;
      gz_fence_e kind;
      gz_fence_e need;

      fence = FenceOff;
      taint = 1'b0;
      if (uop.exc_valid) return;

      sources = source_taint(state, uop.rs1) | source_taint(state, uop.rs2) |
          source_taint(state, uop.rs3);
      kind = fence_kind(policy, priv);
      need = FenceOff;
      if (kind != FenceOff && source_taint(state, uop.rs1)) begin
        if (op_is_load(uop.op)) need = kind;
        if (uop.op == OpJalr) need = FenceSerial;
      end
      if (need != FenceOff && state.block_fence < need) begin
        fence = need;
        state.block_fence = need;
      end

      taint = op_never_tainted(uop.op) ? 1'b0 : sources | (replay && op_is_load(uop.op));
      if (uop.rd.valid) begin
        if (uop.rd.fp) state.fp_taint[uop.rd.idx] = taint;
        else if (uop.rd.idx != 0) state.int_taint[uop.rd.idx] = taint;
      end
      if (op_is_control(uop.op)) state.block_fence = FenceOff;
    endfunction

    // taint of the trap arguments on a trap into a higher privilege
    static function automatic void trap_taint(inout gz_ref_state_t state, input gz_priv_e old_priv,
                                              input gz_priv_e new_priv, input logic [63:0] policy,
                                              input logic [63:0] taint_args);
      if (policy[8] && new_priv > old_priv) state.int_taint |= {taint_args[31:1], 1'b0};
    endfunction

  endclass

endpackage
