// =============================================================================
// tb_gz_ref_decode.sv: reference decoder check against disassembly
// =============================================================================

module tb_gz_ref_decode;

  import gz_pkg::*;
  import gz_ref_decode_pkg::*;

  localparam int unsigned MinVectors = 300;

  int    file;
  int    checked;
  int    errors;
  string vectors;
  string kind;

  // ===========================================================================
  // Comparison
  // ===========================================================================

  task automatic check_field(input string name, input logic [63:0] seen,
                             input logic [63:0] expected, input string where);
    if (seen !== expected) begin
      errors++;
      if (errors <= 40) $display("MISMATCH %s %s: seen %h expected %h", where, name, seen, expected);
    end
  endtask

  task automatic check_single(input int file);
    logic [31:0] raw;
    logic [63:0] pc;
    string       op;
    logic [6:0]  rd;
    logic [6:0]  rs1;
    logic [6:0]  rs2;
    logic [6:0]  rs3;
    logic [63:0] imm;
    int          rm;
    int          aq;
    int          rl;
    int          exc;
    int          len;
    gz_uop_t     uop;
    string       where;
    logic [63:0] tval;

    if ($fscanf(file, "%h %h %s %h %h %h %h %h %d %d %d %d %d", raw, pc, op, rd, rs1, rs2, rs3,
                imm, rm, aq, rl, exc, len) != 13) begin
      errors++;
      $display("MISMATCH unparsed single vector after %0d checks", checked);
      return;
    end
    uop   = gz_ref_decode(raw, pc);
    where = $sformatf("%h at %h (%s)", raw, pc, op);
    tval  = (len == 2) ? {48'd0, raw[15:0]} : {32'd0, raw};

    if (uop.op.name() != op) begin
      errors++;
      if (errors <= 40) $display("MISMATCH %s op: seen %s", where, uop.op.name());
    end
    check_field("rd", 64'(uop.rd), 64'(rd), where);
    check_field("rs1", 64'(uop.rs1), 64'(rs1), where);
    check_field("rs2", 64'(uop.rs2), 64'(rs2), where);
    check_field("rs3", 64'(uop.rs3), 64'(rs3), where);
    check_field("imm", uop.imm, imm, where);
    check_field("rm", 64'(uop.rm), 64'(rm), where);
    check_field("aq", 64'(uop.aq), 64'(aq), where);
    check_field("rl", 64'(uop.rl), 64'(rl), where);
    check_field("exc_valid", 64'(uop.exc_valid), 64'(exc), where);
    check_field("exc_cause", 64'(uop.exc_cause), exc ? 64'(CauseIllegal) : 64'd0, where);
    check_field("exc_tval", uop.exc_tval, exc ? tval : 64'd0, where);
    check_field("len", 64'(uop.len), 64'(len), where);
    check_field("rvc", 64'(uop.rvc), 64'(len == 2), where);
    check_field("instr", 64'(uop.instr), tval, where);
    check_field("pc", uop.pc, pc, where);
    check_field("fused", 64'(uop.fused), 64'd0, where);
    check_field("pos", 64'(uop.pos), 64'd0, where);
    check_field("pred", {63'd0, uop.pred_taken} | uop.pred_target, 64'd0, where);
    check_field("taint", 64'(uop.taint), 64'd0, where);
    checked++;
  endtask

  task automatic check_pair(input int file);
    logic [31:0] first_raw;
    logic [31:0] second_raw;
    logic [63:0] pc;
    int          expected;
    string       op;
    logic [6:0]  rd;
    logic [6:0]  rs1;
    logic [63:0] imm;
    int          len;
    gz_uop_t     first;
    gz_uop_t     second;
    gz_uop_t     fused;
    logic        hit;
    string       where;

    if ($fscanf(file, "%h %h %h %d %s %h %h %h %d", first_raw, second_raw, pc, expected, op, rd,
                rs1, imm, len) != 9) begin
      errors++;
      $display("MISMATCH unparsed pair vector after %0d checks", checked);
      return;
    end
    first  = gz_ref_decode(first_raw, pc);
    second = gz_ref_decode(second_raw, pc + 64'(first.len));
    hit    = gz_ref_fuse(first, second, fused);
    where  = $sformatf("pair %h %h at %h", first_raw, second_raw, pc);

    check_field("fuse", 64'(hit), 64'(expected), where);
    if (hit && expected != 0) begin
      if (fused.op.name() != op) begin
        errors++;
        if (errors <= 40) $display("MISMATCH %s op: seen %s expected %s", where, fused.op.name(), op);
      end
      check_field("rd", 64'(fused.rd), 64'(rd), where);
      check_field("rs1", 64'(fused.rs1), 64'(rs1), where);
      check_field("rs2", 64'(fused.rs2), 64'd0, where);
      check_field("imm", fused.imm, imm, where);
      check_field("len", 64'(fused.len), 64'(len), where);
      check_field("fused", 64'(fused.fused), 64'd1, where);
      check_field("pc", fused.pc, pc, where);
      check_field("instr", 64'(fused.instr), 64'(first.instr), where);
      check_field("rvc", 64'(fused.rvc), 64'(first.rvc), where);
    end
    checked++;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    checked = 0;
    errors  = 0;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED: no +vectors=FILE");
      $fatal(1);
    end
    file = $fopen(vectors, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", vectors);
      $fatal(1);
    end

    while ($fscanf(file, "%s", kind) == 1) begin
      if (kind == "D") check_single(file);
      else if (kind == "F") check_pair(file);
      else begin
        errors++;
        $display("MISMATCH unknown vector kind %s", kind);
      end
    end
    $fclose(file);

    $display("checked %0d vectors, %0d mismatches", checked, errors);
    if (checked < MinVectors) begin
      $display("TEST FAILED: only %0d vectors, at least %0d expected", checked, MinVectors);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
