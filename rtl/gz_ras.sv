// =============================================================================
// gz_ras.sv: return stacks for U, S and M
// =============================================================================

module gz_ras #(
    parameter  gz_pkg::gz_cfg_t Cfg    = gz_pkg::GzCfg,
    localparam int unsigned     Depth  = Cfg.RasDepth,
    localparam int unsigned     PtrW   = $clog2(Cfg.RasDepth),
    localparam int unsigned     CountW = $clog2(Cfg.RasDepth + 1),
    localparam int unsigned     EpochW = gz_pkg::RasEpochW
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // every count to zero, and a new clear epoch
    input logic clear_i,

    // repair from a checkpoint, then the cut block's own action
    input logic                            repair_i,
    input gz_pkg::gz_priv_e                repair_priv_i,
    input logic               [  PtrW-1:0] repair_top_i,
    input logic               [CountW-1:0] repair_count_i,
    input gz_pkg::gz_vaddr_t               repair_value_i,
    input logic               [EpochW-1:0] repair_epoch_i,
    input gz_pkg::gz_ras_op_e              repair_op_i,
    input gz_pkg::gz_vaddr_t               repair_link_i,

    // P0 state and action of the allocated block
    input  gz_pkg::gz_priv_e                priv_i,
    input  logic                            op_valid_i,
    input  gz_pkg::gz_ras_op_e              op_i,
    input  gz_pkg::gz_vaddr_t               link_i,
    output logic               [  PtrW-1:0] top_o,
    output logic               [CountW-1:0] count_o,
    output gz_pkg::gz_vaddr_t               value_o,
    output logic               [EpochW-1:0] epoch_o
);

  import gz_pkg::*;

  localparam int unsigned Stacks = 3;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [EpochW-1:0] epoch_t;

  // U, S and M use stacks 0, 1 and 2
  function automatic int unsigned stack_of(input gz_priv_e priv);
    case (priv)
      PrivU:   return 0;
      PrivS:   return 1;
      default: return 2;
    endcase
  endfunction

  function automatic count_t count_up(input count_t count);
    return (count == count_t'(Depth)) ? count : count + 1'b1;
  endfunction

  function automatic count_t count_down(input count_t count);
    return (count == '0) ? count : count - 1'b1;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  // value_q is a copy of the top entry, kept so P0 reads a return target
  // without the 32-way entry select.
  gz_vaddr_t              entry_q [Stacks][Depth];
  ptr_t      [Stacks-1:0] top_q;
  count_t    [Stacks-1:0] count_q;
  gz_vaddr_t [Stacks-1:0] value_q;
  epoch_t                 epoch_q;

  // ===========================================================================
  // Rows
  // ===========================================================================

  // The checkpoint's top pointer is decoded once, and the rows next to it are
  // rotations of that decode, so the entry writes need no pointer add.
  typedef logic [Depth-1:0] row_t;

  function automatic row_t rotate_up(input row_t row);
    return {row[Depth-2:0], row[Depth-1]};
  endfunction

  function automatic row_t rotate_down(input row_t row);
    return {row[0], row[Depth-1:1]};
  endfunction

  row_t repair_row;
  row_t repair_push_row;

  always_comb begin
    repair_row      = row_t'(1) << repair_top_i;
    repair_push_row = rotate_up(repair_row);
  end

  // The entry under each row, so that the read of a repaired pop indexes it
  // with the checkpoint's top pointer and no subtract lies between
  // repair_top_i and value_o.
  logic      [Stacks-1:0] repair_here;
  gz_vaddr_t              entry_minus_one[Stacks][Depth];

  always_comb begin
    for (int stack = 0; stack < Stacks; stack++) begin
      repair_here[stack] = repair_i && stack_of(repair_priv_i) == stack;
      for (int entry = 0; entry < Depth; entry++) begin
        entry_minus_one[stack][entry] = entry_q[stack][(entry+Depth-1)%Depth];
      end
    end
  end

  // Two entry reads a stack: the new top of a repaired pop, which feeds
  // value_o, and the entry under the base top, which only a P0 pop loads
  // into value_q. The second picks its pointer first, so the checkpoint's
  // top pointer drives the select of one read only.
  gz_vaddr_t [Stacks-1:0] pop_read;
  gz_vaddr_t [Stacks-1:0] below_read;

  always_comb begin
    for (int stack = 0; stack < Stacks; stack++) begin
      ptr_t below;
      below = ptr_t'(top_q[stack] - 1'b1);
      if (repair_here[stack]) begin
        below = (repair_op_i == RasPop) ? ptr_t'(repair_top_i - ptr_t'(2)) :
            ptr_t'(repair_top_i - 1'b1);
      end
      pop_read[stack]   = entry_minus_one[stack][repair_top_i];
      below_read[stack] = entry_q[stack][below];
    end
  end

  // ===========================================================================
  // Repair
  // ===========================================================================

  // Every checkpoint carries the epoch it was taken in, and each clear starts
  // a new one. A checkpoint from an older epoch restores an empty stack, so a
  // repair in the cycles after a domain switch's clear cannot bring back the
  // links of the previous domain.
  logic   stale;
  count_t repair_count;

  assign stale        = repair_epoch_i != epoch_q;
  assign repair_count = stale ? count_t'(0) : repair_count_i;

  // The base state of each stack for this cycle: the repaired state for the
  // stack being repaired, otherwise the stored one. below is the entry under
  // the top, which a pop at P0 makes the new top.
  ptr_t      [Stacks-1:0] base_top;
  count_t    [Stacks-1:0] base_count;
  gz_vaddr_t [Stacks-1:0] base_value;
  gz_vaddr_t [Stacks-1:0] base_below;

  always_comb begin
    for (int stack = 0; stack < Stacks; stack++) begin
      base_top[stack]   = top_q[stack];
      base_count[stack] = count_q[stack];
      base_value[stack] = value_q[stack];
      base_below[stack] = below_read[stack];

      if (repair_here[stack]) begin
        case (repair_op_i)
          RasPush: begin
            base_top[stack]   = repair_top_i + 1'b1;
            base_count[stack] = count_up(repair_count);
            base_value[stack] = repair_link_i;
            base_below[stack] = repair_value_i;
          end
          RasPop: begin
            base_top[stack]   = repair_top_i - 1'b1;
            base_count[stack] = count_down(repair_count);
            base_value[stack] = pop_read[stack];
          end
          RasPopPush: begin
            base_top[stack]   = repair_top_i;
            base_count[stack] = (repair_count == '0) ? count_t'(1) : repair_count;
            base_value[stack] = repair_link_i;
          end
          default: begin
            base_top[stack]   = repair_top_i;
            base_count[stack] = repair_count;
            base_value[stack] = repair_value_i;
          end
        endcase
      end

      if (clear_i) base_count[stack] = '0;
    end
  end

  // ===========================================================================
  // P0 action
  // ===========================================================================

  ptr_t      [Stacks-1:0] next_top;
  count_t    [Stacks-1:0] next_count;
  gz_vaddr_t [Stacks-1:0] next_value;
  logic      [Stacks-1:0] op_here;

  always_comb begin
    for (int stack = 0; stack < Stacks; stack++) begin
      op_here[stack]    = op_valid_i && stack_of(priv_i) == stack;
      next_top[stack]   = base_top[stack];
      next_count[stack] = base_count[stack];
      next_value[stack] = base_value[stack];
      if (op_here[stack]) begin
        case (op_i)
          RasPush: begin
            next_top[stack]   = base_top[stack] + 1'b1;
            next_count[stack] = count_up(base_count[stack]);
            next_value[stack] = link_i;
          end
          RasPop: begin
            next_top[stack]   = base_top[stack] - 1'b1;
            next_count[stack] = count_down(base_count[stack]);
            next_value[stack] = base_below[stack];
          end
          RasPopPush: begin
            next_count[stack] = (base_count[stack] == '0) ? count_t'(1) : base_count[stack];
            next_value[stack] = link_i;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_q   <= '0;
      count_q <= '0;
      value_q <= '0;
      epoch_q <= '0;
    end else begin
      top_q   <= next_top;
      count_q <= next_count;
      value_q <= next_value;
      if (clear_i) epoch_q <= epoch_q + 1'b1;
    end
  end

  // ===========================================================================
  // Entry writes
  // ===========================================================================

  // The written rows are kept one-hot. Each candidate row is the checkpoint's
  // or the stored top decoded once and rotated, and the actions only pick
  // one, so no pointer add lies ahead of the row decode.
  row_t [Stacks-1:0] base_row;
  row_t [Stacks-1:0] op_row;

  always_comb begin
    for (int stack = 0; stack < Stacks; stack++) begin
      base_row[stack] = row_t'(1) << top_q[stack];
      if (repair_here[stack]) begin
        case (repair_op_i)
          RasPush: base_row[stack] = repair_push_row;
          RasPop:  base_row[stack] = rotate_down(repair_row);
          default: base_row[stack] = repair_row;
        endcase
      end
      op_row[stack] = (op_i == RasPush) ? rotate_up(base_row[stack]) : base_row[stack];
    end
  end

  // Entries need no reset, because the count says which are live. A pop of
  // an empty stack still moves the top pointer, which is harmless because no
  // entry is live, and keeps the count out of the pointer path.
  //
  // The repair data of a row is picked early from the checkpoint's row, and
  // the late enables and P0 pick then drive the 64 bits of a row side by
  // side. The P0 push of a cycle wins over its repair writes.
  gz_vaddr_t [ Depth-1:0]            repair_data;
  logic      [Stacks-1:0][Depth-1:0] write_row;
  logic      [Stacks-1:0][Depth-1:0] link_row;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      repair_data[entry] = (repair_row[entry] && repair_op_i != RasPopPush) ? repair_value_i :
          repair_link_i;
    end
    for (int stack = 0; stack < Stacks; stack++) begin
      for (int entry = 0; entry < Depth; entry++) begin
        link_row[stack][entry] = op_here[stack] && (op_i == RasPush || op_i == RasPopPush) &&
            op_row[stack][entry];
        write_row[stack][entry] = link_row[stack][entry] || (repair_here[stack] &&
            (repair_row[entry] || (repair_op_i == RasPush && repair_push_row[entry])));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stack = 0; stack < Stacks; stack++) begin
      for (int entry = 0; entry < Depth; entry++) begin
        if (write_row[stack][entry]) begin
          entry_q[stack][entry] <= link_row[stack][entry] ? link_i : repair_data[entry];
        end
      end
    end
  end

  // ===========================================================================
  // P0 outputs
  // ===========================================================================

  // The entry read of a repaired pop is the latest input of value_o, so it
  // joins last, and the other sources are selected beside it.
  gz_vaddr_t other_value;
  logic      pop_at_p0;

  always_comb begin
    other_value = value_q[stack_of(priv_i)];
    pop_at_p0   = 1'b0;
    if (repair_here[stack_of(priv_i)]) begin
      case (repair_op_i)
        RasPush, RasPopPush: other_value = repair_link_i;
        RasPop: begin
          other_value = '0;
          pop_at_p0   = 1'b1;
        end
        default:             other_value = repair_value_i;
      endcase
    end

    top_o   = base_top[stack_of(priv_i)];
    count_o = base_count[stack_of(priv_i)];
    value_o = other_value | (pop_read[stack_of(priv_i)] & {$bits(gz_vaddr_t) {pop_at_p0}});
    epoch_o = epoch_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar stack = 0; stack < Stacks; stack++) begin : g_stack_check
    a_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[stack] <= count_t'(Depth))
    else $error("gz_ras: stack %0d count %0d past the depth", stack, count_q[stack]);

    a_value_is_top :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count_q[stack] != '0 |-> value_q[stack] == entry_q[stack][top_q[stack]])
    else $error("gz_ras: stack %0d top copy differs from its entry", stack);
  end

  for (genvar stack = 0; stack < Stacks; stack++) begin : g_row_check
    a_op_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     op_here[stack] && (op_i == RasPush || op_i == RasPopPush) |->
                     op_row[stack] == row_t'(row_t'(1) << next_top[stack]))
    else $error("gz_ras: stack %0d push row disagrees with the top pointer", stack);
  end

  a_repair_priv_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_i |-> !$isunknown(
      repair_priv_i
  ) && repair_priv_i != gz_priv_e'(2))
  else $error("gz_ras: repair of an unknown privilege");

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, repair_i, op_valid_i}
  ))
  else $error("gz_ras: control input unknown");
`endif

endmodule
