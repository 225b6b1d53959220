// =============================================================================
// ifetch_l2_model.sv: L2 model with out-of-order beats and snoops
// =============================================================================

module ifetch_l2_model #(
    parameter gz_pkg::gz_cfg_t Cfg = gz_pkg::GzCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  gz_pkg::gz_l2_req_t l2_req_i,
    output logic               l2_req_ready_o,
    output gz_pkg::gz_l2_rsp_t l2_rsp_o,
    output gz_pkg::gz_snoop_t  snoop_o,
    input  logic               snoop_ready_i,
    output logic               failed_o
);

  import gz_pkg::*;
  import ifetch_mem_pkg::*;

  localparam int unsigned Ids = Cfg.MissEntries;

  typedef struct {
    bit          busy;
    gz_pline_t   line;
    int unsigned version;
    logic [1:0]  error;
    int unsigned beats_sent;
    longint      due;
  } pending_t;

  pending_t  pending[Ids];
  gz_pline_t recent [  $];
  gz_pline_t snooped[  $];

  // The image changes half a cycle after the snoop is taken, so a block
  // accepted in the snoop's own cycle may still see the old line.
  always @(negedge clk_i) begin
    while (snooped.size() != 0) bump(snooped.pop_front());
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(Ids); i++) pending[i].busy <= 0;
      l2_req_ready_o <= 1'b0;
      l2_rsp_o       <= '0;
      snoop_o        <= '0;
      failed_o       <= 1'b0;
    end else begin
      // request accepted in the cycle that ended
      if (l2_req_i.valid && l2_req_ready_o) begin
        int unsigned id;
        id = int'(l2_req_i.id);
        if (pending[id].busy) begin
          $display("TEST FAILED: L2 ID %0d reused while pending", id);
          failed_o <= 1'b1;
        end
        pending[id].busy <= 1;
        pending[id].line <= l2_req_i.line;
        pending[id].version <= version_of(l2_req_i.line);
        pending[id].beats_sent <= 0;
        pending[id].due <= cycle + longint'(l2_lat_min) + longint'($urandom_range(
            l2_lat_max - l2_lat_min
        ));
        pending[id].error <= '0;
        if (error_next.exists(l2_req_i.line) && error_next[l2_req_i.line] > 0) begin
          pending[id].error <= 2'b11;
          if (error_beats_next.exists(l2_req_i.line)) begin
            pending[id].error <= error_beats_next[l2_req_i.line];
            error_beats_next.delete(l2_req_i.line);
          end
          error_next[l2_req_i.line] = error_next[l2_req_i.line] - 1;
        end else if ($urandom_range(99) < l2_error_pct) begin
          pending[id].error <= l2_error_split ? 2'($urandom_range(3, 1)) : 2'b11;
        end
        if (request_count.exists(l2_req_i.line)) begin
          request_count[l2_req_i.line] = request_count[l2_req_i.line] + 1;
        end else begin
          request_count[l2_req_i.line] = 1;
        end
        recent.push_back(l2_req_i.line);
        if (recent.size() > 16) void'(recent.pop_front());
      end
      l2_req_ready_o <= $urandom_range(99) < l2_ready_pct;

      // one beat a cycle from any ID that is due, low half first
      l2_rsp_o.valid <= 1'b0;
      begin
        int unsigned start;
        bit          sent;
        start = $urandom_range(Ids - 1);
        sent  = 0;
        // a beat let out by a directed test goes first, in the cycle it names
        for (int k = 0; k < 2 * int'(Ids); k++) begin
          int unsigned id;
          bit          due;
          bit          held;
          id   = (start + k) % Ids;
          held = beats_allowed.exists(pending[id].line);
          due  = !held && pending[id].due <= cycle && k >= int'(Ids);
          if (held) due = pending[id].beats_sent < beats_allowed[pending[id].line] && k < int'(Ids);
          if (!sent && pending[id].busy && due &&
              !(l2_req_i.valid && l2_req_ready_o && int'(l2_req_i.id) == id)) begin
            sent = 1;
            l2_rsp_o.valid <= 1'b1;
            l2_rsp_o.id <= L2IdW'(id);
            l2_rsp_o.beat <= pending[id].beats_sent[0];
            l2_rsp_o.error <= pending[id].error[pending[id].beats_sent[0]];
            l2_rsp_o.data <= pending[id].error[pending[id].beats_sent[0]] ? {WindowBits{1'b1}} :
                beat_data(pending[id].line, pending[id].beats_sent[0], pending[id].version);
            if (pending[id].error[pending[id].beats_sent[0]]) begin
              error_half_last[{pending[id].line, pending[id].beats_sent[0]}] = cycle + 1;
            end
            if (pending[id].error[0]) begin
              if (!error_low_open.exists(pending[id].line)) error_low_open[pending[id].line] = 0;
              if (pending[id].beats_sent == 0) begin
                error_low_open[pending[id].line] = error_low_open[pending[id].line] + 1;
              end else begin
                error_low_open[pending[id].line] = error_low_open[pending[id].line] - 1;
              end
            end
            // an errored line counts from its first beat to its last
            if (pending[id].error != '0) begin
              error_last_beat[pending[id].line] = cycle + 1;
              if (!error_pending.exists(pending[id].line)) error_pending[pending[id].line] = 0;
              if (pending[id].beats_sent == 0) begin
                error_pending[pending[id].line] = error_pending[pending[id].line] + 1;
              end else begin
                error_pending[pending[id].line] = error_pending[pending[id].line] - 1;
              end
            end
            if (pending[id].beats_sent == 1) begin
              pending[id].busy <= 0;
            end else begin
              pending[id].beats_sent <= 1;
              pending[id].due        <= cycle + longint'($urandom_range(3));
            end
          end
        end
      end

      // snoops on recent lines, often ones still pending
      if (snoop_o.valid && snoop_ready_i) begin
        snooped.push_back(snoop_o.line);
        snoop_o.valid <= 1'b0;
      end else if (!snoop_o.valid) begin
        if (snoop_now.size() > 0) begin
          snoop_o.valid <= 1'b1;
          snoop_o.line  <= snoop_now.pop_front();
        end else if (recent.size() > 0 && $urandom_range(999) < snoop_pct) begin
          snoop_o.valid <= 1'b1;
          snoop_o.line  <= recent[$urandom_range(recent.size()-1)];
        end
      end
    end
  end

endmodule
