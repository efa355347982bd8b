// Replays a port trace of a unit's RTL test on its netlist and compares

`timescale 1ns / 1ps

module netlist_replay #(
    parameter int unsigned IN_WIDTH = 1,
    parameter int unsigned OUT_WIDTH = 1,
    // Benches that drive while the clock is high leave the next edge's
    // inputs in the trace beside the outputs that stand before that edge, so
    // the comparison then comes before the edge.
    parameter bit COMPARE_BEFORE_EDGE = 1'b0
) (
    output logic                 clk_o,
    output logic [ IN_WIDTH-1:0] in_o,
    output logic [OUT_WIDTH-1:0] expected_o,
    input  logic [OUT_WIDTH-1:0] out_i,
    input  logic [OUT_WIDTH-1:0] care_i
);

  // The active-low reset is the top bit of in_o.
  localparam int unsigned ReportLimit = 10;

  logic   [ IN_WIDTH-1:0] next_in;
  logic   [OUT_WIDTH-1:0] next_expected;
  logic   [OUT_WIDTH-1:0] difference;
  string                  name;
  string                  path;
  int                     file;
  int                     fields;
  longint                 cycles = 0;
  longint                 checked = 0;
  longint                 mismatches = 0;
  longint                 unknowns = 0;
  bit                     was_reset = 1'b0;
  bit                     released = 1'b0;
  bit                     bad_trace = 1'b0;
  bit                     pass;

  // +trace= names the trace and +name= the check. The trace holds one line
  // a clock cycle: the inputs of a rising edge, then the outputs that edge
  // produced in the RTL run, or the outputs just before it.
  initial begin
    clk_o      = 1'b0;
    in_o       = 'x;
    expected_o = 'x;
    if (!$value$plusargs("trace=%s", path)) $fatal(1, "no +trace= file");
    if (!$value$plusargs("name=%s", name)) name = "netlist_replay";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%s: cannot read %s", name, path);

    forever begin
      fields = $fscanf(file, "%h %h\n", next_in, next_expected);
      if (fields != 2) begin
        bad_trace = !$feof(file);
        break;
      end
      in_o       = next_in;
      expected_o = next_expected;
      #1;
      if (COMPARE_BEFORE_EDGE) compare();
      clk_o = 1'b1;
      #1;
      if (!COMPARE_BEFORE_EDGE) compare();
      clk_o = 1'b0;
    end
    $fclose(file);

    pass = !bad_trace && released && checked > 0 && mismatches == 0 && unknowns == 0;
    $display("%s: %0d cycles, %0d checked after reset, %0d mismatches, %0d with unknown bits",
             name, cycles, checked, mismatches, unknowns);
    if (bad_trace) $display("%s: unreadable line %0d in %s", name, cycles + 1, path);
    if (!released) $display("%s: the trace never leaves reset", name);
    if (pass) begin
      $display("PASS %s", name);
    end else begin
      $error("FAIL %s", name);
    end
    $finish;
  end

  // The bits of care_i must be known and equal to the RTL's, from the first
  // edge after the reset has released. Other bits are not compared, because
  // synthesis may merge registers or tie one to a constant, where the RTL
  // register still holds its random start value.
  task automatic compare();
    cycles++;
    if (in_o[IN_WIDTH-1] === 1'b0) was_reset = 1'b1;
    if (was_reset && in_o[IN_WIDTH-1] === 1'b1) released = 1'b1;
    if (!released) return;

    checked++;
    if ($isunknown(out_i & care_i)) begin
      unknowns++;
      if (mismatches + unknowns <= ReportLimit) begin
        $display("%s: cycle %0d: output bit %0d unknown", name, cycles, first_unknown(
                 out_i & care_i));
      end
    end else if ((out_i & care_i) != (expected_o & care_i)) begin
      difference = (out_i ^ expected_o) & care_i;
      mismatches++;
      if (mismatches + unknowns <= ReportLimit) begin
        $display("%s: cycle %0d: output bit %0d differs from the RTL", name, cycles, first_set(
                 difference));
      end
    end
  endtask

  function automatic int first_set(input logic [OUT_WIDTH-1:0] value);
    for (int i = 0; i < OUT_WIDTH; i++) begin
      if (value[i] === 1'b1) return i;
    end
    return -1;
  endfunction

  function automatic int first_unknown(input logic [OUT_WIDTH-1:0] value);
    for (int i = 0; i < OUT_WIDTH; i++) begin
      if ($isunknown(value[i])) return i;
    end
    return -1;
  endfunction

endmodule
