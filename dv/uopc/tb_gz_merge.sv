// =============================================================================
// tb_gz_merge.sv: merge stage block cut and packing
// =============================================================================

module tb_gz_merge;
  import gz_pkg::*;
  import gz_uopc_pkg::*;

  localparam int unsigned Entries = GzCfg.FtqEntries;
  localparam int unsigned InFlight = 12;

  logic           clk;
  logic           rst_n;
  logic           flush;
  gz_kill_t       kill;
  gz_ftq_idx_t    ftq_head;
  // lap of the head, tracked from its wraps as the merge stage tracks it
  logic           head_lap;
  gz_ftq_idx_t    head_last;
  gz_cut_t        cut;
  gz_uopc_order_t order;
  logic           order_ready;
  gz_dec_out_t    dec_bundle;
  logic           dec_ready;
  gz_uopc_pkt_t   pkt;
  logic           pkt_ready;
  gz_dec_out_t    build;
  gz_bundle_t     bundle;
  logic           bundle_ready;

  gz_merge u_merge (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .kill_i            (kill),
      .ftq_head_i        (ftq_head),
      .ftq_head_lap_i    (head_lap),
      .cut_i             (cut),
      .order_i           (order),
      .order_ready_o     (order_ready),
      .dec_bundle_i      (dec_bundle),
      .dec_bundle_ready_o(dec_ready),
      .pkt_i             (pkt),
      .pkt_ready_o       (pkt_ready),
      .build_o           (build),
      .bundle_o          (bundle),
      .bundle_ready_i    (bundle_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Blocks
  // ===========================================================================

  class block_c;
    int unsigned ftq;
    bit          uopc;
    int unsigned offs       [$];
    bit          ordered;
    int unsigned pkts_taken;
    int unsigned dec_shown;
    int unsigned dec_taken;
    bit          started;
    int unsigned left;

    function int unsigned pkts();
      return (offs.size() > PktLanes) ? 2 : 1;
    endfunction

    function bit sources_done();
      return ordered && (uopc ? pkts_taken == pkts() : dec_taken == offs.size());
    endfunction
  endclass

  typedef struct {
    int unsigned ftq;
    int unsigned off;
  } pos_t;

  typedef struct {
    int unsigned ftq;
    int unsigned off;
    bit          block_end;
  } lane_t;

  block_c      blocks            [$];
  pos_t        expected          [$];
  lane_t       shown             [$];
  int unsigned next_ftq;
  bit          stopped;
  bit          cut_held;
  int unsigned cut_ftq;
  int unsigned cut_off;

  int unsigned errors = 0;
  int unsigned seen = 0;
  int unsigned cuts = 0;
  int unsigned cuts_uopc = 0;
  int unsigned cuts_dec = 0;
  int unsigned cuts_at_take = 0;
  int unsigned cuts_dropping = 0;
  int unsigned cycle = 0;

  int unsigned seed;
  int unsigned cycles_wanted;
  int unsigned cut_permille;
  int unsigned ready_pct;
  int unsigned pkt_pct;

  function automatic block_c find(input int unsigned ftq);
    foreach (blocks[i]) if (blocks[i].ftq == ftq) return blocks[i];
    return null;
  endfunction

  function automatic block_c new_block();
    block_c      block;
    int unsigned count;
    int unsigned off;
    block      = new();
    block.ftq  = next_ftq;
    block.uopc = $urandom_range(0, 1);
    count      = block.uopc ? $urandom_range(1, 2 * PktLanes) : $urandom_range(1, 10);
    off        = $urandom_range(0, 32 - count);
    for (int unsigned k = 0; k < count; k++) begin
      block.offs.push_back(off);
      if (off + 2 + (count - k - 2) <= 31 && $urandom_range(0, 1)) off += 2;
      else off += 1;
    end
    block.left = count;
    next_ftq   = (next_ftq + 1) % Entries;
    foreach (block.offs[k]) expected.push_back('{ftq: block.ftq, off: block.offs[k]});
    return block;
  endfunction

  function automatic gz_uop_t uop_of(input int unsigned ftq, input int unsigned off);
    gz_uop_t uop;
    uop             = '0;
    uop.pos.ftq_idx = gz_ftq_idx_t'(ftq);
    uop.pos.offset  = gz_half_off_t'(off);
    uop.pc          = {58'h2000, 6'(off << 1)};
    uop.instr       = 32'h00000013;
    uop.len         = LenW'(4);
    return uop;
  endfunction

  // ===========================================================================
  // Stimulus and check
  // ===========================================================================

  // Inputs are driven just after the clock edge and the handshakes are read
  // just before the next one.
  initial begin
    block_c pkt_block;
    int     pkt_index;
    block_c cut_block;
    int     drain;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_wanted)) cycles_wanted = 20000;
    if (!$value$plusargs("cut_permille=%d", cut_permille)) cut_permille = 40;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("pkt_pct=%d", pkt_pct)) pkt_pct = 80;
    void'($urandom(seed));

    rst_n        = 1'b0;
    flush        = 1'b0;
    kill         = '0;
    cut          = '0;
    order        = '0;
    dec_bundle   = '0;
    pkt          = '0;
    bundle_ready = 1'b0;
    next_ftq     = $urandom_range(0, Entries - 1);
    ftq_head     = gz_ftq_idx_t'(next_ftq);
    head_lap     = 1'b0;
    head_last    = ftq_head;
    stopped      = 1'b0;
    cut_held     = 1'b0;
    drain        = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (cycle < cycles_wanted) begin
      @(posedge clk);
      #1;
      cycle++;

      // new blocks until a cut stops fetch
      if (!stopped && blocks.size() < InFlight && $urandom_range(0, 99) < 60) begin
        blocks.push_back(new_block());
      end

      // a flush once a cut has drained
      flush = 1'b0;
      if (stopped && blocks.size() == 0 && shown.size() == 0 && expected.size() == 0) begin
        drain++;
        if (drain > 3) begin
          flush    = 1'b1;
          stopped  = 1'b0;
          cut_held = 1'b0;
          drain    = 0;
          next_ftq = $urandom_range(0, Entries - 1);
        end
      end

      ftq_head = gz_ftq_idx_t'((blocks.size() != 0) ? blocks[0].ftq : next_ftq);
      if (ftq_head < head_last) head_lap = !head_lap;
      head_last = ftq_head;

      // block order
      order    = '0;
      foreach (blocks[i]) begin
        if (!blocks[i].ordered) begin
          order = '{
              valid: 1'b1,
              ftq_idx: gz_ftq_idx_t'(blocks[i].ftq),
              lap: gz_ftq_lap_of(gz_ftq_idx_t'(blocks[i].ftq), ftq_head, head_lap),
              from_uopc: blocks[i].uopc,
              dual: 1'b0
          };
          break;
        end
      end
      if (flush) order = '0;

      // next packet of the oldest cache block that has one left
      pkt       = '0;
      pkt_block = null;
      pkt_index = 0;
      foreach (blocks[i]) begin
        if (blocks[i].uopc && blocks[i].ordered && blocks[i].pkts_taken < blocks[i].pkts()) begin
          pkt_block = blocks[i];
          break;
        end
      end
      if (pkt_block != null && !flush && $urandom_range(0, 99) < pkt_pct) begin
        int unsigned first;
        int unsigned count;
        first       = pkt_block.pkts_taken * PktLanes;
        count       = pkt_block.offs.size() - first;
        count       = (count > PktLanes) ? PktLanes : count;
        pkt.valid   = 1'b1;
        pkt.ftq_idx = gz_ftq_idx_t'(pkt_block.ftq);
        pkt.last    = pkt_block.pkts_taken + 1 == pkt_block.pkts();
        for (int unsigned lane = 0; lane < count; lane++) begin
          pkt.lane_valid[lane] = 1'b1;
          pkt.uop[lane]        = uop_of(pkt_block.ftq, pkt_block.offs[first+lane]);
        end
        pkt_index = pkt_block.pkts_taken;
      end

      // A decode bundle is held until the merge stage has used every lane.
      if (shown.size() == 0 && !flush && $urandom_range(0, 99) < 80) begin
        int unsigned want;
        want = $urandom_range(1, DecodeLanes);
        foreach (blocks[i]) begin
          if (!blocks[i].uopc && blocks[i].ordered) begin
            while (shown.size() < want && blocks[i].dec_shown < blocks[i].offs.size()) begin
              shown.push_back('{ftq: blocks[i].ftq, off: blocks[i].offs[blocks[i].dec_shown],
                              block_end: blocks[i].dec_shown + 1 == blocks[i].offs.size()});
              blocks[i].dec_shown++;
            end
          end
          if (shown.size() == want) break;
        end
      end
      dec_bundle = '0;
      foreach (shown[lane]) begin
        dec_bundle.valid[lane]     = 1'b1;
        dec_bundle.block_end[lane] = shown[lane].block_end;
        dec_bundle.uop[lane]       = uop_of(shown[lane].ftq, shown[lane].off);
        dec_bundle.uop[lane].lap   = gz_ftq_lap_of(gz_ftq_idx_t'(shown[lane].ftq), ftq_head,
                                                    head_lap);
      end

      // A cut names a block whose first micro-op has not been taken, and
      // kills the blocks behind it. It comes at F2 of the block, before any
      // lane of a decoded block reaches the merge stage.
      cut  = '0;
      kill = '0;
      if (!cut_held && !flush && $urandom_range(0, 999) < cut_permille) begin
        cut_block = null;
        foreach (blocks[i]) begin
          if (!blocks[i].started && blocks[i].ordered && (blocks[i].uopc || blocks[i].dec_shown == 0) &&
              $urandom_range(
                  0, 2
              ) == 0) begin
            cut_block = blocks[i];
            break;
          end
        end
        if (cut_block != null) begin
          int unsigned keep;
          keep     = $urandom_range(1, cut_block.offs.size());
          cut_ftq  = cut_block.ftq;
          cut_off  = cut_block.offs[keep-1];
          cut_held = 1'b1;
          stopped  = 1'b1;
          cut      = '{valid: 1'b1, last: '{ftq_idx: gz_ftq_idx_t'(cut_ftq), offset: 5'(cut_off)}};
          kill     = '{valid: 1'b1, all: 1'b0, ftq_idx: gz_ftq_idx_t'((cut_ftq + 1) % Entries)};
          cuts++;
          if (cut_block.uopc) cuts_uopc++;
          else cuts_dec++;
          if (keep < cut_block.offs.size()) cuts_dropping++;

          // the model drops the cut tail and every younger block
          while (expected.size() != 0 &&
                 (expected[$].ftq != cut_ftq || expected[$].off > cut_off)) begin
            void'(expected.pop_back());
          end
          while (blocks[$] != cut_block) void'(blocks.pop_back());
          cut_block.left = keep;
        end
      end

      bundle_ready = $urandom_range(0, 99) < ready_pct;

      // handshakes of the cycle
      @(negedge clk);

      for (int unsigned lane = 0; lane < BundleLanes; lane++) begin
        if (bundle.valid[lane] && bundle_ready && !flush) begin
          gz_pos_t pos;
          pos = bundle.uop[lane].pos;
          if (!gz_ftq_killed(pos.ftq_idx, kill.valid, kill.all, kill.ftq_idx, ftq_head)) begin
            seen++;
            if (expected.size() == 0) begin
              $error("cycle %0d: micro-op %0d.%0d delivered, none expected", cycle, pos.ftq_idx,
                     pos.offset);
              errors++;
            end else begin
              pos_t want;
              want = expected.pop_front();
              if (pos.ftq_idx != gz_ftq_idx_t'(want.ftq) || pos.offset != 5'(want.off)) begin
                $error("cycle %0d: micro-op %0d.%0d delivered, %0d.%0d expected", cycle,
                       pos.ftq_idx, pos.offset, want.ftq, want.off);
                errors++;
              end else begin
                block_c block;
                block = find(want.ftq);
                if (block != null) block.left--;
              end
            end
          end
        end
      end

      if (order.valid && order_ready) begin
        foreach (blocks[i]) begin
          if (blocks[i].ftq == int'(order.ftq_idx) && !blocks[i].ordered) begin
            blocks[i].ordered = 1'b1;
            break;
          end
        end
      end

      if (cut.valid && pkt.valid && pkt_ready && pkt_index == 0 && pkt.ftq_idx == cut.last.ftq_idx) begin
        cuts_at_take++;
      end

      if (pkt.valid && pkt_ready) begin
        if (pkt_block == null || pkt_index != int'(pkt_block.pkts_taken)) begin
          $error("cycle %0d: packet taken twice", cycle);
          errors++;
        end else begin
          pkt_block.pkts_taken++;
          pkt_block.started = 1'b1;
        end
      end

      if (shown.size() != 0 && dec_ready) begin
        foreach (shown[lane]) begin
          block_c block;
          block = find(shown[lane].ftq);
          if (block != null) begin
            block.dec_taken++;
            block.started = 1'b1;
          end
        end
        shown.delete();
      end
      if (flush) shown.delete();

      // blocks leave the model once delivered and taken whole
      while (blocks.size() != 0 && blocks[0].left == 0 && blocks[0].sources_done()) begin
        void'(blocks.pop_front());
      end
    end

    $display("COVER cuts %0d", cuts);
    $display("COVER cuts_uopc %0d", cuts_uopc);
    $display("COVER cuts_decode %0d", cuts_dec);
    $display("COVER cuts_dropping %0d", cuts_dropping);
    $display("COVER cuts_at_first_packet %0d", cuts_at_take);
    $display("FIGURE merge_uops_delivered %0d", seen);
    if (cuts_uopc == 0 || cuts_dec == 0 || cuts_dropping == 0 || cuts_at_take == 0) begin
      $error("a cut case was not reached");
      errors++;
    end
    if (seen < cycles_wanted) begin
      $error("%0d micro-ops delivered in %0d cycles", seen, cycles_wanted);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // cycle watchdog
  int unsigned idle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      idle <= (bundle.valid != '0 && bundle_ready) ? 0 : idle + 1;
      if (idle > 2000) begin
        $display("TEST FAILED (no micro-op delivered for 2000 cycles, %0d expected)",
                 expected.size());
        $finish;
      end
    end
  end

endmodule
