// Clock gate, behavioural view (asap7/ holds the library cell view)

`include "cyb_assert.svh"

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

  // Assertions

`ifndef SYNTHESIS
  // A latch change in the high phase would cut or stretch a gated pulse. Time
  // zero is skipped, because the simulator settles power-up values there in
  // any order.
  always @(en_latched) begin
    if ($time != 0) begin
      LatchedWhileLow :
      assert (clk_i !== 1'b1)
      else $error("%m: LatchedWhileLow");
    end
  end
`endif

  `CYB_ASSERT(OpenAtRise, en_latched === (en_i | test_en_i), clk_i, 1'b1)

endmodule
