// =============================================================================
// tb_gz_uq.sv: micro-op queue testbench with queue and CSR models
// =============================================================================

module tb_gz_uq;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Lanes = GzCfg.DeliverWidth;
  localparam int unsigned Depth = GzCfg.UqEntries;
  localparam int unsigned Watchdog = 400000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic          clk;
  logic          rst_n;
  logic          flush;
  gz_ftq_idx_t   ftq_head;
  gz_bundle_t    dec_bundle;
  logic          dec_ready;
  gz_bundle_t    uop;
  logic          uop_ready;
  logic          trap_hold;
  gz_csr_req_t   csr_req;
  logic          csr_ready;
  gz_csr_rsp_t   csr_rsp;
  gz_policy_t    policy;
  gz_flush_req_t flush_req;

  gz_uq u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .ftq_head_i        (ftq_head),
      .dec_bundle_i      (dec_bundle),
      .dec_bundle_ready_o(dec_ready),
      .uop_o             (uop),
      .uop_ready_i       (uop_ready),
      .trap_hold_i       (trap_hold),
      .csr_req_i         (csr_req),
      .csr_req_ready_o   (csr_ready),
      .csr_rsp_o         (csr_rsp),
      .policy_o          (policy),
      .flush_req_o       (flush_req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Queue model
  // ===========================================================================

  gz_uop_t     queue        [$];
  int unsigned presented;
  int unsigned expect_count;
  logic        expect_known;
  int unsigned cycle;
  int unsigned errors;
  int unsigned next_seq;
  int unsigned oldest_seq;

  int unsigned uops_in;
  int unsigned uops_out;
  int unsigned full_bundles;
  int unsigned flushes;
  int unsigned ready_low;
  int unsigned csr_accesses;
  int unsigned csr_errors;
  int unsigned keep_writes;
  int unsigned held_full;

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, message);
  endfunction

  function automatic int unsigned count_valid(input logic [Lanes-1:0] valid);
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < Lanes; lane++) if (valid[lane]) count++;
    return count;
  endfunction

  // position from a sequence number: 32 offsets an entry, 24 entries
  function automatic gz_pos_t seq_pos(input int unsigned seq);
    gz_pos_t pos;
    pos.offset  = HalfOffW'(seq % LineHalfs);
    pos.ftq_idx = FtqIdxW'((seq / LineHalfs) % GzCfg.FtqEntries);
    return pos;
  endfunction

  function automatic gz_uop_t make_uop(input int unsigned seq);
    gz_uop_t item;
    item             = '0;
    item.pos         = seq_pos(seq);
    item.pc          = {32'($urandom), 32'(seq)};
    item.instr       = 32'($urandom);
    item.imm         = {32'($urandom), 32'($urandom)};
    item.pred_target = {32'($urandom), 32'($urandom)};
    item.exc_tval    = {32'($urandom), 32'(seq)};
    item.op          = gz_op_e'($urandom_range(0, 40));
    item.taint       = 1'($urandom);
    return item;
  endfunction

  // ===========================================================================
  // CSR model
  // ===========================================================================

  logic          [ 1:0] fence_u;
  logic          [ 1:0] fence_s;
  logic          [ 1:0] fence_m;
  logic                 taint_trap_args;
  logic                 taint_load;
  logic                 deferred_fill;
  logic                 flush_pred;
  logic                 flush_uopc;
  logic          [ 3:0] domain;
  logic          [31:0] taint_arg;

  logic                 rsp_expected;
  logic                 rsp_error;
  logic          [63:0] rsp_data;
  gz_flush_req_t        flush_req_expected;

  function automatic void csr_reset();
    fence_u            = 0;
    fence_s            = 0;
    fence_m            = 0;
    taint_trap_args    = 0;
    taint_load         = 0;
    deferred_fill      = 1;
    flush_pred         = 0;
    flush_uopc         = 0;
    domain             = 0;
    taint_arg          = 32'h0003_FC00;
    rsp_expected       = 0;
    flush_req_expected = '0;
  endfunction

  function automatic logic [63:0] csr_value(input logic [11:0] addr, output logic known);
    known = 1'b1;
    case (addr)
      12'h5C0:
      return 64'({
        flush_uopc,
        flush_pred,
        7'd0,
        deferred_fill,
        6'd0,
        taint_load,
        taint_trap_args,
        2'd0,
        fence_m,
        fence_s,
        fence_u
      });
      12'h5C1: return 64'(domain);
      12'h5C2: return 64'(taint_arg);
      12'h5C3: return '0;
      default: begin
        known = 1'b0;
        return '0;
      end
    endcase
  endfunction

  function automatic void csr_access(input gz_csr_req_t req);
    logic        known;
    logic [63:0] value;
    value        = csr_value(req.addr, known);
    rsp_expected = 1'b1;
    rsp_error    = !known;
    rsp_data     = value;
    csr_accesses++;
    if (!known) csr_errors++;
    if (!req.write || !known) return;
    case (req.addr)
      12'h5C0: begin
        if (req.wdata[1:0] != 2'd3) fence_u = req.wdata[1:0];
        else keep_writes++;
        if (req.wdata[3:2] != 2'd3) fence_s = req.wdata[3:2];
        if (req.wdata[5:4] != 2'd3) fence_m = req.wdata[5:4];
        taint_trap_args = req.wdata[8];
        taint_load      = req.wdata[9];
        deferred_fill   = req.wdata[16];
        flush_pred      = req.wdata[24];
        flush_uopc      = req.wdata[25];
      end
      12'h5C1: begin
        flush_req_expected.domain_switch = req.wdata[3:0] != domain;
        domain                           = req.wdata[3:0];
      end
      12'h5C2: taint_arg = {req.wdata[31:1], 1'b0};
      default: begin
        flush_req_expected.uopc = req.wdata[0];
        flush_req_expected.pred = req.wdata[1];
        flush_req_expected.itlb = req.wdata[2];
      end
    endcase
  endfunction

  function automatic void check_policy();
    if (policy.fence_u !== gz_fence_e'(fence_u) || policy.fence_s !== gz_fence_e'(fence_s) ||
        policy.fence_m !== gz_fence_e'(fence_m) || policy.taint_trap_args !== taint_trap_args ||
        policy.taint_untrusted_load !== taint_load || policy.deferred_fill !== deferred_fill ||
        policy.flush_pred_on_switch !== flush_pred ||
        policy.flush_uopc_on_switch !== flush_uopc || policy.domain !== domain ||
        policy.taint_arg_mask !== taint_arg) begin
      fail("policy output differs from the model");
    end
  endfunction

  initial begin
    errors       = 0;
    cycle        = 0;
    next_seq     = 0;
    oldest_seq   = 0;
    uops_in      = 0;
    uops_out     = 0;
    full_bundles = 0;
    flushes      = 0;
    ready_low    = 0;
    csr_accesses = 0;
    csr_errors   = 0;
    keep_writes  = 0;
    held_full    = 0;
    presented    = 0;
    expect_count = 0;
    expect_known = 1'b1;
    csr_reset();
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      presented    = 0;
      expect_count = 0;
      expect_known = 1'b1;
      oldest_seq   = next_seq;
      csr_reset();
    end else begin
      int unsigned shown;
      cycle++;

      // CSR response, pulses and outputs
      if (csr_rsp.valid !== rsp_expected) fail("CSR response valid differs");
      if (rsp_expected && (csr_rsp.error !== rsp_error || csr_rsp.rdata !== rsp_data)) begin
        fail($sformatf(
             "CSR response error %b data %h, model %b %h",
             csr_rsp.error,
             csr_rsp.rdata,
             rsp_error,
             rsp_data
             ));
      end
      if (flush_req !== flush_req_expected) fail("flush request pulses differ");
      check_policy();
      rsp_expected       = 1'b0;
      flush_req_expected = '0;
      if (csr_ready !== 1'b1) fail("CSR port not ready out of reset");
      if (csr_req.valid) csr_access(csr_req);

      // output bundle against the model; a held trap shows nothing and the
      // bundle stays in the output register
      shown = count_valid(uop.valid);
      if (flush) begin
        if (uop.valid !== '0) fail("output valid in a flush cycle");
      end else if (trap_hold) begin
        if (uop.valid !== '0) fail("output valid while a trap is held");
        if (uop_ready && expect_count == Lanes) held_full++;
      end else begin
        if (((uop.valid + 1'b1) & uop.valid) != '0) fail("output lanes with a gap");
        if (expect_known && shown != expect_count) begin
          fail($sformatf("output holds %0d micro-ops, model expects %0d", shown, expect_count));
        end
        for (int lane = 0; lane < shown; lane++) begin
          if (lane >= queue.size()) begin
            fail("output micro-op the model does not hold");
            break;
          end
          if (uop.uop[lane] !== queue[lane]) begin
            fail($sformatf("lane %0d pc %h, model pc %h", lane, uop.uop[lane].pc, queue[lane].pc));
          end
        end
      end

      // input ready: room for a whole bundle outside the output register
      if (trap_hold) shown = expect_count;
      if (!flush && dec_ready !== (queue.size() - shown <= Depth - Lanes)) begin
        fail($sformatf("input ready %b with %0d stored", dec_ready, queue.size() - shown));
      end
      if (!dec_ready) ready_low++;

      if (flush) begin
        flushes++;
        queue.delete();
        expect_count = 0;
        expect_known = 1'b1;
        oldest_seq   = next_seq;
      end else begin
        logic load;
        logic taken;
        taken = shown != 0 && uop_ready && !trap_hold;
        load  = (shown == 0) || taken;
        if (taken) begin
          uops_out += shown;
          if (shown == Lanes) full_bundles++;
          repeat (shown) void'(queue.pop_front());
        end
        if (dec_bundle.valid[0] && dec_ready) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (dec_bundle.valid[lane]) begin
              queue.push_back(dec_bundle.uop[lane]);
              uops_in++;
            end
          end
        end
        if (load) expect_count = (queue.size() > Lanes) ? Lanes : queue.size();
        expect_known = 1'b1;
        if (queue.size() != 0) oldest_seq = queue[0].pc[31:0];
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned in_lanes;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned flush_percent;
  int unsigned csr_percent;
  int unsigned hold_percent;

  function automatic gz_csr_req_t random_csr();
    gz_csr_req_t req;
    req.valid = 1'b1;
    req.write = 1'($urandom);
    case ($urandom_range(
        0, 9
    ))
      0:       req.addr = 12'($urandom);
      1:       req.addr = 12'h5BF;
      2:       req.addr = 12'h5C4;
      3, 4, 5: req.addr = 12'h5C0;
      6:       req.addr = 12'h5C1;
      7:       req.addr = 12'h5C2;
      default: req.addr = 12'h5C3;
    endcase
    req.wdata = {32'($urandom), 32'($urandom)};
    // the reserved fence value and small domains come often
    if ($urandom_range(0, 2) == 0) req.wdata[1:0] = 2'd3;
    if ($urandom_range(0, 2) == 0) req.wdata[3:2] = 2'd3;
    if ($urandom_range(0, 2) == 0) req.wdata[5:4] = 2'd3;
    if (req.addr == 12'h5C1 && $urandom_range(0, 1) == 0) req.wdata[3:0] = domain;
    return req;
  endfunction

  // The decode side holds its bundle until it is taken, unless flushed.
  task automatic drive_cycle(input logic taken, input logic flushed);
    int unsigned count;
    if (taken || flushed || !dec_bundle.valid[0]) begin
      dec_bundle = '0;
      if ($urandom_range(0, 99) < in_percent) begin
        count = (in_percent >= 100) ? in_lanes : $urandom_range(1, in_lanes);
        for (int lane = 0; lane < count; lane++) begin
          dec_bundle.valid[lane] = 1'b1;
          dec_bundle.uop[lane]   = make_uop(next_seq);
          next_seq++;
        end
      end
    end
    uop_ready = $urandom_range(0, 99) < out_percent;
    flush     = $urandom_range(0, 999) < flush_percent * 10;
    trap_hold = $urandom_range(0, 99) < hold_percent;
    csr_req   = ($urandom_range(0, 99) < csr_percent) ? random_csr() : '0;
    ftq_head  = seq_pos(oldest_seq).ftq_idx;
  endtask

  task automatic run(input int unsigned cycles);
    logic taken;
    logic flushed;
    repeat (cycles) begin
      @(posedge clk);
      taken   = dec_bundle.valid[0] && dec_ready;
      flushed = flush;
      @(negedge clk);
      drive_cycle(taken, flushed);
    end
  endtask

  // The decode side stays idle here, so no bundle is presented twice.
  task automatic read_all_csrs();
    for (int addr = 12'h5BF; addr <= 12'h5C4; addr++) begin
      @(negedge clk);
      dec_bundle    = '0;
      flush         = 1'b0;
      csr_req       = '0;
      csr_req.valid = 1'b1;
      csr_req.addr  = 12'(addr);
    end
    @(negedge clk);
    csr_req = '0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       name;
    int unsigned cycles;

    rst_n      = 1'b0;
    flush      = 1'b0;
    dec_bundle = '0;
    uop_ready  = 1'b0;
    trap_hold  = 1'b0;
    csr_req    = '0;
    ftq_head   = '0;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("lanes=%d", in_lanes)) in_lanes = GzCfg.DecodeWidth;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset values first, then traffic
    read_all_csrs();
    in_percent    = 70;
    out_percent   = 60;
    flush_percent = 1;
    csr_percent   = 10;
    hold_percent  = 0;
    case (name)
      "random": run(cycles);
      "stream": begin
        // both sides always ready: full bundles, no bubble
        in_percent    = 100;
        out_percent   = 100;
        flush_percent = 0;
        csr_percent   = 0;
        run(cycles);
      end
      "trap_hold": begin
        // the back end ready and full bundles, with random trap holds
        in_percent   = 100;
        out_percent  = 100;
        hold_percent = 15;
        run(cycles);
      end
      "backpressure": begin
        in_percent  = 100;
        out_percent = 20;
        run(cycles);
      end
      "reset": begin
        repeat (8) begin
          run($urandom_range(100, 2000));
          @(negedge clk);
          rst_n = 1'b0;
          repeat ($urandom_range(1, 3)) @(negedge clk);
          rst_n      = 1'b1;
          dec_bundle = '0;
          // a CSR access and a bundle in the first cycle after reset
          csr_req    = random_csr();
          drive_cycle(1'b1, 1'b0);
          read_all_csrs();
        end
      end
      default:  fail($sformatf("unknown test %s", name));
    endcase
    flush_percent = 0;
    in_percent    = 0;
    out_percent   = 100;
    csr_percent   = 0;
    hold_percent  = 0;
    run(20);

    $display("FIGURE uq %s: %0d in, %0d out, %0d full bundles, %0d flushes, %0d ready-low cycles",
             name, uops_in, uops_out, full_bundles, flushes, ready_low);
    $display("FIGURE uq %s: %0d CSR accesses, %0d errors, %0d fence-keep writes", name,
             csr_accesses, csr_errors, keep_writes);
    if (uops_out == 0 || csr_accesses == 0) fail("no traffic");
    if (name == "stream" && uops_out < cycles * in_lanes * 9 / 10) begin
      fail("stream did not run at the input rate");
    end
    if (name == "backpressure" && ready_low == 0) fail("queue never filled");
    $display("FIGURE uq %s: %0d cycles held by a trap with a full bundle and the back end ready",
             name, held_full);
    if (name == "trap_hold" && held_full < 100) fail("too few held full bundles");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

endmodule
