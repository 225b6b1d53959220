// =============================================================================
// tb_gz_uopc_store.sv: line identity check of the micro-op cache store
// =============================================================================

module tb_gz_uopc_store;
  import gz_pkg::*;
  import gz_uopc_pkg::*;

  localparam int unsigned Steps = 4000;

  logic                                clk;
  logic                                rst_n;
  gz_uopc_line_t                       choose_line;
  logic          [ WayW-1:0]           choose_way;
  logic                                choose_dup;
  logic                                write;
  logic                                write_bank;
  logic          [ SetW-1:0]           write_set;
  logic          [ WayW-1:0]           write_way;
  gz_uopc_line_t                       write_line;
  logic          [Banks-1:0][Ways-1:0] col_valid;
  logic                                masked;
  gz_uopc_tag_t  [Banks-1:0][Ways-1:0] tags;
  gz_uopc_data_t [Banks-1:0][Ways-1:0] data;
  logic [Banks-1:0][Sets-1:0][Ways-1:0] valid;

  gz_uopc_store u_store (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clear_i             (1'b0),
      .icache_inval_valid_i(1'b0),
      .icache_inval_all_i  (1'b0),
      .icache_inval_set_i  ('0),
      .icache_inval_way_i  ('0),
      .read_i              (1'b0),
      .read_set_i          ('0),
      .look_valid_i        (1'b0),
      .col_valid_o         (col_valid),
      .masked_o            (masked),
      .tag_o               (tags),
      .data_o              (data),
      .choose_line_i       (choose_line),
      .choose_way_o        (choose_way),
      .choose_dup_o        (choose_dup),
      .write_i             (write),
      .write_keep_i        (1'b1),
      .write_bank_i        (write_bank),
      .write_set_i         (write_set),
      .write_way_i         (write_way),
      .write_line_i        (write_line),
      .valid_o             (valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Lines
  // ===========================================================================

  // Every line lies in one set and bank. Its upper address comes from a
  // small pool whose members differ in pairs of bits that an 8-bit fold of
  // the address would map to one bit, so aliases are common.
  localparam logic [63:0] Base = 64'h0000_0000_8000_0440;

  logic [63:0] pool[8];

  initial begin
    pool[0] = Base;
    pool[1] = Base ^ (64'd1 << 14) ^ (64'd1 << 22);
    pool[2] = Base ^ (64'd1 << 15) ^ (64'd1 << 23);
    pool[3] = Base ^ (64'd1 << 20) ^ (64'd1 << 36);
    pool[4] = Base ^ (64'd1 << 30) ^ (64'd1 << 46);
    pool[5] = Base ^ (64'd1 << 14) ^ (64'd1 << 30);
    pool[6] = Base ^ (64'd1 << 63) ^ (64'd1 << 55);
    pool[7] = Base ^ (64'd1 << 17);
  end

  function automatic gz_uopc_line_t make_line(input logic [63:0] addr, input bit other_count);
    gz_uopc_line_t line;
    line = '0;
    line.bank = addr[5];
    line.va_set = addr[11:6];
    line.tag.va_high = addr[VaddrW-1:TagLsb];
    line.tag.first = addr[4:1];
    line.tag.count = other_count ? CountW'(5) : CountW'(8);
    line.tag.end_off = EndW'(addr[5:1]) + EndW'(line.tag.count);
    line.tag.way = 3'd2;
    return line;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  // The model keeps the whole tag of every valid way, and a line counts as
  // present when a valid way of its set holds the same tag.
  gz_uopc_tag_t model_tag  [Banks][Sets][Ways];
  logic         model_va11 [Banks][Sets][Ways];
  bit           model_valid[Banks][Sets][Ways];

  function automatic bit model_dup(input gz_uopc_line_t line);
    for (int way = 0; way < int'(Ways); way++) begin
      if (model_valid[line.bank][line.va_set[SetW-1:0]][way] &&
          model_va11[line.bank][line.va_set[SetW-1:0]][way] == line.va_set[5] &&
          model_tag[line.bank][line.va_set[SetW-1:0]][way] == line.tag) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned errors;
  int unsigned aliases;
  int unsigned dups;

  initial begin
    rst_n = 1'b0;
    write = 1'b0;
    choose_line = '0;
    write_line = '0;
    write_bank = 1'b0;
    write_set = '0;
    write_way = '0;
    foreach (model_valid[bank, set, way]) model_valid[bank][set][way] = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    // A line is offered, checked and written into its chosen way, as the
    // write stage of gz_uopc does, unless it is already present.
    for (int step = 0; step < int'(Steps); step++) begin
      gz_uopc_line_t line;
      bit            expected;
      bit            alias_seen;
      line = make_line(pool[$urandom_range(0, 7)], $urandom_range(0, 3) == 0);
      choose_line = line;
      write = 1'b0;
      #1;
      expected = model_dup(line);
      alias_seen = 0;
      for (int way = 0; way < int'(Ways); way++) begin
        if (model_valid[line.bank][line.va_set[SetW-1:0]][way] &&
            model_tag[line.bank][line.va_set[SetW-1:0]][way] != line.tag &&
            model_tag[line.bank][line.va_set[SetW-1:0]][way].first == line.tag.first)
          alias_seen = 1;
      end
      if (alias_seen && !expected) aliases++;
      if (expected) dups++;
      if (choose_dup !== expected) begin
        errors++;
        if (errors <= 10)
          $display("ERROR step %0d: line at %h reported %s, expected %s", step,
                   {line.tag.va_high, line.va_set[4:0], line.bank, line.tag.first, 1'b0},
                   choose_dup ? "present" : "absent", expected ? "present" : "absent");
      end
      if (!expected) begin
        write      = 1'b1;
        write_bank = line.bank;
        write_set  = line.va_set[SetW-1:0];
        write_way  = choose_way;
        write_line = line;
      end
      @(posedge clk);
      if (!expected) begin
        model_valid[line.bank][line.va_set[SetW-1:0]][choose_way] = 1;
        model_tag[line.bank][line.va_set[SetW-1:0]][choose_way] = line.tag;
        model_va11[line.bank][line.va_set[SetW-1:0]][choose_way] = line.va_set[5];
      end
      #1 write = 1'b0;
    end

    $display("store: %0d lines offered, %0d present, %0d beside an alias of the same signature", Steps, dups,
             aliases);
    if (errors == 0 && aliases != 0 && dups != 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
