// =============================================================================
// tb_gz_btb.sv: BTB and indirect predictor testbench with reference maps
// =============================================================================

module tb_gz_btb;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Ways = GzCfg.BtbWays;
  localparam int unsigned Sets = GzCfg.BtbSets;
  localparam int unsigned IndEntries = GzCfg.IndEntries;
  localparam int unsigned IndIndexW = $clog2(IndEntries);
  localparam int unsigned IndTagW = 10;
  localparam longint unsigned LineBase = 64'h4_0000_0000;

  string       test_name;
  int unsigned cycles;
  int unsigned seed;
  bit          overflow_sets;
  bit          use_flushes;
  bit          use_resets;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  clk;
  logic                  rst_n;
  logic                  flush;
  gz_pred_req_t          req;
  logic [PathHistW-1:0]  path_hist;
  gz_btb_rsp_t           rsp;
  gz_btb_train_t         train;
  logic                  train_ready;
  gz_ind_train_t         ind_train;
  logic                  ind_train_ready;

  gz_btb u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .req_i            (req),
      .path_hist_i      (path_hist),
      .rsp_o            (rsp),
      .train_i          (train),
      .train_ready_o    (train_ready),
      .ind_train_i      (ind_train),
      .ind_train_ready_o(ind_train_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    gz_cfi_e     kind;
    gz_cfi_len_e len;
    gz_vaddr_t   target;
    gz_priv_e    priv;
    gz_domain_t  domain;
  } branch_t;

  // pending BTB training, applied from the first lookup that may see it
  typedef struct {
    longint        visible;
    gz_btb_train_t train;
  } train_event_t;

  typedef struct {
    longint           issued;
    gz_pred_req_t     req;
    logic [PathHistW-1:0] path;
    bit   [1:0]       lost;
    bit   [7:0]       port_lost;
    bit               forwarded;
    gz_vaddr_t        written_pc;
    bit   [1:0]       exact;
    logic [73:0]      expected[2][$];
    int unsigned      foreign;
    bit               ind_hit;
    gz_vaddr_t        ind_target;
    bit               ind_indexed;
    bit               ind_valid;
    bit               ind_occupied;
    logic [1:0]       ind_conf;
    logic [IndIndexW-1:0] ind_index;
  } lookup_t;

  typedef struct {
    bit         valid;
    logic [IndTagW-1:0] tag;
    gz_priv_e   priv;
    gz_domain_t domain;
    gz_vaddr_t  target;
  } ind_entry_t;

  typedef struct {
    longint        due;
    gz_ind_train_t train;
    lookup_t       lookup;
  } ind_job_t;

  branch_t      branches   [gz_vaddr_t];
  bit           overflowed [int];
  train_event_t events     [$];
  lookup_t      inflight   [$];
  ind_entry_t   ind_model  [IndEntries];
  logic [1:0]   ind_conf   [IndEntries];
  ind_job_t     ind_jobs   [$];
  gz_vaddr_t    ind_truth  [longint];

  longint       cycle;
  // recent acceptances, for the lookups that lose their port to training
  typedef struct {
    longint    cycle;
    bit        read;
    bit        write;
    bit        compare;
    bit        bank;
    int        way;
    gz_btb_train_t train;
  } accept_t;
  accept_t      accepts    [$];
  // branch held by each way of each bank and set, and the replacement counter
  gz_vaddr_t    way_key    [2*Sets][Ways];
  bit           way_valid  [2*Sets][Ways];
  int unsigned  victim;
  int unsigned  errors;
  int unsigned  lookups_checked;
  int unsigned  hits_seen;
  int unsigned  foreign_seen;
  int unsigned  lost_seen;
  int unsigned  write_lost_seen;
  int unsigned  write_lost_hits;
  int unsigned  forward_seen;
  int unsigned  forward_hits;
  int unsigned  overflow_seen;
  int unsigned  flushes_done;
  int unsigned  resets_done;
  int unsigned  trains_done;
  int unsigned  ind_hits_seen;
  int unsigned  ind_trains_done;
  int unsigned  ind_cut_allocs;
  bit           ind_write_check;
  gz_vaddr_t    ind_write_pc;
  bit           ind_write_alloc;
  logic [IndIndexW-1:0] ind_write_index;
  bit           train_pending;
  // transfers in T0 and T1, which hold train_ready low
  bit           model_t0;
  bit           model_t1;
  int unsigned  ready_low_seen;
  bit           first_cycle;

  // ===========================================================================
  // Address pools
  // ===========================================================================

  int unsigned set_pool[6] = '{0, 1, 2, 3, 200, Sets - 1};

  function automatic gz_vaddr_t pick_line();
    int unsigned set_sel;
    int unsigned tag_sel;
    set_sel = set_pool[$urandom_range(5)];
    tag_sel = overflow_sets ? $urandom_range(2) : $urandom_range(1);
    return gz_vaddr_t'(LineBase + (longint'(tag_sel) << 15) + (longint'(set_sel) << 6));
  endfunction

  // each 32-byte region holds branches at no more than two fixed offsets
  function automatic int unsigned region_offset(input gz_vaddr_t region, input bit second);
    longint unsigned key;
    key = region >> 5;
    return second ? int'((key * 11 + 5) % 16) : int'((key * 7) % 16);
  endfunction

  function automatic gz_priv_e pick_priv();
    case ($urandom_range(2))
      0:       return PrivU;
      1:       return PrivS;
      default: return PrivM;
    endcase
  endfunction

  function automatic gz_domain_t pick_domain();
    return $urandom_range(1) ? 4'd5 : 4'd0;
  endfunction

  function automatic gz_cfi_e pick_kind();
    case ($urandom_range(5))
      0:       return CfiCond;
      1:       return CfiJump;
      2:       return CfiCall;
      3:       return CfiRet;
      4:       return CfiInd;
      default: return CfiIndCall;
    endcase
  endfunction

  function automatic int set_key(input gz_vaddr_t pc);
    return int'(pc[5]) * Sets + int'(pc[14:6]);
  endfunction

  // ===========================================================================
  // BTB reference
  // ===========================================================================

  function automatic int unsigned set_population(input gz_vaddr_t pc);
    int unsigned count;
    count = 0;
    foreach (branches[key]) begin
      if (set_key(key) == set_key(pc)) count++;
    end
    return count;
  endfunction

  function automatic void apply_train(input gz_btb_train_t item);
    gz_vaddr_t key;
    key = {item.pc[VaddrW-1:1], 1'b0};
    if (item.remove) begin
      if (branches.exists(key)) branches.delete(key);
      return;
    end
    branches[key] = '{kind: item.kind, len: item.len, target: {item.target[VaddrW-1:1], 1'b0},
                      priv: item.priv, domain: item.domain};
    if (set_population(key) > Ways) overflowed[set_key(key)] = 1'b1;
  endfunction

  // T1 of a transfer: the way it takes, from the valid ways of its set
  function automatic int choose_way(input gz_btb_train_t item);
    int        key;
    gz_vaddr_t pc;
    int        free_way;
    key      = set_key(item.pc);
    pc       = {item.pc[VaddrW-1:1], 1'b0};
    free_way = -1;
    for (int way = 0; way < int'(Ways); way++) begin
      if (way_valid[key][way] && way_key[key][way] == pc) begin
        if (item.remove) way_valid[key][way] = 1'b0;
        return way;
      end
    end
    if (item.remove) return -1;
    for (int way = int'(Ways) - 1; way >= 0; way--) begin
      if (!way_valid[key][way]) free_way = way;
    end
    if (free_way < 0) begin
      free_way = int'(victim);
      victim   = (victim + 1) % Ways;
    end
    way_valid[key][free_way] = 1'b1;
    way_key[key][free_way]   = pc;
    return free_way;
  endfunction

  // the way that holds a branch, or -1
  function automatic int way_of(input gz_vaddr_t pc);
    int key;
    key = set_key(pc);
    for (int way = 0; way < int'(Ways); way++) begin
      if (way_valid[key][way] && way_key[key][way] == pc) return way;
    end
    return -1;
  endfunction

  function automatic void clear_ways();
    for (int key = 0; key < int'(2 * Sets); key++) begin
      for (int way = 0; way < int'(Ways); way++) way_valid[key][way] = 1'b0;
    end
  endfunction

  function automatic void expect_lookup(ref lookup_t item);
    for (int bank = 0; bank < 2; bank++) begin
      gz_vaddr_t region;
      region = {item.req.pc[VaddrW-1:LineOffW], LineOffW'(0)} + gz_vaddr_t'(bank * 32);
      item.expected[bank].delete();
      item.exact[bank] = !overflowed.exists(set_key(region));
      if (!item.lost[bank]) begin
        for (int unsigned offset = 0; offset < 16; offset++) begin
          gz_vaddr_t pc;
          pc = region + gz_vaddr_t'(offset * 2);
          if (branches.exists(pc) && !(way_of(pc) >= 0 && item.port_lost[bank*Ways+way_of(pc)]))
          begin
            if (branches[pc].priv == item.req.priv && branches[pc].domain == item.req.domain) begin
              item.expected[bank].push_back({
                1'b0, 5'(bank * 16 + offset), branches[pc].kind, branches[pc].len,
                branches[pc].target[VaddrW-1:1]});
            end else if (item.exact[bank]) begin
              item.foreign++;
            end
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Indirect reference
  // ===========================================================================

  function automatic logic [IndIndexW-1:0] ind_index(input gz_vaddr_t pc,
                                                     input logic [PathHistW-1:0] path);
    logic [IndIndexW-1:0] index;
    index = pc[IndIndexW:1];
    for (int bit_idx = 0; bit_idx < PathHistW; bit_idx++) index[bit_idx%IndIndexW] ^= path[bit_idx];
    return index;
  endfunction

  function automatic logic [IndTagW-1:0] ind_tag(input gz_vaddr_t pc);
    logic [IndTagW-1:0] tag;
    tag = '0;
    for (int bit_idx = IndIndexW + 1; bit_idx < VaddrW; bit_idx++) begin
      tag[(bit_idx-IndIndexW-1)%IndTagW] ^= pc[bit_idx];
    end
    return tag;
  endfunction

  function automatic void expect_ind(ref lookup_t item);
    logic [IndIndexW-1:0] index;
    index             = ind_index(item.req.pc, item.path);
    item.ind_indexed  = 1'b1;
    item.ind_valid    = 1'b1;
    item.ind_index    = index;
    item.ind_occupied = ind_model[index].valid;
    item.ind_conf     = ind_model[index].valid ? ind_conf[index] : 2'd0;
    item.ind_hit = ind_model[index].valid && ind_model[index].tag == ind_tag(item.req.pc) &&
        ind_model[index].priv == item.req.priv && ind_model[index].domain == item.req.domain;
    item.ind_target = item.ind_hit ? ind_model[index].target : '0;
  endfunction

  // Training writes the entry its lookup read, also for a lookup that a
  // flush cut short. Only a transfer without a lookup hashes its own path.
  function automatic void apply_ind_train(input ind_job_t job);
    logic [IndIndexW-1:0] index;
    bit                   allocate;
    index = job.lookup.ind_indexed ? job.lookup.ind_index :
                                     ind_index(job.train.block_pc, job.train.path_hist);
    allocate = 1'b0;
    if (!job.lookup.ind_valid) begin
      allocate = job.train.mispredict;
    end else if (job.lookup.ind_hit) begin
      if (!job.train.mispredict) begin
        ind_conf[index] = (job.lookup.ind_conf == 2'd3) ? 2'd3 : job.lookup.ind_conf + 2'd1;
      end else if (job.lookup.ind_conf != 0) begin
        ind_conf[index] = job.lookup.ind_conf - 2'd1;
      end else begin
        allocate = 1'b1;
      end
    end else if (job.train.mispredict) begin
      if (!job.lookup.ind_occupied || job.lookup.ind_conf == 0) allocate = 1'b1;
      else ind_conf[index] = job.lookup.ind_conf - 2'd1;
    end
    // the unit must write exactly there, checked once its inputs settle
    ind_write_check = 1'b1;
    ind_write_pc    = job.train.block_pc;
    ind_write_alloc = allocate;
    ind_write_index = index;
    if (allocate && job.lookup.ind_indexed && !job.lookup.ind_valid) ind_cut_allocs++;
    if (allocate) begin
      ind_model[index] = '{valid: 1'b1, tag: ind_tag(job.train.block_pc), priv: job.train.priv,
                           domain: job.train.domain,
                           target: {job.train.target[VaddrW-1:1], 1'b0}};
      ind_conf[index] = 2'd1;
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check_answer(input lookup_t item);
    logic [73:0] got[2][$];
    int unsigned foreign;

    if (!rsp.valid) begin
      fail($sformatf("no answer for the lookup of pc %h", item.req.pc));
      return;
    end
    lookups_checked++;
    if (u_dut.way_hit != {rsp.slot[7].valid, rsp.slot[6].valid, rsp.slot[5].valid,
                          rsp.slot[4].valid, rsp.slot[3].valid, rsp.slot[2].valid,
                          rsp.slot[1].valid, rsp.slot[0].valid}) begin
      fail("way_hit differs from the answered slots");
    end
    for (int slot = 0; slot < BtbHits; slot++) begin
      if (rsp.slot[slot].valid) begin
        got[rsp.slot[slot].offset[4]].push_back({
          1'b0, rsp.slot[slot].offset, rsp.slot[slot].kind, rsp.slot[slot].len,
          rsp.slot[slot].target[VaddrW-1:1]});
        hits_seen++;
      end
    end
    if (item.port_lost != '0) lost_seen++;
    if ($countones(item.port_lost) == 1) begin
      write_lost_seen++;
      if (got[item.port_lost[7:4] != '0].size() != 0) write_lost_hits++;
    end
    // the branch being written, answered from the write register
    if (item.forwarded) begin
      forward_seen++;
      foreach (got[item.written_pc[5]][index]) begin
        if (got[item.written_pc[5]][index][70:66] == item.written_pc[5:1]) forward_hits++;
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      if (!item.exact[bank]) overflow_seen++;
      for (int index = 0; index < got[bank].size(); index++) begin
        int found[$];
        found = item.expected[bank].find_first_index(value) with (value == got[bank][index]);
        if (found.size() == 0) begin
          fail($sformatf("pc %h priv %0d domain %0d: unexpected hit %h in bank %0d", item.req.pc,
                         item.req.priv, item.req.domain, got[bank][index], bank));
        end
        for (int other = 0; other < index; other++) begin
          if (got[bank][other][72:68] == got[bank][index][72:68]) begin
            fail($sformatf("pc %h: two hits at offset %0d", item.req.pc, got[bank][index][72:68]));
          end
        end
      end
      if (item.exact[bank] && got[bank].size() != item.expected[bank].size()) begin
        fail($sformatf("pc %h priv %0d domain %0d bank %0d: %0d hits, expected %0d%s",
                       item.req.pc, item.req.priv, item.req.domain, bank, got[bank].size(),
                       item.expected[bank].size(),
                       item.port_lost[bank*Ways+:Ways] != '0 ? " (port taken)" : ""));
      end
    end
    foreign = $countones(u_dut.foreign_match);
    foreign_seen += foreign;
    if (item.exact == 2'b11 && foreign != item.foreign) begin
      fail($sformatf("pc %h: %0d foreign matches, expected %0d", item.req.pc, foreign,
                     item.foreign));
    end
    if (rsp.ind_hit != item.ind_hit || (item.ind_hit && rsp.ind_target != item.ind_target)) begin
      fail($sformatf("pc %h path %h: indirect hit %0d target %h, expected %0d %h", item.req.pc,
                     item.path, rsp.ind_hit, rsp.ind_target, item.ind_hit, item.ind_target));
    end
    if (rsp.ind_hit) ind_hits_seen++;
    if (rsp.meta !== BtbMetaW'({item.port_lost, u_dut.way_hit})) begin
      fail($sformatf("pc %h: meta %h, expected lost ways %b", item.req.pc, rsp.meta,
                     item.port_lost));
    end
    if (rsp.ind_meta !== IndMetaW'({item.ind_indexed, item.ind_valid, item.ind_hit,
                                    item.ind_occupied, item.ind_conf, item.ind_index})) begin
      fail($sformatf("pc %h path %h: indirect meta %h, expected %h", item.req.pc, item.path,
                     rsp.ind_meta, IndMetaW'({item.ind_indexed, item.ind_valid, item.ind_hit,
                                              item.ind_occupied, item.ind_conf, item.ind_index})));
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  gz_btb_train_t pending_train;
  gz_vaddr_t     ind_pcs       [16];

  function automatic gz_btb_train_t make_train();
    gz_btb_train_t item;
    gz_vaddr_t     region;
    item        = '0;
    item.valid  = 1'b1;
    region      = pick_line() + gz_vaddr_t'($urandom_range(1) * 32);
    item.pc     = region + gz_vaddr_t'(region_offset(region, 1'($urandom_range(1))) * 2);
    item.kind   = pick_kind();
    item.len    = gz_cfi_len_e'($urandom_range(3));
    item.target = {$urandom(), $urandom()} & ~64'h1;
    item.priv   = pick_priv();
    item.domain = pick_domain();
    item.remove = ($urandom_range(99) < 15);
    item.meta   = 16'($urandom());
    return item;
  endfunction

  function automatic longint ind_key(input gz_vaddr_t pc, input logic [PathHistW-1:0] path);
    return longint'(pc[31:0]) ^ (longint'(path) << 40);
  endfunction

  // indirect training without a lookup record, sent in the first cycle after reset
  function automatic ind_job_t first_ind_job();
    ind_job_t job;
    longint   key;
    job.train              = '0;
    job.lookup.ind_indexed = 1'b0;
    job.lookup.ind_valid   = 1'b0;
    job.due              = cycle;
    job.train.valid      = 1'b1;
    job.train.block_pc   = ind_pcs[$urandom_range(15)];
    job.train.path_hist  = PathHistW'($urandom_range(3) * 16'h1357);
    job.train.target     = {$urandom(), $urandom()} & ~64'h1;
    job.train.priv       = pick_priv();
    job.train.domain     = pick_domain();
    job.train.mispredict = 1'b1;
    key                  = ind_key(job.train.block_pc, job.train.path_hist);
    ind_truth[key]       = job.train.target;
    return job;
  endfunction

  task automatic drive_idle();
    flush     = 1'b0;
    req       = '0;
    path_hist = '0;
    train     = '0;
    ind_train = '0;
  endtask

  task automatic clear_model();
    branches.delete();
    overflowed.delete();
    events.delete();
    clear_ways();
    victim = 0;
    for (int index = 0; index < IndEntries; index++) ind_model[index].valid = 1'b0;
  endtask

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    drive_idle();
    clear_model();
    inflight.delete();
    ind_jobs.delete();
    train_pending = 1'b0;
    accepts.delete();
    model_t0      = 1'b0;
    model_t1      = 1'b0;
    first_cycle   = 1'b1;
    repeat (length) begin
      @(negedge clk);
      cycle++;
      if (rsp.valid) fail("answer during reset");
    end
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================

  // Every input is driven at the falling edge and sampled at the next rising
  // edge, so the handshakes are decided here in the cycle they happen.
  task automatic run_cycle(input bit btb_traffic, input bit ind_traffic);
    lookup_t item;
    bit      accepted;
    bit      do_flush;

    // answer of the lookup issued two cycles ago
    if (inflight.size() > 0 && inflight[0].issued == cycle - 2) begin
      check_answer(inflight.pop_front());
    end else if (rsp.valid) begin
      fail("answer without a lookup");
    end

    // inputs of this cycle
    drive_idle();
    do_flush = use_flushes && ($urandom_range(999) < 4);
    flush    = do_flush;

    if (btb_traffic) begin
      if (!train_pending && (first_cycle || $urandom_range(99) < 45)) begin
        pending_train = make_train();
        train_pending = 1'b1;
      end
      if (train_pending) train = pending_train;
    end
    if (train_ready !== !(model_t0 || model_t1)) begin
      fail($sformatf("train_ready %b, expected %b", train_ready, !(model_t0 || model_t1)));
    end
    if (!train_ready) ready_low_seen++;
    accepted = train.valid && train_ready;

    if (first_cycle || $urandom_range(99) < 85) begin
      req.valid  = 1'b1;
      req.pc     = ind_traffic ? ind_pcs[$urandom_range(15)] :
                                     pick_line() + gz_vaddr_t'($urandom_range(31) * 2);
      req.priv   = pick_priv();
      req.domain = pick_domain();
      path_hist  = PathHistW'($urandom_range(3) * 16'h1357);
    end

    if (ind_traffic && first_cycle) ind_jobs.push_front(first_ind_job());
    if (ind_traffic && ind_jobs.size() > 0 && ind_jobs[0].due <= cycle) begin
      ind_train = ind_jobs[0].train;
    end

    // BTB reference: accept, flush, visible training, then the lookup
    // T1 compare of the transfer accepted two cycles ago
    foreach (accepts[index]) begin
      if (accepts[index].compare && accepts[index].cycle == cycle - 2) begin
        accepts[index].way = choose_way(accepts[index].train);
      end
    end
    if (accepted) begin
      // a write is seen from its own cycle by a lookup of its set
      events.push_back('{visible: cycle + (train.remove ? 2 : 3), train: train});
      accepts.push_back('{cycle: cycle, read: 1'b1, write: !train.remove, compare: 1'b1,
                          bank: train.pc[5], way: -1, train: train});
      if (accepts.size() > 4) void'(accepts.pop_front());
      train_pending     = 1'b0;
      trains_done++;
    end
    if (do_flush) begin
      branches.delete();
      overflowed.delete();
      events.delete();
      clear_ways();
      foreach (accepts[index]) begin
        if (accepts[index].cycle == cycle) accepts[index].read = 1'b0;
        if (accepts[index].cycle >= cycle - 1) accepts[index].compare = 1'b0;
        if (accepts[index].cycle >= cycle - 2) accepts[index].write = 1'b0;
      end
      foreach (inflight[index]) begin
        if (inflight[index].issued == cycle - 1) begin
          inflight[index].lost         = 2'b11;
          inflight[index].foreign      = 0;
          inflight[index].ind_hit      = 1'b0;
          inflight[index].ind_target   = '0;
          inflight[index].ind_valid    = 1'b0;
          inflight[index].ind_occupied = 1'b0;
          inflight[index].ind_conf     = '0;
          inflight[index].expected[0].delete();
          inflight[index].expected[1].delete();
        end
      end
      flushes_done++;
    end
    while (events.size() > 0 && events[0].visible <= cycle) apply_train(events.pop_front().train);

    if (req.valid) begin
      item.issued  = cycle;
      item.req     = req;
      item.path    = path_hist;
      item.lost         = '0;
      item.port_lost    = '0;
      item.forwarded    = 1'b0;
      item.exact        = '0;
      item.foreign      = 0;
      item.ind_hit      = 1'b0;
      item.ind_target   = '0;
      item.ind_indexed  = 1'b1;
      item.ind_valid    = 1'b0;
      item.ind_occupied = 1'b0;
      item.ind_conf     = '0;
      item.ind_index    = ind_index(req.pc, path_hist);
      foreach (accepts[index]) begin
        // a training read of the lookup's own set serves both
        if (accepts[index].read && accepts[index].cycle == cycle - 1 &&
            accepts[index].train.pc[14:6] != req.pc[14:6]) begin
          item.port_lost[accepts[index].bank*Ways+:Ways] = '1;
        end
        // a write costs a lookup of another set the written way alone
        if (accepts[index].write && accepts[index].cycle == cycle - 3) begin
          if (accepts[index].way < 0) fail("write without a way");
          else if (accepts[index].train.pc[14:6] != req.pc[14:6]) begin
            item.port_lost[accepts[index].bank*Ways+accepts[index].way] = 1'b1;
          end else begin
            item.forwarded  = 1'b1;
            item.written_pc = accepts[index].train.pc;
          end
        end
      end
      for (int bank = 0; bank < 2; bank++) item.lost[bank] = &item.port_lost[bank*Ways+:Ways];
      if (do_flush) begin
        item.exact = 2'b11;
        item.ind_valid = 1'b1;
      end else begin
        expect_lookup(item);
        expect_ind(item);
      end
      inflight.push_back(item);
    end

    // indirect reference: this cycle's training, then the flush
    if (ind_train.valid) begin
      if (!ind_train_ready) fail("indirect training refused");
      apply_ind_train(ind_jobs.pop_front());
      ind_trains_done++;
    end
    if (do_flush) begin
      for (int index = 0; index < IndEntries; index++) ind_model[index].valid = 1'b0;
    end

    model_t1    = model_t0 && !do_flush;
    model_t0    = accepted && !do_flush;
    first_cycle = 1'b0;
    #1;
    if (ind_write_check && (u_dut.u_ind.entry_we !== ind_write_alloc ||
                            (ind_write_alloc && u_dut.u_ind.write_index !== ind_write_index)))
    begin
      fail($sformatf("indirect training of %h: allocate %0b at %h, expected %0b at %h",
                     ind_write_pc, u_dut.u_ind.entry_we, u_dut.u_ind.write_index,
                     ind_write_alloc, ind_write_index));
    end
    ind_write_check = 1'b0;
    @(negedge clk);
    cycle++;
  endtask

  // Indirect training follows each answered lookup after a short delay, with
  // the outcome from a per-key true target that sometimes moves.
  task automatic queue_ind_training(input lookup_t item);
    ind_job_t job;
    longint   key;
    key = ind_key(item.req.pc, item.path);
    if (!ind_truth.exists(key) || $urandom_range(99) < 5) begin
      ind_truth[key] = {$urandom(), $urandom()} & ~64'h1;
    end
    job.due                  = cycle + $urandom_range(6);
    job.lookup               = item;
    job.train                = '0;
    job.train.valid          = 1'b1;
    job.train.block_pc       = item.req.pc;
    job.train.target         = ind_truth[key];
    job.train.priv           = item.req.priv;
    job.train.domain         = item.req.domain;
    // the history after the older blocks, which differs from the lookup path
    job.train.path_hist      = item.path ^ 16'h2c6b;
    job.train.mispredict     = !(item.ind_hit && item.ind_target == ind_truth[key]);
    job.train.meta           = rsp.ind_meta;
    if (ind_jobs.size() > 0 && ind_jobs[$].due > job.due) job.due = ind_jobs[$].due;
    ind_jobs.push_back(job);
  endtask

  initial begin
    rst_n = 1'b0;
    drive_idle();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    overflow_sets = $test$plusargs("overflow");
    use_flushes   = $test$plusargs("flushes");
    use_resets    = $test$plusargs("resets");
    void'($urandom(seed));

    errors = 0;
    cycle  = 0;
    foreach (ind_pcs[index]) ind_pcs[index] = pick_line() + gz_vaddr_t'($urandom_range(31) * 2);
    for (int index = 0; index < IndEntries; index++) begin
      ind_model[index] = '{default: '0};
      ind_conf[index]  = 2'd0;
    end

    @(negedge clk);
    do_reset(3);

    // A lookup and a training transfer in the first cycle after reset.
    for (int unsigned step = 0; step < cycles; step++) begin
      bit ind_mode;
      ind_mode = (test_name == "ind");
      if (ind_mode && inflight.size() > 0 && inflight[0].issued == cycle - 2 && rsp.valid &&
          $urandom_range(99) < 60) begin
        queue_ind_training(inflight[0]);
      end
      run_cycle(!ind_mode, ind_mode);
      if (use_resets && $urandom_range(2999) == 0) begin
        do_reset($urandom_range(1, 4));
        resets_done++;
      end
    end

    $display("lookups %0d, hits %0d, foreign %0d, lost ports %0d, overflowed banks %0d",
             lookups_checked, hits_seen, foreign_seen, lost_seen, overflow_seen);
    $display("one way lost to a write %0d (%0d with hits), written set forwarded %0d (%0d with hits)",
             write_lost_seen, write_lost_hits, forward_seen, forward_hits);
    $display("trains %0d, flushes %0d, resets %0d, indirect hits %0d, indirect trains %0d",
             trains_done, flushes_done, resets_done, ind_hits_seen, ind_trains_done);
    $display("indirect allocations after a lookup cut by a flush %0d", ind_cut_allocs);

    // the run must have reached the cases it is meant for
    if (lookups_checked < cycles / 2) fail("too few lookups checked");
    if (test_name == "ind") begin
      if (ind_hits_seen < 100) fail("too few indirect hits");
      if (use_flushes && ind_cut_allocs == 0) fail("no allocation after a lookup cut by a flush");
    end else begin
      if (hits_seen < 1000) fail("too few BTB hits");
      if (foreign_seen == 0) fail("no foreign match seen");
      if (lost_seen == 0) fail("no lookup met a training write");
      if (write_lost_hits == 0) fail("no lookup hit beside the way a write took");
      if (forward_hits == 0) fail("no lookup hit in the set being written");
      if (ready_low_seen == 0) fail("training never waited");
      if (overflow_sets && overflow_seen == 0) fail("no set overflowed");
    end
    if (use_flushes && flushes_done == 0) fail("no flush");
    if (use_resets && resets_done == 0) fail("no reset in traffic");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
