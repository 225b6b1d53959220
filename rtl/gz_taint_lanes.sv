// =============================================================================
// gz_taint_lanes.sv: taint propagation across one bundle
// =============================================================================

// A lane's result depends on the results of the older lanes that wrote its
// sources. Those dependencies form a graph that is closed by repeated squaring,
// so the compares and the map lookups run in parallel and no lane waits on a
// ripple through every older lane.
module gz_taint_lanes #(
    parameter  gz_pkg::gz_cfg_t Cfg      = gz_pkg::GzCfg,
    parameter  type             bundle_t = gz_pkg::gz_bundle_t,
    parameter  int unsigned     RegCount = 32,
    localparam int unsigned     Lanes    = Cfg.DeliverWidth,
    localparam int unsigned     MapW     = 2 * RegCount
) (
    input  bundle_t             bundle_i,
    input  logic    [Lanes-1:0] force_i,
    input  logic    [ MapW-1:0] map_i,
    output logic    [Lanes-1:0] taint_o,
    output logic    [Lanes-1:0] rs1_taint_o
);

  import gz_pkg::*;

  localparam int unsigned RegW = $clog2(RegCount);
  localparam int unsigned Sources = 3;
  localparam int unsigned Steps = (Lanes > 1) ? $clog2(Lanes) : 1;

  typedef logic [RegW:0] map_idx_t;
  typedef logic [$clog2(Lanes)-1:0] lane_idx_t;

  // ===========================================================================
  // Operand classes
  // ===========================================================================

  function automatic logic tracked(input gz_reg_t register);
    return register.valid && (register.fp || register.idx != '0);
  endfunction

  function automatic map_idx_t map_index(input logic fp, input logic [RegIdxW-1:0] idx);
    return {fp, idx[RegW-1:0]};
  endfunction

  function automatic logic [Lanes-1:0] column(input logic [Lanes-1:0][Lanes-1:0] matrix,
                                              input lane_idx_t index);
    logic [Lanes-1:0] bits;
    for (int row = 0; row < Lanes; row++) bits[row] = matrix[row][index];
    return bits;
  endfunction

  // immediates and link values
  function automatic logic never_tainted(input gz_op_e op);
    return op inside {OpLui, OpAuipc, OpLuiAddi, OpJal, OpJalr, OpAuipcJalr};
  endfunction

  // ===========================================================================
  // Lane operands
  // ===========================================================================

  logic     [Lanes-1:0]              writes;
  map_idx_t [Lanes-1:0]              dest;
  logic     [Lanes-1:0]              never;
  logic     [Lanes-1:0]              forced;
  logic     [Lanes-1:0][Sources-1:0] source_valid;
  map_idx_t [Lanes-1:0][Sources-1:0] source;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      writes[lane]          = bundle_i.valid[lane] && tracked(bundle_i.uop[lane].rd);
      dest[lane]            = map_index(bundle_i.uop[lane].rd.fp, bundle_i.uop[lane].rd.idx);
      never[lane]           = never_tainted(bundle_i.uop[lane].op);
      forced[lane]          = force_i[lane];
      source_valid[lane][0] = tracked(bundle_i.uop[lane].rs1);
      source_valid[lane][1] = tracked(bundle_i.uop[lane].rs2);
      source_valid[lane][2] = tracked(bundle_i.uop[lane].rs3);
      source[lane][0]       = map_index(bundle_i.uop[lane].rs1.fp, bundle_i.uop[lane].rs1.idx);
      source[lane][1]       = map_index(bundle_i.uop[lane].rs2.fp, bundle_i.uop[lane].rs2.idx);
      source[lane][2]       = map_index(bundle_i.uop[lane].rs3.fp, bundle_i.uop[lane].rs3.idx);
    end
  end

  // ===========================================================================
  // Nearest older writer of each source
  // ===========================================================================

  logic [Lanes-1:0][Sources-1:0][Lanes-1:0] match;
  logic [Lanes-1:0][Sources-1:0][Lanes-1:0] writer;
  logic [Lanes-1:0]                         from_map;

  // Each writer bit is its own match masked by the NOR of the younger
  // matches, so no priority chain forms across the lanes.
  always_comb begin
    match    = '0;
    writer   = '0;
    from_map = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int src = 0; src < Sources; src++) begin
        for (int older = 0; older < lane; older++) begin
          match[lane][src][older] = source_valid[lane][src] && writes[older] &&
              dest[older] == source[lane][src];
        end
        for (int older = 0; older < lane; older++) begin
          logic [Lanes-1:0] younger;
          younger = '0;
          for (int between = older + 1; between < lane; between++) younger[between] = 1'b1;
          writer[lane][src][older] = match[lane][src][older] && !(|(match[lane][src] & younger));
        end
        if (source_valid[lane][src] && !(|match[lane][src]) && map_i[source[lane][src]])
          from_map[lane] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Dependency closure
  // ===========================================================================

  // Row lane of reach holds the older lanes whose results flow into its own.
  logic [Lanes-1:0]            local_taint;
  logic [Lanes-1:0][Lanes-1:0] reach       [Steps+1];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      local_taint[lane] = forced[lane] || (!never[lane] && from_map[lane]);
      for (int older = 0; older < Lanes; older++) begin
        reach[0][lane][older] = !never[lane] && (writer[lane][0][older] ||
                                                 writer[lane][1][older] ||
                                                 writer[lane][2][older]);
      end
    end
    for (int step = 0; step < Steps; step++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int older = 0; older < Lanes; older++) begin
          reach[step+1][lane][older] = reach[step][lane][older] ||
              |(reach[step][lane] & column(reach[step], lane_idx_t'(older)));
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++)
    taint_o[lane] = bundle_i.valid[lane] && (local_taint[lane] || |(reach[Steps][lane] & local_taint));
  end

  // address register of each lane, for the fence guard
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      rs1_taint_o[lane] = bundle_i.valid[lane] && source_valid[lane][0] &&
          ((!(|match[lane][0]) && map_i[source[lane][0]]) || |(writer[lane][0] & taint_o));
    end
  end

endmodule
