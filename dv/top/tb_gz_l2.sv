// =============================================================================
// tb_gz_l2.sv: L2 model with snoops and errors
// =============================================================================

module tb_gz_l2
  import gz_pkg::*;
  import gz_tb_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  gz_l2_req_t req_i,
    output logic       req_ready_o,
    output gz_l2_rsp_t rsp_o,
    output gz_snoop_t  snoop_o,
    input  logic       snoop_ready_i
);

  localparam int unsigned Ids = GzCfg.MissEntries;

  typedef struct {
    bit              busy;
    gz_pline_t       line;
    bit              prefetch;
    longint unsigned ready_at;
    bit              next_beat;
    bit              error;
    bit              error_beat[2];
    logic [511:0]    data;
  } request_t;

  request_t    requests[Ids];
  gz_pline_t   recent[$];

  int unsigned ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned error_rate;
  logic [63:0] error_line;
  logic [63:0] first_low[2];
  logic [63:0] first_high[2];
  bit          first_errored[gz_pline_t];
  int unsigned snoop_rate;
  logic [1:0]  error_beats;
  int unsigned response_percent;
  bit          first_cycle;
  logic [63:0] periodic_low;
  logic [63:0] periodic_high;
  int unsigned periodic_every;
  int unsigned periodic_next;

  bit              rewrite_timed;
  int unsigned     rewrite_gap_min;
  int unsigned     rewrite_gap_max;
  longint unsigned rewrite_next;
  bit              rewrite_snoop_due;
  longint unsigned rewrite_snoop_seen;

  bit          first_edge;
  logic        ready_reg;
  gz_l2_rsp_t  rsp_reg;
  gz_snoop_t   snoop_reg;
  gz_snoop_t   snoop_q;
  gz_snoop_t   snoop_timed;

  initial begin
    ready_percent    = knob("l2_ready", 80);
    latency_min      = knob("l2_lat_min", 20);
    latency_max      = knob("l2_lat_max", 60);
    error_rate       = knob("l2_err_rate", 0);
    l2_poison_valid = knob_address("l2_err_line", error_line);
    l2_poison_line = error_line[55:6];
    void'(knob_range("l2_err_first", first_low[0], first_high[0]));
    void'(knob_range("l2_err_first2", first_low[1], first_high[1]));
    snoop_rate       = knob("snoop_rate", 0);
    error_beats      = 2'(knob("l2_err_beats", 0));
    response_percent = knob("l2_rsp", 80);
    first_cycle      = knob("first_cycle", 0) != 0;
    void'(knob_range("snoop_lines", periodic_low, periodic_high));
    periodic_every   = knob("snoop_every", 0);
    rewrite_valid    = knob_address("rewrite_site", rewrite_site);
    rewrite_timed    = knob("rewrite_timed", 0) != 0;
    rewrite_decode   = knob("rewrite_decode", 0) != 0;
    rewrite_gap_min  = knob("rewrite_gap_min", 500);
    rewrite_gap_max  = knob("rewrite_gap_max", rewrite_gap_min);
    rewrite_next     = knob("rewrite_from", 2000);
    if (latency_min < 20) latency_min = 20;
    if (latency_max < latency_min) latency_max = latency_min;
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  function automatic void take_request(input gz_l2_req_t req);
    request_t entry;
    logic [63:0] base;

    if (requests[req.id].busy) begin
      fail($sformatf("L2 request with ID %0d, which is still busy", req.id));
      return;
    end
    for (int id = 0; id < Ids; id++)
      if (requests[id].busy && requests[id].line == req.line) cover_hit("l2_same_line_twice");
    base = {8'd0, req.line, 6'd0};
    entry.busy = 1;
    entry.line = req.line;
    entry.prefetch = req.prefetch;
    entry.ready_at = cycle + range(latency_min, latency_max);
    entry.next_beat = 0;
    if (snoop_time.exists(req.line) && periodic_line(req.line)) cover_hit("periodic_snoop_refetch");
    snoop_time.delete(req.line);
    request_time[req.line] = cycle;
    gz_tb_predict_pkg::l2_requested(req.line, entry.ready_at);

    // the data is taken now, so a later store leaves this response stale
    for (int b = 0; b < 64; b++) entry.data[8*b+:8] = mem_read8(base + b);
    entry.error = !mem_in_range(base, 64);
    if (!l2_immune.exists(req.line)) begin
      if (error_line != 0 && error_line[55:6] == req.line) entry.error = 1;
      if (error_rate != 0 && ($urandom % 1000) < error_rate) entry.error = 1;
    end

    // the first request of each line in a range fails, and later ones do not
    for (int range_index = 0; range_index < 2; range_index++)
      if (base >= first_low[range_index] && base < first_high[range_index] &&
          !first_errored.exists(req.line)) begin
        first_errored[req.line] = 1;
        entry.error = 1;
        cover_hit("l2_error_first_request");
      end
    entry.error_beat[0] = entry.error && chance(70);
    entry.error_beat[1] = entry.error && !entry.error_beat[0];
    if (entry.error_beat[0] && chance(30)) entry.error_beat[1] = 1;
    // the failing line keeps every beat that failed before, so that each
    // such window fails every response until its retry
    if (l2_poison_valid && req.line == l2_poison_line && !l2_immune.exists(req.line) &&
        l2_error_beats.exists(req.line)) begin
      entry.error_beat[0] |= l2_error_beats[req.line][0];
      entry.error_beat[1] |= l2_error_beats[req.line][1];
    end
    if (error_beats != 0) begin
      entry.error_beat[0] = entry.error && error_beats[0];
      entry.error_beat[1] = entry.error && error_beats[1];
    end
    requests[req.id] = entry;

    recent.push_back(req.line);
    if (recent.size() > 16) void'(recent.pop_front());
    cover_hit(req.prefetch ? "l2_prefetch" : "l2_demand");
  endfunction

  // ===========================================================================
  // Responses, out of order across IDs
  // ===========================================================================

  function automatic void pick_response();
    int ready_ids[$];
    int id;

    rsp_reg = '0;
    for (int index = 0; index < Ids; index++)
      if (requests[index].busy && requests[index].ready_at <= cycle) ready_ids.push_back(index);
    if (ready_ids.size() == 0 || !chance(response_percent)) return;
    id = ready_ids[$urandom%ready_ids.size()];
    rsp_reg.valid = 1;
    rsp_reg.id = 3'(id);
    rsp_reg.beat = requests[id].next_beat;
    rsp_reg.error = requests[id].error_beat[requests[id].next_beat];
    if (rsp_reg.error) begin
      if (!l2_error_beats.exists(requests[id].line)) l2_error_beats[requests[id].line] = '0;
      l2_error_beats[requests[id].line][requests[id].next_beat] = 1'b1;
    end
    rsp_reg.data = requests[id].next_beat ? requests[id].data[511:256] : requests[id].data[255:0];
    if (!requests[id].next_beat) begin
      if (requests[id].error) begin
        if (l2_errors.exists(requests[id].line)) l2_errors[requests[id].line]++;
        else l2_errors[requests[id].line] = 1;
        cover_hit(requests[id].prefetch ? "l2_error_prefetch" : "l2_error_demand");
      end
      requests[id].next_beat = 1;
    end else begin
      requests[id].busy = 0;
    end
    if (ready_ids.size() > 1) cover_hit("l2_choice_of_ids");
  endfunction

  // ===========================================================================
  // Snoops
  // ===========================================================================

  function automatic bit periodic_line(input gz_pline_t line);
    return periodic_every != 0 && {8'd0, line, 6'd0} >= {periodic_low[63:6], 6'd0} &&
        {8'd0, line, 6'd0} < periodic_high;
  endfunction

  // Every line of +snoop_lines in turn, one each +snoop_every cycles, so a
  // line can be evicted while a loop runs from it.
  function automatic bit pick_periodic();
    logic [63:0] lines;
    if (periodic_every == 0 || cycle % periodic_every != 0) return 0;
    lines = ((periodic_high - {periodic_low[63:6], 6'd0}) + 63) >> 6;
    if (lines == 0) lines = 1;
    snoop_reg = '{valid: 1, line: periodic_low[55:6] + 50'(periodic_next % lines)};
    periodic_next++;
    cover_hit("periodic_snoop");
    return 1;
  endfunction

  function automatic void pick_snoop();
    if (snoop_reg.valid) return;
    if (rewrite_snoop_due) begin
      snoop_reg = '{valid: 1, line: rewrite_site[55:6]};
      rewrite_snoop_due = 0;
      return;
    end
    if (pick_periodic()) return;
    if (snoop_queue.size() > 0) begin
      snoop_reg = '{valid: 1, line: snoop_queue.pop_front()};
      cover_hit("snoop_store");
      return;
    end
    if (snoop_rate == 0 || ($urandom % 1000) >= snoop_rate) return;
    if (chance(50)) begin
      int busy_ids[$];
      for (int id = 0; id < Ids; id++) if (requests[id].busy) busy_ids.push_back(id);
      if (busy_ids.size() > 0) begin
        snoop_reg = '{valid: 1, line: requests[busy_ids[$urandom%busy_ids.size()]].line};
        return;
      end
    end
    if (recent.size() > 0) snoop_reg = '{valid: 1, line: recent[$urandom%recent.size()]};
  endfunction

  // ===========================================================================
  // Code rewritten by another agent
  // ===========================================================================

  // Writes the next version of the instruction at +rewrite_site into the
  // memory, as a second agent would, and draws the gap to the next one. The
  // caller queues the snoop.
  function automatic void rewrite_write();
    logic [31:0] code;
    if (rewrite_codes.size() == 0) begin
      code = mem_read32(rewrite_site);
      if (code[1:0] != 2'b11 || rewrite_site[4:0] > 5'd28) begin
        fail($sformatf("testbench: +rewrite_site %h is not a 32-bit instruction inside one window",
                       rewrite_site));
        rewrite_valid = 0;
        return;
      end
      rewrite_codes.push_back(code);
      rewrite_snooped.push_back(0);
    end
    if (rewrite_codes.size() > 2047) begin
      fail("testbench: more than 2047 versions of the rewritten instruction");
      rewrite_valid = 0;
      return;
    end
    code = rewrite_code(rewrite_codes.size());
    rewrite_codes.push_back(code);
    rewrite_snooped.push_back(0);
    for (int b = 0; b < 4; b++) mem_write8(rewrite_site + b, code[8*b+:8]);
    rewrite_next = cycle + range(rewrite_gap_min, rewrite_gap_max);
    cover_hit("rewrite");
  endfunction

  function automatic bit rewrite_due();
    return rewrite_valid && gz_tb_pkg::cycle >= rewrite_next;
  endfunction

  // ===========================================================================
  // Process
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < Ids; id++) requests[id].busy = 0;
      snoop_time.delete();
      request_time.delete();
      ready_reg = 0;
      rsp_reg = '0;
      snoop_reg = '0;
      snoop_timed = '0;
      rewrite_snoop_due = 0;
      l2_outstanding = 0;
      snoop_waiting = 0;
      if (first_cycle) snoop_reg = '{valid: 1, line: MemBase[55:6]};
      first_edge = 1;
    end else begin
      if (snoop_o.valid && snoop_ready_i) begin
        if (first_edge) cover_hit("snoop_first_cycle");
        snoop_time[snoop_o.line] = cycle;
        for (int id = 0; id < Ids; id++)
          if (requests[id].busy && requests[id].line == snoop_o.line) cover_hit("snoop_pending_miss");
        if (periodic_line(snoop_o.line) && gz_tb_predict_pkg::uopc_last_hit != 0 &&
            gz_tb_predict_pkg::uopc_last_hit + 8 >= cycle)
          cover_hit("snoop_while_streaming");
        cover_hit("snoop");
        if (rewrite_line(snoop_o.line)) begin
          foreach (rewrite_snooped[version]) if (rewrite_snooped[version] == 0) rewrite_snooped[version] = cycle;
          rewrite_snoop_seen = cycle;
        end
        if (snoop_timed.valid) snoop_timed = '0;
        else snoop_reg = '0;
      end
      if (req_i.valid && req_ready_o) take_request(req_i);
      if (!rewrite_timed && rewrite_due()) begin
        rewrite_write();
        rewrite_snoop_due = rewrite_valid;
      end
      pick_response();
      pick_snoop();
      ready_reg = chance(ready_percent);
      l2_outstanding = 0;
      for (int id = 0; id < Ids; id++) if (requests[id].busy) l2_outstanding++;
      snoop_waiting = snoop_reg.valid || snoop_timed.valid;
      first_edge = 0;
    end
    req_ready_o <= ready_reg;
    rsp_o <= rsp_reg;
    snoop_q <= snoop_reg;
  end

  // ===========================================================================
  // Timed rewrite
  // ===========================================================================

  // A timed rewrite is made in the cycle in which fetch takes a block of the
  // line, and its snoop is presented for the edge that takes the block. With
  // +rewrite_decode only a block that fetch takes on the decode path counts.
  // The block stands after the main process, so that the random draws of
  // that process stay those of runs without a rewrite.
  always @(negedge clk_i) begin
    if (rst_ni && rewrite_fetch_cycle != 0 && rewrite_fetch_cycle == rewrite_snoop_seen) begin
      cover_hit("snoop_at_fetch");
      if (rewrite_fetch_decode) cover_hit("snoop_at_decode_fetch");
      rewrite_snoop_seen = 0;
    end
    if (rst_ni && rewrite_timed && rewrite_due() && !snoop_q.valid && !snoop_timed.valid &&
        (rewrite_decode ? rewrite_fetch_decode_now : rewrite_fetch_now)) begin
      rewrite_write();
      if (rewrite_valid) snoop_timed = '{valid: 1, line: rewrite_site[55:6]};
    end
  end

  assign snoop_o = snoop_timed.valid ? snoop_timed : snoop_q;

endmodule
