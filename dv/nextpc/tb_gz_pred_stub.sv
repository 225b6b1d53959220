// =============================================================================
// tb_gz_pred_stub.sv: behavioural BTB and TAGE for the next-PC benches
// =============================================================================

module tb_gz_pred_stub
  import gz_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    input  gz_pred_req_t    req_i,
    output gz_btb_rsp_t     btb_rsp_o,
    output gz_tage_rsp_t    tage_rsp_o,
    output logic            tage_ready_o,
    input  gz_hist_update_t hist_update_i,
    input  gz_btb_train_t   btb_train_i,
    output logic            btb_train_ready_o,
    input  gz_ind_train_t   ind_train_i,
    output logic            ind_train_ready_o,
    input  gz_tage_train_t  tage_train_i,
    output logic            tage_train_ready_o
);

  // ===========================================================================
  // Program view
  // ===========================================================================

  // one branch of a line, as the BTB would hold it
  typedef struct {
    gz_half_off_t offset;
    gz_cfi_e      kind;
    gz_cfi_len_e  len;
    gz_vaddr_t    target;
  } branch_t;

  typedef logic [VaddrW-1:LineOffW] line_t;

  branch_t     lines     [line_t][$];
  logic  [1:0] directions[gz_vaddr_t];
  gz_vaddr_t   indirect  [gz_vaddr_t];

  int unsigned ready_delay;
  int unsigned train_ready_percent;
  int unsigned lost_percent;
  int unsigned serial;
  int unsigned flushes;
  int unsigned btb_writes;
  int unsigned ind_writes;
  int unsigned tage_writes;

  gz_btb_train_t  btb_trains [$];
  gz_ind_train_t  ind_trains [$];
  gz_tage_train_t tage_trains[$];

  // the histories given with each answer, by the PC and serial of its request
  gz_hist_t       given_hist [int unsigned];

  function automatic void clear_program();
    lines.delete();
    directions.delete();
    indirect.delete();
  endfunction

  function automatic void add_branch(input gz_vaddr_t pc, input gz_cfi_e kind,
                                     input gz_vaddr_t target, input gz_cfi_len_e len = CfiLen4);
    branch_t branch;
    branch.offset = pc[LineOffW-1:1];
    branch.kind   = kind;
    branch.len    = len;
    branch.target = target;
    lines[pc[VaddrW-1:LineOffW]].push_back(branch);
  endfunction

  // directions of the first and second conditional of a block start
  function automatic void set_directions(input gz_vaddr_t block_pc, input logic [1:0] taken);
    directions[block_pc] = taken;
  endfunction

  function automatic void set_indirect(input gz_vaddr_t block_pc, input gz_vaddr_t target);
    indirect[block_pc] = target;
  endfunction

  // settings from the test's plusargs
  initial begin
    if (!$value$plusargs("ready_delay=%d", ready_delay)) ready_delay = 0;
    train_ready_percent = $test$plusargs("slow_train") ? 40 : 100;
    if (!$value$plusargs("lost=%d", lost_percent)) lost_percent = 0;
  end

  // ===========================================================================
  // P1 and P2
  // ===========================================================================

  gz_pred_req_t p1_q;
  gz_pred_req_t p2_q;
  int unsigned  p1_serial;
  int unsigned  p2_serial;
  int unsigned  ready_count;

  // A bank lost to a training access hides its branches and sets the four
  // lost-way bits of its bank, as the BTB does. One draw a lookup.
  logic         p2_lost;
  logic         p2_lost_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q        <= '0;
      p2_q        <= '0;
      ready_count <= 0;
      serial      <= 0;
    end else begin
      p1_q <= req_i;
      p2_q <= p1_q;
      p1_serial <= serial;
      p2_serial <= p1_serial;
      p2_lost <= p1_q.valid && ($urandom_range(99) < lost_percent);
      p2_lost_bank <= 1'($urandom_range(1));
      if (req_i.valid) serial <= serial + 1;
      if (ready_count < ready_delay) ready_count <= ready_count + 1;
    end
  end

  assign tage_ready_o = ready_count >= ready_delay;

  // the sweep's hold on TAGE training is checked in the TAGE bench
  assign tage_train_ready_o = 1'b1;

  always_comb begin
    btb_rsp_o  = '0;
    tage_rsp_o = '0;
    if (p2_q.valid) begin
      int hits;
      hits = 0;
      btb_rsp_o.valid = 1'b1;
      btb_rsp_o.meta  = BtbMetaW'(p2_serial[7:0]);
      if (p2_lost) btb_rsp_o.meta[BtbHits+4*p2_lost_bank+:4] = 4'hF;
      if (lines.exists(p2_q.pc[VaddrW-1:LineOffW])) begin
        branch_t line_branches[$];
        line_branches = lines[p2_q.pc[VaddrW-1:LineOffW]];
        foreach (line_branches[index]) begin
          branch_t branch;
          branch = line_branches[index];
          if (hits < BtbHits && !(p2_lost && branch.offset[HalfOffW-1] == p2_lost_bank)) begin
            btb_rsp_o.slot[BtbHits-1-hits] = '{
                valid: 1'b1,
                offset: branch.offset,
                kind: branch.kind,
                len: branch.len,
                target: branch.target
            };
            hits++;
          end
        end
      end
      if (indirect.exists(p2_q.pc)) begin
        btb_rsp_o.ind_hit    = 1'b1;
        btb_rsp_o.ind_target = indirect[p2_q.pc];
      end
      tage_rsp_o.valid = 1'b1;
      if (directions.exists(p2_q.pc)) tage_rsp_o.taken = directions[p2_q.pc];
      tage_rsp_o.meta             = TageMetaW'(p2_serial);
      tage_rsp_o.hist.global_hist = {p2_q.pc, 32'(p2_serial), 32'h600d};
      tage_rsp_o.hist.path_hist   = PathHistW'(p2_serial);
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_q.valid) given_hist[p2_serial] = tage_rsp_o.hist;
  end

  // ===========================================================================
  // Training and flush records
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_train_ready_o <= 1'b1;
      ind_train_ready_o <= 1'b1;
      flushes           <= 0;
      btb_writes        <= 0;
      ind_writes        <= 0;
      tage_writes       <= 0;
    end else begin
      btb_train_ready_o <= $urandom_range(0, 99) < train_ready_percent;
      ind_train_ready_o <= $urandom_range(0, 99) < train_ready_percent;
      if (flush_i) flushes <= flushes + 1;
      if (btb_train_i.valid && btb_train_ready_o) begin
        btb_writes <= btb_writes + 1;
        btb_trains.push_back(btb_train_i);
      end
      if (ind_train_i.valid && ind_train_ready_o) begin
        ind_writes <= ind_writes + 1;
        ind_trains.push_back(ind_train_i);
      end
      if (tage_train_i.valid) begin
        tage_writes <= tage_writes + 1;
        tage_trains.push_back(tage_train_i);
      end
    end
  end

  // the serial of every history update is checked by the benches
  logic hist_seen;
  assign hist_seen = hist_update_i.valid;

endmodule
