// =============================================================================
// gz_uopc_store.sv: micro-op cache arrays, valid bits and inclusion
// =============================================================================

module gz_uopc_store
  import gz_pkg::*;
  import gz_uopc_pkg::*;
#(
    parameter gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    parameter type             line_t = gz_uopc_pkg::gz_uopc_line_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    // I-cache invalidations
    input logic                 icache_inval_valid_i,
    input logic                 icache_inval_all_i,
    input logic           [5:0] icache_inval_set_i,
    input gz_icache_way_t       icache_inval_way_i,

    // F0 read, and the columns of the block in F1
    input  logic                                read_i,
    input  logic          [ SetW-1:0]           read_set_i,
    input  logic                                look_valid_i,
    output logic          [Banks-1:0][Ways-1:0] col_valid_o,
    output logic                                masked_o,
    output gz_uopc_tag_t  [Banks-1:0][Ways-1:0] tag_o,
    output gz_uopc_data_t [Banks-1:0][Ways-1:0] data_o,

    // Way for a committed line, and its write one cycle later. Only the tag,
    // the set and the data of a line are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_t            choose_line_i,
    output logic  [WayW-1:0] choose_way_o,
    output logic             choose_dup_o,
    input  logic             write_i,
    input  logic             write_keep_i,
    input  logic             write_bank_i,
    input  logic  [SetW-1:0] write_set_i,
    input  logic  [WayW-1:0] write_way_i,
    input  line_t            write_line_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // read by the testbench model of the cache contents
    output logic [Banks-1:0][Sets-1:0][Ways-1:0] valid_o
);

  localparam int unsigned TagW = $bits(gz_uopc_tag_t);
  localparam int unsigned SigW = 7;
  localparam int unsigned UpperLsb = TagLsb + 3;

  typedef logic [SigW-1:0] sig_t;

  // What tells two lines of one signature apart. The address bits above the
  // signature are kept whole, because two lines that differ in any of them
  // are different code.
  typedef struct packed {
    logic [VaddrW-1:UpperLsb] upper;
    gz_priv_e                 priv;
    gz_domain_t               domain;
    logic                     line_no;
    logic [CountW-1:0]        count;
    logic [EndW-1:0]          end_off;
    logic                     ends_block;
  } meta_t;

  // the signature bits and the I-cache ways are kept apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic meta_t meta_of(input gz_uopc_tag_t tag);
    meta_t meta;
    meta.upper      = tag.va_high[VaddrW-1:UpperLsb];
    meta.priv       = tag.priv;
    meta.domain     = tag.domain;
    meta.line_no    = tag.line_no;
    meta.count      = tag.count;
    meta.end_off    = tag.end_off;
    meta.ends_block = tag.ends_block;
    return meta;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  if (Cfg.UopcBanks != Banks || Cfg.UopcSets != Sets || Cfg.UopcWays != Ways ||
      Cfg.LineBytes != 64) begin : g_bad_cfg
    $error("gz_uopc_store: built for the package sizes and 64-byte lines");
  end

  // ===========================================================================
  // Arrays
  // ===========================================================================

  // Valid bits, replacement signatures and the I-cache lines each cache line
  // was built from sit in flops, so that an invalidation checks a whole set.
  logic           [Banks-1:0][Sets-1:0][Ways-1:0] valid_q;
  sig_t           [Banks-1:0][Sets-1:0][Ways-1:0] sig_q;
  logic           [Banks-1:0][Sets-1:0][Ways-1:0] va11_q;
  gz_icache_way_t [Banks-1:0][Sets-1:0][Ways-1:0] way_q;
  logic           [Banks-1:0][Sets-1:0][Ways-1:0] crosses_q;
  gz_icache_way_t [Banks-1:0][Sets-1:0][Ways-1:0] next_way_q;
  meta_t          [Banks-1:0][Sets-1:0][Ways-1:0] meta_q;
  logic           [Banks-1:0][Sets-1:0][WayW-1:0] victim_q;

  logic           [Banks-1:0][Ways-1:0]           col_write;
  logic           [Banks-1:0][Ways-1:0]           col_we;
  logic           [Banks-1:0][Ways-1:0]           col_req;
  logic           [Banks-1:0][Ways-1:0][SetW-1:0] col_set;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar way = 0; way < Ways; way++) begin : g_way
      logic [ TagW-1:0] tag_raw;
      logic [LineW-1:0] data_raw;

      // The tags have a write port of their own, so the write enables of
      // their flops come from flops and not from the lookup handshake.
      gz_ram_1r1w #(
          .Depth(Sets),
          .Width(TagW)
      ) u_tag (
          .clk_i  (clk_i),
          .re_i   (read_i),
          .raddr_i(read_set_i),
          .rdata_o(tag_raw),
          .we_i   (col_we[bank][way]),
          .waddr_i(write_set_i),
          .wdata_i(write_line_i.tag),
          .wmask_i('1)
      );

      gz_ram_sp #(
          .Depth(Sets),
          .Width(LineW)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (col_req[bank][way]),
          .we_i   (col_we[bank][way]),
          .addr_i (col_set[bank][way]),
          .wdata_i(write_line_i.data),
          .rdata_o(data_raw)
      );

      assign tag_o[bank][way]  = gz_uopc_tag_t'(tag_raw);
      assign data_o[bank][way] = gz_uopc_data_t'(data_raw);
    end
  end

  // column write
  always_comb begin
    col_write                            = '0;
    col_write[write_bank_i][write_way_i] = 1'b1;
  end

  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        col_we[bank][way]  = write_i && col_write[bank][way];
        col_req[bank][way] = read_i || col_we[bank][way];
        col_set[bank][way] = col_we[bank][way] ? write_set_i : read_set_i;
      end
    end
  end

  // ===========================================================================
  // Write way
  // ===========================================================================

  // A line with the same signature is replaced, so a set never holds two
  // lines of one tag, then a free way, then the rotating victim.
  logic            choose_bank;
  logic [SetW-1:0] choose_set;
  sig_t            choose_sig;
  sig_t            write_sig;

  assign choose_bank = choose_line_i.bank;
  assign choose_set  = choose_line_i.va_set[SetW-1:0];
  assign choose_sig  = {choose_line_i.tag.va_high[TagLsb+2:TagLsb], choose_line_i.tag.first};
  assign write_sig   = {write_line_i.tag.va_high[TagLsb+2:TagLsb], write_line_i.tag.first};

  // A line already valid in its set is not written again.
  always_comb begin
    meta_t choose_meta;
    choose_meta  = meta_of(choose_line_i.tag);
    choose_dup_o = 1'b0;
    for (int way = 0; way < int'(Ways); way++) begin
      if (valid_q[choose_bank][choose_set][way] &&
          va11_q[choose_bank][choose_set][way] == choose_line_i.va_set[5] &&
          sig_q[choose_bank][choose_set][way] == choose_sig &&
          meta_q[choose_bank][choose_set][way] == choose_meta &&
          way_q[choose_bank][choose_set][way] == choose_line_i.tag.way &&
          crosses_q[choose_bank][choose_set][way] == choose_line_i.tag.crosses &&
          next_way_q[choose_bank][choose_set][way] == choose_line_i.tag.next_way) begin
        choose_dup_o = 1'b1;
      end
    end
  end

  always_comb begin
    choose_way_o = victim_q[choose_bank][choose_set];
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!valid_q[choose_bank][choose_set][way]) choose_way_o = WayW'(way);
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (valid_q[choose_bank][choose_set][way] &&
          sig_q[choose_bank][choose_set][way] == choose_sig) begin
        choose_way_o = WayW'(way);
      end
    end
  end

  // ===========================================================================
  // Valid bits and inclusion
  // ===========================================================================

  // The dropped I-cache line and the line before it, whose crossing
  // instructions reach into it, are decoded per set, so that every valid bit
  // compares its own way without a read by set.
  logic [Sets-1:0] inval_own;
  logic [Sets-1:0] inval_prev;
  logic            inval_prev_va11;

  always_comb begin
    for (int set = 0; set < int'(Sets); set++) begin
      inval_own[set]  = icache_inval_set_i[SetW-1:0] == SetW'(set);
      inval_prev[set] = icache_inval_set_i[SetW-1:0] == SetW'((set + 1) % Sets);
    end
  end
  assign inval_prev_va11 = icache_inval_set_i[5] ^ (icache_inval_set_i[SetW-1:0] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      if (write_i) begin
        valid_q[write_bank_i][write_set_i][write_way_i] <= write_keep_i;
        victim_q[write_bank_i][write_set_i] <= victim_q[write_bank_i][write_set_i] + 1'b1;
      end
      if (icache_inval_valid_i) begin
        for (int bank = 0; bank < int'(Banks); bank++) begin
          for (int set = 0; set < int'(Sets); set++) begin
            for (int way = 0; way < int'(Ways); way++) begin
              logic written;
              logic own_hit;
              logic prev_hit;
              // the way written in this cycle is settled by write_keep_i
              written = write_i && bank == int'(write_bank_i) && set == int'(write_set_i) &&
                  way == int'(write_way_i);
              own_hit = inval_own[set] && va11_q[bank][set][way] == icache_inval_set_i[5] &&
                  way_q[bank][set][way] == icache_inval_way_i;
              prev_hit = inval_prev[set] && crosses_q[bank][set][way] &&
                  va11_q[bank][set][way] == inval_prev_va11 &&
                  next_way_q[bank][set][way] == icache_inval_way_i;
              if ((own_hit || prev_hit) && !written) valid_q[bank][set][way] <= 1'b0;
            end
          end
        end
      end
      if (clear_i || (icache_inval_valid_i && icache_inval_all_i)) valid_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      sig_q[write_bank_i][write_set_i][write_way_i]      <= write_sig;
      va11_q[write_bank_i][write_set_i][write_way_i]     <= write_line_i.va_set[5];
      way_q[write_bank_i][write_set_i][write_way_i]      <= write_line_i.tag.way;
      crosses_q[write_bank_i][write_set_i][write_way_i]  <= write_line_i.tag.crosses;
      next_way_q[write_bank_i][write_set_i][write_way_i] <= write_line_i.tag.next_way;
      meta_q[write_bank_i][write_set_i][write_way_i]     <= meta_of(write_line_i.tag);
    end
  end

  assign valid_o = valid_q;

  // ===========================================================================
  // Valid bits of the block in F1
  // ===========================================================================

  // The set of the block in F1 is kept one-hot for the read of the valid
  // bits. The column written in the cycle the block was taken, or while it
  // waits in F1, counts as invalid.
  logic [ Sets-1:0]           look_set_q;
  logic [Banks-1:0][Ways-1:0] look_mask_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      for (int set = 0; set < int'(Sets); set++) begin
        look_set_q[set] <= read_set_i == SetW'(set);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) look_mask_q <= '0;
    else if (read_i) look_mask_q <= col_we;
    else if (look_valid_i) look_mask_q <= look_mask_q | col_we;
  end

  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      for (int way = 0; way < int'(Ways); way++) begin
        col_valid_o[bank][way] = 1'b0;
        for (int set = 0; set < int'(Sets); set++) begin
          col_valid_o[bank][way] = col_valid_o[bank][way] ||
              (look_set_q[set] && valid_q[bank][set][way]);
        end
        col_valid_o[bank][way] = col_valid_o[bank][way] && !look_mask_q[bank][way];
      end
    end
  end
  assign masked_o = look_mask_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(col_we))
  else $error("gz_uopc_store: two columns written");

  a_read_beside_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i && write_i |=> masked_o)
  else $error("gz_uopc_store: column written beside a read is not masked");
`endif

endmodule
