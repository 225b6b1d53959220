// =============================================================================
// gz_uq_csr.sv: policy CSRs
// =============================================================================

// One access is accepted a cycle and answered on the next. A write answers
// with the value the register held before it.
module gz_uq_csr #(
    // No size of the configuration applies to the policy registers.
    /* verilator lint_off UNUSEDPARAM */
    parameter gz_pkg::gz_cfg_t Cfg         = gz_pkg::GzCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type             csr_req_t   = gz_pkg::gz_csr_req_t,
    parameter type             csr_rsp_t   = gz_pkg::gz_csr_rsp_t,
    parameter type             policy_t    = gz_pkg::gz_policy_t,
    parameter type             flush_req_t = gz_pkg::gz_flush_req_t
) (
    input logic clk_i,
    // The reset also disables the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  csr_req_t csr_req_i,
    output logic     csr_req_ready_o,
    output csr_rsp_t csr_rsp_o,

    output policy_t    policy_o,
    output flush_req_t flush_req_o
);

  import gz_pkg::*;

  // ===========================================================================
  // Register layout
  // ===========================================================================

  localparam int unsigned FenceUBit = 0;
  localparam int unsigned FenceSBit = 2;
  localparam int unsigned FenceMBit = 4;
  localparam int unsigned TaintTrapArgsBit = 8;
  localparam int unsigned TaintLoadBit = 9;
  localparam int unsigned DeferredFillBit = 16;
  localparam int unsigned FlushPredBit = 24;
  localparam int unsigned FlushUopcBit = 25;

  localparam int unsigned FlushUopcWrBit = 0;
  localparam int unsigned FlushPredWrBit = 1;
  localparam int unsigned FlushItlbWrBit = 2;

  localparam logic [1:0] FenceKeep = 2'd3;
  localparam logic [31:0] TaintArgReset = 32'h0003_FC00;

  // ===========================================================================
  // Registers
  // ===========================================================================

  gz_fence_e             fence_u_q;
  gz_fence_e             fence_s_q;
  gz_fence_e             fence_m_q;
  logic                  taint_trap_args_q;
  logic                  taint_load_q;
  logic                  deferred_fill_q;
  logic                  flush_pred_q;
  logic                  flush_uopc_q;
  gz_domain_t            domain_q;
  logic       [    31:1] taint_arg_q;

  // ===========================================================================
  // Read values
  // ===========================================================================

  logic                  accept;
  logic                  known;
  logic       [XLen-1:0] value;

  always_comb begin
    accept = csr_req_i.valid && csr_req_ready_o;
    known  = 1'b1;
    value  = '0;
    case (csr_req_i.addr)
      CsrPolicy: begin
        value[FenceUBit+:2]     = fence_u_q;
        value[FenceSBit+:2]     = fence_s_q;
        value[FenceMBit+:2]     = fence_m_q;
        value[TaintTrapArgsBit] = taint_trap_args_q;
        value[TaintLoadBit]     = taint_load_q;
        value[DeferredFillBit]  = deferred_fill_q;
        value[FlushPredBit]     = flush_pred_q;
        value[FlushUopcBit]     = flush_uopc_q;
      end
      CsrDomain:   value[DomainW-1:0] = domain_q;
      CsrTaintArg: value[31:1] = taint_arg_q;
      CsrFlush:    value = '0;
      default:     known = 1'b0;
    endcase
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  function automatic gz_fence_e fence_write(input gz_fence_e old, input logic [1:0] field);
    return (field == FenceKeep) ? old : gz_fence_e'(field);
  endfunction

  logic write;
  assign write = accept && csr_req_i.write && known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_u_q         <= FenceOff;
      fence_s_q         <= FenceOff;
      fence_m_q         <= FenceOff;
      taint_trap_args_q <= 1'b0;
      taint_load_q      <= 1'b0;
      deferred_fill_q   <= 1'b1;
      flush_pred_q      <= 1'b0;
      flush_uopc_q      <= 1'b0;
      domain_q          <= '0;
      taint_arg_q       <= TaintArgReset[31:1];
      csr_rsp_o         <= '0;
      flush_req_o       <= '0;
    end else begin
      csr_rsp_o.valid <= accept;
      csr_rsp_o.error <= accept && !known;
      csr_rsp_o.rdata <= accept ? value : '0;

      flush_req_o     <= '0;

      if (write) begin
        case (csr_req_i.addr)
          CsrPolicy: begin
            fence_u_q         <= fence_write(fence_u_q, csr_req_i.wdata[FenceUBit+:2]);
            fence_s_q         <= fence_write(fence_s_q, csr_req_i.wdata[FenceSBit+:2]);
            fence_m_q         <= fence_write(fence_m_q, csr_req_i.wdata[FenceMBit+:2]);
            taint_trap_args_q <= csr_req_i.wdata[TaintTrapArgsBit];
            taint_load_q      <= csr_req_i.wdata[TaintLoadBit];
            deferred_fill_q   <= csr_req_i.wdata[DeferredFillBit];
            flush_pred_q      <= csr_req_i.wdata[FlushPredBit];
            flush_uopc_q      <= csr_req_i.wdata[FlushUopcBit];
          end
          CsrDomain: begin
            domain_q                  <= csr_req_i.wdata[DomainW-1:0];
            flush_req_o.domain_switch <= csr_req_i.wdata[DomainW-1:0] != domain_q;
          end
          CsrTaintArg: taint_arg_q <= csr_req_i.wdata[31:1];
          CsrFlush: begin
            flush_req_o.uopc <= csr_req_i.wdata[FlushUopcWrBit];
            flush_req_o.pred <= csr_req_i.wdata[FlushPredWrBit];
            flush_req_o.itlb <= csr_req_i.wdata[FlushItlbWrBit];
          end
          default:     ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Ready follows the reset itself, so a request is accepted in the first
  // cycle after reset and never during it.
  assign csr_req_ready_o = rst_ni;

  always_comb begin
    policy_o                      = '0;
    policy_o.fence_u              = fence_u_q;
    policy_o.fence_s              = fence_s_q;
    policy_o.fence_m              = fence_m_q;
    policy_o.taint_trap_args      = taint_trap_args_q;
    policy_o.taint_untrusted_load = taint_load_q;
    policy_o.deferred_fill        = deferred_fill_q;
    policy_o.flush_pred_on_switch = flush_pred_q;
    policy_o.flush_uopc_on_switch = flush_uopc_q;
    policy_o.domain               = domain_q;
    policy_o.taint_arg_mask       = {taint_arg_q, 1'b0};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_response_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> csr_rsp_o.valid)
  else $error("gz_uq_csr: no response after an accepted request");

  a_no_unrequested_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept |=> !csr_rsp_o.valid)
  else $error("gz_uq_csr: response without a request");

  a_fence_not_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fence_u_q != FenceKeep && fence_s_q != FenceKeep && fence_m_q != FenceKeep)
  else $error("gz_uq_csr: fence field holds the reserved value");

  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(csr_req_i.valid))
  else $error("gz_uq_csr: request valid unknown");
`endif

endmodule
