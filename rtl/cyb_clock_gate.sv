// Clock gate, behavioural view
//
// The enable is captured while the clock is low, so the gated clock never
// glitches. The ASAP7 view in asap7/ maps this to the library's ICG cell.

module cyb_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic en_latched;

  always_latch begin
    if (!clk_i) en_latched = en_i | test_en_i;
  end

  assign clk_o = clk_i & en_latched;

endmodule
