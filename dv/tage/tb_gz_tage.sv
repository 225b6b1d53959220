// =============================================================================
// tb_gz_tage.sv: TAGE testbench with a history model and learning checks
// =============================================================================

module tb_gz_tage;

  import gz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // rows of the longest sweep, that of a tagged table
  localparam int unsigned SweepRows = 1024;
  // paused cycles after which a sweep takes a cycle of the training port,
  // and the most paused cycles in a row that a sweep may then need
  localparam int unsigned SweepPatience = 32;
  localparam int unsigned SweepPauseMax = SweepPatience + 2;
  // cycles in a row that a transfer at the head may wait for train_ready
  localparam int unsigned TrainWaitMax = 1;
  // position of the valid flag in the meta blob, the top of its packed record
  localparam int unsigned MetaValidBit = 126;
  localparam int unsigned TrainDelay = 8;
  localparam real MinAccuracy = 0.90;
  // the loop branch is scored from this cycle of the first sweep on
  localparam int unsigned SweepWarmCycles = 256;
  // the steady loop must train in every cycle of the sweep from this cycle on
  localparam int unsigned SteadyWarmCycles = 256;
  localparam real SteadyShare = 0.95;

  string       test_name;
  int unsigned cycles;
  int unsigned seed;
  bit          use_resets;
  bit          busy;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                 clk;
  logic                 rst_n;
  gz_pred_req_t         req;
  gz_tage_rsp_t         rsp;
  gz_hist_update_t      hist_update;
  logic [PathHistW-1:0] path_hist;
  gz_tage_train_t       train;
  logic                 train_ready;
  logic                 ready;
  gz_btb_rsp_t          btb_rsp;

  gz_tage u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .btb_rsp_i    (btb_rsp),
      .rsp_o        (rsp),
      .hist_update_i(hist_update),
      .path_hist_o  (path_hist),
      .train_i      (train),
      .train_ready_o(train_ready),
      .ready_o      (ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // History model
  // ===========================================================================

  // The global history is kept as a list of outcomes, newest first, and the
  // path history as a number.
  bit          model_bits[$];
  int unsigned model_path;

  function automatic void model_clear();
    model_bits.delete();
    model_path = 0;
  endfunction

  function automatic void model_push(input bit outcome);
    model_bits.push_front(outcome);
    while (model_bits.size() > GlobalHistW) void'(model_bits.pop_back());
  endfunction

  function automatic void model_step(input gz_hist_step_t step);
    if (step.cond_count == 2) model_push(1'b0);
    if (step.cond_count >= 1) model_push(step.last_taken);
    if (step.taken) begin
      model_path = ((model_path << 2) ^ int'(step.target[16:1])) & 32'hFFFF;
    end
  endfunction

  function automatic void model_load(input gz_hist_t hist);
    model_bits.delete();
    for (int index = 0; index < GlobalHistW; index++) model_bits.push_back(hist.global_hist[index]);
    model_path = int'(hist.path_hist);
  endfunction

  function automatic gz_hist_t model_value();
    gz_hist_t value;
    value = '0;
    foreach (model_bits[index]) value.global_hist[index] = model_bits[index];
    value.path_hist = PathHistW'(model_path);
    return value;
  endfunction


  // ===========================================================================
  // Table model
  // ===========================================================================

  // Built from the hashes and training rules of the unit's description. A
  // training transfer taken in cycle a is seen by lookups from a + 3 on.
  localparam int unsigned Tables = 4;
  localparam int unsigned TableEntries = 1024;
  localparam int unsigned BaseLines = 256;
  localparam int unsigned HistLen[Tables] = '{8, 20, 51, 128};

  // A lookup's BTB answer, as hits placed in the ways of the bank that holds
  // each offset.
  localparam int unsigned Hits = BtbHits;
  localparam int unsigned BankWays = GzCfg.BtbWays;

  typedef struct {
    bit          valid;
    bit          cond;
    int unsigned offset;
  } hit_t;

  typedef hit_t hits_t[Hits];

  typedef struct {
    bit          valid;
    int unsigned provider;
    int unsigned alt;
    bit [1:0]    taken;
    bit          hit[Tables];
    bit [2:0]    ctr[Tables][2];
    bit [1:0]    useful[Tables];
    bit [8:0]    tag[Tables];
    int unsigned index[Tables];
    hits_t       hits;
    bit          seen[2];
    int unsigned base_offset[2];
    bit [1:0]    base[2];
    int unsigned base_line;
  } record_t;

  bit          m_valid [Tables][TableEntries];
  bit [8:0]    m_tag   [Tables][TableEntries];
  bit [2:0]    m_ctr   [Tables][TableEntries][2];
  bit [1:0]    m_useful[Tables][TableEntries];
  bit [1:0]    m_base  [BaseLines][LineHalfs];
  int unsigned m_tick;
  bit          m_clear_high;
  int unsigned m_useful_resets;
  // one sweep for each tagged table, then the base sweep
  int unsigned m_sweep_row [Tables+1];
  bit          m_sweeping  [Tables+1];
  int unsigned m_sweep_wait[Tables+1];
  int unsigned m_sweep_stalls;
  int unsigned m_sweep_holds;
  bit          m_train_ready;
  bit          m_train_ready_last;
  longint      m_sweep_start;
  longint      m_sweep_longest;
  int unsigned m_sweeps_done;
  int unsigned m_allocs;
  int unsigned m_alloc_fails;
  // slot 1 without an outcome: new entries set from the base counter of its
  // branch against the provider, those with the branch moved up from slot 0,
  // and weak counters turned by a write
  int unsigned m_idle_fresh;
  int unsigned m_idle_moved;
  int unsigned m_idle_refresh;
  int unsigned compared;
  longint      cycle;

  // table writes of one training
  typedef struct {
    bit          valid;
    bit          tab_we[Tables];
    int unsigned tab_index[Tables];
    bit [8:0]    tab_tag[Tables];
    bit [2:0]    tab_ctr[Tables][2];
    bit          use_we[Tables];
    bit [1:0]    use_val[Tables];
    bit          base_we[2];
    int unsigned base_line;
    int unsigned base_offset[2];
    bit [1:0]    base_ctr[2];
    bit          alloc;
    bit          fail;
  } plan_t;

  // trainings taken by the unit and not yet seen by lookups
  typedef struct {
    longint visible;
    plan_t  plan;
    bit     keep[Tables+1];
  } pending_t;

  pending_t    pending[$];

  function automatic void tables_clear();
    foreach (m_valid[t, e]) begin
      m_valid[t][e]  = 1'b0;
      m_useful[t][e] = 2'd0;
    end
    foreach (m_base[line, half]) m_base[line][half] = 2'd1;
    m_tick       = 0;
    m_clear_high = 1'b1;
    foreach (m_sweep_row[sweep]) begin
      m_sweep_row[sweep]  = 0;
      m_sweeping[sweep]   = 1'b1;
      m_sweep_wait[sweep] = 0;
    end
    m_train_ready      = 1'b1;
    m_train_ready_last = 1'b1;
  endfunction

  function automatic int unsigned sweep_rows(input int sweep);
    return (sweep == Tables) ? BaseLines : TableEntries;
  endfunction

  function automatic bit any_sweeping();
    foreach (m_sweeping[sweep]) if (m_sweeping[sweep]) return 1'b1;
    return 1'b0;
  endfunction

  // One clock edge of the sweeps, in which the unit writes the training
  // taken two cycles before. Each table has its own sweep, which pauses for a
  // training that writes that table at an index below its row, and steps
  // otherwise. The training's writes to a table whose sweep steps land on a
  // row the sweep has not reached, and are left out. A sweep that pauses for
  // the SweepPatience-th time in a row takes train_ready low for the next
  // cycle, unless it is low now or was low in the cycle before.
  function automatic void model_sweep_edge();
    int slot;
    bit impatient;
    bit ready_next;
    impatient = 1'b0;
    if (!any_sweeping()) begin
      m_train_ready_last = m_train_ready;
      m_train_ready      = 1'b1;
      return;
    end
    slot = -1;
    foreach (pending[index]) if (pending[index].visible == cycle + 1) slot = index;
    for (int sweep = 0; sweep <= Tables; sweep++) begin
      bit          conflict;
      int unsigned row;
      if (!m_sweeping[sweep]) continue;
      conflict = 1'b0;
      if (slot >= 0 && pending[slot].plan.valid) begin
        if (sweep == Tables) begin
          row      = pending[slot].plan.base_line;
          conflict = pending[slot].plan.base_we[0] || pending[slot].plan.base_we[1];
        end else begin
          row      = pending[slot].plan.tab_index[sweep];
          conflict = pending[slot].plan.tab_we[sweep];
        end
        conflict &= row < m_sweep_row[sweep];
      end
      if (conflict) begin
        if (m_sweep_wait[sweep] >= SweepPauseMax) begin
          fail($sformatf("sweep %0d paused past its bound", sweep));
        end
        if (m_sweep_wait[sweep] == SweepPatience - 1) impatient = 1'b1;
        m_sweep_stalls++;
        m_sweep_wait[sweep]++;
        continue;
      end
      if (slot >= 0) pending[slot].keep[sweep] = 1'b0;
      if (sweep == Tables) begin
        for (int half = 0; half < LineHalfs; half++) m_base[m_sweep_row[sweep]][half] = 2'd1;
      end
      else m_valid[sweep][m_sweep_row[sweep]] = 1'b0;
      m_sweep_row[sweep]++;
      m_sweep_wait[sweep] = 0;
      if (m_sweep_row[sweep] == sweep_rows(sweep)) m_sweeping[sweep] = 1'b0;
    end
    ready_next         = !(impatient && m_train_ready && m_train_ready_last);
    m_train_ready_last = m_train_ready;
    m_train_ready      = ready_next;
    if (!m_train_ready) m_sweep_holds++;
    if (!any_sweeping()) begin
      m_sweeps_done++;
      if (cycle + 1 - m_sweep_start > m_sweep_longest) m_sweep_longest = cycle + 1 - m_sweep_start;
    end
  endfunction

  function automatic bit model_swept(input int unsigned row, input int sweep);
    return !m_sweeping[sweep] || row < m_sweep_row[sweep];
  endfunction

  function automatic int unsigned fold_hist(input gz_hist_t hist, input bit path,
                                            input int unsigned len, input int unsigned width);
    int unsigned value;
    value = 0;
    for (int unsigned bit_idx = 0; bit_idx < len; bit_idx++) begin
      bit outcome;
      outcome = path ? hist.path_hist[bit_idx] : hist.global_hist[bit_idx];
      if (outcome) value ^= (1 << (bit_idx % width));
    end
    return value;
  endfunction

  function automatic bit [2:0] ctr_move(input bit [2:0] ctr, input bit taken);
    if (taken) return (ctr == 3'd7) ? ctr : ctr + 3'd1;
    return (ctr == 3'd0) ? ctr : ctr - 3'd1;
  endfunction

  function automatic bit [1:0] bim_move(input bit [1:0] ctr, input bit taken);
    if (taken) return (ctr == 2'd3) ? ctr : ctr + 2'd1;
    return (ctr == 2'd0) ? ctr : ctr - 2'd1;
  endfunction

  function automatic bit ctr_pair_moved(input bit [2:0] moved[2], input bit [2:0] kept[2]);
    return moved[0] != kept[0] || moved[1] != kept[1];
  endfunction

  // The base row is that of the line, and the slots take the counters of the
  // first two conditionals of the BTB answer at or after the start.
  function automatic record_t model_lookup(input gz_vaddr_t pc, input gz_hist_t hist,
                                           input bit ready_now, input hits_t hits);
    record_t     item;
    int unsigned start;
    int unsigned rank;
    item.valid     = ready_now;
    item.hits      = hits;
    item.base_line = int'(pc[13:6] ^ pc[21:14]);
    start          = int'(pc[5:1]);
    rank           = 0;
    item.seen      = '{1'b0, 1'b0};
    item.base_offset = '{0, 0};
    item.base      = '{2'd1, 2'd1};
    for (int unsigned half = start; half < LineHalfs && rank < 2; half++) begin
      for (int unsigned way = 0; way < Hits && rank < 2; way++) begin
        if (hits[way].valid && hits[way].cond && hits[way].offset == half) begin
          item.seen[rank]        = 1'b1;
          item.base_offset[rank] = half;
          if (model_swept(item.base_line, Tables)) item.base[rank] = m_base[item.base_line][half];
          rank++;
        end
      end
    end
    item.provider  = 0;
    item.alt       = 0;
    for (int t = 0; t < Tables; t++) begin
      int unsigned path_len;
      path_len      = (HistLen[t] < PathHistW) ? HistLen[t] : PathHistW;
      item.index[t] = int'(pc[10:1] ^ pc[20:11]) ^ fold_hist(hist, 1'b0, HistLen[t], 10) ^
          fold_hist(hist, 1'b1, path_len, 10);
      item.tag[t] = 9'(int'(pc[9:1] ^ pc[29:21]) ^ fold_hist(hist, 1'b0, HistLen[t], 9) ^
                       (fold_hist(hist, 1'b0, HistLen[t], 8) << 1));
      item.hit[t] = model_swept(item.index[t], t) && m_valid[t][item.index[t]] &&
          m_tag[t][item.index[t]] == item.tag[t];
      item.ctr[t] = m_ctr[t][item.index[t]];
      item.useful[t] = m_useful[t][item.index[t]];
      if (item.hit[t]) begin
        item.alt      = item.provider;
        item.provider = t + 1;
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      item.taken[slot] = (item.provider != 0) ? item.ctr[item.provider-1][slot][2] :
          item.base[slot][1];
    end
    if (!ready_now) item.taken = 2'b00;
    return item;
  endfunction

  // A weak counter of a written entry whose slot has no outcome turns to the
  // direction of that slot's branch when its base counter is saturated.
  function automatic void refresh_idle(inout bit [2:0] ctr[2], input gz_tage_train_t item,
                                       input bit known[2], input bit sure[2], input bit taken[2]);
    for (int slot = 0; slot < 2; slot++) begin
      if (!item.slot_valid[slot] && known[slot] && sure[slot] &&
          (ctr[slot] == 3'd3 || ctr[slot] == 3'd4)) begin
        if (ctr[slot][2] != taken[slot]) m_idle_refresh++;
        ctr[slot] = taken[slot] ? 3'd4 : 3'd3;
      end
    end
  endfunction

  // The writes of one training, planned from its record when it is taken and
  // applied when lookups may see it. A table or base counter is written only
  // when a counter moves or an entry is allocated. The sweep model leaves out
  // the table writes that land on rows it has not reached.
  function automatic plan_t model_plan(input gz_tage_train_t item, input record_t rec);
    plan_t       plan;
    int unsigned p;
    int unsigned a;
    bit          alt_moves[2];
    bit          up;
    bit          down;
    bit          wrong;
    int          chosen;
    bit          same_first;
    bit          first_moved;
    bit          idle_known[2];
    bit          idle_taken[2];
    bit          idle_sure[2];
    bit [1:0]    idle_ctr;

    plan = '{default: '0};
    if (!rec.valid) return plan;
    plan.valid = 1'b1;
    p     = rec.provider;
    a     = rec.alt;
    up    = 1'b0;
    down  = 1'b0;
    wrong = 1'b0;
    for (int t = 0; t < Tables; t++) begin
      plan.tab_index[t] = rec.index[t];
      plan.tab_tag[t]   = rec.tag[t];
    end
    plan.base_line = rec.base_line;
    for (int slot = 0; slot < 2; slot++) begin
      bit [1:0] start;
      start = (rec.seen[slot] && rec.base_offset[slot] == item.slot_offset[slot]) ?
          rec.base[slot] : 2'd1;
      plan.base_offset[slot] = item.slot_offset[slot];
      plan.base_ctr[slot]    = bim_move(start, item.slot_taken[slot]);
      alt_moves[slot]        = 1'b0;
    end

    for (int slot = 0; slot < 2; slot++) begin
      wrong |= item.slot_valid[slot] && item.slot_mispredict[slot];
    end

    // the base counter of the branch in slot 1 when the block ends at slot 0
    same_first    = rec.seen[0] && rec.base_offset[0] == item.slot_offset[0];
    first_moved   = rec.seen[0] && rec.base_offset[0] > item.slot_offset[0];
    idle_ctr      = same_first ? rec.base[1] : rec.base[0];
    idle_known[0] = 1'b0;
    idle_taken[0] = 1'b0;
    idle_sure[0]  = 1'b0;
    idle_known[1] = same_first ? rec.seen[1] : first_moved;
    idle_taken[1] = idle_ctr[1];
    idle_sure[1]  = idle_ctr == 2'd0 || idle_ctr == 2'd3;

    // counters
    if (p != 0) begin
      plan.tab_ctr[p-1] = rec.ctr[p-1];
      for (int slot = 0; slot < 2; slot++) begin
        alt_moves[slot] = item.slot_valid[slot] && rec.useful[p-1] == 0 &&
            (rec.ctr[p-1][slot] == 3'd3 || rec.ctr[p-1][slot] == 3'd4);
        if (item.slot_valid[slot]) begin
          plan.tab_ctr[p-1][slot] = ctr_move(rec.ctr[p-1][slot], item.slot_taken[slot]);
        end
      end
      plan.tab_we[p-1] = ctr_pair_moved(plan.tab_ctr[p-1], rec.ctr[p-1]);
      if (plan.tab_we[p-1]) begin
        refresh_idle(plan.tab_ctr[p-1], item, idle_known, idle_sure, idle_taken);
      end
      if (alt_moves[0] || alt_moves[1]) begin
        if (a != 0) begin
          plan.tab_ctr[a-1] = rec.ctr[a-1];
          for (int slot = 0; slot < 2; slot++) begin
            if (alt_moves[slot]) begin
              plan.tab_ctr[a-1][slot] = ctr_move(rec.ctr[a-1][slot], item.slot_taken[slot]);
            end
          end
          plan.tab_we[a-1] = ctr_pair_moved(plan.tab_ctr[a-1], rec.ctr[a-1]);
          if (plan.tab_we[a-1]) begin
            refresh_idle(plan.tab_ctr[a-1], item, idle_known, idle_sure, idle_taken);
          end
        end else begin
          plan.base_we = alt_moves;
        end
      end
    end else begin
      plan.base_we = '{item.slot_valid[0], item.slot_valid[1]};
    end
    for (int slot = 0; slot < 2; slot++) begin
      bit [1:0] start;
      start = (rec.seen[slot] && rec.base_offset[slot] == item.slot_offset[slot]) ?
          rec.base[slot] : 2'd1;
      if (plan.base_ctr[slot] == start) plan.base_we[slot] = 1'b0;
    end

    // usefulness of the provider
    for (int slot = 0; slot < 2; slot++) begin
      bit provider_pred;
      bit alt_pred;
      if (p == 0 || !item.slot_valid[slot]) continue;
      provider_pred = rec.ctr[p-1][slot][2];
      alt_pred      = (a != 0) ? rec.ctr[a-1][slot][2] : rec.base[slot][1];
      if (provider_pred != alt_pred) begin
        if (provider_pred == item.slot_taken[slot]) up = 1'b1;
        else down = 1'b1;
      end
    end
    if (p != 0) begin
      if (down && rec.useful[p-1] != 0) begin
        plan.use_we[p-1]  = 1'b1;
        plan.use_val[p-1] = rec.useful[p-1] - 2'd1;
      end else if (!down && up && rec.useful[p-1] != 3) begin
        plan.use_we[p-1]  = 1'b1;
        plan.use_val[p-1] = rec.useful[p-1] + 2'd1;
      end
    end

    // allocation
    if (wrong && p < Tables) begin
      chosen = -1;
      for (int t = Tables - 1; t >= int'(p); t--) if (rec.useful[t] == 0) chosen = t;
      if (chosen >= 0) begin
        plan.tab_we[chosen] = 1'b1;
        // a slot without an outcome starts in the direction of a strong
        // provider counter, else of its branch's base counter when known,
        // else of the provider
        for (int slot = 0; slot < 2; slot++) begin
          bit fresh_taken;
          if (item.slot_valid[slot]) fresh_taken = item.slot_taken[slot];
          else if (p != 0 && rec.ctr[p-1][slot] != 3'd3 && rec.ctr[p-1][slot] != 3'd4)
            fresh_taken = rec.ctr[p-1][slot][2];
          else if (idle_known[slot]) begin
            fresh_taken = idle_taken[slot];
            if (fresh_taken != ((p != 0) ? rec.ctr[p-1][slot][2] : rec.base[slot][1])) begin
              m_idle_fresh++;
              if (!same_first) m_idle_moved++;
            end
          end else fresh_taken = (p != 0) ? rec.ctr[p-1][slot][2] : rec.base[slot][1];
          plan.tab_ctr[chosen][slot] = fresh_taken ? 3'd4 : 3'd3;
        end
        plan.use_we[chosen]  = 1'b1;
        plan.use_val[chosen] = 2'd0;
        plan.alloc           = 1'b1;
      end else begin
        for (int t = p; t < Tables; t++) begin
          if (rec.useful[t] != 0) begin
            plan.use_we[t]  = 1'b1;
            plan.use_val[t] = rec.useful[t] - 2'd1;
          end
        end
        plan.fail = 1'b1;
      end
    end
    return plan;
  endfunction

  function automatic void model_apply(input pending_t item);
    for (int t = 0; t < Tables; t++) begin
      if (item.plan.tab_we[t] && item.keep[t]) begin
        m_valid[t][item.plan.tab_index[t]] = 1'b1;
        m_tag[t][item.plan.tab_index[t]]   = item.plan.tab_tag[t];
        m_ctr[t][item.plan.tab_index[t]]   = item.plan.tab_ctr[t];
      end
      if (item.plan.use_we[t]) m_useful[t][item.plan.tab_index[t]] = item.plan.use_val[t];
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (item.plan.base_we[slot] && item.keep[Tables]) begin
        m_base[item.plan.base_line][item.plan.base_offset[slot]] = item.plan.base_ctr[slot];
      end
    end
    if (item.plan.alloc) m_allocs++;
    if (item.plan.fail) begin
      m_alloc_fails++;
      m_tick = (m_tick + 1) % 256;
      if (m_tick == 0) begin
        foreach (m_useful[t, e]) m_useful[t][e] &= m_clear_high ? 2'b01 : 2'b10;
        m_clear_high = !m_clear_high;
        m_useful_resets++;
      end
    end
  endfunction

  // Meta of a lookup from the model's record, in the layout of the unit's
  // description. The counters of a table that did not hit are not recorded.
  function automatic logic [TageMetaW-1:0] model_meta(input record_t rec);
    logic [TageMetaW-1:0] meta;
    meta             = '0;
    meta[126]        = 1'b1;
    meta[125:123]    = 3'(rec.provider);
    meta[122:120]    = 3'(rec.alt);
    if (rec.provider != 0) meta[119:114] = {rec.ctr[rec.provider-1][1], rec.ctr[rec.provider-1][0]};
    if (rec.alt != 0) meta[113:108] = {rec.ctr[rec.alt-1][1], rec.ctr[rec.alt-1][0]};
    meta[107:104]    = {rec.base[1], rec.base[0]};
    for (int t = 0; t < Tables; t++) begin
      meta[96+2*t+:2]   = rec.useful[t];
      meta[60+9*t+:9]   = rec.tag[t];
      meta[20+10*t+:10] = 10'(rec.index[t]);
    end
    meta[19:18]      = {rec.seen[1], rec.seen[0]};
    meta[17:8]       = {5'(rec.base_offset[1]), 5'(rec.base_offset[0])};
    meta[7:0]        = 8'(rec.base_line);
    return meta;
  endfunction

  // ===========================================================================
  // Counters
  // ===========================================================================

  int unsigned errors;
  int unsigned hist_checks;
  int unsigned restores_done;
  int unsigned restore_kinds[6];
  int unsigned resets_done;
  int unsigned scored;
  int unsigned scored_right;
  int unsigned answers;
  int unsigned sweep_taken_seen;
  int unsigned sweep_taken_right;
  int unsigned trains_held;
  int unsigned held_run;
  int unsigned held_longest;
  int unsigned steady_sweep_cycles;
  int unsigned steady_sent;
  int unsigned steady_held;
  int unsigned region_checked;
  int unsigned region_wrong;
  int unsigned rank_checked;
  int unsigned rank_wrong;
  longint      last_reset;
  // cycles after a reset in which the line's counters may still be learned
  localparam int unsigned RegionRelearn = 500;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Block stream for the learning checks
  // ===========================================================================

  // The line's conditionals are known to the BTB and include the block's own.
  typedef struct {
    gz_vaddr_t   pc;
    logic [1:0]  slot_valid;
    logic [1:0]  slot_taken;
    int unsigned slot_offset[2];
    logic        taken;
    gz_vaddr_t   target;
    bit          scored;
    bit [31:0]   line_conds;
  } block_t;

  block_t      stream[$];
  int unsigned loop_count;
  bit          alternate;
  bit          corr_bit;
  int unsigned corr_phase;
  // share of lookups whose BTB answer lacks a conditional of the block, in
  // per cent
  int unsigned btb_miss_rate;

  // The slots sit 2 and 7 halfwords past the start, and the line holds a
  // conditional before the start and, behind two slots, one after them.
  function automatic block_t make_block(input gz_vaddr_t pc, input logic [1:0] valid,
                                        input logic [1:0] taken, input bit ends_taken,
                                        input gz_vaddr_t target, input bit is_scored);
    block_t      block;
    int unsigned start;
    start             = int'(pc[5:1]);
    block.pc          = pc;
    block.slot_valid  = valid;
    block.slot_taken  = taken & valid;
    block.slot_offset = '{start + 2, start + 7};
    block.taken       = ends_taken;
    block.target      = ends_taken ? target : '0;
    block.scored      = is_scored;
    block.line_conds  = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (valid[slot]) block.line_conds[block.slot_offset[slot]] = 1'b1;
    end
    if (start > 0) block.line_conds[start-1] = 1'b1;
    if (valid == 2'b11 && start + 9 < LineHalfs) block.line_conds[start+9] = 1'b1;
    return block;
  endfunction

  function automatic block_t make_region_block(input gz_vaddr_t pc, input int unsigned offset_0,
                                               input int unsigned offset_1,
                                               input logic [1:0] valid, input logic [1:0] taken,
                                               input gz_vaddr_t target, input bit [31:0] line);
    block_t block;
    block             = make_block(pc, valid, taken, |(taken & valid), target, 1'b1);
    block.slot_offset = '{offset_0, offset_1};
    block.line_conds  = line;
    return block;
  endfunction

  // The BTB answers draw from a random stream of their own, apart from that
  // of the blocks and lookups.
  int hits_seed;

  function automatic int unsigned hits_draw(input int unsigned high, input int unsigned low = 0);
    int unsigned value;
    value = $unsigned($random(hits_seed));
    return low + value % (high - low + 1);
  endfunction

  // Hits of one lookup: the line's conditionals, each in a free way of its
  // bank, and other branches in the ways left. With btb_miss_rate a
  // conditional of the block may be missing, as after a BTB eviction.
  function automatic hits_t block_hits(input block_t block);
    hits_t       hits;
    int unsigned used[2];
    bit          drop;
    used = '{0, 0};
    foreach (hits[way]) hits[way] = '{valid: 1'b0, cond: 1'b0, offset: 0};
    drop = hits_draw(99) < btb_miss_rate;
    for (int unsigned half = 0; half < LineHalfs; half++) begin
      int unsigned bank;
      if (!block.line_conds[half]) continue;
      if (drop && block.slot_valid[0] && half == block.slot_offset[0]) continue;
      bank = half / (LineHalfs / 2);
      if (used[bank] == BankWays) continue;
      hits[bank*BankWays+used[bank]] = '{valid: 1'b1, cond: 1'b1, offset: half};
      used[bank]++;
    end
    for (int unsigned bank = 0; bank < 2; bank++) begin
      while (used[bank] < BankWays) begin
        int unsigned half;
        half = bank * (LineHalfs / 2) + hits_draw(LineHalfs / 2 - 1);
        if (!block.line_conds[half]) begin
          hits[bank*BankWays+used[bank]] = '{valid: 1'(hits_draw(1)), cond: 1'b0,
                                             offset: half};
        end
        used[bank]++;
      end
    end
    return hits;
  endfunction

  function automatic hits_t random_hits();
    hits_t hits;
    foreach (hits[way]) begin
      hits[way] = '{valid: 1'(hits_draw(1)), cond: 1'(hits_draw(1)),
                    offset: (way / BankWays) * (LineHalfs / 2) + hits_draw(LineHalfs / 2 - 1)};
    end
    return hits;
  endfunction

  // One lookup's hits as the BTB answers them, the kinds other than
  // conditional drawn at random.
  function automatic gz_btb_rsp_t btb_answer(input hits_t hits);
    gz_btb_rsp_t answer;
    answer       = '0;
    answer.valid = 1'b1;
    foreach (hits[way]) begin
      answer.slot[way].valid  = hits[way].valid;
      answer.slot[way].offset = gz_half_off_t'(hits[way].offset);
      answer.slot[way].kind   = hits[way].cond ? CfiCond : gz_cfi_e'(hits_draw(6, 2));
    end
    return answer;
  endfunction

  // A loop of eight iterations closed by a block with a never-taken and an
  // alternating branch.
  function automatic void grow_loop();
    if (loop_count < 7) begin
      stream.push_back(make_block(64'h1000, 2'b01, 2'b01, 1'b1, 64'h1000, 1'b1));
      loop_count++;
    end else begin
      stream.push_back(make_block(64'h1000, 2'b01, 2'b00, 1'b0, '0, 1'b1));
      loop_count = 0;
      alternate  = !alternate;
      stream.push_back(make_block(64'h1040, 2'b11, {alternate, 1'b0}, alternate, 64'h1000, 1'b1));
      if (!alternate) stream.push_back(make_block(64'h3000, 2'b00, 2'b00, 1'b1, 64'h1000, 1'b0));
    end
  endfunction

  // A random branch, two jumps, then two branches that repeat its outcome.
  // The lookup history lacks the two youngest blocks, so the repeats stand
  // three and four blocks after the random branch.
  function automatic void grow_corr();
    corr_bit = 1'($urandom_range(1));
    stream.push_back(make_block(64'h5000, 2'b01, {1'b0, corr_bit}, corr_bit, 64'h5100, 1'b0));
    stream.push_back(make_block(64'h5100, 2'b00, 2'b00, 1'b1, 64'h5200, 1'b0));
    stream.push_back(make_block(64'h5200, 2'b00, 2'b00, 1'b1, 64'h5300, 1'b0));
    stream.push_back(make_block(64'h5300, 2'b01, {1'b0, corr_bit}, corr_bit, 64'h5380, 1'b1));
    stream.push_back(make_block(64'h5380, 2'b11, {!corr_bit, 1'b0}, !corr_bit, 64'h5000, 1'b1));
    if (corr_bit) stream.push_back(make_block(64'h5400, 2'b00, 2'b00, 1'b1, 64'h5000, 1'b0));
  endfunction

  // Loops of 2 to 9 iterations at 32 addresses, which make many entries
  // useful, between blocks with random branches, which keep allocating.
  function automatic void grow_noise();
    int unsigned pick;
    gz_vaddr_t   pc;
    pick = $urandom_range(31);
    pc   = 64'h8000 + gz_vaddr_t'(pick * 128 + (pick % 7) * 2);
    if ($urandom_range(1) == 0) begin
      int unsigned trips;
      trips = pick % 8 + 2;
      for (int unsigned trip = 1; trip < trips; trip++) begin
        stream.push_back(make_block(pc, 2'b01, 2'b01, 1'b1, pc, 1'b0));
      end
      stream.push_back(make_block(pc, 2'b01, 2'b00, 1'b0, '0, 1'b0));
    end else begin
      logic [1:0] valid;
      logic [1:0] taken;
      valid = 2'($urandom_range(1, 3));
      if (valid == 2'b10) valid = 2'b11;
      taken = 2'($urandom_range(3));
      if (taken[0]) valid[1] = 1'b0;
      stream.push_back(make_block(pc + 64, valid, taken, |(taken & valid), pc + 64'h1000, 1'b0));
    end
  endfunction

  // Eight blocks that differ only in VA[25:23] under a history that never
  // moves. They share one entry of each tagged table and one bimodal entry,
  // and lean alternately taken and not taken, so the entries become useful
  // and allocation keeps failing.
  function automatic void grow_useful();
    int unsigned pick;
    logic        taken;
    pick  = $urandom_range(7);
    taken = pick[0] ^ ($urandom_range(19) == 0);
    stream.push_back(make_block(64'hA000 + (gz_vaddr_t'(pick) << 23), 2'b01, {1'b0, taken}, 1'b0,
                                '0, 1'b0));
  endfunction

  // Three blocks of one line, two of them entered in its first region, with
  // constant conditionals at halfwords 3, 9, 13 and 20, then a block with a
  // random branch elsewhere.
  localparam gz_vaddr_t RegionLine = 64'h6000;
  localparam bit [31:0] RegionConds = 32'h0010_2208;

  function automatic void grow_region();
    bit random_taken;
    stream.push_back(make_region_block(RegionLine, 3, 9, 2'b01, 2'b01, RegionLine + 12,
                                       RegionConds));
    stream.push_back(make_region_block(RegionLine + 12, 9, 13, 2'b11, 2'b10, RegionLine + 36,
                                       RegionConds));
    stream.push_back(make_region_block(RegionLine + 36, 20, 25, 2'b01, 2'b01, 64'h7000,
                                       RegionConds));
    random_taken = 1'($urandom_range(1));
    stream.push_back(make_block(64'h7000, 2'b01, {1'b0, random_taken}, random_taken, RegionLine,
                                1'b0));
    if (!random_taken) begin
      stream.push_back(make_block(64'h7040, 2'b00, 2'b00, 1'b1, RegionLine, 1'b0));
    end
  endfunction

  // A block with a random conditional at halfword 2 and a constant one at 7,
  // then a block with a random branch. Ending at the first, the block leaves
  // the second without an outcome, and with btb_miss the first is missing
  // from some answers, so the second takes slot 0 there. The pair moves to
  // a new line every RankCycles cycles, so that its entries are learned
  // again, and the second conditional turns on every round of the lines.
  localparam gz_vaddr_t   RankPc     = 64'h10_0000;
  localparam int unsigned RankCycles = 4000;

  function automatic gz_vaddr_t rank_pc();
    return RankPc + gz_vaddr_t'((cycle / RankCycles) % 8) * 64'h1000;
  endfunction

  function automatic void grow_rank();
    bit        first_taken;
    bit        second_taken;
    bit        random_taken;
    gz_vaddr_t pc;
    block_t    block;
    pc           = rank_pc();
    first_taken  = 1'($urandom_range(1));
    second_taken = (cycle / (RankCycles * 8)) % 2 == 0;
    if (first_taken) begin
      block = make_block(pc, 2'b01, 2'b01, 1'b1, pc + 64'h100, 1'b0);
      block.line_conds[7] = 1'b1;
    end else begin
      block = make_block(pc, 2'b11, {second_taken, 1'b0}, second_taken, pc + 64'h100, 1'b0);
    end
    stream.push_back(block);
    random_taken = 1'($urandom_range(1));
    stream.push_back(make_block(pc + 64'h100, 2'b01, {1'b0, random_taken}, random_taken, pc,
                                1'b0));
    if (!random_taken) begin
      stream.push_back(make_block(pc + 64'h140, 2'b00, 2'b00, 1'b1, pc, 1'b0));
    end
  endfunction

  // One block whose conditional goes either way at random, under a history
  // that never moves, so that nearly every training moves a counter of the
  // same entry and holds the sweep of its table for many cycles in a row.
  function automatic void grow_churn();
    stream.push_back(make_block(64'hC000, 2'b01, {1'b0, 1'($urandom_range(1))}, 1'b0, '0,
                                1'b0));
  endfunction

  // A loop of three blocks with constant conditionals, whose counters
  // saturate within a few passes, so that training writes no table.
  function automatic void grow_steady();
    stream.push_back(make_block(64'h9000, 2'b01, 2'b01, 1'b1, 64'h9100, 1'b1));
    stream.push_back(make_block(64'h9100, 2'b11, 2'b10, 1'b1, 64'h9200, 1'b1));
    stream.push_back(make_block(64'h9200, 2'b01, 2'b01, 1'b1, 64'h9000, 1'b1));
  endfunction

  function automatic logic [1:0][HalfOffW-1:0] train_offsets(input block_t block);
    return {HalfOffW'(block.slot_offset[1]), HalfOffW'(block.slot_offset[0])};
  endfunction

  function automatic gz_hist_step_t block_step(input block_t block);
    gz_hist_step_t step;
    step            = '0;
    step.cond_count = block.slot_valid[1] ? 2'd2 : (block.slot_valid[0] ? 2'd1 : 2'd0);
    step.last_taken = block.slot_valid[1] ? block.slot_taken[1] : block.slot_taken[0];
    step.taken      = block.taken;
    step.target     = block.target;
    return step;
  endfunction

  // ===========================================================================
  // Random steps for the history check
  // ===========================================================================

  gz_hist_t checkpoints[$];

  // restart kinds: 0 first branch, 1 second branch, 2 jump target,
  // 3 exception or interrupt, 4 decode correction, 5 return
  function automatic gz_hist_step_t restart_step(input int unsigned kind);
    gz_hist_step_t step;
    step        = '0;
    step.target = {$urandom(), $urandom()} & ~64'h1;
    case (kind)
      0: begin
        step.cond_count = 2'd1;
        step.last_taken = 1'($urandom_range(1));
        step.taken      = step.last_taken;
      end
      1: begin
        step.cond_count = 2'd2;
        step.last_taken = 1'($urandom_range(1));
        step.taken      = step.last_taken;
      end
      2: begin
        step.cond_count = 2'($urandom_range(2));
        step.taken      = 1'b1;
      end
      3: begin
        step.cond_count = 2'($urandom_range(2));
        step.taken      = 1'b0;
      end
      4: begin
        step.cond_count = 2'($urandom_range(1));
        step.taken      = 1'b1;
      end
      default: begin
        step.taken = 1'b1;
      end
    endcase
    if (!step.taken) step.target = '0;
    return step;
  endfunction

  function automatic gz_hist_step_t random_step();
    gz_hist_step_t step;
    step            = '0;
    step.cond_count = 2'($urandom_range(2));
    step.last_taken = (step.cond_count != 0) && $urandom_range(1);
    step.taken      = step.last_taken || ($urandom_range(3) == 0);
    step.target     = step.taken ? ({$urandom(), $urandom()} & ~64'h1) : '0;
    return step;
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  typedef struct {
    longint      issued;
    int unsigned index;
    bit          live;
    record_t     rec;
  } lookup_t;

  typedef struct {
    longint         due;
    gz_tage_train_t train;
    record_t        rec;
  } train_job_t;


  lookup_t     inflight[$];
  train_job_t  train_jobs[$];
  int unsigned next_block;

  // block answered in the previous cycle
  bit                   p3_valid;
  block_t               p3_block;
  int unsigned          p3_index;
  logic [1:0]           p3_wrong;
  logic [TageMetaW-1:0] p3_meta;
  gz_hist_t             p3_hist;
  record_t              p3_rec;

  task automatic drive_idle();
    req         = '0;
    hist_update = '0;
    train       = '0;
  endtask

  // The BTB answer of the lookup that reaches P2 at the next edge is driven
  // before that edge.
  task automatic drive_btb();
    btb_rsp = '0;
    foreach (inflight[index]) begin
      if (inflight[index].issued == cycle - 1) btb_rsp = btb_answer(inflight[index].rec.hits);
    end
  endtask

  // history that indexes the lookup of this cycle
  gz_hist_t lookup_hist;

  // Moves the model by the update driven in this cycle, then checks the
  // answer's history, which includes it, and the lookup path history, which
  // includes it unless it is a repair.
  task automatic check_and_step();
    gz_hist_t expected;
    gz_hist_t previous;

    previous = model_value();
    if (hist_update.valid) begin
      if (hist_update.restore) model_load(hist_update.hist);
      model_step(hist_update.step);
    end
    expected    = model_value();
    lookup_hist = (hist_update.valid && hist_update.restore) ? previous : expected;

    // let the combinational outputs settle on this cycle's update
    #1;
    if (rsp.hist !== expected) begin
      fail($sformatf("history %h/%h, expected %h/%h", rsp.hist.global_hist, rsp.hist.path_hist,
                     expected.global_hist, expected.path_hist));
      model_load(rsp.hist);
    end
    if (path_hist !== lookup_hist.path_hist) begin
      fail($sformatf("lookup path history %h, expected %h", path_hist, lookup_hist.path_hist));
    end
    hist_checks++;
  endtask

  task automatic next_edge();
    bit reset_edge;
    reset_edge = !rst_n;
    @(negedge clk);
    if (!reset_edge) model_sweep_edge();
    cycle++;
  endtask

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    drive_idle();
    model_clear();
    tables_clear();
    pending.delete();
    inflight.delete();
    p3_valid = 1'b0;
    btb_rsp  = '0;
    checkpoints.delete();
    repeat (length) next_edge();
    tables_clear();
    rst_n         = 1'b1;
    m_sweep_start = cycle;

    // Lookups go in from the first cycle after reset, while the sweep runs,
    // and the model answers unswept rows as cleared ones. The trainings of
    // blocks answered before a reset in traffic follow one a cycle from the
    // first cycle on, with the meta of their lookups.
    foreach (train_jobs[index]) train_jobs[index].due = cycle;
    #1;
    if (ready !== 1'b1) fail("ready is not high in the first cycle after reset");
  endtask

  // History check: P2 updates, restores of every kind and lookups in random
  // order, with the checkpoints taken from earlier answers.
  task automatic run_hist_cycle();
    bit answered;
    answered = 1'b0;
    if (inflight.size() > 0 && inflight[0].issued == cycle - 2) begin
      void'(inflight.pop_front());
      if (!rsp.valid) fail("lookup not answered");
      answered = 1'b1;
      answers++;
    end else if (rsp.valid) begin
      fail("answer without a lookup");
    end

    drive_idle();
    if ($urandom_range(99) < 80) begin
      req.valid = 1'b1;
      req.pc    = {$urandom(), $urandom()} & ~64'h1;
      inflight.push_back('{issued: cycle, index: 0, live: 1'b1, rec: '{default: 0}});
      inflight[$].rec.hits = random_hits();
    end
    case ($urandom_range(9))
      0, 1, 2, 3, 4, 5: begin
        hist_update.valid = 1'b1;
        hist_update.step  = random_step();
      end
      6: begin
        int unsigned kind;
        kind                = $urandom_range(5);
        hist_update.valid   = 1'b1;
        hist_update.restore = 1'b1;
        hist_update.hist    = (checkpoints.size() > 0) ?
            checkpoints[$urandom_range(checkpoints.size() - 1)] :
            gz_hist_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
        hist_update.step    = restart_step(kind);
        restore_kinds[kind]++;
        restores_done++;
      end
      default: ;
    endcase
    check_and_step();
    if (answered) begin
      checkpoints.push_back(rsp.hist);
      if (checkpoints.size() > GzCfg.FtqEntries) void'(checkpoints.pop_front());
    end
    drive_btb();
    next_edge();
  endtask

  // Learning check: a front end that predicts the true path, sends the
  // history update of a block in the cycle after its answer, repairs the
  // history on a wrong direction and trains at commit.

  task automatic run_learn_cycle(input string pattern);
    while (stream.size() < next_block + 8) begin
      case (pattern)
        "corr":  grow_corr();
        "noise": grow_noise();
        "useful": grow_useful();
        "region": grow_region();
        "steady": grow_steady();
        "churn": grow_churn();
        "rank": grow_rank();
        default: grow_loop();
      endcase
    end

    drive_idle();
    if (p3_valid && (pattern == "useful" || pattern == "churn")) begin
      train_jobs.push_back('{due: cycle + TrainDelay, train: '{
          valid: 1'b1, pc: p3_block.pc, slot_valid: p3_block.slot_valid,
          slot_taken: p3_block.slot_taken, slot_mispredict: p3_wrong,
          slot_offset: train_offsets(p3_block), meta: p3_meta},
          rec: p3_rec});
    end else if (p3_valid) begin
      hist_update.valid = 1'b1;
      hist_update.step  = block_step(p3_block);
      if (p3_wrong != 2'b00) begin
        hist_update.restore = 1'b1;
        hist_update.hist    = p3_hist;
        foreach (inflight[index]) inflight[index].live = 1'b0;
        next_block = p3_index + 1;
      end
      train_jobs.push_back('{due: cycle + TrainDelay, train: '{
          valid: 1'b1, pc: p3_block.pc, slot_valid: p3_block.slot_valid,
          slot_taken: p3_block.slot_taken, slot_mispredict: p3_wrong,
          slot_offset: train_offsets(p3_block), meta: p3_meta},
          rec: p3_rec});
    end
    p3_valid = 1'b0;

    if (inflight.size() > 0 && inflight[0].issued == cycle - 2) begin
      lookup_t item;
      item = inflight.pop_front();
      if (!rsp.valid) fail("lookup not answered");
      if (item.rec.valid) begin
        compared++;
        if (rsp.taken != item.rec.taken) begin
          fail($sformatf("pc %h: taken %b, model %b (provider %0d, alt %0d)",
                         stream[item.index].pc, rsp.taken, item.rec.taken, item.rec.provider,
                         item.rec.alt));
        end
        if (rsp.meta !== model_meta(item.rec)) begin
          fail($sformatf("pc %h: meta %h, model %h", stream[item.index].pc, rsp.meta,
                         model_meta(item.rec)));
        end
      end
      if (item.live) begin
        p3_valid = 1'b1;
        p3_index = item.index;
        p3_block = stream[item.index];
        p3_wrong = p3_block.slot_valid & (rsp.taken ^ p3_block.slot_taken);
        p3_meta  = rsp.meta;
        p3_rec   = item.rec;
        if (pattern == "loop" && resets_done == 0 && p3_block.pc == 64'h1000 &&
            p3_block.slot_taken[0] && cycle >= SweepWarmCycles && cycle < SweepRows) begin
          sweep_taken_seen++;
          if (!p3_wrong[0]) sweep_taken_right++;
        end
        if (pattern == "region" && p3_block.scored && cycle > longint'(cycles / 2) &&
            cycle > last_reset + RegionRelearn) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (p3_block.slot_valid[slot]) begin
              region_checked++;
              if (rsp.meta[105+2*slot] != p3_block.slot_taken[slot]) region_wrong++;
            end
          end
        end
        // A taken first conditional missing from the answer ends the block
        // as a mispredict, which the front end trains as a branch new to
        // the BTB.
        if (pattern == "rank" && p3_block.slot_valid[0] && p3_block.slot_taken[0] &&
            !(p3_rec.seen[0] && p3_rec.base_offset[0] == p3_block.slot_offset[0])) begin
          p3_wrong[0] = 1'b1;
        end
        if (pattern == "rank" && p3_block.pc[11:0] == '0 && p3_block.slot_valid[1] &&
            p3_rec.seen[1] && p3_rec.base_offset[1] == 7 && cycle > longint'(cycles / 2)) begin
          rank_checked++;
          if (p3_wrong[1]) rank_wrong++;
        end
        if (p3_block.scored && cycle > longint'(cycles / 2)) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (p3_block.slot_valid[slot]) begin
              scored++;
              if (!p3_wrong[slot]) scored_right++;
            end
          end
        end
      end
    end

    // The lookups stop while more trainings wait than the FTQ holds, as the
    // front end does when the sweep holds training back.
    if ((busy || $urandom_range(99) < 90) && train_jobs.size() <= GzCfg.FtqEntries) begin
      req.valid = 1'b1;
      req.pc    = stream[next_block].pc;
      inflight.push_back('{issued: cycle, index: next_block, live: 1'b1, rec: '{default: 0}});
      next_block++;
    end
    if (train_ready !== m_train_ready) begin
      fail($sformatf("train_ready %b, expected %b", train_ready, m_train_ready));
    end
    if (train_jobs.size() > 0 && train_jobs[0].due <= cycle && !train_ready) begin
      trains_held++;
      held_run++;
      if (held_run > held_longest) held_longest = held_run;
      if (held_run > TrainWaitMax) fail($sformatf("transfer waited %0d cycles", held_run));
      if (pattern == "steady" && cycle >= SteadyWarmCycles && any_sweeping()) steady_held++;
    end else begin
      held_run = 0;
    end
    if (pattern == "steady" && cycle >= SteadyWarmCycles && any_sweeping()) begin
      steady_sweep_cycles++;
      if (train_jobs.size() > 0 && train_jobs[0].due <= cycle && train_ready) steady_sent++;
    end
    if (train_jobs.size() > 0 && train_jobs[0].due <= cycle && train_ready) begin
      train_job_t job;
      job   = train_jobs.pop_front();
      train = job.train;
      if (ready && train.meta[MetaValidBit]) begin
        pending.push_back('{visible: cycle + 3, plan: model_plan(job.train, job.rec),
                            keep: '{default: 1'b1}});
      end
    end

    check_and_step();
    if (p3_valid) p3_hist = rsp.hist;

    // the model sees the trainings due now, then makes this cycle's lookup
    while (pending.size() > 0 && pending[0].visible <= cycle) begin
      model_apply(pending.pop_front());
    end
    if (req.valid) begin
      inflight[$].rec = model_lookup(req.pc, lookup_hist, ready, block_hits(stream[next_block-1]));
    end
    drive_btb();
    next_edge();
  endtask

  // Resets in traffic draw from a stream of their own, so that they fall in
  // the same cycles whatever the unit predicts.
  int reset_seed;

  function automatic int unsigned reset_draw(input int unsigned high);
    return $unsigned($random(reset_seed)) % (high + 1);
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    drive_idle();
    if (!$value$plusargs("test=%s", test_name)) test_name = "hist";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    use_resets = $test$plusargs("resets");
    busy       = $test$plusargs("busy");
    if (!$value$plusargs("btb_miss=%d", btb_miss_rate)) btb_miss_rate = 0;
    hits_seed = int'(seed) * 7919 + 1;
    void'($urandom(seed));
    reset_seed = int'(seed) * 104729 + 3;

    errors     = 0;
    btb_rsp    = '0;
    last_reset = 0;
    region_checked = 0;
    region_wrong   = 0;
    cycle      = 0;
    next_block = 0;
    p3_valid   = 1'b0;
    loop_count = 0;
    alternate  = 1'b0;
    model_clear();
    tables_clear();
    compared        = 0;
    sweep_taken_seen  = 0;
    sweep_taken_right = 0;
    m_sweep_stalls  = 0;
    m_sweep_holds   = 0;
    trains_held     = 0;
    held_run        = 0;
    held_longest    = 0;
    steady_sweep_cycles = 0;
    steady_sent     = 0;
    steady_held     = 0;
    m_sweep_longest = 0;
    m_sweeps_done   = 0;
    m_useful_resets = 0;
    m_allocs        = 0;
    m_alloc_fails   = 0;
    m_idle_fresh    = 0;
    m_idle_moved    = 0;
    m_idle_refresh  = 0;
    rank_checked    = 0;
    rank_wrong      = 0;

    next_edge();
    do_reset(3);

    for (int unsigned step = 0; step < cycles; step++) begin
      case (test_name)
        "loop", "corr", "noise", "useful", "region", "steady", "churn", "rank":
        run_learn_cycle(test_name);
        default: run_hist_cycle();
      endcase
      if (use_resets && reset_draw(2999) == 0) begin
        do_reset(1 + reset_draw(3));
        resets_done++;
        last_reset = cycle;
      end
    end

    $display("history checks %0d, answers %0d, restores %0d, resets %0d", hist_checks, answers,
             restores_done, resets_done);
    if (test_name == "hist") begin
      $display("restores by kind: %0d %0d %0d %0d %0d %0d", restore_kinds[0], restore_kinds[1],
               restore_kinds[2], restore_kinds[3], restore_kinds[4], restore_kinds[5]);
      foreach (restore_kinds[kind]) begin
        if (restore_kinds[kind] == 0) fail($sformatf("no restore of kind %0d", kind));
      end
    end else begin
      real accuracy;
      accuracy = (scored == 0) ? 0.0 : real'(scored_right) / real'(scored);
      if (scored != 0) begin
        $display("%s accuracy %0.4f over %0d predictable branches of the second half", test_name,
                 accuracy, scored);
      end
      $display("model: %0d answers compared, %0d allocations, %0d failed, %0d usefulness resets",
               compared, m_allocs, m_alloc_fails, m_useful_resets);
      $display("sweep: %0d cycles paused for training, %0d cycles of training held, %0d held",
               m_sweep_stalls, m_sweep_holds, trains_held);
      $display("sweep: %0d sweeps done, the longest in %0d cycles", m_sweeps_done, m_sweep_longest);
      $display("training: longest wait %0d cycles", held_longest);
      if (compared < cycles / 2) fail("too few answers compared with the model");
      if (m_sweep_stalls == 0) fail("no training during the sweep");
      if (m_sweep_longest > (SweepPauseMax + 1) * SweepRows) fail("sweep took too long");
      if (busy && m_sweeps_done == 0) fail("no sweep finished under training in every cycle");
      if (test_name == "churn" && trains_held == 0) fail("no training held back for the sweep");
      if (test_name == "loop") begin
        real sweep_accuracy;
        sweep_accuracy = (sweep_taken_seen == 0) ? 0.0 :
            real'(sweep_taken_right) / real'(sweep_taken_seen);
        $display("loop branch taken and predicted taken during the sweep: %0d of %0d",
                 sweep_taken_right, sweep_taken_seen);
        if (sweep_taken_seen < 100) fail("too few loop iterations during the sweep");
        if (sweep_accuracy < MinAccuracy) begin
          fail($sformatf("loop branch accuracy %0.4f during the sweep, below %0.2f",
                         sweep_accuracy, MinAccuracy));
        end
      end
      if (test_name == "steady") begin
        $display("steady: %0d sweep cycles from cycle %0d, %0d with a transfer, %0d held",
                 steady_sweep_cycles, SteadyWarmCycles, steady_sent, steady_held);
        if (steady_sweep_cycles < 256) fail("too few sweep cycles after the warm-up");
        if (steady_held != 0) fail("training held back in a steady loop");
        if (real'(steady_sent) < SteadyShare * real'(steady_sweep_cycles)) begin
          fail("too few transfers during the sweep");
        end
      end
      if (test_name == "region") begin
        $display("region: %0d base counters of the line checked, %0d against their branch",
                 region_checked, region_wrong);
        if (region_checked < cycles / 8) fail("too few base counters of the line checked");
        if (region_wrong != 0) fail("a base counter of the line lost its training");
      end
      if (test_name == "useful") begin
        if (m_useful_resets < 2) fail("fewer than two usefulness resets");
      end else if (test_name == "churn") begin
        if (m_sweep_holds == 0) fail("the sweep never took the training port");
      end else if (test_name == "noise") begin
        if (m_allocs < cycles / 8) fail("too few allocations");
      end else if (test_name == "rank") begin
        $display("rank: %0d new entries from the base, %0d of them moved up, %0d counters turned",
                 m_idle_fresh, m_idle_moved, m_idle_refresh);
        $display("rank: the second conditional mispredicted %0d times of %0d in the second half",
                 rank_wrong, rank_checked);
        if (m_idle_fresh == 0 || m_idle_moved == 0 || m_idle_refresh == 0) begin
          fail("slot 1 without an outcome was not reached in every way");
        end
        if (rank_checked < cycles / 32) fail("too few predictions of the second conditional");
      end else begin
        if (scored < cycles / 8) fail("too few predictions scored");
        if (accuracy < MinAccuracy) fail($sformatf("accuracy below %0.2f", MinAccuracy));
      end
    end
    if (use_resets && resets_done == 0) fail("no reset in traffic");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
