// Clock of the proofs, one edge per solver step

module cyb_formal_clock (
    output reg clk_o
);

  // The Verilog front end knows the solver's global clock, which the
  // SystemVerilog one does not, so an induction step can never stall it.
  initial clk_o = 1'b0;

  always @($global_clock) clk_o <= !clk_o;

endmodule
