// =============================================================================
// tb_gz_dec.sv: gz_dec testbench against the reference decode
// =============================================================================

module tb_gz_dec;

  import gz_pkg::*;
  import gz_ref_decode_pkg::*;

  localparam int unsigned Lanes = GzCfg.DecodeWidth;
  localparam int unsigned SweepValues = 1 << 16;
  localparam int unsigned MaxErrors = 20;

  typedef logic [InstrW-1:0] word_t;

  // ===========================================================================
  // Options
  // ===========================================================================

  string       test_name;
  int unsigned groups;
  int unsigned ready_pct;
  int unsigned flush_pct;
  int unsigned fault_pct;
  int unsigned pair_pct;
  int unsigned idle_pct;
  int unsigned kill_pct;
  int unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("groups=%d", groups)) groups = 20000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("flush_pct=%d", flush_pct)) flush_pct = 2;
    if (!$value$plusargs("fault_pct=%d", fault_pct)) fault_pct = 3;
    if (!$value$plusargs("pair_pct=%d", pair_pct)) pair_pct = 15;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 10;
    if (!$value$plusargs("kill_pct=%d", kill_pct)) kill_pct = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2000;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic          clk;
  logic          rst_n;
  logic          flush;
  gz_dec_group_t group;
  logic          group_ready;
  gz_dec_out_t   bundle;
  logic          bundle_ready;
  gz_kill_t      kill;
  gz_ftq_idx_t   ftq_head;
  logic          ftq_head_lap;

  gz_dec u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .kill_i            (kill),
      .ftq_head_i        (ftq_head),
      .ftq_head_lap_i    (ftq_head_lap),
      .dec_group_i       (group),
      .dec_group_ready_o (group_ready),
      .dec_bundle_o      (bundle),
      .dec_bundle_ready_i(bundle_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Random helpers
  // ===========================================================================

  function automatic int unsigned pick(input int unsigned n);
    return (n == 0) ? 0 : ($urandom % n);
  endfunction

  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [4:0] any_reg();
    // small numbers come up often so that register matches happen
    return chance(50) ? 5'(pick(4)) : 5'($urandom);
  endfunction

  // ===========================================================================
  // 32-bit encodings
  // ===========================================================================

  localparam logic [4:0] MajorList[21] = '{
      5'b00000,
      5'b00001,
      5'b00011,
      5'b00100,
      5'b00101,
      5'b00110,
      5'b01000,
      5'b01001,
      5'b01011,
      5'b01100,
      5'b01101,
      5'b01110,
      5'b10000,
      5'b10001,
      5'b10010,
      5'b10011,
      5'b10100,
      5'b11000,
      5'b11001,
      5'b11011,
      5'b11100
  };

  localparam logic [4:0] AmoList[11] = '{
      5'b00010,
      5'b00011,
      5'b00001,
      5'b00000,
      5'b00100,
      5'b01100,
      5'b01000,
      5'b10000,
      5'b10100,
      5'b11000,
      5'b11100
  };

  localparam logic [4:0] FpList[13] = '{
      5'b00000,
      5'b00001,
      5'b00010,
      5'b00011,
      5'b01011,
      5'b00100,
      5'b00101,
      5'b01000,
      5'b10100,
      5'b11000,
      5'b11010,
      5'b11100,
      5'b11110
  };

  localparam word_t SystemList[6] = '{
      32'h0000_0073,
      32'h0010_0073,
      32'h1020_0073,
      32'h3020_0073,
      32'h1050_0073,
      32'h1200_0073
  };

  function automatic logic [6:0] any_funct7();
    case (pick(
        5
    ))
      0, 1: return 7'b0000000;
      2: return 7'b0100000;
      3: return 7'b0000001;
      default: return 7'($urandom);
    endcase
  endfunction

  function automatic word_t random_wide();
    word_t       w;
    logic  [4:0] major;
    w = $urandom;
    w[1:0] = 2'b11;

    // fully random, mostly to hit unassigned opcodes and longer encodings
    if (chance(8)) return w;

    // OP-FP holds a third of the operations, so it is drawn more often
    major = chance(15) ? 5'b10100 : MajorList[pick(21)];
    w[6:2] = major;
    w[11:7] = any_reg();
    w[19:15] = any_reg();
    w[24:20] = any_reg();

    case (major)
      5'b00100, 5'b00110: begin
        // shifts get a legal or nearly legal upper field
        if (w[13:12] == 2'b01)
          w[31:25] = chance(70) ? {1'b0, chance(50), 4'b0, chance(20)} : 7'($urandom);
      end
      5'b01100, 5'b01110: w[31:25] = any_funct7();
      5'b01011: begin
        w[31:27] = chance(90) ? AmoList[pick(11)] : 5'($urandom);
        w[14:12] = chance(85) ? {2'b01, 1'($urandom)} : 3'($urandom);
        if (w[31:27] == 5'b00010 && chance(80)) w[24:20] = '0;
      end
      5'b10000, 5'b10001, 5'b10010, 5'b10011: begin
        w[26:25] = chance(85) ? {1'b0, 1'($urandom)} : 2'($urandom);
      end
      5'b10100: begin
        w[31:27] = chance(90) ? FpList[pick(13)] : 5'($urandom);
        w[26:25] = chance(85) ? {1'b0, 1'($urandom)} : 2'($urandom);
        if (chance(80)) w[24:20] = 5'(pick(4));
        if (chance(50)) w[14:12] = 3'(pick(3));
      end
      5'b11100: begin
        if (w[14:12] == 3'b000 || w[14:12] == 3'b100) begin
          if (chance(75)) w = SystemList[pick(6)];
          if (w[31:25] == 7'b0001001) begin
            w[19:15] = any_reg();
            w[24:20] = any_reg();
          end
          if (chance(10)) w[11:7] = any_reg();
        end
      end
      default: ;
    endcase
    return w;
  endfunction

  // ===========================================================================
  // Pairs
  // ===========================================================================

  function automatic word_t enc_i(input logic [11:0] imm, input logic [4:0] rs1,
                                  input logic [2:0] funct3, input logic [4:0] rd,
                                  input logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic word_t enc_u(input logic [19:0] imm, input logic [4:0] rd,
                                  input logic [6:0] opcode);
    return {imm, rd, opcode};
  endfunction

  // compressed c.addi, c.lui, c.slli, c.srli, c.jr, c.jalr
  function automatic word_t c_addi(input logic [4:0] rd, input logic [5:0] imm);
    return {16'b0, 3'b000, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  function automatic word_t c_lui(input logic [4:0] rd, input logic [5:0] imm);
    return {16'b0, 3'b011, imm[5], rd, imm[4:0], 2'b01};
  endfunction

  function automatic word_t c_slli(input logic [4:0] rd, input logic [5:0] shamt);
    return {16'b0, 3'b000, shamt[5], rd, shamt[4:0], 2'b10};
  endfunction

  function automatic word_t c_srli(input logic [2:0] rd_prime, input logic [5:0] shamt);
    return {16'b0, 3'b100, shamt[5], 2'b00, rd_prime, shamt[4:0], 2'b01};
  endfunction

  function automatic word_t c_jr(input logic [4:0] rs1, input bit link);
    return {16'b0, 3'b100, link, rs1, 5'b00000, 2'b10};
  endfunction

  // Builds a candidate pair. Registers match most of the time, and the rest
  // covers each mismatch that must block fusion.
  task automatic random_pair(output word_t first, output word_t second);
    logic [4:0] rd;
    logic [4:0] rd2;
    logic [4:0] rs1;
    logic [2:0] rd_prime;
    rd = chance(5) ? 5'd0 : 5'(1 + pick(31));
    rd_prime = 3'($urandom);
    rd2 = rd;
    rs1 = rd;
    case (pick(
        6
    ))
      0: rd2 = any_reg();
      1: rs1 = any_reg();
      default: ;
    endcase

    case (pick(
        9
    ))
      0: begin
        first  = enc_u(20'($urandom), rd, 7'b0110111);
        second = enc_i(12'($urandom), rs1, 3'b000, rd2, 7'b0010011);
      end
      1: begin
        first  = enc_u(20'($urandom), rd, 7'b0010111);
        second = enc_i(12'($urandom), rs1, 3'b000, rd2, 7'b1100111);
      end
      2: begin
        first  = enc_i({6'b0, 6'($urandom)}, any_reg(), 3'b001, rd, 7'b0010011);
        second = enc_i({6'b0, 6'($urandom)}, rs1, 3'b101, rd2, 7'b0010011);
      end
      3: begin
        first = c_lui(rd, 6'($urandom));
        second = chance(50) ? c_addi(rd2, 6'($urandom)) :
            enc_i(12'($urandom), rs1, 3'b000, rd2, 7'b0010011);
      end
      4: begin
        first  = enc_u(20'($urandom), rd, 7'b0110111);
        second = c_addi(rd2, 6'($urandom));
      end
      5: begin
        first  = enc_u(20'($urandom), rd, 7'b0010111);
        second = c_jr(rs1, rd2 == 5'd1);
      end
      6: begin
        first  = enc_u(20'($urandom), 5'd1, 7'b0010111);
        second = c_jr(5'd1, 1'b1);
      end
      7: begin
        first  = c_slli({2'b01, rd_prime}, 6'($urandom));
        second = c_srli(chance(80) ? rd_prime : 3'($urandom), 6'($urandom));
      end
      default: begin
        // near misses: srai, addiw and a wrong jalr funct3
        first  = enc_u(20'($urandom), rd, chance(50) ? 7'b0110111 : 7'b0010111);
        second = enc_i(12'($urandom), rs1, 3'(pick(8)), rd2, chance(50) ? 7'b0011011 : 7'b1100111);
      end
    endcase
  endtask

  // ===========================================================================
  // Stream
  // ===========================================================================

  gz_vaddr_t   next_pc;
  gz_ftq_idx_t block_idx;
  logic        block_lap;
  int unsigned sweep_next;
  word_t       pending_second;
  bit          pending_valid;

  function automatic gz_vaddr_t random_pc();
    gz_vaddr_t pc;
    pc = {$urandom, $urandom};
    if (chance(70)) pc[63:39] = {25{pc[38]}};
    pc[0] = 1'b0;
    return pc;
  endfunction

  task automatic new_block(input bit jump);
    if (gz_ftq_next(block_idx, GzCfg.FtqEntries) == '0) block_lap = !block_lap;
    block_idx = gz_ftq_next(block_idx, GzCfg.FtqEntries);
    if (jump) next_pc = random_pc();
  endtask

  task automatic next_word(output word_t w, output bit done);
    word_t first;
    word_t second;
    done = 1'b0;
    if (pending_valid) begin
      w = pending_second;
      pending_valid = 1'b0;
      return;
    end
    if (test_name == "rvc_sweep") begin
      if (sweep_next >= SweepValues) begin
        done = 1'b1;
        w = '0;
        return;
      end
      w = {16'b0, 16'(sweep_next)};
      // the quadrant 3 halfwords open a 32-bit encoding
      if (w[1:0] == 2'b11) w[31:16] = 16'($urandom);
      sweep_next++;
      return;
    end
    if (chance(test_name == "fusion" ? 60 : pair_pct)) begin
      random_pair(first, second);
      w = first;
      pending_second = second;
      pending_valid = 1'b1;
      return;
    end
    if (chance(test_name == "fusion" ? 20 : 35)) w = {16'b0, 16'($urandom)};
    else w = random_wide();
    if (w[1:0] != 2'b11) w[31:16] = '0;
  endtask

  task automatic make_group(output gz_dec_group_t g, output bit done);
    int unsigned count;
    word_t       w;
    gz_vaddr_t   pc;
    g = '0;
    done = 1'b0;
    if (chance(idle_pct)) return;
    count = 1 + pick(Lanes);
    for (int unsigned i = 0; i < count; i++) begin
      next_word(w, done);
      if (done) return;

      // block and adjacency breaks, including inside a pair
      case (pick(
          40
      ))
        0: new_block(1'b1);
        1: new_block(1'b0);
        2: next_pc = next_pc + 2;
        default: ;
      endcase
      pc                    = next_pc;

      g.valid[i]            = 1'b1;
      g.inst[i].valid       = 1'b1;
      g.inst[i].pc          = pc;
      g.inst[i].pos.ftq_idx = block_idx;
      g.inst[i].pos.offset  = pc[5:1];
      g.inst[i].lap         = block_lap;
      g.inst[i].instr       = w;
      g.inst[i].rvc         = (w[1:0] != 2'b11);
      // This draw once set a flag that the group no longer has. It is kept so
      // that the registered seeds give the same programs.
      void'(chance(5));
      g.inst[i].pred_taken  = chance(8);
      g.inst[i].pred_target = g.inst[i].pred_taken ? random_pc() : gz_vaddr_t'($urandom);
      if (chance(fault_pct)) begin
        g.inst[i].fault      = chance(50) ? FaultPage : FaultAccess;
        g.inst[i].fault_addr = chance(50) ? pc : {pc[63:6] + 1'b1, 6'b0};
      end

      // the sweep ends a group at an exception, whose younger lanes are dropped
      if (test_name == "rvc_sweep" && (g.inst[i].fault != FaultNone
          || gz_ref_decode(w, pc).exc_valid)) begin
        next_pc = pc + (g.inst[i].rvc ? 2 : 4);
        if (next_pc[63:6] != pc[63:6]) new_block(1'b0);
        break;
      end

      // a block never leaves its line
      next_pc = pc + (g.inst[i].rvc ? 2 : 4);
      if (next_pc[63:6] != pc[63:6]) new_block(1'b0);
    end
  endtask

  // ===========================================================================
  // Expected bundles
  // ===========================================================================

  typedef struct {
    int unsigned count;
    gz_uop_t     uop[Lanes];
    word_t       raw[Lanes];
    int unsigned raws;
  } expect_t;

  expect_t     expected        [          $];
  bit          halted;
  int unsigned errors;
  int unsigned checked_uops;
  int unsigned checked_bundles;
  int unsigned fused_count     [          3];
  int unsigned fused_rvc;
  int unsigned pairs_split;
  int unsigned illegal_count;
  int unsigned fault_count;
  int unsigned flush_count;
  int unsigned stall_count;
  bit          sweep_seen      [SweepValues];
  bit          op_seen         [        256];

  function automatic gz_uop_t model_lane(input gz_inst_t inst);
    gz_uop_t u;
    if (inst.fault != FaultNone) begin
      u           = '0;
      u.pc        = inst.pc;
      u.op        = OpException;
      u.exc_valid = 1'b1;
      u.exc_cause = (inst.fault == FaultPage) ? CauseFetchPage : CauseFetchAccess;
      u.exc_tval  = inst.fault_addr;
    end else begin
      u = gz_ref_decode(inst.instr, inst.pc);
    end
    u.pos         = inst.pos;
    u.lap         = inst.lap;
    u.pred_taken  = inst.pred_taken;
    u.pred_target = inst.pred_taken ? inst.pred_target : '0;
    return u;
  endfunction

  function automatic bit pair_allowed(input gz_inst_t first, input gz_inst_t second);
    return first.fault == FaultNone && second.fault == FaultNone
        && first.pos.ftq_idx == second.pos.ftq_idx
        && second.pc == first.pc + (first.rvc ? 2 : 4);
  endfunction

  function automatic expect_t model_group(input gz_dec_group_t g);
    expect_t e;
    gz_uop_t lane[Lanes];
    gz_uop_t fused;
    int unsigned i;
    e.count = 0;
    e.raws  = 0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (g.valid[l]) begin
        lane[l] = model_lane(g.inst[l]);
        if (g.inst[l].fault == FaultNone) begin
          e.raw[e.raws] = g.inst[l].instr;
          e.raws++;
        end
      end
    end
    i = 0;
    while (i < Lanes && g.valid[i]) begin
      if (i + 1 < Lanes && g.valid[i+1] && pair_allowed(
              g.inst[i], g.inst[i+1]
          ) && gz_ref_fuse(
              lane[i], lane[i+1], fused
          )) begin
        fused.pos         = lane[i].pos;
        fused.lap         = lane[i].lap;
        fused.pred_taken  = lane[i+1].pred_taken;
        fused.pred_target = lane[i+1].pred_target;
        e.uop[e.count]    = fused;
        i += 2;
      end else begin
        if (i + 1 < Lanes && g.valid[i+1] && g.inst[i].fault == FaultNone
            && g.inst[i+1].fault == FaultNone && !pair_allowed(
                g.inst[i], g.inst[i+1]
            ) && gz_ref_fuse(
                lane[i], lane[i+1], fused
            )) begin
          pairs_split++;
        end
        e.uop[e.count] = lane[i];
        i += 1;
      end
      e.count++;
    end

    // nothing younger than an exception micro-op until the next flush
    if (halted) e.count = 0;
    for (int unsigned k = 0; k < e.count; k++) begin
      if (e.uop[k].exc_valid) begin
        e.count = k + 1;
        halted  = 1'b1;
        break;
      end
    end
    return e;
  endfunction

  function automatic string uop_text(input gz_uop_t u);
    return $sformatf(
        {
          "op %s pc %h pos %0d/%0d instr %h rvc %b fused %b len %0d ",
          "rd %b%b%0d rs1 %b%b%0d rs2 %b%b%0d rs3 %b%b%0d imm %h rm %0d ",
          "aq %b rl %b pred %b %h taint %b exc %b %0d %h"
        },
        u.op.name(),
        u.pc,
        u.pos.ftq_idx,
        u.pos.offset,
        u.instr,
        u.rvc,
        u.fused,
        u.len,
        u.rd.valid,
        u.rd.fp,
        u.rd.idx,
        u.rs1.valid,
        u.rs1.fp,
        u.rs1.idx,
        u.rs2.valid,
        u.rs2.fp,
        u.rs2.idx,
        u.rs3.valid,
        u.rs3.fp,
        u.rs3.idx,
        u.imm,
        u.rm,
        u.aq,
        u.rl,
        u.pred_taken,
        u.pred_target,
        u.taint,
        u.exc_valid,
        u.exc_cause,
        u.exc_tval
    );
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= MaxErrors) $display("ERROR %0t: %s", $time, message);
  endtask

  task automatic check_bundle(input gz_dec_out_t b);
    expect_t e;
    logic [DecodeLanes-1:0] want_valid;
    if (expected.size() == 0) begin
      fail("bundle with no group accepted");
      return;
    end
    e = expected.pop_front();
    want_valid = DecodeLanes'((1 << e.count) - 1);
    checked_bundles++;
    if (b.valid !== want_valid) begin
      fail($sformatf("valid %b, expected %b", b.valid, want_valid));
    end
    for (int unsigned j = 0; j < e.count; j++) begin
      checked_uops++;
      if (b.uop[j] !== e.uop[j]) begin
        fail($sformatf(
             "lane %0d\n  got    %s\n  expect %s", j, uop_text(b.uop[j]), uop_text(e.uop[j])));
      end
      if (e.uop[j].fused) begin
        case (e.uop[j].op)
          OpLuiAddi: fused_count[0]++;
          OpAuipcJalr: fused_count[1]++;
          default: fused_count[2]++;
        endcase
        if (e.uop[j].instr[1:0] != 2'b11 || e.uop[j].len != 4'd8) fused_rvc++;
      end
      op_seen[int'(e.uop[j].op)] = 1'b1;
      if (e.uop[j].exc_valid && e.uop[j].exc_cause == CauseIllegal) illegal_count++;
      if (e.uop[j].exc_valid && e.uop[j].exc_cause != CauseIllegal) fault_count++;
    end
    for (int unsigned k = 0; k < e.raws; k++) sweep_seen[e.raw[k][15:0]] = 1'b1;
  endtask

  // ===========================================================================
  // Partial kills
  // ===========================================================================

  // A partial kill covers its block and every younger one, by age from the
  // FTQ head. The lanes it covers are dropped from the group that decode
  // takes in the kill cycle.
  int unsigned kill_drops;

  function automatic bit covered(input gz_ftq_idx_t idx);
    int unsigned age;
    int unsigned kill_age;
    if (!kill.valid || kill.all) return 1'b0;
    age      = (int'(idx) + GzCfg.FtqEntries - int'(ftq_head)) % GzCfg.FtqEntries;
    kill_age = (int'(kill.ftq_idx) + GzCfg.FtqEntries - int'(ftq_head)) % GzCfg.FtqEntries;
    return age >= kill_age;
  endfunction

  function automatic gz_dec_group_t kill_filter(input gz_dec_group_t g);
    gz_dec_group_t kept;
    kept = g;
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (g.valid[i] && covered(g.inst[i].pos.ftq_idx)) begin
        kept.valid[i]       = 1'b0;
        kept.block_end[i]   = 1'b0;
        kept.inst[i].valid  = 1'b0;
        kill_drops++;
      end
    end
    return kept;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  bit          stream_done;
  int unsigned sent_groups;
  int unsigned idle_cycles;
  longint      cycle;

  initial begin
    gz_dec_group_t next_group;
    bit            in_fire;
    bit            out_fire;
    bit            flush_now;
    bit            done;

    rst_n           = 1'b0;
    flush           = 1'b0;
    kill            = '0;
    ftq_head        = '0;
    ftq_head_lap    = 1'b0;
    kill_drops      = 0;
    group           = '0;
    bundle_ready    = 1'b0;
    next_pc         = random_pc();
    block_idx       = '0;
    block_lap       = 1'b0;
    sweep_next      = 0;
    pending_valid   = 1'b0;
    stream_done     = 1'b0;
    sent_groups     = 0;
    errors          = 0;
    checked_uops    = 0;
    checked_bundles = 0;
    fused_count     = '{default: 0};
    fused_rvc       = 0;
    pairs_split     = 0;
    illegal_count   = 0;
    fault_count     = 0;
    flush_count     = 0;
    stall_count     = 0;
    idle_cycles     = 0;
    cycle           = 0;
    #0;
    // every halfword of the sweep must reach the decoder
    if (test_name == "rvc_sweep") begin
      flush_pct = 0;
      fault_pct = 0;
    end
    $display("tb_gz_dec: test %s, %0d groups", test_name, groups);

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;

    forever begin
      // transfers at the coming edge
      @(negedge clk);
      cycle++;
      flush_now = flush;
      in_fire   = (group.valid != '0) && group_ready && !flush_now;
      out_fire  = (bundle.valid != '0) && bundle_ready && !flush_now;
      if (bundle.valid != '0 && !bundle_ready) stall_count++;

      if (flush_now) begin
        expected.delete();
        halted = 1'b0;
        flush_count++;
      end else begin
        if (out_fire) check_bundle(bundle);
        if (in_fire) begin
          expect_t e;
          e = model_group(kill_filter(group));
          if (e.count != 0) expected.push_back(e);
        end
      end

      if (in_fire || out_fire) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > watchdog_cycles) begin
        fail($sformatf("watchdog: no transfer for %0d cycles", watchdog_cycles));
        break;
      end
      if (stream_done && expected.size() == 0 && bundle.valid == '0) break;
      if (errors > MaxErrors) break;

      // inputs for the next cycle
      @(posedge clk);
      #1;
      // the back end takes the trap once it holds the exception micro-op
      flush = !stream_done && (chance(flush_pct) || (halted && expected.size() == 0 && chance(50)));

      // While halted the stream mostly waits for the trap, and the sweep
      // always does, so that groups behind an exception are rarely dropped.
      if (halted && (test_name == "rvc_sweep" || !chance(25))) begin
        group = '0;
      end else if (in_fire || flush_now || group.valid == '0) begin
        if (sent_groups >= groups && test_name != "rvc_sweep") stream_done = 1'b1;
        if (stream_done) begin
          group = '0;
        end else begin
          make_group(next_group, done);
          // a partial last group of the sweep still goes out
          if (done) stream_done = 1'b1;
          group = next_group;
          if (group.valid != '0) sent_groups++;
        end
      end
      bundle_ready = stream_done ? 1'b1 : chance(ready_pct);

      // A partial kill names a block of the group, never while halted,
      // because the model does not follow a kill of the halted block.
      // The head follows the oldest block in the group, so its lap
      // follows every wrap.
      kill = '0;
      if (group.valid != '0) begin
        ftq_head     = group.inst[0].pos.ftq_idx;
        ftq_head_lap = group.inst[0].lap;
      end
      if (!halted && group.valid != '0 && chance(kill_pct)) begin
        int unsigned lane;
        lane          = $urandom_range(0, $countones(group.valid) - 1);
        kill.valid    = 1'b1;
        kill.ftq_idx  = group.inst[lane].pos.ftq_idx;
      end
    end

    // ===========================================================================
    // Report
    // ===========================================================================

    $display("tb_gz_dec: %0d groups, %0d bundles, %0d micro-ops checked", sent_groups,
             checked_bundles, checked_uops);
    $display("tb_gz_dec: fused lui+addi %0d, auipc+jalr %0d, slli+srli %0d, compressed %0d",
             fused_count[0], fused_count[1], fused_count[2], fused_rvc);
    $display("tb_gz_dec: pairs not fused across blocks or gaps %0d", pairs_split);
    $display("tb_gz_dec: illegal %0d, fetch faults %0d, flushes %0d, stalled cycles %0d",
             illegal_count, fault_count, flush_count, stall_count);
    $display("tb_gz_dec: lanes dropped by a kill %0d", kill_drops);

    if (checked_uops == 0) fail("no micro-op was checked");
    if (test_name == "rvc_sweep") begin
      int unsigned missing;
      missing = 0;
      for (int unsigned v = 0; v < SweepValues; v++) if (!sweep_seen[v]) missing++;
      if (missing != 0) fail($sformatf("%0d halfwords of the sweep not checked", missing));
    end
    // every operation that decode can produce, injected fences aside
    if (test_name == "random") begin
      gz_op_e op;
      string  missing_ops;
      op = op.first();
      missing_ops = "";
      forever begin
        if (!op_seen[int'(op)] && op != OpFenceNoAlloc && op != OpFenceSerial) begin
          missing_ops = {missing_ops, " ", op.name()};
        end
        if (op == op.last()) break;
        op = op.next();
      end
      if (missing_ops != "") fail($sformatf("operations never decoded:%s", missing_ops));
    end
    if (test_name == "fusion") begin
      if (fused_count[0] == 0 || fused_count[1] == 0 || fused_count[2] == 0 || fused_rvc == 0)
        fail("a fused pair kind was never seen");
      if (pairs_split == 0) fail("no pair was split by a block or a gap");
    end
    if (flush_pct != 0 && flush_count == 0) fail("no flush was seen");
    if (kill_pct != 0 && kill_drops < 100) fail("fewer than 100 lanes were dropped by a kill");

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_gz_dec: %0d errors", errors);
    end
    $finish;
  end

endmodule
