// =============================================================================
// ifetch_mem_pkg.sv: memory image, page tables and translation model
// =============================================================================

package ifetch_mem_pkg;

  import gz_pkg::*;

  // ===========================================================================
  // Image
  // ===========================================================================

  // Page tables are stored words. Every other word is a hash of its address
  // and of the version of its line, which a snoop or a code change bumps.
  logic [63:0] words[logic [55:0]];
  int unsigned line_version[gz_pline_t];
  bit bad_table[logic [55:0]];

  // L2 and walker settings, changed by the directed tests
  int unsigned l2_ready_pct = 70;
  int unsigned l2_error_pct = 0;
  int unsigned l2_lat_min = 20;
  int unsigned l2_lat_max = 60;
  int unsigned snoop_pct = 0;
  int unsigned walk_ready_pct = 80;
  int unsigned walk_lat_min = 0;
  int unsigned walk_lat_max = 20;
  int unsigned error_next[gz_pline_t];
  // Beats that carry error in the next errored response of a line, both when
  // the line is not named. Random errors pick their beats with the split on.
  logic [1:0] error_beats_next[gz_pline_t];
  bit l2_error_split = 0;
  gz_pline_t snoop_now[$];
  // a line named here sends only this many beats, each when the count allows
  int unsigned beats_allowed[gz_pline_t];

  // what the L2 model saw, for the checks
  int unsigned request_count[gz_pline_t];
  longint error_last_beat[gz_pline_t];
  int unsigned error_pending[gz_pline_t];
  // the same by half, keyed by line and beat, and responses whose low beat
  // failed and whose high beat is still due
  longint error_half_last[logic [50:0]];
  int unsigned error_low_open[gz_pline_t];
  longint cycle;

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic int unsigned version_of(input gz_pline_t line);
    if (line_version.exists(line)) return line_version[line];
    return 0;
  endfunction

  function automatic void bump(input gz_pline_t line);
    line_version[line] = version_of(line) + 1;
  endfunction

  function automatic logic [63:0] code_word(input logic [55:0] pa, input int unsigned version);
    return mix({8'h0, pa} ^ (64'(version) * 64'h9e3779b97f4a7c15));
  endfunction

  function automatic logic [WindowBits-1:0] beat_data(input gz_pline_t line, input logic beat,
                                                      input int unsigned version);
    logic [WindowBits-1:0] data;
    for (int k = 0; k < 4; k++) begin
      data[k*64+:64] = code_word({line, beat, 5'(k * 8)}, version);
    end
    return data;
  endfunction

  function automatic logic [63:0] read_word(input logic [55:0] pa);
    if (words.exists(pa)) return words[pa];
    return 64'h0;
  endfunction

  // ===========================================================================
  // Page tables
  // ===========================================================================

  logic [43:0] next_table_ppn = 44'h1_0000_0;
  logic [43:0] root_sv39;
  logic [43:0] root_sv48;

  function automatic logic [43:0] new_table();
    logic [43:0] ppn;
    ppn            = next_table_ppn;
    next_table_ppn = next_table_ppn + 1;
    return ppn;
  endfunction

  localparam logic [9:0] PteV = 10'h001;
  localparam logic [9:0] PteR = 10'h002;
  localparam logic [9:0] PteW = 10'h004;
  localparam logic [9:0] PteX = 10'h008;
  localparam logic [9:0] PteU = 10'h010;
  localparam logic [9:0] PteG = 10'h020;
  localparam logic [9:0] PteA = 10'h040;
  localparam logic [9:0] PteD = 10'h080;

  // Maps one page of the given level. Tables on the way are made as needed.
  function automatic void map(input logic [43:0] root, input int levels, input logic [63:0] va,
                              input int level, input logic [43:0] ppn, input logic [9:0] flags,
                              input logic [9:0] reserved);
    logic [43:0] table_ppn;
    logic [55:0] pte_addr;
    logic [63:0] pte;
    table_ppn = root;
    for (int l = levels - 1; l > level; l--) begin
      pte_addr = {table_ppn, 12'h0} + 56'(va[12+9*l+:9]) * 8;
      pte      = read_word(pte_addr);
      if (!pte[0]) begin
        pte             = {10'h0, new_table(), PteV};
        words[pte_addr] = pte;
      end
      table_ppn = pte[53:10];
    end
    pte_addr        = {table_ppn, 12'h0} + 56'(va[12+9*level+:9]) * 8;
    words[pte_addr] = {reserved, ppn, flags};
  endfunction

  // address of the table that holds the leaf for va at this level
  function automatic logic [55:0] leaf_table(input logic [43:0] root, input int levels,
                                             input logic [63:0] va, input int level);
    logic [43:0] table_ppn;
    logic [63:0] pte;
    table_ppn = root;
    for (int l = levels - 1; l > level; l--) begin
      pte       = read_word({table_ppn, 12'h0} + 56'(va[12+9*l+:9]) * 8);
      table_ppn = pte[53:10];
    end
    return {table_ppn, 12'h0};
  endfunction

  // ===========================================================================
  // Walk, as the page walker does it
  // ===========================================================================

  typedef struct {
    gz_fault_e   fault;
    int          level;
    logic [63:0] pte;
  } walk_t;

  function automatic walk_t walk(input gz_satp_mode_e mode, input logic [43:0] root,
                                 input logic [35:0] vpn);
    walk_t        result;
    logic  [43:0] table_ppn;
    logic  [55:0] pte_addr;
    logic  [63:0] pte;
    int           levels;
    levels       = (mode == SatpSv48) ? 4 : 3;
    table_ppn    = root;
    result.fault = FaultPage;
    result.level = 0;
    result.pte   = '0;
    for (int l = levels - 1; l >= 0; l--) begin
      pte_addr = {table_ppn, 12'h0} + 56'(vpn[9*l+:9]) * 8;
      if (bad_table.exists({pte_addr[55:12], 12'h0})) begin
        result.fault = FaultAccess;
        return result;
      end
      pte = read_word(pte_addr);
      if (!pte[0] || (pte[2] && !pte[1])) return result;
      if (pte[1] || pte[3]) begin
        result.fault = FaultNone;
        result.level = l;
        result.pte   = pte;
        return result;
      end
      table_ppn = pte[53:10];
    end
    return result;
  endfunction

  // ===========================================================================
  // Expected translation of a fetch
  // ===========================================================================

  typedef struct {
    gz_fault_e   fault;
    logic [55:0] pa;
  } translation_t;

  function automatic translation_t translate(input logic [63:0] va, input gz_priv_e priv,
                                             input logic [63:0] satp);
    translation_t         result;
    gz_satp_mode_e        mode;
    walk_t                leaf;
    logic          [43:0] ppn;
    logic          [43:0] low;
    mode         = gz_satp_mode_e'(satp[63:60]);
    result.fault = FaultNone;
    result.pa    = va[55:0];
    if (priv == PrivM || !(mode == SatpSv39 || mode == SatpSv48)) begin
      if (va[63:56] != 0) result.fault = FaultAccess;
      return result;
    end
    if (mode == SatpSv39 && va[63:38] != '0 && va[63:38] != '1) begin
      result.fault = FaultPage;
      return result;
    end
    if (mode == SatpSv48 && va[63:47] != '0 && va[63:47] != '1) begin
      result.fault = FaultPage;
      return result;
    end
    leaf = walk(mode, satp[43:0], va[47:12]);
    if (leaf.fault != FaultNone) begin
      result.fault = leaf.fault;
      return result;
    end
    ppn = leaf.pte[53:10];
    low = (44'h1 << (9 * leaf.level)) - 1;
    if (!leaf.pte[3] || !leaf.pte[6] || leaf.pte[63:54] != 0 ||
        leaf.pte[4] != (priv == PrivU) || (ppn & low) != 0) begin
      result.fault = FaultPage;
      return result;
    end
    result.pa = {(ppn & ~low) | (44'(va[47:12]) & low), va[11:0]};
    return result;
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================

  typedef struct {
    logic [63:0] va;
    int unsigned bytes;
    bit          user;
  } region_t;

  region_t regions[$];

  logic [43:0] next_frame = 44'h20_0000;

  function automatic logic [43:0] frame(input int level);
    logic [43:0] align;
    logic [43:0] ppn;
    align      = (44'h1 << (9 * level)) - 1;
    ppn        = (next_frame + align) & ~align;
    next_frame = ppn + align + 1;
    return ppn;
  endfunction

  // Both modes get the same map, except the 512 GiB page (Sv48 only).
  function automatic void map_both(input logic [63:0] va, input int level, input logic [43:0] ppn,
                                   input logic [9:0] flags, input logic [9:0] reserved);
    map(root_sv48, 4, va, level, ppn, flags, reserved);
    if (level < 3) map(root_sv39, 3, va, level, ppn, flags, reserved);
  endfunction

  function automatic void build(input int unsigned seed);
    logic [9:0] flags;
    logic [9:0] base;
    int unsigned rnd;
    rnd       = seed;
    root_sv39 = new_table();
    root_sv48 = new_table();
    base      = PteV | PteR | PteX | PteA;

    // 4 KiB pages, the last few with one fault each
    for (int k = 0; k < 16; k++) begin
      bit user;
      rnd   = rnd * 1103515245 + 12345;
      user  = rnd[16];
      flags = base | (user ? PteU : 10'h0) | ((k % 5 == 0) ? PteG : 10'h0);
      case (k)
        11: flags = flags & ~PteR | PteW;
        12: flags = flags & ~PteV;
        13: flags = flags & ~PteX;
        14: flags = flags & ~PteA;
        default: ;
      endcase
      map_both(64'h4000_0000 + 64'(k) * 64'h1000, 0, frame(0), flags, (k == 15) ? 10'h200 : 10'h0);
      regions.push_back('{va: 64'h4000_0000 + 64'(k) * 64'h1000, bytes: 4096, user: user});
    end

    // upper-half pages
    for (int k = 0; k < 4; k++) begin
      flags = base | ((k % 2 == 1) ? PteU : 10'h0);
      map_both(64'hffff_ffff_c000_0000 + 64'(k) * 64'h1000, 0, frame(0), flags, 10'h0);
      regions.push_back('{va: 64'hffff_ffff_c000_0000 + 64'(k) * 64'h1000, bytes: 4096,
                        user: k % 2 == 1});
    end

    // 2 MiB pages, the last misaligned
    for (int k = 0; k < 4; k++) begin
      logic [43:0] ppn;
      ppn = frame(1);
      if (k == 3) ppn = ppn + 1;
      map_both(64'h8000_0000 + 64'(k) * 64'h20_0000, 1, ppn, base | ((k == 1) ? PteU : 10'h0),
               10'h0);
      regions.push_back('{va: 64'h8000_0000 + 64'(k) * 64'h20_0000 + 64'h1f_f000, bytes: 8192,
                        user: k == 1});
    end

    // 1 GiB pages, the second misaligned
    map_both(64'h1_0000_0000, 2, frame(2), base, 10'h0);
    map_both(64'h1_4000_0000, 2, frame(2) + 44'h200, base, 10'h0);
    regions.push_back('{va: 64'h1_0000_0000 + 64'h3fff_f000, bytes: 8192, user: 0});
    regions.push_back('{va: 64'h1_4000_0000, bytes: 4096, user: 0});

    // 512 GiB page, non-canonical under Sv39
    map(root_sv48, 4, 64'h0100_0000_0000, 3, frame(3), base | PteU, 10'h0);
    regions.push_back('{va: 64'h0100_0000_0000 + 64'h7f_ffff_f000, bytes: 8192, user: 1});

    // a page whose last table answers with an access fault
    map_both(64'h5000_0000, 0, frame(0), base, 10'h0);
    bad_table[leaf_table(root_sv48, 4, 64'h5000_0000, 0)] = 1'b1;
    bad_table[leaf_table(root_sv39, 3, 64'h5000_0000, 0)] = 1'b1;
    regions.push_back('{va: 64'h5000_0000, bytes: 4096, user: 0});

    // unmapped, and non-canonical in both modes
    regions.push_back('{va: 64'h6000_0000, bytes: 4096, user: 0});
    regions.push_back('{va: 64'h8000_0000_0000_0000, bytes: 4096, user: 0});
  endfunction

endpackage
