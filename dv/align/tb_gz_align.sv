// =============================================================================
// tb_gz_align.sv: aligner unit testbench with sequential model
// =============================================================================

module tb_gz_align;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RegionBytes = 65536;
  localparam int unsigned RegionHalfs = RegionBytes / 2;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxBlocks = 20;
  localparam int unsigned Watchdog = 3000;

  string                mode;
  int unsigned          run_cycles;
  int unsigned          ready_pct;
  int unsigned          gap_pct;
  int unsigned          flush_permille;
  int unsigned          kill_permille;
  int unsigned          reset_count;
  int unsigned          fault_pages;
  int unsigned          access_permille;
  int unsigned          pass_permille;
  int unsigned          stop_kill_permille;
  int unsigned          cut_permille;
  int unsigned          stale_end_pct;
  int unsigned          ahead_windows;
  int unsigned          reuse_min;
  int unsigned          skip_half;
  int unsigned          skip_permille;
  int unsigned          skip_kill_min;
  int unsigned          late_cross_min;
  int unsigned          rekill_pct;
  int                   rekill_seq;
  bit                   pass_corr;
  int unsigned          passed_corr_min;
  int unsigned          sent_corr_min;
  logic          [63:0] base;
  bit                   trace;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                 clk;
  logic                 rst_ni;
  logic                 flush;
  gz_kill_t             kill;
  gz_cut_t              cut;
  gz_ftq_idx_t          ftq_head;
  bit                   ftq_head_lap;
  gz_window_t           window;
  logic                 window_ready;
  gz_dec_group_t        dec_group;
  logic                 dec_ready;
  gz_dec_corr_t         dec_corr;

  gz_align u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .kill_i           (kill),
      .cut_i            (cut),
      .ftq_head_i       (ftq_head),
      .ftq_head_lap_i   (ftq_head_lap),
      .window_i         (window),
      .window_ready_o   (window_ready),
      .dec_group_o      (dec_group),
      .dec_group_ready_i(dec_ready),
      .dec_corr_o       (dec_corr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Program image and faults
  // ===========================================================================

  logic      [15:0] image       [RegionHalfs];
  gz_fault_e        page_fault  [longint];
  bit               access_fault[longint];
  logic      [63:0] starts_list [          $];
  logic      [63:0] cross_pcs   [          $];

  function automatic logic [15:0] hash16(input logic [63:0] addr);
    logic [63:0] mix;
    mix = addr ^ 64'h9E37_79B9_7F4A_7C15;
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hBF58_476D_1CE4_E5B9;
    mix = mix ^ (mix >> 32);
    return mix[15:0];
  endfunction

  function automatic logic [15:0] mem16(input logic [63:0] addr);
    logic [63:0] rel;
    rel = addr - base;
    if (rel < RegionBytes) return image[rel[15:1]];
    return hash16(addr);
  endfunction

  function automatic gz_fault_e fault_of(input logic [63:0] window_pc);
    longint page;
    page = longint'(window_pc >> 12);
    if (page_fault.exists(page)) return page_fault[page];
    if (access_fault.exists(longint'(window_pc))) return FaultAccess;
    return FaultNone;
  endfunction

  // ===========================================================================
  // Reference decode
  // ===========================================================================

  // Compressed forms are first rewritten as their 32-bit equivalents, so the
  // checks below look at one format only.
  function automatic logic [31:0] rv_i(input logic [11:0] imm, input logic [4:0] rs1,
                                       input logic [2:0] f3, input logic [4:0] rd,
                                       input logic [6:0] opcode);
    return {imm, rs1, f3, rd, opcode};
  endfunction

  function automatic logic [31:0] expand(input logic [15:0] half);
    logic [ 4:0] rd;
    logic [ 4:0] rdp;
    logic [ 5:0] six;
    logic [11:0] off;
    int          map_from[11];
    int          map_to  [11];
    rd  = half[11:7];
    rdp = {2'b01, half[9:7]};
    six = {half[12], half[6:2]};
    case ({
      half[1:0], half[15:13]
    })
      5'b01_000: return rv_i({{6{six[5]}}, six}, rd, 3'b000, rd, 7'b0010011);
      5'b01_011: begin
        if (six == 0) return 32'h0;
        if (rd == 5'd2) return rv_i(12'h0, 5'd2, 3'b000, 5'd2, 7'b0010011);
        return {{14{six[5]}}, six, rd, 7'b0110111};
      end
      5'b01_100: begin
        if (half[11:10] != 2'b00) return 32'h0;
        return rv_i({6'b0, six}, rdp, 3'b101, rdp, 7'b0010011);
      end
      5'b01_101: begin
        map_from = '{12, 11, 10, 9, 8, 7, 6, 5, 4, 3, 2};
        map_to   = '{11, 4, 9, 8, 10, 6, 7, 3, 2, 1, 5};
        off      = '0;
        for (int bit_index = 0; bit_index < 11; bit_index++) begin
          off[map_to[bit_index]] = half[map_from[bit_index]];
        end
        // jal x0 with a 12-bit offset sign-extended into the J immediate
        return {off[11], {off[10:1]}, off[11], {8{off[11]}}, 5'd0, 7'b1101111};
      end
      5'b01_110: return {7'b0, 5'd0, rdp, 3'b000, 5'b0, 7'b1100011};
      5'b01_111: return {7'b0, 5'd0, rdp, 3'b001, 5'b0, 7'b1100011};
      5'b10_000: return rv_i({6'b0, six}, rd, 3'b001, rd, 7'b0010011);
      5'b10_100: begin
        if (half[6:2] != 0 || rd == 0) return 32'h0;
        return rv_i(12'h0, rd, 3'b000, half[12] ? 5'd1 : 5'd0, 7'b1100111);
      end
      default:   return 32'h0;
    endcase
  endfunction

  typedef struct {
    gz_cfi_e     kind;
    bit          direct;
    logic [63:0] target;
    gz_ras_op_e  ras;
  } cf_t;

  function automatic bit linkreg(input logic [4:0] idx);
    return idx == 1 || idx == 5;
  endfunction

  function automatic cf_t classify(input logic [31:0] instr, input logic [63:0] pc);
    cf_t         cf;
    logic [31:0] full;
    logic [63:0] offset;
    cf.kind   = CfiNone;
    cf.direct = 0;
    cf.target = '0;
    cf.ras    = RasNone;
    full      = (instr[1:0] == 2'b11) ? instr : expand(instr[15:0]);
    if (full[6:0] == 7'b1101111) begin
      offset    = {{44{full[31]}}, full[19:12], full[20], full[30:21], 1'b0};
      cf.direct = 1;
      cf.target = pc + offset;
      cf.kind   = linkreg(full[11:7]) ? CfiCall : CfiJump;
      cf.ras    = linkreg(full[11:7]) ? RasPush : RasNone;
    end else if (full[6:0] == 7'b1100111 && full[14:12] == 0) begin
      bit push;
      bit pop;
      push    = linkreg(full[11:7]);
      pop     = linkreg(full[19:15]) && full[19:15] != full[11:7];
      cf.kind = push ? CfiIndCall : (pop ? CfiRet : CfiInd);
      cf.ras  = push && pop ? RasPopPush : push ? RasPush : pop ? RasPop : RasNone;
    end else if (full[6:0] == 7'b1100011 && full[14:12] != 3'd2 && full[14:12] != 3'd3) begin
      cf.kind = CfiCond;
    end
    return cf;
  endfunction

  // 1 lui/addi, 2 auipc/jalr, 3 slli/srli; zero when the instruction opens none
  function automatic int opens_pair(input logic [31:0] instr, output logic [4:0] rd);
    logic [31:0] full;
    full = (instr[1:0] == 2'b11) ? instr : expand(instr[15:0]);
    rd   = full[11:7];
    if (full == 0 || rd == 0) return 0;
    if (full[6:0] == 7'b0110111) return 1;
    if (full[6:0] == 7'b0010111) return 2;
    if (full[6:0] == 7'b0010011 && full[14:12] == 3'b001 && full[31:26] == 0) return 3;
    return 0;
  endfunction

  function automatic int closes_pair(input logic [31:0] instr, output logic [4:0] rd);
    logic [31:0] full;
    full = (instr[1:0] == 2'b11) ? instr : expand(instr[15:0]);
    rd   = full[11:7];
    if (full == 0 || full[19:15] != full[11:7]) return 0;
    if (full[6:0] == 7'b0010011 && full[14:12] == 3'b000) return 1;
    if (full[6:0] == 7'b1100111 && full[14:12] == 3'b000) return 2;
    if (full[6:0] == 7'b0010011 && full[14:12] == 3'b101 && full[31:26] == 0) return 3;
    return 0;
  endfunction

  function automatic bit is_pair(input logic [31:0] first, input logic [31:0] second);
    logic [4:0] rd_first;
    logic [4:0] rd_second;
    int         kind_first;
    int         kind_second;
    kind_first  = opens_pair(first, rd_first);
    kind_second = closes_pair(second, rd_second);
    return kind_first != 0 && kind_first == kind_second && rd_first == rd_second;
  endfunction

  // ===========================================================================
  // Code generation
  // ===========================================================================

  int unsigned fill_half;

  function automatic void put16(input logic [15:0] value);
    if (fill_half < RegionHalfs) image[fill_half] = value;
    fill_half++;
  endfunction

  function automatic void put32(input logic [31:0] value);
    put16(value[15:0]);
    put16(value[31:16]);
  endfunction

  function automatic logic [4:0] any_reg();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return 5'd1;
    if (pick == 1) return 5'd5;
    if (pick == 2) return 5'd0;
    return 5'($urandom_range(2, 31));
  endfunction

  function automatic logic [31:0] plain32(input bit safe);
    logic [ 6:0] opcodes[9];
    logic [31:0] value;
    opcodes = '{
        7'b0110011,
        7'b0000011,
        7'b0100011,
        7'b0111011,
        7'b0010011,
        7'b0011011,
        7'b0110111,
        7'b0010111,
        7'b1110011
    };
    value = $urandom();
    value[6:0] = opcodes[safe?$urandom_range(0, 3) : $urandom_range(0, 8)];
    return value;
  endfunction

  function automatic logic [15:0] plain16(input bit safe);
    logic [15:0] value;
    if (safe) begin
      // c.lw, c.sw, c.mv and c.add only
      case ($urandom_range(
          0, 2
      ))
        0: value = {3'b010, 3'($urandom), 3'($urandom), 2'($urandom), 3'($urandom), 2'b00};
        1: value = {3'b110, 3'($urandom), 3'($urandom), 2'($urandom), 3'($urandom), 2'b00};
        default:
        value = {3'b100, 1'($urandom), 5'($urandom_range(1, 31)), 5'($urandom_range(1, 31)), 2'b10};
      endcase
      return value;
    end
    forever begin
      value = 16'($urandom());
      if (value[1:0] == 2'b11) continue;
      if (value[1:0] == 2'b01 && value[15:13] >= 3'b101) continue;
      if (value[1:0] == 2'b10 && value[15:13] == 3'b100 && value[6:2] == 0 && value[11:7] != 0)
        continue;
      return value;
    end
  endfunction

  function automatic logic [31:0] jal_to(input logic [4:0] rd, input logic [63:0] offset);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, 7'b1101111};
  endfunction

  function automatic void put_control(input logic [63:0] pc);
    logic [63:0] target;
    logic [63:0] offset;
    logic [ 4:0] rs1;
    target = base + 64'(2 * $urandom_range(0, RegionHalfs - 1));
    offset = target - pc;
    case ($urandom_range(
        0, 6
    ))
      0: put32(jal_to(any_reg(), offset));
      1: put32({12'($urandom), any_reg(), 3'b000, any_reg(), 7'b1100111});
      2:
      put32({
            7'($urandom),
            5'($urandom),
            5'($urandom),
            3'($urandom_range(4, 7)),
            5'($urandom),
            7'b1100011
            });
      3: begin
        logic [11:0] short_offset;
        short_offset = 12'($urandom) & 12'hFFE;
        put16({
              3'b101,
              short_offset[11],
              short_offset[4],
              short_offset[9:8],
              short_offset[10],
              short_offset[6],
              short_offset[7],
              short_offset[3:1],
              short_offset[5],
              2'b01
              });
      end
      4: begin
        rs1 = any_reg();
        if (rs1 == 0) rs1 = 5'd1;
        put16({4'b1000, rs1, 5'b0, 2'b10});
      end
      5: begin
        rs1 = any_reg();
        if (rs1 == 0) rs1 = 5'd5;
        put16({4'b1001, rs1, 5'b0, 2'b10});
      end
      default: put16({3'($urandom_range(6, 7)), 3'($urandom), 3'($urandom), 5'($urandom), 2'b01});
    endcase
  endfunction

  function automatic void put_pair();
    logic [4:0] rd;
    logic [4:0] rdp;
    rd = 5'($urandom_range(1, 31));
    if ($urandom_range(0, 4) == 0) rd = 5'd1;
    rdp = 5'($urandom_range(8, 15));
    case ($urandom_range(
        0, 7
    ))
      0: begin
        put32({20'($urandom), rd, 7'b0110111});
        put32({12'($urandom), rd, 3'b000, rd, 7'b0010011});
      end
      1: begin
        put32({20'($urandom), rd, 7'b0010111});
        put32({12'($urandom), rd, 3'b000, rd, 7'b1100111});
      end
      2: begin
        put32({6'b0, 6'($urandom), 5'($urandom), 3'b001, rd, 7'b0010011});
        put32({6'b0, 6'($urandom), rd, 3'b101, rd, 7'b0010011});
      end
      3: begin
        if (rd == 2) rd = 3;
        put16({3'b011, 1'b1, rd, 5'($urandom), 2'b01});
        put16({3'b000, 1'($urandom), rd, 5'($urandom), 2'b01});
      end
      4: begin
        put16({3'b000, 1'($urandom), rdp, 5'($urandom), 2'b10});
        put16({3'b100, 1'($urandom), 2'b00, rdp[2:0], 5'($urandom), 2'b01});
      end
      5: begin
        put32({20'($urandom), 5'd1, 7'b0010111});
        put16({4'b1001, 5'd1, 5'b0, 2'b10});
      end
      6: begin
        put32({20'($urandom), 5'd2, 7'b0110111});
        put16({3'b011, 1'b1, 5'd2, 5'b1, 2'b01});
      end
      default: begin
        // a near miss: the second one names another register
        put32({20'($urandom), rd, 7'b0110111});
        put32({12'($urandom), rd ^ 5'd1, 3'b000, rd ^ 5'd1, 7'b0010011});
      end
    endcase
  endfunction

  function automatic void build_image();
    bit safe;
    safe      = (mode == "ipc32") || (mode == "ipcrvc");
    fill_half = 0;
    while (fill_half < RegionHalfs) begin
      logic        [63:0] pc;
      int unsigned        roll;
      pc = base + 64'(2 * fill_half);
      starts_list.push_back(pc);
      roll = $urandom_range(0, 99);
      if (mode == "ipc32" || mode == "straight") put32(plain32(1));
      else if (mode == "ipcrvc") put16(plain16(1));
      else if (mode == "pagecross" && (pc % PageBytes) >= PageBytes - 16) begin
        // pad with compressed code up to a 32-bit instruction at the page end
        if ((pc % PageBytes) == PageBytes - 2) begin
          put32(plain32(0));
          cross_pcs.push_back(pc);
        end else begin
          put16(plain16(0));
        end
      end else if (cut_permille != 0 && (pc % 64) == 62 && roll < 40) begin
        put32(32'h0000_8067);
      end else if (cut_permille != 0 && roll < 4) begin
        put16(16'h8082);
      end else if (roll < 33) put16(plain16(0));
      else if (roll < 70) put32(plain32(0));
      else if (roll < 80) put_control(pc);
      else if (roll < 92) put_pair();
      else if (roll < 96) put16(16'($urandom()));
      else put32($urandom());
    end
  endfunction

  function automatic void build_faults();
    int unsigned pages;
    pages = RegionBytes / PageBytes;
    if (mode == "pagecross") begin
      // Crossings out of pages 0, 1 and 2 of every four see a page fault on
      // the second half, a page fault on the first half and an access fault
      // on the second half. Those out of page 3 are clean.
      for (int unsigned page = 1; page < pages; page += 4) begin
        page_fault[longint'((base>>12)+page)]           = FaultPage;
        access_fault[longint'(base+(page+2)*PageBytes)] = 1;
      end
      return;
    end
    for (int unsigned index = 0; index < fault_pages; index++) begin
      page_fault[longint'((base>>12)+$urandom_range(0, pages-1))] = FaultPage;
    end
    for (int unsigned window_index = 0; window_index < RegionBytes / 32; window_index++) begin
      if ($urandom_range(0, 999) < access_permille) begin
        access_fault[longint'(base+window_index*32)] = 1;
      end
    end
  endfunction

  // ===========================================================================
  // Blocks, windows and the expected stream
  // ===========================================================================

  typedef struct {
    int          seq;
    gz_ftq_idx_t idx;
    bit          lap;
    logic [63:0] start_pc;
    logic [63:0] walk_start;
    logic [4:0]  end_offset;
    bit          taken;
    gz_cfi_e     cfi;
    gz_cfi_len_e len;
    bit          crosses;
    logic [63:0] next_pc;
    bit          started;
    bit          skipped;
    bit          shown;
    bit          entered;
  } block_t;

  typedef struct {
    int           seq;
    gz_inst_t     inst;
    bit           corr;
    gz_dec_corr_t corr_value;
    bit           corr_seen;
    bit           cut_return;
    bit           stop_end;
    bit           stop_short;
    bit           cross_corr;
    bit           cross_taken;
    bit           corr_only;
  } item_t;

  block_t             blocks             [$];
  item_t              expected           [$];
  gz_window_t         win_queue          [$];
  int                 win_seq            [$];
  gz_window_t         shown;
  int                 shown_seq;
  bit                 shown_valid;
  int                 next_seq;
  gz_ftq_idx_t        next_idx;
  bit                 next_lap;
  logic        [63:0] fetch_pc;
  logic        [63:0] fetch_walk;

  int                 errors;
  longint             delivered;
  longint             corrections;
  longint             faults_seen;
  longint             second_half_faults;
  longint             first_half_faults;
  longint             flushes;
  longint             partial_kills;
  longint             part_dropped;
  longint             resets_done;
  longint             pair_edges;
  int                 flush_countdown;
  int                 corr_seq;
  bit                 corr_lap;
  int                 idle_cycles;
  int                 fault_seq;
  bit                 cut_stop;
  longint             cuts_inside;
  longint             cuts_cross_next;
  longint             cuts_cross_extra;
  longint             cut_returns_seen;
  longint             stop_kills;
  longint             stop_kills_carry;
  longint             skip_kills;
  longint             stop_corrections;
  longint             stop_short_corrections;
  longint             stop_ends_kept;
  longint             cross_corrections;
  longint             cross_taken_corrections;
  longint             late_cross_corrections;
  longint             passed_corrs_picked;
  longint             passed_sent_corrs;
  item_t              last_out;
  bit                 last_out_valid;
  bit                 last_out_fresh;

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, text);
  endfunction

  function automatic gz_ftq_idx_t idx_next(input gz_ftq_idx_t idx);
    return (idx == gz_ftq_idx_t'(GzCfg.FtqEntries - 1)) ? '0 : idx + 1'b1;
  endfunction

  // the lap flips where the index wraps
  function automatic bit lap_next(input gz_ftq_idx_t idx, input bit lap);
    return (idx_next(idx) == '0) ? !lap : lap;
  endfunction

  function automatic int unsigned ilen(input logic [63:0] pc);
    return (mem16(pc) & 16'h3) == 16'h3 ? 4 : 2;
  endfunction

  // pc after the instruction that covers the block's end offset
  function automatic logic [63:0] walk_end(input logic [63:0] walk, input logic [63:0] line,
                                           input logic [4:0] end_offset);
    logic [63:0] pc;
    pc = walk;
    while (pc < line + 64 && ((pc - line) >> 1) <= end_offset) pc += ilen(pc);
    return pc;
  endfunction

  function automatic void model_block(input block_t block);
    logic [63:0] line;
    logic [63:0] pc;
    line = block.start_pc & ~64'h3F;
    pc   = block.walk_start;
    while (pc < line + 64 && ((pc - line) >> 1) <= block.end_offset) begin
      item_t              item;
      logic        [63:0] window_pc;
      logic        [63:0] second_pc;
      logic        [ 4:0] offset;
      gz_fault_e          first_fault;
      gz_fault_e          second_fault;
      cf_t                cf;
      bit                 is_long;
      bit                 covers;
      bit                 slot;
      bit                 exact;
      bit                 stop;
      bit                 stop_exact;
      bit                 falls;
      int unsigned        length;

      offset                = 5'((pc - line) >> 1);
      window_pc             = pc & ~64'h1F;
      item                  = '{default: '0};
      item.seq              = block.seq;
      item.inst.valid       = 1;
      item.inst.pos.ftq_idx = block.idx;
      item.inst.pos.offset  = offset;
      item.inst.lap         = block.lap;
      item.inst.pc          = pc;
      is_long               = ilen(pc) == 4;
      length                = is_long ? 4 : 2;
      second_pc             = (pc + 2) & ~64'h1F;
      first_fault           = fault_of(window_pc);
      second_fault          = (is_long && second_pc != window_pc) ? fault_of(second_pc) : FaultNone;

      if (first_fault != FaultNone) begin
        item.inst.fault      = first_fault;
        item.inst.fault_addr = pc;
        expected.push_back(item);
        return;
      end
      if (second_fault != FaultNone) begin
        item.inst.fault      = second_fault;
        item.inst.fault_addr = second_pc;
        expected.push_back(item);
        return;
      end

      item.inst.instr = is_long ? {mem16(pc + 2), mem16(pc)} : {16'h0, mem16(pc)};
      item.inst.rvc = !is_long;
      cf = classify(item.inst.instr, pc);
      covers = offset == block.end_offset || (is_long && 6'(offset) + 1 == 6'(block.end_offset));
      slot = block.taken && covers;
      exact           = offset == block.end_offset && cf.kind == block.cfi &&
          (!cf.direct || cf.target == block.next_pc);
      // A block that ends at a branch predicted not taken falls through by
      // the predicted length, so that branch must start at the end with the
      // predicted kind and length. Otherwise the end falls through behind the
      // instruction that covers it.
      stop            = !block.taken && block.cfi != CfiNone && covers;
      stop_exact      = offset == block.end_offset && cf.kind == block.cfi &&
          ((length == 4) == (block.len != CfiLen2));
      falls           = !block.taken && !cf.direct;
      item.stop_end   = stop;
      item.stop_short = stop && offset == block.end_offset && cf.kind == block.cfi &&
          length == 2 && block.len == CfiLen4;
      if (slot && exact) begin
        item.inst.pred_taken  = 1;
        item.inst.pred_target = block.next_pc;
      end else if (slot || cf.direct || (stop && !stop_exact)) begin
        item.corr               = 1;
        item.inst.pred_taken    = cf.direct;
        item.inst.pred_target   = cf.direct ? cf.target : '0;
        item.corr_value.valid   = 1;
        item.corr_value.pos     = item.inst.pos;
        item.corr_value.next_pc = cf.direct ? cf.target : pc + length;
        item.corr_value.cfi     = falls ? CfiNone : cf.kind;
        item.corr_value.len     = (length == 2) ? CfiLen2 : CfiLen4;
        item.corr_value.ras_op  = falls ? RasNone : cf.ras;
        item.corr_value.link    = pc + length;
      end
      expected.push_back(item);
      if (item.corr) return;
      pc += length;
    end
  endfunction

  function automatic void push_windows(input block_t block);
    logic        [63:0] line;
    int unsigned        start_half;
    int unsigned        last_half;
    line       = block.start_pc & ~64'h3F;
    start_half = 32'((block.start_pc - line) >> 1);
    last_half  = (block.end_offset == 31) ? 31 : block.end_offset + 1;
    for (int unsigned region = start_half / 16; region <= last_half / 16; region++) begin
      gz_window_t win;
      win            = '0;
      win.valid      = 1;
      win.ftq_idx    = block.idx;
      win.lap        = block.lap;
      win.pc         = line + 64'(32 * region);
      win.first_half = (region == start_half / 16) ? 4'(start_half % 16) : 4'd0;
      win.last_half  = (region == last_half / 16) ? 4'(last_half % 16) : 4'd15;
      for (int unsigned half = 0; half < 16; half++)
      win.data[16*half+:16] = mem16(win.pc + 2 * half);
      win.fault       = fault_of(win.pc);
      win.block_first = region == start_half / 16;
      win.block_last  = region == last_half / 16;
      win.start_pc    = block.start_pc;
      win.end_offset  = block.end_offset;
      win.taken       = block.taken;
      win.cfi         = block.cfi;
      win.len         = block.len;
      win.crosses     = block.crosses;
      win.next_pc     = block.next_pc;
      win_queue.push_back(win);
      win_seq.push_back(block.seq);
    end
    if (block.taken && block.crosses) begin
      gz_window_t win;
      win         = '0;
      win.valid   = 1;
      win.ftq_idx = block.idx;
      win.lap     = block.lap;
      win.pc      = line + 64;
      for (int unsigned half = 0; half < 16; half++)
      win.data[16*half+:16] = mem16(win.pc + 2 * half);
      win.fault       = fault_of(win.pc);
      win.cross_extra = 1;
      win.start_pc    = block.start_pc;
      win.end_offset  = block.end_offset;
      win.taken       = 1;
      win.cfi         = block.cfi;
      win.len         = block.len;
      win.crosses     = 1;
      win.next_pc     = block.next_pc;
      win_queue.push_back(win);
      win_seq.push_back(block.seq);
    end
  endfunction

  function automatic logic [63:0] any_target();
    if ($urandom_range(0, 19) == 0) return base + 64'(2 * $urandom_range(0, RegionHalfs - 1));
    return starts_list[$urandom_range(0, starts_list.size()-1)];
  endfunction

  // With +stale_end a block ends where a BTB entry learnt from other code
  // could end it: in the second half of an instruction begun in the block
  // before, or at a branch predicted not taken whose kind, length or offset
  // may be wrong. The next block starts where that prediction falls through.
  function automatic void predict_stale_end(inout block_t block);
    logic        [63:0] line;
    logic        [63:0] pc;
    logic        [63:0] conds[$];
    int unsigned        walk_off;
    int unsigned        roll;
    gz_cfi_e            kinds[6];
    kinds    = '{CfiCond, CfiJump, CfiCall, CfiRet, CfiInd, CfiIndCall};
    line     = block.start_pc & ~64'h3F;
    walk_off = 32'((block.walk_start - line) >> 1);
    if (block.walk_start != block.start_pc && $urandom_range(0, 1) == 0) begin
      block.end_offset = 0;
      if ($urandom_range(0, 1) == 0) begin
        block.taken   = 1;
        block.cfi     = kinds[$urandom_range(0, 5)];
        block.next_pc = any_target();
      end else begin
        block.cfi     = CfiCond;
        block.len     = ($urandom_range(0, 1) == 0) ? CfiLen2 : CfiLen4;
        block.next_pc = line + ((block.len == CfiLen4) ? 64'd4 : 64'd2);
      end
      return;
    end
    if (walk_off > 30) return;
    pc = block.walk_start;
    while (pc < line + 62) begin
      logic [31:0] instr;
      instr = ilen(pc) == 4 ? {mem16(pc + 2), mem16(pc)} : {16'h0, mem16(pc)};
      if (classify(instr, pc).kind == CfiCond) conds.push_back(pc);
      pc += ilen(pc);
    end
    roll = $urandom_range(0, 2);
    block.cfi = CfiCond;
    if (roll < 2 && conds.size() > 0) begin
      // a conditional, with its own length or the other one
      pc               = conds[$urandom_range(0, conds.size() - 1)];
      block.end_offset = 5'((pc - line) >> 1);
      block.len        = (ilen(pc) == 4) ? CfiLen4 : CfiLen2;
      if (roll == 1) block.len = (block.len == CfiLen4) ? CfiLen2 : CfiLen4;
    end else begin
      // any halfword, with any kind
      block.end_offset = 5'($urandom_range(walk_off, 30));
      block.len        = ($urandom_range(0, 1) == 0) ? CfiLen2 : CfiLen4;
      if ($urandom_range(0, 3) == 0) block.cfi = kinds[$urandom_range(0, 5)];
    end
    block.next_pc = line + 64'(2 * block.end_offset) + ((block.len == CfiLen4) ? 64'd4 : 64'd2);
  endfunction

  // The first halfword of a block behind a crossing instruction ends that
  // instruction. When the block's end lies there, the crossing instruction
  // is corrected to fall through. A later prediction of the same block, after
  // a partial kill, decides again, also when the crossing instruction has
  // already gone out. Its correction is then owed by an item of its own.
  function automatic void mark_cross(input block_t block);
    logic [63:0] line;
    int          last;
    item_t       owed;
    if (block.walk_start == block.start_pc) return;
    if (expected.size() > 0 && expected[$].corr_only &&
        expected[$].inst.pc + 4 == block.walk_start) begin
      void'(expected.pop_back());
    end
    line = block.start_pc & ~64'h3F;
    if (expected.size() == 0) begin
      if (!last_out_valid || passed_seq.exists(last_out.seq) || !block_live(last_out.seq) ||
          last_out.inst.fault != FaultNone || last_out.inst.rvc || last_out.cut_return ||
          (last_out.corr && !last_out.cross_corr) || last_out.inst.pc + 4 != block.walk_start) begin
        return;
      end
      if (32'(block.end_offset) >= 32'((block.walk_start - line) >> 1)) return;
      owed             = last_out;
      owed.corr_only   = 1;
      owed.corr_seen   = 0;
      owed.cross_taken = block.taken;
      set_cross_corr(owed, block.walk_start);
      expected.push_back(owed);
      return;
    end
    last = expected.size() - 1;
    if (passed_seq.exists(expected[last].seq) || expected[last].inst.fault != FaultNone ||
        expected[last].inst.rvc || expected[last].inst.pc + 4 != block.walk_start) begin
      return;
    end
    if (expected[last].cross_corr) begin
      expected[last].corr       = 0;
      expected[last].corr_value = '0;
      expected[last].cross_corr = 0;
    end
    if (expected[last].corr || 32'(block.end_offset) >= 32'((block.walk_start - line) >> 1)) return;
    expected[last].cross_taken = block.taken;
    set_cross_corr(expected[last], block.walk_start);
  endfunction

  function automatic void set_cross_corr(inout item_t item, input logic [63:0] walk_start);
    item.corr               = 1;
    item.cross_corr         = 1;
    item.corr_value.valid   = 1;
    item.corr_value.pos     = item.inst.pos;
    item.corr_value.next_pc = walk_start;
    item.corr_value.cfi     = CfiNone;
    item.corr_value.len     = CfiLen4;
    item.corr_value.ras_op  = RasNone;
    item.corr_value.link    = walk_start;
  endfunction

  function automatic bit block_live(input int seq);
    foreach (blocks[index]) if (blocks[index].seq == seq) return 1;
    return 0;
  endfunction

  // Prediction of one block, made up by the testbench the way a predictor
  // could: right, stale, aliased or absent.
  function automatic void predict(inout block_t block);
    logic        [63:0] line;
    logic        [63:0] pc;
    int unsigned        roll;
    gz_cfi_e            kinds[6];
    kinds             = '{CfiCond, CfiJump, CfiCall, CfiRet, CfiInd, CfiIndCall};
    line              = block.start_pc & ~64'h3F;
    block.end_offset  = 31;
    block.taken       = 0;
    block.cfi         = CfiNone;
    block.len         = CfiLen2;
    block.next_pc     = line + 64;
    if (mode != "random" && mode != "pagecross") return;
    if (stale_end_pct != 0 && $urandom_range(0, 99) < stale_end_pct) begin
      predict_stale_end(block);
      return;
    end
    roll = $urandom_range(0, 99);
    if (roll < 45) return;
    if (roll < 70) begin
      // taken at the first control-flow instruction, kind and target right
      pc = block.walk_start;
      while (pc < line + 64) begin
        cf_t         cf;
        logic [31:0] instr;
        instr = ilen(pc) == 4 ? {mem16(pc + 2), mem16(pc)} : {16'h0, mem16(pc)};
        cf    = classify(instr, pc);
        if (cf.kind != CfiNone) begin
          block.end_offset = 5'((pc - line) >> 1);
          block.taken      = 1;
          block.cfi        = cf.kind;
          block.next_pc    = cf.direct ? cf.target : any_target();
          if ($urandom_range(0, 9) == 0) block.next_pc = any_target();
          break;
        end
        pc += ilen(pc);
      end
    end else if (roll < 82) begin
      // ends early at a second conditional that is not taken
      block.end_offset = 5'($urandom_range(32'((block.walk_start - line) >> 1) % 32, 31));
      block.next_pc    = walk_end(block.walk_start, line, block.end_offset);
      if (block.end_offset == 31) block.next_pc = line + 64;
    end else begin
      // aliased slot
      block.end_offset = 5'($urandom_range(32'((block.start_pc - line) >> 1), 31));
      block.taken      = 1;
      block.cfi        = kinds[$urandom_range(0, 5)];
      block.next_pc    = any_target();
    end
    if (mode == "pagecross" && $urandom_range(0, 1) == 0) begin
      block.end_offset = 31;
      block.taken      = 1;
      block.cfi        = kinds[$urandom_range(0, 5)];
      block.next_pc    = any_target();
    end
  endfunction

  // A block that the micro-op cache delivers is allocated but not fetched on
  // the decode path, so the aligner never receives its windows. With +skip
  // fetch changes path at random, but only at a block that does not fall
  // through from a crossing instruction, as the steering rules of the
  // micro-op cache keep it. A block fetched again after a kill stays on the
  // decode path.
  bit uopc_issue;
  bit skip_run;
  bit path_fixed;

  function automatic void issue_block(input gz_ftq_idx_t idx, input bit lap,
                                     input bit refetch = 0, input block_t old = '{default: '0});
    block_t        block;
    logic   [63:0] line;
    block            = '{seq: next_seq++, idx: idx, lap: lap, cfi: CfiNone, default: '0};
    foreach (passed[index]) if (passed[index].idx == idx && block_busy(passed[index].seq)) reuses++;
    block.start_pc   = fetch_pc;
    block.walk_start = fetch_walk;
    if (skip_permille != 0 && !path_fixed && fetch_walk == fetch_pc &&
        $urandom_range(0, 999) < skip_permille) begin
      skip_run = !skip_run;
    end
    block.skipped = uopc_issue || skip_run;
    if (refetch) begin
      block.end_offset = old.end_offset;
      block.taken      = old.taken;
      block.cfi        = old.cfi;
      block.len        = old.len;
      block.next_pc    = old.next_pc;
    end else begin
      predict(block);
    end
    block.crosses = block.taken && block.end_offset == 31;
    mark_cross(block);
    blocks.push_back(block);
    if (trace) begin
      $display("TRACE %0t block seq %0d idx %0d start %h walk %h end %0d taken %0d cfi %0d next %h",
               $time, block.seq, block.idx, block.start_pc, block.walk_start, block.end_offset,
               block.taken, block.cfi, block.next_pc);
    end
    if (!block.skipped) begin
      model_block(block);
      push_windows(block);
    end
    next_idx = idx_next(idx);
    next_lap = lap_next(idx, lap);
    line     = block.start_pc & ~64'h3F;
    if (block.taken) begin
      fetch_pc   = block.next_pc;
      fetch_walk = block.next_pc;
    end else if (block.end_offset == 31) begin
      fetch_pc   = line + 64;
      fetch_walk = walk_end(block.walk_start, line, 31);
      if (fetch_walk < fetch_pc) fetch_walk = fetch_pc;
    end else begin
      fetch_pc   = block.next_pc;
      fetch_walk = block.next_pc;
    end
  endfunction

  function automatic void clear_fetch();
    win_queue.delete();
    win_seq.delete();
    shown_valid = 0;
  endfunction

  function automatic void new_path(input logic [63:0] pc, input gz_ftq_idx_t idx, input bit lap);
    fetch_pc   = pc;
    fetch_walk = pc;
    skip_run   = 0;
    issue_block(idx, lap);
  endfunction

  function automatic logic [63:0] flush_target();
    if (mode == "pagecross" && $urandom_range(0, 3) != 0) begin
      logic [63:0] crossing;
      crossing = cross_pcs[$urandom_range(0, cross_pcs.size()-1)];
      // start at the crossing instruction or a few compressed ones before it
      return crossing - 64'(2 * $urandom_range(0, 7));
    end
    return any_target();
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check_corr();
    int found_at;
    found_at = -1;
    for (int index = 0, live = 0; index < expected.size() && live < DecodeLanes; index++) begin
      if (passed_seq.exists(expected[index].seq)) continue;
      live++;
      if (expected[index].corr) begin
        found_at = index;
        break;
      end
    end
    if (found_at < 0) begin
      fail($sformatf(
           "unexpected correction at pos %0d/%0d next %h",
           dec_corr.pos.ftq_idx,
           dec_corr.pos.offset,
           dec_corr.next_pc
           ));
      return;
    end
    if (dec_corr != expected[found_at].corr_value) begin
      fail($sformatf(
           "correction mismatch: got pos %0d/%0d next %h cfi %0d len %0d ras %0d link %h, exp pos %0d/%0d next %h cfi %0d len %0d ras %0d link %h",
           dec_corr.pos.ftq_idx,
           dec_corr.pos.offset,
           dec_corr.next_pc,
           dec_corr.cfi,
           dec_corr.len,
           dec_corr.ras_op,
           dec_corr.link,
           expected[found_at].corr_value.pos.ftq_idx,
           expected[found_at].corr_value.pos.offset,
           expected[found_at].corr_value.next_pc,
           expected[found_at].corr_value.cfi,
           expected[found_at].corr_value.len,
           expected[found_at].corr_value.ras_op,
           expected[found_at].corr_value.link
           ));
    end
    expected[found_at].corr_seen = 1;
    if (expected[found_at].cross_corr) begin
      cross_corrections++;
      if (expected[found_at].cross_taken) cross_taken_corrections++;
      if (expected[found_at].corr_only) late_cross_corrections++;
    end
    if (expected[found_at].stop_end && expected[found_at].corr_value.cfi == CfiNone) begin
      stop_corrections++;
      if (expected[found_at].stop_short) stop_short_corrections++;
    end
    corr_seq                     = expected[found_at].seq;
    corr_lap                     = expected[found_at].inst.lap;
    while (expected.size() > found_at + 1) void'(expected.pop_back());
    if (expected[found_at].corr_only) expected.delete(found_at);
    corrections++;
  endfunction

  // A kill of this cycle covers its block and every younger one, counted
  // from the FTQ head. A kill after a correction spares its own block. The
  // decode stage drops the lanes a kill covers as it takes the group. A
  // block that the head has passed is never covered.
  function automatic bit part_killed(input gz_ftq_idx_t idx, input bit lap);
    int unsigned age;
    int unsigned kill_age;
    if (!kill.valid) return 0;
    if (gz_ftq_passed(idx, lap, ftq_head, ftq_head_lap)) return 0;
    if (kill.all && idx == kill.ftq_idx) return 0;
    age      = (int'(idx) + GzCfg.FtqEntries - int'(ftq_head)) % GzCfg.FtqEntries;
    kill_age = (int'(kill.ftq_idx) + GzCfg.FtqEntries - int'(ftq_head)) % GzCfg.FtqEntries;
    return age >= kill_age;
  endfunction

  function automatic void check_group();
    int lanes;
    int shown;
    int first_kept;
    lanes      = 0;
    shown      = 0;
    first_kept = -1;
    for (int lane = 0; lane < DecodeLanes; lane++) begin
      if (dec_group.valid[lane]) begin
        if (lane != shown) fail("gap in decode group");
        shown++;
        if (part_killed(dec_group.inst[lane].pos.ftq_idx, dec_group.inst[lane].lap)) begin
          if (trace) $display("TRACE %0t lane %0d dropped by the kill", $time, lane);
          part_dropped++;
        end else begin
          if (first_kept < 0) first_kept = lane;
          else if (lane != first_kept + lanes) fail("kept lanes split by a killed one");
          lanes++;
        end
      end
    end
    if (first_kept < 0) first_kept = 0;
    for (int lane = 0; lane < lanes; lane++) begin
      item_t    item;
      gz_inst_t got;
      got = dec_group.inst[first_kept+lane];
      if (expected.size() > 0 && expected[0].corr_only) begin
        fail($sformatf("correction missing at pc %h", expected[0].inst.pc));
        void'(expected.pop_front());
      end
      if (expected.size() == 0) begin
        fail($sformatf("unexpected instruction pc %h", got.pc));
        continue;
      end
      // The decoded copy of a passed block may be dropped on its way.
      while (expected.size() > 1 && passed_seq.exists(expected[0].seq) &&
             (got.pos != expected[0].inst.pos || got.lap != expected[0].inst.lap)) begin
        void'(expected.pop_front());
        passed_dropped++;
      end
      item = expected.pop_front();
      if (passed_seq.exists(item.seq)) begin
        passed_delivered++;
        if (item.corr) passed_corrs_picked++;
      end
      if (trace)
        $display(
            "TRACE %0t lane %0d pos %0d/%0d pc %h instr %h",
            $time,
            lane,
            got.pos.ftq_idx,
            got.pos.offset,
            got.pc,
            got.instr
        );
      if (got != item.inst) begin
        fail($sformatf(
             "lane %0d mismatch: got pos %0d/%0d pc %h instr %h rvc %0d fault %0d/%h pred %0d/%h; exp pos %0d/%0d pc %h instr %h rvc %0d fault %0d/%h pred %0d/%h",
             lane,
             got.pos.ftq_idx,
             got.pos.offset,
             got.pc,
             got.instr,
             got.rvc,
             got.fault,
             got.fault_addr,
             got.pred_taken,
             got.pred_target,
             item.inst.pos.ftq_idx,
             item.inst.pos.offset,
             item.inst.pc,
             item.inst.instr,
             item.inst.rvc,
             item.inst.fault,
             item.inst.fault_addr,
             item.inst.pred_taken,
             item.inst.pred_target
             ));
      end
      // The correction of a crossing instruction whose next block was
      // predicted again after the pick follows the instruction out.
      if (item.corr && !item.corr_seen && item.cross_corr && !passed_seq.exists(item.seq)) begin
        item_t owed;
        owed           = item;
        owed.corr_only = 1;
        expected.push_front(owed);
      end else if (item.corr && !item.corr_seen && !passed_seq.exists(item.seq)) begin
        fail($sformatf("correction missing at pc %h", item.inst.pc));
      end
      last_out       = item;
      last_out_valid = 1;
      last_out_fresh = 1;
      if (item.stop_end && !item.corr) stop_ends_kept++;
      if (item.cut_return) begin
        if (!dec_group.block_end[first_kept+lane])
          fail($sformatf("return at the cut, pc %h, does not end its block", item.inst.pc));
        cut_returns_seen++;
        if (flush_countdown < 0) flush_countdown = $urandom_range(0, 6);
      end
      delivered++;
      foreach (blocks[index]) if (blocks[index].seq == item.seq) blocks[index].started = 1;
      if (item.inst.fault != FaultNone) begin
        faults_seen++;
        if (item.inst.fault_addr != item.inst.pc) second_half_faults++;
        else if (((item.inst.pc + 2) & ~64'hFFF) != (item.inst.pc & ~64'hFFF)) first_half_faults++;
        // nothing younger comes until the redirect
        expected.delete();
        head_held = 1;
        fault_seq = item.seq;
        if (flush_countdown < 0) flush_countdown = $urandom_range(0, 6);
      end
      if (lane == lanes - 1 && expected.size() > 0 && expected[0].seq == item.seq &&
          expected[0].inst.fault == FaultNone && item.inst.fault == FaultNone &&
          is_pair(
              item.inst.instr, expected[0].inst.instr
          )) begin
        fail($sformatf("fused pair split at pc %h", item.inst.pc));
      end
      if (lane < lanes - 1 && is_pair(item.inst.instr, dec_group.inst[first_kept+lane+1].instr))
        pair_edges++;
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  // A block whose faulting instruction went out never commits, so the head
  // stays on it until the redirect.
  bit head_held;

  // With +pass the head may also pass the oldest block while its windows
  // and instructions are still on their way, as when the micro-op cache
  // delivered the block as well. The copy reads as older than the head, so
  // no kill covers it, and its windows still carry the boundary into the
  // next one. Its instructions may be delivered or dropped, in order. The
  // passed block leaves the FTQ, so a new block may take its index. The head
  // does not pass that new block while the copy is still on its way, which
  // keeps the copy within one lap of the head. Only blocks without a
  // correction or a fault are passed.
  block_t passed      [$];
  bit     passed_seq  [int];
  longint passed_blocks;
  longint passed_dropped;
  longint passed_delivered;
  longint reuses;

  function automatic bit passed_busy(input gz_ftq_idx_t idx);
    foreach (passed[index]) if (passed[index].idx == idx && block_busy(passed[index].seq)) return 1;
    return 0;
  endfunction

  function automatic bit block_busy(input int seq);
    foreach (expected[index]) if (expected[index].seq == seq) return 1;
    foreach (win_seq[index]) if (win_seq[index] == seq) return 1;
    if (shown_valid && shown_seq == seq) return 1;
    return 0;
  endfunction

  // With +pass_corr a block whose correction has not been raised yet, or is
  // being sent in this cycle, may be passed too, so that the corrected
  // instruction can be picked in the cycle the head passes its block, or
  // its correction sent then. That correction must not be sent. The model
  // walks such a block only up to the corrected instruction, so a block with
  // a faulting window, whose carry out is dropped, is not passed.
  function automatic bit block_window_faults(input block_t block);
    logic [63:0] line;
    line = block.start_pc & ~64'h3F;
    return fault_of(line) != FaultNone || fault_of(line + 32) != FaultNone ||
        (block.crosses && fault_of(line + 64) != FaultNone);
  endfunction

  function automatic void pass_block();
    bit has_corr;
    if (blocks.size() < 2 || head_held || !block_busy(blocks[0].seq)) return;
    has_corr = 0;
    foreach (expected[index]) begin
      if (expected[index].seq != blocks[0].seq) continue;
      if (expected[index].inst.fault != FaultNone || expected[index].corr_only) return;
      if (expected[index].corr) has_corr = 1;
    end
    if (has_corr && (!pass_corr || corr_pending.valid || block_window_faults(blocks[0]) ||
                     (dec_corr.valid && dec_corr.pos.ftq_idx != blocks[0].idx))) begin
      return;
    end
    if (has_corr && dec_corr.valid) passed_sent_corrs++;
    if (trace) $display("TRACE %0t head passes block seq %0d idx %0d", $time, blocks[0].seq,
                        blocks[0].idx);
    passed_seq[blocks[0].seq] = 1;
    passed.push_back(blocks.pop_front());
    passed_blocks++;
  endfunction

  // items still expected, not counting those of passed blocks
  function automatic int live_expected();
    int count;
    count = 0;
    foreach (expected[index]) if (!passed_seq.exists(expected[index].seq)) count++;
    return count;
  endfunction

  function automatic void drop_passed_items();
    for (int index = expected.size() - 1; index >= 0; index--) begin
      if (passed_seq.exists(expected[index].seq)) begin
        expected.delete(index);
        passed_dropped++;
      end
    end
  endfunction

  function automatic void forget_passed();
    for (int index = passed.size() - 1; index >= 0; index--) begin
      if (!block_busy(passed[index].seq)) passed.delete(index);
    end
  endfunction

  // The corrected block commits only after its kill, and the blocks behind
  // it never do, so the head stays at it until the kill. The head also stays
  // at a block until an instruction of a younger one has gone out, as the
  // back end's commit pointer does, which matters for a block that ends with
  // a crossing instruction whose correction may still follow.
  function automatic void retire_blocks();
    while (blocks.size() > 0 && !head_held && !passed_busy(blocks[0].idx) &&
           !(corr_pending.valid && blocks[0].seq >= corr_seq)) begin
      bit busy;
      if (blocks.size() > 1 && !blocks[0].skipped && !blocks[1].skipped && !blocks[1].started &&
          blocks[1].walk_start != blocks[1].start_pc) begin
        break;
      end
      busy = 0;
      foreach (expected[index]) if (expected[index].seq == blocks[0].seq) busy = 1;
      foreach (win_seq[index]) if (win_seq[index] == blocks[0].seq) busy = 1;
      if (shown_valid && shown_seq == blocks[0].seq) busy = 1;
      if (busy) break;
      void'(blocks.pop_front());
    end
  endfunction

  function automatic void reset_models();
    blocks.delete();
    passed.delete();
    passed_seq.delete();
    expected.delete();
    clear_fetch();
    flush_countdown = -1;
    head_held       = 0;
    fault_seq       = -1;
    cut_stop        = 0;
    corr_pending    = '0;
    last_out_valid  = 0;
    rekill_seq      = -1;
  endfunction

  bit           drain;
  bit           measuring;
  int           kill_delay;
  gz_dec_corr_t corr_pending;
  longint       measure_count;
  longint       measure_cycles;

  task automatic drive_idle();
    flush     = 0;
    kill      = '0;
    cut       = '0;
    window    = '0;
    dec_ready = 0;
    ftq_head  = '0;
  endtask

  // With +cut a return in the block whose first window is next at A0 is
  // taken as a return on an empty stack. The cut drops everything after the
  // return, and a kill in the same cycle removes the younger blocks. When
  // the return crosses the line end of a sequential block, the next block is
  // kept for its first window, which completes the return. Fetch then stops
  // until the return's mispredict flushes.
  typedef struct {
    bit      valid;
    int      block;
    int      item;
    int      keep_seq;
    bit      kill_valid;
    int      kill_block;
    bit      cross_next;
    bit      cross_extra;
    gz_pos_t last;
  } cut_plan_t;

  function automatic cut_plan_t plan_cut();
    cut_plan_t  plan;
    gz_window_t next_window;
    int         next_seq_shown;
    int         block;
    plan = '{valid: 0, block: -1, item: -1, keep_seq: 0, kill_valid: 0, kill_block: -1,
             cross_next: 0, cross_extra: 0, last: '0};
    if (shown_valid) begin
      next_window    = shown;
      next_seq_shown = shown_seq;
    end else if (win_queue.size() > 0) begin
      next_window    = win_queue[0];
      next_seq_shown = win_seq[0];
    end else begin
      return plan;
    end
    if (!next_window.block_first) return plan;
    block = -1;
    foreach (blocks[index]) if (blocks[index].seq == next_seq_shown) block = index;
    if (block < 0 || blocks[block].started) return plan;
    foreach (expected[index]) begin
      if (expected[index].seq != next_seq_shown) continue;
      if (expected[index].corr || expected[index].inst.fault != FaultNone) break;
      if (classify(expected[index].inst.instr, expected[index].inst.pc).kind == CfiRet) begin
        plan.item = index;
        if ($urandom_range(0, 1) == 0 || expected[index].inst.pos.offset == 5'd31) break;
      end
    end
    if (plan.item < 0) return plan;
    plan.valid    = 1;
    plan.block    = block;
    plan.last     = expected[plan.item].inst.pos;
    plan.keep_seq = blocks[block].seq;
    if (plan.last.offset == 5'd31 && !expected[plan.item].inst.rvc) begin
      if (blocks[block].taken && blocks[block].crosses) begin
        plan.cross_extra = 1;
      end else begin
        plan.cross_next = 1;
        plan.keep_seq   = blocks[block].seq + 1;
        // the next block is fetched for the tail
        if (block == blocks.size() - 1) issue_block(next_idx, next_lap);
      end
    end
    foreach (blocks[index]) begin
      if (blocks[index].seq > plan.keep_seq && !plan.kill_valid) begin
        plan.kill_valid = 1;
        plan.kill_block = index;
      end
    end
    return plan;
  endfunction

  function automatic void apply_cut(input cut_plan_t plan);
    if (trace) $display("TRACE %0t cut after %0d/%0d, kept up to seq %0d", $time,
                        plan.last.ftq_idx, plan.last.offset, plan.keep_seq);
    // the items before the return may have gone out at this edge
    foreach (expected[index]) begin
      if (expected[index].seq == blocks[plan.block].seq && expected[index].inst.pos == plan.last) begin
        expected[index].inst.pred_taken  = 1;
        expected[index].inst.pred_target = expected[index].inst.pc;
        expected[index].cut_return       = 1;
        if (expected[index].cross_corr) begin
          expected[index].corr       = 0;
          expected[index].corr_value = '0;
          expected[index].cross_corr = 0;
        end
        while (expected.size() > index + 1) void'(expected.pop_back());
        break;
      end
    end
    while (blocks.size() > 0 && blocks[$].seq > plan.keep_seq) void'(blocks.pop_back());
    for (int index = win_queue.size() - 1; index >= 0; index--) begin
      if (win_seq[index] > plan.keep_seq ||
          (plan.cross_next && win_seq[index] == plan.keep_seq && !win_queue[index].block_first)) begin
        win_queue.delete(index);
        win_seq.delete(index);
      end
    end
    if (shown_valid && shown_seq > plan.keep_seq) shown_valid = 0;
    cut_stop = 1;
    if (plan.cross_next) cuts_cross_next++;
    else if (plan.cross_extra) cuts_cross_extra++;
    else cuts_inside++;
  endfunction

  // A block fetched again on the decode path needs the carry into it, which
  // the aligner holds only when the block before it was decoded too.
  function automatic bit refetch_legal(input int index);
    return !blocks[index].skipped || blocks[index].walk_start == blocks[index].start_pc;
  endfunction

  task automatic step();
    bit           do_flush;
    bit           do_corr_kill;
    bit           do_part_kill;
    bit           do_stop_kill;
    bit           do_rekill;
    bit           do_cut;
    cut_plan_t    cut_plan;
    bit           hold_window;
    int           victim;
    gz_dec_corr_t corr_now;

    do_flush     = 0;
    do_corr_kill = 0;
    do_part_kill = 0;
    do_stop_kill = 0;
    do_rekill    = 0;
    do_cut       = 0;
    victim       = -1;

    if (pass_permille != 0 && !drain && $urandom_range(0, 999) < pass_permille) pass_block();

    // The aligner drops a correction whose block the head of this cycle has
    // passed, so the correction is read after the head is driven.
    ftq_head     = blocks.size() > 0 ? blocks[0].idx : next_idx;
    ftq_head_lap = blocks.size() > 0 ? blocks[0].lap : next_lap;
    #1;
    corr_now = dec_corr;

    // redirects
    if (flush_countdown == 0) do_flush = 1;
    if (flush_countdown > 0) flush_countdown--;
    if (!drain && $urandom_range(0, 999) < flush_permille) do_flush = 1;
    if (!do_flush && corr_now.valid) begin
      // the kill may wait a few cycles, as when the FTQ is full
      check_corr();
      corr_pending = corr_now;
      kill_delay   = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
    end
    if (do_flush) corr_pending = '0;
    if (corr_pending.valid) begin
      if (kill_delay == 0) do_corr_kill = 1;
      else kill_delay--;
    end
    // With +rekill a block fetched again behind a crossing instruction is
    // often predicted anew before its first window reaches A0, as by an
    // override, so that its new end is checked against an instruction that
    // may already have gone out.
    if (!do_flush && !corr_pending.valid && !drain && !cut_stop && rekill_seq >= 0) begin
      foreach (blocks[index]) begin
        if (blocks[index].seq == rekill_seq && !blocks[index].started &&
            !blocks[index].entered && refetch_legal(index)) begin
          victim = index;
        end
      end
      rekill_seq = -1;
      if (victim >= 0) begin
        do_part_kill = 1;
        do_rekill    = 1;
      end
    end
    // With +rekill the block behind a crossing instruction that went out in
    // the last cycle is also killed at that rate.
    if (!do_flush && !corr_pending.valid && !drain && !cut_stop && !do_part_kill &&
        rekill_pct != 0 && last_out_fresh && !last_out.inst.rvc &&
        last_out.inst.fault == FaultNone && $urandom_range(0, 99) < rekill_pct) begin
      foreach (blocks[index]) begin
        if (blocks[index].walk_start != blocks[index].start_pc &&
            blocks[index].walk_start == last_out.inst.pc + 4 && !blocks[index].started &&
            blocks[index].seq > corr_seq && refetch_legal(index)) begin
          victim = index;
        end
      end
      if (victim >= 0) do_part_kill = 1;
    end
    last_out_fresh = 0;
    if (!do_flush && !corr_pending.valid && !drain && !cut_stop && !do_part_kill &&
        $urandom_range(0, 999) < kill_permille) begin
      // The youngest blocks that have not delivered anything yet. A block that
      // raised a correction has passed P2 long ago, so it is never named.
      for (int index = blocks.size() - 1; index >= 0; index--) begin
        if (!blocks[index].started && blocks[index].seq > corr_seq) victim = index;
        else break;
      end
      while (victim >= 0 && victim < blocks.size() && !refetch_legal(victim)) victim++;
      if (victim >= blocks.size()) victim = -1;
      if (victim >= 0) do_part_kill = 1;
    end

    // With +stop_kill a partial kill may also name the block of a delivered
    // fetch fault, or an older one, while the back end has not yet trapped.
    if (!do_flush && !corr_pending.valid && !drain && !do_part_kill && head_held &&
        fault_seq >= 0 && $urandom_range(0, 999) < stop_kill_permille) begin
      for (int index = 0; index < blocks.size(); index++) begin
        if (blocks[index].seq == fault_seq) victim = index;
      end
      if (victim > 0 && $urandom_range(0, 3) == 0) victim = $urandom_range(0, victim - 1);
      // prefer a block whose first halfword ends a crossing instruction
      for (int index = victim; index >= 0 && $urandom_range(0, 1) == 0; index--) begin
        if (blocks[index].walk_start != blocks[index].start_pc) begin
          victim = index;
          break;
        end
      end
      if (victim >= 0 && blocks[victim].seq > corr_seq && refetch_legal(victim)) begin
        do_part_kill = 1;
        do_stop_kill = 1;
      end else begin
        victim = -1;
      end
    end

    if (!do_flush && !corr_pending.valid && !drain && !do_part_kill && !cut_stop &&
        !head_held && $urandom_range(0, 999) < cut_permille) begin
      cut_plan = plan_cut();
      do_cut   = cut_plan.valid;
    end

    // inputs of this cycle
    flush = do_flush;
    kill  = '0;
    cut   = '0;
    if (do_cut) begin
      cut.valid = 1;
      cut.last  = cut_plan.last;
      if (cut_plan.kill_valid) begin
        kill.valid   = 1;
        kill.ftq_idx = blocks[cut_plan.kill_block].idx;
      end
    end
    if (do_corr_kill) begin
      kill.valid   = 1;
      kill.all     = 1;
      kill.ftq_idx = corr_pending.pos.ftq_idx;
    end
    if (do_part_kill) begin
      kill.valid   = 1;
      kill.ftq_idx = blocks[victim].idx;
    end
    ftq_head     = blocks.size() > 0 ? blocks[0].idx : next_idx;
    ftq_head_lap = blocks.size() > 0 ? blocks[0].lap : next_lap;
    dec_ready = $urandom_range(0, 99) < ready_pct;
    if (!shown_valid && win_queue.size() > 0 && $urandom_range(0, 99) >= gap_pct) begin
      shown       = win_queue.pop_front();
      shown_seq   = win_seq.pop_front();
      foreach (blocks[index]) if (blocks[index].seq == shown_seq) blocks[index].shown = 1;
      shown_valid = 1;
    end
    hold_window = pass_permille != 0 && shown_valid && !kill.all &&
        part_killed(shown.ftq_idx, shown.lap);
    window      = shown_valid ? shown : '0;
    #1;

    // transfers at the coming edge
    if (!do_flush && dec_ready && dec_group.valid != 0) begin
      check_group();
      idle_cycles = 0;
      if (measuring) begin
        for (int lane = 0; lane < DecodeLanes; lane++) measure_count += dec_group.valid[lane];
      end
    end else if (live_expected() > 0) begin
      idle_cycles++;
    end
    if (measuring) measure_cycles++;
    if (shown_valid && !hold_window && window_ready) begin
      foreach (blocks[index]) if (blocks[index].seq == shown_seq) blocks[index].entered = 1;
      shown_valid = 0;
    end

    // redirect effects
    if (trace && (do_flush || do_corr_kill || do_part_kill)) begin
      $display("TRACE %0t redirect flush %0d corr %0d part %0d", $time, do_flush, do_corr_kill,
               do_part_kill);
    end
    if (do_cut) begin
      apply_cut(cut_plan);
    end else if (cut_stop && kill.valid) begin
      cut_stop = 0;
    end
    if (do_flush) begin
      flushes++;
      reset_models();
      new_path(flush_target(), next_idx, next_lap);
    end else if (do_corr_kill) begin
      clear_fetch();
      while (blocks.size() > 0 && blocks[$].seq > corr_seq) void'(blocks.pop_back());
      new_path(corr_pending.next_pc, idx_next(corr_pending.pos.ftq_idx),
               lap_next(corr_pending.pos.ftq_idx, corr_lap));
      corr_pending = '0;
    end else if (do_part_kill) begin
      block_t victim_block;
      victim_block = blocks[victim];
      partial_kills++;
      if (do_stop_kill) begin
        if (trace) $display("TRACE %0t kill names block seq %0d after the fault of seq %0d", $time,
                            victim_block.seq, fault_seq);
        stop_kills++;
        if (victim_block.walk_start != victim_block.start_pc) stop_kills_carry++;
        head_held       = 0;
        fault_seq       = -1;
        flush_countdown = -1;
      end
      while (expected.size() > 0 && expected[$].seq >= victim_block.seq) void'(expected.pop_back());
      while (win_queue.size() > 0 && win_seq[$] >= victim_block.seq) begin
        void'(win_queue.pop_back());
        void'(win_seq.pop_back());
      end
      if (shown_valid && shown_seq >= victim_block.seq) shown_valid = 0;
      if (victim_block.skipped) begin
        for (int index = victim; index < blocks.size(); index++) begin
          if (!blocks[index].skipped && blocks[index].shown) begin
            skip_kills++;
            break;
          end
        end
      end
      while (blocks.size() > victim) void'(blocks.pop_back());
      fetch_pc   = victim_block.start_pc;
      fetch_walk = victim_block.walk_start;
      skip_run   = 0;
      path_fixed = 1;
      // An override comes before the block's first window reaches A0, so a
      // later kill refetches the entry as it is. This matters for a block
      // behind a crossing instruction, whose end that instruction's check
      // has read.
      issue_block(victim_block.idx, victim_block.lap,
                  victim_block.entered && victim_block.walk_start != victim_block.start_pc,
                  victim_block);
      path_fixed = 0;
      if (rekill_pct != 0 && !do_rekill && victim_block.walk_start != victim_block.start_pc &&
          $urandom_range(0, 99) < rekill_pct) begin
        rekill_seq = next_seq - 1;
      end
    end

    // keep fetch ahead, but not down a path that is about to be killed
    if (corr_pending.valid || cut_stop) begin
    end else if (!drain || (blocks.size() > 0 && fetch_walk != fetch_pc)) begin
      while (win_queue.size() < ahead_windows && blocks.size() < MaxBlocks) begin
        issue_block(next_idx, next_lap);
      end
    end
    retire_blocks();
    forget_passed();
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_ni = 0;
    drive_idle();
    reset_models();
    repeat (cycles) @(negedge clk);
    resets_done++;
    rst_ni = 1;
    // the first window is shown in the first cycle out of reset
    new_path(flush_target(), '0, 0);
  endtask

  longint carry_raises;
  longint carry_skips;

  always @(posedge clk) begin
    if (rst_ni && u_dut.carry_stop) begin
      if (u_dut.carry_raise) carry_raises++;
      else carry_skips++;
    end
    if (trace && rst_ni && kill.valid) begin
      $display(
          "TRACE %0t kill all %0d idx %0d head %0d count %0d killed %b kept %0d carry %0d->%0d write %0d seen %b",
          $time, kill.all, kill.ftq_idx, ftq_head, u_dut.count_q, u_dut.entry_killed,
          u_dut.kept_count, u_dut.carry_q, u_dut.kept_carry, u_dut.write, u_dut.block_seen_q);
    end
    if (trace && rst_ni && u_dut.can_pick) begin
      $display("TRACE %0t pick valid %b pops %0d count %0d corr %0d fault %0d head %h next %h",
               $time, u_dut.pick_valid, u_dut.pops, u_dut.count_q, u_dut.pick_corr.valid,
               u_dut.pick_fault, u_dut.slot_q[0].pc, u_dut.slot_q[1].pc);
    end
    if (trace && rst_ni && u_dut.write) begin
      $display("TRACE %0t write pc %h starts %b carry_in %0d carry_out %0d count %0d", $time,
               window.pc, u_dut.new_starts, u_dut.carry_q, u_dut.new_carry, u_dut.count_q);
    end
  end

  // ===========================================================================
  // Kill of a block the aligner never saw
  // ===========================================================================

  // Entries 0 to 2 come from the micro-op cache and entry 3 on the decode
  // path. The first window of entry 3 ends with the first half of a divw,
  // and a rewind kills entry 0 and every younger one while the second window
  // of entry 3 is at the aligner. Entry 0 is then fetched on the decode path
  // from halfword start_half of its line, which holds a bgeu.
  localparam logic [31:0] SkipBgeu = 32'h01C0_7263;
  localparam logic [31:0] SkipDivw = 32'h02C5_C53B;

  task automatic run_skip_carry(input int unsigned start_half);
    logic   [63:0] skip_line;
    logic   [63:0] decode_line;
    block_t        victim_block;
    bit            divw_waits;

    skip_line   = base + 64'h1380;
    decode_line = base + 64'h8400;
    fill_half   = 32'((decode_line - base) >> 1) + 1;
    repeat (WindowHalfs - 2) put16(plain16(1));
    put32(SkipDivw);
    fill_half = 32'((skip_line - base) >> 1) + start_half;
    put32(SkipBgeu);

    uopc_issue = 1;
    fetch_pc   = skip_line + 64'(2 * start_half);
    fetch_walk = fetch_pc;
    repeat (3) issue_block(next_idx, next_lap);
    uopc_issue = 0;
    new_path(decode_line + 2, next_idx, next_lap);
    if (win_queue.size() != 2) fail("entry 3 is not fetched as two windows");

    // first window of entry 3
    @(negedge clk);
    flush        = 0;
    kill         = '0;
    cut          = '0;
    dec_ready    = 1;
    ftq_head     = blocks[0].idx;
    ftq_head_lap = blocks[0].lap;
    window       = win_queue.pop_front();
    void'(win_seq.pop_front());
    #1;
    if (!window_ready) fail("first window of entry 3 not taken");
    if (dec_group.valid != 0) check_group();

    // second window of entry 3 with the kill of entry 0
    @(negedge clk);
    window = win_queue.pop_front();
    void'(win_seq.pop_front());
    kill.valid   = 1;
    kill.ftq_idx = blocks[0].idx;
    #1;
    if (dec_group.valid != 0) check_group();
    divw_waits = 0;
    foreach (expected[index]) begin
      if (expected[index].inst.pc == decode_line + 64'h1E) divw_waits = 1;
    end
    if (!divw_waits) fail("the divw of entry 3 was delivered before the kill");
    skip_kills++;
    partial_kills++;

    // entry 0 again, on the decode path
    victim_block = blocks[0];
    blocks.delete();
    expected.delete();
    next_idx   = victim_block.idx;
    next_lap   = victim_block.lap;
    fetch_pc   = victim_block.start_pc;
    fetch_walk = victim_block.walk_start;
    issue_block(next_idx, next_lap);
    if (expected.size() == 0 || expected[0].inst.instr != SkipBgeu ||
        expected[0].inst.pos.offset != 5'(start_half)) begin
      fail("the refetched entry 0 does not start with the bgeu");
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int unsigned base_sel;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("flush=%d", flush_permille)) flush_permille = 8;
    if (!$value$plusargs("kill=%d", kill_permille)) kill_permille = 8;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 2;
    if (!$value$plusargs("fault_pages=%d", fault_pages)) fault_pages = 2;
    if (!$value$plusargs("access=%d", access_permille)) access_permille = 10;
    if (!$value$plusargs("pass=%d", pass_permille)) pass_permille = 0;
    if (!$value$plusargs("stop_kill=%d", stop_kill_permille)) stop_kill_permille = 0;
    if (!$value$plusargs("cut=%d", cut_permille)) cut_permille = 0;
    if (!$value$plusargs("stale_end=%d", stale_end_pct)) stale_end_pct = 0;
    if (!$value$plusargs("ahead=%d", ahead_windows)) ahead_windows = 6;
    if (!$value$plusargs("reuses=%d", reuse_min)) reuse_min = 0;
    if (!$value$plusargs("base=%d", base_sel)) base_sel = 0;
    if (!$value$plusargs("skip_half=%d", skip_half)) skip_half = 0;
    if (!$value$plusargs("skip=%d", skip_permille)) skip_permille = 0;
    if (!$value$plusargs("skip_kills=%d", skip_kill_min)) skip_kill_min = 0;
    if (!$value$plusargs("late_cross=%d", late_cross_min)) late_cross_min = 0;
    if (!$value$plusargs("rekill=%d", rekill_pct)) rekill_pct = 0;
    if (!$value$plusargs("passed_corrs=%d", passed_corr_min)) passed_corr_min = 0;
    if (!$value$plusargs("sent_corrs=%d", sent_corr_min)) sent_corr_min = 0;
    pass_corr = $test$plusargs("pass_corr");
    trace = $test$plusargs("trace");
    base  = (base_sel == 1) ? 64'h0000_7FFF_FFFF_8000 : 64'h0000_0000_8000_0000;
    if (mode == "skip_carry") begin
      run_cycles = 0;
      ready_pct  = 100;
      gap_pct    = 0;
    end
    if (mode == "ipc32" || mode == "ipcrvc" || mode == "skip_carry") begin
      ready_pct       = 100;
      gap_pct         = 0;
      flush_permille  = 0;
      kill_permille   = 0;
      reset_count     = 0;
      fault_pages     = 0;
      access_permille = 0;
    end

    errors          = 0;
    corr_seq        = -1;
    corr_pending    = '0;
    rekill_seq      = -1;
    fault_seq       = -1;
    next_seq        = 0;
    next_idx        = '0;
    flush_countdown = -1;
    build_image();
    build_faults();

    rst_ni = 0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_ni = 1;
    if (mode == "skip_carry") run_skip_carry(skip_half);
    else if (mode == "ipc32" || mode == "ipcrvc") new_path(base, '0, 0);
    else new_path(flush_target(), '0, 0);

    for (int unsigned cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      if (reset_count != 0 && cycle % (run_cycles / (reset_count + 1)) == run_cycles / (reset_count + 1) - 1 &&
          cycle < run_cycles - 1000) begin
        do_reset($urandom_range(1, 3));
      end
      measuring = (mode == "ipc32" || mode == "ipcrvc") && cycle >= 100 && cycle < 2100;
      step();
      if (idle_cycles > Watchdog) begin
        fail($sformatf(
             "watchdog: nothing delivered for %0d cycles, %0d expected", Watchdog, expected.size()
             ));
        break;
      end
    end

    // drain without new redirects
    drain = 1;
    for (int unsigned cycle = 0; cycle < 4000 && live_expected() > 0; cycle++) begin
      @(negedge clk);
      step();
    end
    drop_passed_items();
    if (expected.size() != 0) begin
      fail($sformatf(
           "%0d expected instructions never delivered, first pc %h",
           expected.size(),
           expected[0].inst.pc
           ));
    end

    $display(
        "STATS delivered %0d corrections %0d faults %0d (second half %0d, first half at page end %0d) flushes %0d partial kills %0d lanes dropped by a kill %0d resets %0d pairs in group %0d",
        delivered, corrections, faults_seen, second_half_faults, first_half_faults, flushes,
        partial_kills, part_dropped, resets_done, pair_edges);
    if (pass_permille != 0) begin
      $display("STATS passed blocks %0d, their instructions delivered %0d and dropped %0d, blocks issued at the index of a passed block on its way %0d",
               passed_blocks, passed_delivered, passed_dropped, reuses);
    end
    if (cut_permille != 0) begin
      $display("STATS cuts inside a line %0d, across the line end into the next block %0d, into the extra window %0d, returns delivered at a cut %0d",
               cuts_inside, cuts_cross_next, cuts_cross_extra, cut_returns_seen);
    end
    if (skip_permille != 0) begin
      $display("STATS kills of a micro-op cache block behind which a decoded block had reached the aligner %0d",
               skip_kills);
    end
    $display("STATS corrections of a block end predicted not taken %0d (a compressed branch called 4 bytes long %0d), kept %0d, of an end inside the instruction before %0d (predicted taken %0d, after that instruction went out %0d)",
             stop_corrections, stop_short_corrections, stop_ends_kept, cross_corrections,
             cross_taken_corrections, late_cross_corrections);
    $display("STATS windows at slot 0 whose end lies inside a picked crossing instruction %0d, of them corrected %0d",
             carry_raises + carry_skips, carry_raises);
    if (pass_corr) begin
      $display("STATS corrected instructions of passed blocks delivered %0d, blocks passed as their correction was sent %0d",
               passed_corrs_picked, passed_sent_corrs);
    end
    if (stop_kill_permille != 0) begin
      $display("STATS kills after a fault stop %0d, of them naming a block that starts behind a crossing instruction %0d",
               stop_kills, stop_kills_carry);
    end
    if (measure_cycles > 0) begin
      $display("FIGURE align_ipc %0.3f", real'(measure_count) / real'(measure_cycles));
    end

    // a run that saw too little proves nothing
    if (mode == "skip_carry") begin
      if (skip_kills != 1 || delivered == 0) fail("the kill of the unseen entry was not made");
    end else if (delivered < 1000) begin
      fail("fewer than 1000 instructions delivered");
    end
    if (mode == "random" && (corrections < 10 || faults_seen < 3 || pair_edges < 10)) begin
      fail("random run saw too few corrections, faults or pairs");
    end
    if (mode == "random" && kill_permille != 0 && part_dropped < 10) begin
      fail("random run handed on too few lanes in the cycle of their kill");
    end
    if (pass_permille != 0 && (passed_dropped < 100 || passed_delivered < 100)) begin
      fail("run with passed blocks saw too few of their instructions dropped or delivered");
    end
    if (reuses < reuse_min) fail("too few blocks were issued at the index of a passed block");
    if (late_cross_corrections < late_cross_min) begin
      fail("too few corrections of a crossing instruction after it went out");
    end
    if (passed_corrs_picked < passed_corr_min) begin
      fail("too few corrected instructions of passed blocks were delivered");
    end
    if (passed_sent_corrs < sent_corr_min) begin
      fail("too few blocks were passed as their correction was sent");
    end
    if (skip_kills < skip_kill_min) fail("too few kills named a micro-op cache block");
    if (cut_permille != 0 && (cuts_inside < 50 || cuts_cross_next < 10 || cut_returns_seen < 50)) begin
      fail("run saw too few cuts inside a line or across its end");
    end
    if (stop_kill_permille != 0 && (stop_kills < 100 || stop_kills_carry < 5)) begin
      fail("run saw too few kills after a fault stop, or too few that need the carry");
    end
    if (stale_end_pct != 0 && (stop_corrections < 20 || stop_short_corrections < 5 ||
                               stop_ends_kept < 20 || cross_corrections < 5 ||
                               cross_taken_corrections < 3)) begin
      fail("run saw too few corrected or kept block ends predicted not taken, or ends inside the instruction before");
    end
    if (mode == "pagecross" && (second_half_faults < 3 || first_half_faults < 3)) begin
      fail("page crossing run saw too few faults on either half");
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
