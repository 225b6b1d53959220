// =============================================================================
// gz_ftq.sv: fetch target queue storage and pointers
// =============================================================================

// Block fields are stored as fetch requests, so fetch reads an entry as it
// was presented when it was bypassed. Prediction metadata is kept here but
// never looked into, and outcome records only for the record trim.
module gz_ftq #(
    parameter  gz_pkg::gz_cfg_t Cfg        = gz_pkg::GzCfg,
    parameter  type             block_t    = gz_pkg::gz_fetch_req_t,
    parameter  type             meta_t     = logic,
    parameter  type             record_t   = logic,
    parameter  type             pred_t     = logic,
    parameter  int unsigned     Records    = 3,
    // needs offset and mispredict fields in record_t
    parameter  bit              RecordTrim = 1'b0,
    parameter  int unsigned     Peeks      = 1,
    // head moves kept in hand for a decoded copy below the fetch unit
    parameter  int unsigned     LapMargin  = 8,
    localparam int unsigned     Lanes      = Cfg.ResolveLanes,
    localparam int unsigned     Entries    = Cfg.FtqEntries,
    localparam int unsigned     CountW     = $clog2(Cfg.FtqEntries + 1)
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // restart at a position, or at entry 0 for the first trap
    input  logic                                                    restart_i,
    input  logic                                                    restart_first_i,
    input  gz_pkg::gz_pos_t                                         restart_pos_i,
    input  logic                                                    restart_survive_i,
    input  logic                                                    restart_taken_i,
    input  gz_pkg::gz_cfi_e                                         restart_cfi_i,
    input  gz_pkg::gz_cfi_len_e                                     restart_len_i,
    input  gz_pkg::gz_vaddr_t                                       restart_next_pc_i,
    input  logic                                                    restart_refetch_i,
    input  logic                                                    restart_cut_i,
    input  logic                                                    restart_keep_i,
    input  logic                [                              1:0] restart_src_i,
    input  gz_pkg::gz_ftq_idx_t                                     restart_ahead_idx_i,
    input  logic                [                      Entries-1:0] restart_ahead_hot_i,
    input  logic                                                    restart_ahead_read_i,
    input  gz_pkg::gz_ftq_idx_t [                        Peeks-1:0] peek_idx_i,
    output gz_pkg::gz_priv_e    [                        Peeks-1:0] peek_priv_o,
    output logic                [gz_pkg::VaddrW-1:gz_pkg::LineOffW] restart_line_o,
    output meta_t                                                   restart_meta_o,
    output pred_t                                                   restart_pred_o,

    // fetch pointer back to an older fetched entry
    input logic                rewind_i,
    input gz_pkg::gz_ftq_idx_t rewind_idx_i,

    // allocation
    output logic                full_o,
    output gz_pkg::gz_ftq_idx_t tail_o,
    output logic                tail_lap_o,
    input  logic                alloc_i,
    input  block_t              alloc_block_i,
    input  meta_t               alloc_meta_i,

    // P2 prediction record
    input logic                pred_write_i,
    input gz_pkg::gz_ftq_idx_t pred_idx_i,
    input pred_t               pred_i,

    // fetch
    output logic                bypass_o,
    output logic                restart_own_o,
    output logic                cut_own_o,
    output logic                cut_next_own_o,
    output logic                cut_younger_o,
    output gz_pkg::gz_ftq_idx_t fetch_idx_o,
    output block_t              fetch_block_o,
    input  logic                take_i,

    // mistaint line lookup
    input  gz_pkg::gz_ftq_idx_t                                     read_idx_i,
    output logic                [gz_pkg::VaddrW-1:gz_pkg::LineOffW] read_line_o,

    // resolution outcomes
    input logic                [Lanes-1:0] record_valid_i,
    input gz_pkg::gz_ftq_idx_t [Lanes-1:0] record_idx_i,
    input record_t             [Lanes-1:0] record_i,

    // commit and training
    input  gz_pkg::gz_ftq_idx_t               commit_idx_i,
    input  logic                              train_ready_i,
    output logic                              train_pending_o,
    output logic                              train_valid_o,
    output gz_pkg::gz_ftq_idx_t               train_idx_o,
    output block_t                            train_block_o,
    output meta_t                             train_meta_o,
    output pred_t                             train_pred_o,
    output logic                [        1:0] train_src_o,
    output logic                              train_cut_o,
    output logic                [Records-1:0] train_record_used_o,
    output record_t             [Records-1:0] train_records_o,
    output gz_pkg::gz_ftq_idx_t               head_o,
    output logic                              head_lap_o,
    output logic                [ CountW-1:0] count_o,

    // oldest decoded copy held by the fetch unit
    input logic                copy_valid_i,
    input gz_pkg::gz_ftq_idx_t copy_idx_i,
    input logic                copy_lap_i
);

  import gz_pkg::*;

  // ===========================================================================
  // Storage
  // ===========================================================================

  block_t                    block_q      [Entries];
  meta_t                     meta_q       [Entries];
  pred_t                     pred_q       [Entries];
  logic        [        1:0] src_q        [Entries];
  logic                      cut_q        [Entries];
  logic        [Records-1:0] record_used_q[Entries];
  record_t     [Records-1:0] records_q    [Entries];

  gz_ftq_idx_t               head_q;
  logic                      head_lap_q;
  gz_ftq_idx_t               fetch_q;
  gz_ftq_idx_t               tail_q;
  logic        [ CountW-1:0] count_q;
  logic        [ CountW-1:0] pending_q;

  // ===========================================================================
  // Entry selects
  // ===========================================================================

  // Reads are an AND-OR over the real entries, because the index field also
  // encodes values past the last entry. Such an index reads zero.
  typedef logic [Entries-1:0] entry_mask_t;

  function automatic entry_mask_t entry_select(input gz_ftq_idx_t idx);
    entry_mask_t mask;
    for (int entry = 0; entry < Entries; entry++) mask[entry] = (idx == gz_ftq_idx_t'(entry));
    return mask;
  endfunction

  entry_mask_t             fetch_select;
  entry_mask_t             read_select;
  entry_mask_t             restart_select;
  entry_mask_t             ahead_select;
  entry_mask_t [Peeks-1:0] peek_select;

  assign fetch_select   = entry_select(rewind_i ? rewind_idx_i : fetch_q);
  assign read_select    = entry_select(read_idx_i);
  assign restart_select = entry_select(restart_pos_i.ftq_idx);
  assign ahead_select   = restart_ahead_hot_i;
  for (genvar peek = 0; peek < Peeks; peek++) begin : g_peek
    assign peek_select[peek] = entry_select(peek_idx_i[peek]);
  end

  // The training read selects the head with one-hot copies of the head
  // pointer, one for each group of fields, which keeps the decode and most
  // of the fanout off the read.
  entry_mask_t head_block_q;
  entry_mask_t head_pred_q;
  entry_mask_t head_record_q;

  // ===========================================================================
  // Laps
  // ===========================================================================

  // A block takes its lap at allocation, and the copies of the block carry
  // it. The head is not freed while the oldest copy that fetch holds is
  // within LapMargin entries of a whole lap behind it, which leaves the
  // stages below fetch that many head moves to drop a passed copy. The copy
  // is registered, and the margin covers that cycle as well.
  logic        copy_valid_q;
  gz_ftq_idx_t copy_idx_q;
  logic        copy_lap_q;
  logic        copy_passed;
  gz_ftq_idx_t copy_lag;
  logic        lap_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      copy_idx_q   <= '0;
      copy_lap_q   <= 1'b0;
    end else begin
      copy_valid_q <= copy_valid_i;
      copy_idx_q   <= copy_idx_i;
      copy_lap_q   <= copy_lap_i;
    end
  end

  assign copy_passed = gz_ftq_passed(copy_idx_q, copy_lap_q, head_q, head_lap_q);
  assign copy_lag = gz_ftq_age(head_q, copy_idx_q, Entries);
  assign lap_hold    = copy_valid_q && copy_passed &&
      (copy_lag == '0 || 32'(copy_lag) + LapMargin >= Entries);

  // ===========================================================================
  // Pointers seen after a restart
  // ===========================================================================

  // A restart keeps the entry at its position, frees every younger one and
  // leaves nothing unfetched, so the new block is bypassed to fetch. A
  // refetching restart (P2 override) fetches its own entry again when fetch
  // has already taken it, and otherwise leaves the fetch pointer alone. A cut
  // keeps its entry, and the next one as well when that holds the second half
  // of the return, and fetches what is left of them. A rewind moves the fetch
  // pointer back to an entry that fetch has taken.
  gz_ftq_idx_t              restart_next;
  logic        [CountW-1:0] restart_age;
  logic        [CountW-1:0] fetch_age_now;
  gz_ftq_idx_t              base_tail;
  gz_ftq_idx_t              base_fetch;
  logic        [CountW-1:0] base_count;
  logic        [CountW-1:0] base_pending;
  logic                     head_ready;
  logic                     free;
  logic                     restart_fetched;
  logic                     full_q;
  logic                     idle_q;

  // The entry after the restart position and its full test are formed a
  // cycle ahead from the position of the next cycle's restart, against the
  // head of the next cycle, because both gate the fetch request of the
  // restart cycle. The position is registered beside them in gz_nextpc.
  gz_ftq_idx_t              head_after;
  gz_ftq_idx_t              restart_next_q;
  gz_ftq_idx_t              restart_after_q;
  logic                     restart_full_q;
  logic                     restart_after_full_q;
  logic                     restart_next_fetched;
  gz_ftq_idx_t              fetch_after;
  logic                     idle_after;
  logic                     restart_fetched_q;
  logic                     restart_own_q;

  // With the cut entry fetched, the fetch pointer stands at the next entry
  // exactly when that one is still unfetched, because the fetched entries
  // are a run from the head and a kept next entry is allocated.
  assign restart_next_fetched = restart_fetched_q && restart_next_q != fetch_q;

  always_comb begin
    restart_next    = restart_next_q;
    restart_age     = CountW'(gz_ftq_age(restart_pos_i.ftq_idx, head_q, Entries));
    fetch_age_now   = count_q - pending_q;

    // The refetched entry has been taken when it lies before the fetch
    // pointer, or when every entry has. The test is registered a cycle ahead,
    // because the fetch index selects the fetch request.
    restart_fetched = restart_fetched_q;
    if (restart_i && restart_first_i) begin
      base_tail    = '0;
      base_fetch   = '0;
      base_count   = '0;
      base_pending = '0;
    end else if (restart_i && restart_cut_i) begin
      base_tail  = restart_keep_i ? restart_after_q : restart_next;
      base_count = restart_age + 1'b1 + CountW'(restart_keep_i);
      if (restart_keep_i ? restart_next_fetched : restart_fetched) begin
        base_fetch   = base_tail;
        base_pending = '0;
      end else begin
        base_fetch   = fetch_q;
        base_pending = base_count - fetch_age_now;
      end
    end else if (restart_i && restart_refetch_i) begin
      base_tail  = restart_next;
      base_count = restart_age + 1'b1;
      if (restart_fetched) begin
        base_fetch   = restart_pos_i.ftq_idx;
        base_pending = CountW'(1);
      end else begin
        base_fetch   = fetch_q;
        base_pending = restart_age + 1'b1 - fetch_age_now;
      end
    end else if (restart_i) begin
      base_tail    = restart_next;
      base_fetch   = restart_next;
      base_count   = restart_age + 1'b1;
      base_pending = '0;
    end else begin
      base_tail    = tail_q;
      base_fetch   = fetch_q;
      base_count   = count_q;
      base_pending = pending_q;
    end

    if (rewind_i) begin
      base_fetch   = rewind_idx_i;
      base_pending = base_count - CountW'(gz_ftq_age(rewind_idx_i, head_q, Entries));
    end

    // the head is freed once commit has passed it and training has read it
    head_ready = (count_q != '0) && (commit_idx_i != head_q);
    free       = train_ready_i && head_ready && !lap_hold;
  end

  // Full and bypass are formed from flops, because they gate the fetch
  // request of the restart cycle. A restart leaves the queue full when its
  // entry is the youngest of a full queue. An override and a rewind always
  // leave a block unfetched, the one they return to.
  assign head_after  = free ? gz_ftq_next(head_q, Entries) : head_q;

  // fetch pointer and idle flag of the next cycle
  assign fetch_after = take_i ? gz_ftq_next(base_fetch, Entries) : base_fetch;
  assign idle_after  = base_pending + CountW'(alloc_i) - CountW'(take_i) == '0;

  // The refetched entry is the one fetch takes next when it has been taken
  // or is the fetch pointer's own entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_next_q       <= gz_ftq_idx_t'(1);
      restart_after_q      <= gz_ftq_idx_t'(2);
      restart_full_q       <= 1'b0;
      restart_after_full_q <= 1'b0;
      restart_fetched_q    <= 1'b1;
      restart_own_q        <= 1'b1;
    end else begin
      gz_ftq_idx_t ahead_next;
      gz_ftq_idx_t ahead_after;
      ahead_next  = gz_ftq_next(restart_ahead_idx_i, Entries);
      ahead_after = gz_ftq_next(ahead_next, Entries);
      restart_next_q <= ahead_next;
      restart_after_q <= ahead_after;
      restart_full_q <= ahead_next == head_after;
      restart_after_full_q <= ahead_after == head_after;

      restart_fetched_q <= idle_after || !gz_ftq_at_or_after(
          restart_ahead_idx_i, fetch_after, head_after
      );
      restart_own_q <= idle_after || !gz_ftq_at_or_after(
          restart_ahead_idx_i, fetch_after, head_after
      ) || restart_ahead_idx_i == fetch_after;
    end
  end

  assign restart_own_o  = restart_own_q;

  // the fetch pointer stands at the cut entry, or at the kept next entry
  assign cut_own_o      = restart_own_q && !restart_fetched_q;
  assign cut_next_own_o = restart_fetched_q && !restart_next_fetched;

  // an entry lies behind those the cut keeps, so its kill has work to do
  assign cut_younger_o  = (restart_keep_i ? restart_after_q : restart_next_q) != tail_q;

  always_comb begin
    if (restart_i && restart_first_i) full_o = 1'b0;
    else if (restart_i && restart_keep_i) full_o = restart_after_full_q;
    else if (restart_i) full_o = restart_full_q;
    else full_o = full_q;

    if (restart_i && restart_cut_i)
      bypass_o = !rewind_i && (restart_keep_i ? restart_next_fetched : restart_fetched);
    else if (restart_i) bypass_o = !restart_refetch_i && !rewind_i;
    else bypass_o = !rewind_i && idle_q;
  end

  assign tail_o      = base_tail;
  assign tail_lap_o  = gz_ftq_lap_of(base_tail, head_q, head_lap_q);
  assign fetch_idx_o = base_fetch;
  assign head_o      = head_q;
  assign head_lap_o  = head_lap_q;
  assign count_o     = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      head_lap_q    <= 1'b0;
      head_block_q  <= entry_mask_t'(1);
      head_pred_q   <= entry_mask_t'(1);
      head_record_q <= entry_mask_t'(1);
      fetch_q       <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      pending_q     <= '0;
      full_q        <= 1'b0;
      idle_q        <= 1'b1;
    end else begin
      if (free) begin
        head_q        <= gz_ftq_next(head_q, Entries);
        head_lap_q    <= head_lap_q ^ (32'(head_q) == Entries - 1);
        head_block_q  <= {head_block_q[Entries-2:0], head_block_q[Entries-1]};
        head_pred_q   <= {head_pred_q[Entries-2:0], head_pred_q[Entries-1]};
        head_record_q <= {head_record_q[Entries-2:0], head_record_q[Entries-1]};
      end
      fetch_q   <= fetch_after;
      tail_q    <= alloc_i ? gz_ftq_next(base_tail, Entries) : base_tail;
      count_q   <= base_count + CountW'(alloc_i) - CountW'(free);
      pending_q <= base_pending + CountW'(alloc_i) - CountW'(take_i);
      full_q    <= base_count + CountW'(alloc_i) - CountW'(free) == CountW'(Entries);
      idle_q    <= idle_after;
    end
  end

  // ===========================================================================
  // Block and metadata
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      block_q[base_tail] <= alloc_block_i;
      meta_q[base_tail]  <= alloc_meta_i;
    end

    if (pred_write_i) pred_q[pred_idx_i] <= pred_i;

    // truncation at the restart position
    if (restart_i && !restart_first_i) begin
      block_q[restart_pos_i.ftq_idx].end_offset <= restart_pos_i.offset;
      block_q[restart_pos_i.ftq_idx].taken <= restart_taken_i;
      block_q[restart_pos_i.ftq_idx].cfi <= restart_cfi_i;
      block_q[restart_pos_i.ftq_idx].len <= restart_len_i;
      block_q[restart_pos_i.ftq_idx].crosses    <=
          restart_taken_i && (restart_pos_i.offset == HalfOffW'(LineHalfs - 1)) && !restart_keep_i;
      block_q[restart_pos_i.ftq_idx].next_pc <= restart_next_pc_i;
    end

    // the kept next entry ends after the second half of the return
    if (restart_i && restart_keep_i) begin
      block_q[restart_next].end_offset <= '0;
      block_q[restart_next].taken      <= 1'b0;
      block_q[restart_next].cfi        <= CfiNone;
      block_q[restart_next].crosses    <= 1'b0;
    end
  end

  // Entries freed by a restart keep stale flags until they are allocated
  // again, and allocation clears them ahead of any late outcome.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Entries; entry++) begin
        cut_q[entry] <= 1'b0;
        src_q[entry] <= '0;
      end
    end else begin
      if (restart_i && !restart_first_i) begin
        cut_q[restart_pos_i.ftq_idx] <= !restart_survive_i;
        src_q[restart_pos_i.ftq_idx] <= restart_src_i;
      end
      if (alloc_i) begin
        cut_q[base_tail] <= 1'b0;
        src_q[base_tail] <= '0;
      end
    end
  end

  // fetch, mistaint and restart reads
  logic  [VaddrW-1:LineOffW] ahead_line;
  meta_t                     ahead_meta;

  // The allocation of this cycle is passed on to the read ahead entry by
  // entry, where the tail compare needs no restart index, so the late
  // one-hot select of the restart entry is the last step.
  logic  [VaddrW-1:LineOffW] ahead_entry_line[Entries];
  meta_t                     ahead_entry_meta[Entries];

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (alloc_i && base_tail == gz_ftq_idx_t'(entry)) begin
        ahead_entry_line[entry] = alloc_block_i.start_pc[VaddrW-1:LineOffW];
        ahead_entry_meta[entry] = alloc_meta_i;
      end else begin
        ahead_entry_line[entry] = block_q[entry].start_pc[VaddrW-1:LineOffW];
        ahead_entry_meta[entry] = meta_q[entry];
      end
    end
  end

  always_comb begin
    fetch_block_o  = '0;
    read_line_o    = '0;
    peek_priv_o    = '{default: PrivU};
    ahead_line     = '0;
    ahead_meta     = '0;
    restart_pred_o = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      fetch_block_o = fetch_block_o | (block_q[entry] & {$bits(block_t) {fetch_select[entry]}});
      read_line_o = read_line_o |
          (block_q[entry].start_pc[VaddrW-1:LineOffW] & {(VaddrW - LineOffW){read_select[entry]}});
      for (int peek = 0; peek < Peeks; peek++) begin
        peek_priv_o[peek] = gz_priv_e'(peek_priv_o[peek] |
                                       (block_q[entry].priv & {PrivW{peek_select[peek][entry]}}));
      end
      ahead_line = ahead_line | (ahead_entry_line[entry] & {(VaddrW - LineOffW){ahead_select[entry]}});
      ahead_meta = ahead_meta | (ahead_entry_meta[entry] & {$bits(meta_t) {ahead_select[entry]}});
      restart_pred_o = restart_pred_o | (pred_q[entry] & {$bits(pred_t) {restart_select[entry]}});
    end
  end

  // The line and metadata of the restart entry are read a cycle ahead, with
  // the allocation of that cycle passed on, because the return stack repair
  // of the restart cycle starts from them.
  logic  [VaddrW-1:LineOffW] restart_line_q;
  meta_t                     restart_meta_q;

  always_ff @(posedge clk_i) begin
    restart_line_q <= ahead_line;
    restart_meta_q <= ahead_meta;
  end

  assign restart_line_o = restart_line_q;
  assign restart_meta_o = restart_meta_q;

  // ===========================================================================
  // Outcome records
  // ===========================================================================

  // Each lane takes the first free record of its entry, and the second lane
  // skips the one the first lane takes. Records past the last are dropped.
  logic [Lanes-1:0][Records-1:0] record_slot;
  logic [Lanes-1:0][Records-1:0] record_trim;

  // Wrong-path branches behind a mispredict can resolve before it and take
  // every record of the entry, and the resolution that ends the block would
  // then be dropped with its BTB write. A mispredict therefore frees the
  // records at higher offsets of its entry before it takes one.
  if (RecordTrim) begin : g_trim
    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        gz_half_off_t [Records-1:0] offset;
        logic         [Records-1:0] used;
        offset = '0;
        used   = '0;
        for (int entry = 0; entry < Entries; entry++) begin
          if (32'(record_idx_i[lane]) == entry) begin
            used = used | record_used_q[entry];
            for (int slot = 0; slot < Records; slot++) begin
              offset[slot] = offset[slot] | records_q[entry][slot].offset;
            end
          end
        end
        for (int slot = 0; slot < Records; slot++) begin
          record_trim[lane][slot] = record_valid_i[lane] && record_i[lane].mispredict &&
              used[slot] && offset[slot] > record_i[lane].offset;
        end
      end
    end
  end else begin : g_no_trim
    assign record_trim = '0;
  end

  always_comb begin
    logic [Lanes-1:0][Records-1:0] slot;
    slot = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [Records-1:0] used;
      used = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (32'(record_idx_i[lane]) == entry) used = used | record_used_q[entry];
      end
      for (int other = 0; other < Lanes; other++) begin
        if (record_idx_i[other] == record_idx_i[lane]) used = used & ~record_trim[other];
      end
      for (int prior = 0; prior < lane; prior++) begin
        if (record_idx_i[prior] == record_idx_i[lane]) used = used | slot[prior];
      end
      if (record_valid_i[lane]) begin
        for (int index = Records - 1; index >= 0; index--) begin
          if (!used[index]) slot[lane] = Records'(1) << index;
        end
      end
    end
    record_slot = slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Entries; entry++) record_used_q[entry] <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        logic [Records-1:0] taken;
        logic [Records-1:0] freed;
        taken = '0;
        freed = '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (32'(record_idx_i[lane]) == entry) begin
            taken = taken | record_slot[lane];
            freed = freed | record_trim[lane];
          end
        end
        if (alloc_i && 32'(base_tail) == entry) record_used_q[entry] <= '0;
        else record_used_q[entry] <= (record_used_q[entry] & ~freed) | taken;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < Records; slot++) begin
        if (record_slot[lane][slot]) records_q[record_idx_i[lane]][slot] <= record_i[lane];
      end
    end
  end

  // ===========================================================================
  // Training read
  // ===========================================================================

  assign train_pending_o = head_ready;
  assign train_valid_o   = free;
  assign train_idx_o     = head_q;

  always_comb begin
    train_block_o       = '0;
    train_meta_o        = '0;
    train_pred_o        = '0;
    train_src_o         = '0;
    train_cut_o         = 1'b0;
    train_record_used_o = '0;
    train_records_o     = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (head_block_q[entry]) begin
        train_block_o = train_block_o | block_q[entry];
        train_meta_o  = train_meta_o | meta_q[entry];
        train_src_o   = train_src_o | src_q[entry];
        train_cut_o   = train_cut_o | cut_q[entry];
      end
      if (head_pred_q[entry]) train_pred_o = train_pred_o | pred_q[entry];
      if (head_record_q[entry]) begin
        train_record_used_o = train_record_used_o | record_used_q[entry];
        train_records_o     = train_records_o | records_q[entry];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [CountW-1:0] tail_age;
  logic [CountW-1:0] fetch_age;
  logic [CountW-1:0] commit_age;

  always_comb begin
    tail_age   = CountW'(gz_ftq_age(tail_q, head_q, Entries));
    fetch_age  = CountW'(gz_ftq_age(fetch_q, head_q, Entries));
    commit_age = CountW'(gz_ftq_age(commit_idx_i, head_q, Entries));
  end

  a_head_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_block_q == entry_select(
      head_q
  ) && head_pred_q == head_block_q && head_record_q == head_block_q)
  else $error("gz_ftq: one-hot head copies disagree with the head pointer");

  a_restart_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i |-> restart_next_q == gz_ftq_next(
      restart_pos_i.ftq_idx, Entries
  ) && restart_full_q == (restart_next_q == head_q) && restart_after_q == gz_ftq_next(
      restart_next_q, Entries
  ) && restart_after_full_q == (restart_after_q == head_q))
  else $error("gz_ftq: registered restart entry or full test disagrees with the restart");

  a_ahead_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_ahead_hot_i === entry_select(
      restart_ahead_idx_i
  ) && (!restart_ahead_read_i || read_idx_i == restart_ahead_idx_i))
  else $error("gz_ftq: one-hot entry of the next restart disagrees with its index");

  a_restart_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i && !restart_first_i |->
                   restart_line_q === block_q[restart_pos_i.ftq_idx].start_pc[VaddrW-1:LineOffW] &&
                   restart_meta_q === meta_q[restart_pos_i.ftq_idx])
  else $error("gz_ftq: restart entry read a cycle ahead disagrees with the entry");

  a_restart_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i && restart_refetch_i |-> restart_fetched == (restart_age < fetch_age_now) &&
                   restart_own_q == (restart_fetched || restart_pos_i.ftq_idx == fetch_q))
  else $error("gz_ftq: refetch compare disagrees with the ages");

  a_cut_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i && restart_keep_i |-> restart_cut_i &&
                   restart_next_fetched == (restart_age + 1'b1 < fetch_age_now))
  else $error("gz_ftq: fetched test of the kept next entry disagrees with the ages");

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_q <= CountW'(Entries) && pending_q <= count_q)
  else $error("gz_ftq: count %0d pending %0d out of range", count_q, pending_q);

  // head <= fetch <= tail in age
  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (count_q == CountW'(Entries) || tail_age == count_q) &&
                   (count_q != CountW'(Entries) || tail_q == head_q) &&
                   ((pending_q == count_q || count_q - pending_q == CountW'(Entries)) ? fetch_q == head_q :
                    fetch_age == count_q - pending_q))
  else $error("gz_ftq: pointers out of order head %0d fetch %0d tail %0d", head_q, fetch_q, tail_q);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   full_o == (base_count == CountW'(Entries)) && full_q == (count_q == CountW'(Entries)))
  else $error("gz_ftq: full flag disagrees with the count");

  a_bypass_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bypass_o == (base_pending == '0) && idle_q == (pending_q == '0))
  else $error("gz_ftq: bypass flag disagrees with the unfetched count");

  a_no_alloc_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !full_o)
  else $error("gz_ftq: allocation into a full queue");

  a_take_needs_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i |-> (base_pending != '0 || alloc_i))
  else $error("gz_ftq: fetch took a block that does not exist");

  // A redirect names an instruction that was fetched, and an override or a
  // cut an allocated block.
  a_restart_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i && !restart_first_i && !restart_refetch_i && !restart_cut_i |->
                   restart_age < count_q - pending_q)
  else $error("gz_ftq: redirect at entry %0d outside the fetched range", restart_pos_i.ftq_idx);

  a_override_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restart_i && (restart_refetch_i || restart_cut_i) |->
                   !restart_first_i && restart_age + CountW'(restart_keep_i) < count_q)
  else $error("gz_ftq: override at entry %0d outside the allocated range", restart_pos_i.ftq_idx);

  a_rewind_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rewind_i |-> !(restart_i && restart_first_i) &&
                                CountW'(gz_ftq_age(
      rewind_idx_i, head_q, Entries
  )) < fetch_age_now)
  else $error("gz_ftq: rewind to entry %0d that fetch has not taken", rewind_idx_i);

  a_pred_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pred_write_i |-> CountW'(gz_ftq_age(
      pred_idx_i, head_q, Entries
  )) < count_q)
  else $error("gz_ftq: prediction record for entry %0d not allocated", pred_idx_i);

  a_commit_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != '0 |-> commit_age < count_q)
  else $error("gz_ftq: commit index %0d outside the allocated range", commit_idx_i);

  // The lap of each allocated entry is kept here to check the lap that the
  // block carries and the one given at allocation.
  logic lap_model_q[Entries];

  always_ff @(posedge clk_i) begin
    if (alloc_i) lap_model_q[base_tail] <= tail_lap_o;
  end

  a_alloc_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i && base_count != '0 |->
                   tail_lap_o == (lap_model_q[(32'(base_tail) + Entries - 1) % Entries] ^
                                  (base_tail == '0)))
  else $error("gz_ftq: entry %0d allocated out of lap", base_tail);

  a_alloc_block_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_block_i.lap == tail_lap_o)
  else $error("gz_ftq: block written to entry %0d without its lap", base_tail);

  a_fetch_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !restart_i && !rewind_i && pending_q != '0 |->
                   fetch_block_o.lap == lap_model_q[fetch_q])
  else $error("gz_ftq: fetch block %0d read with the wrong lap", fetch_q);

  // A copy that fetch holds stays less than a lap behind the head.
  a_copy_within_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   copy_valid_q && copy_passed |-> copy_lag != '0)
  else $error("gz_ftq: copy of entry %0d a whole lap behind the head", copy_idx_q);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_record_check
    a_record_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     record_valid_i[lane] |-> 32'(record_idx_i[lane]) < Entries)
    else $error("gz_ftq: outcome record index out of range");
  end
`endif

endmodule
