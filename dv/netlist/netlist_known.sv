// Fails the run when a netlist's control outputs are unknown after reset

module netlist_known #(
    parameter int unsigned WIDTH = 1,
    parameter string NAME = "netlist"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] value_i
);

  // Checked from the first edge after the unit's reset has released
  logic released_q = 1'b0;
  logic seen_release = 1'b0;

  always @(posedge clk_i) begin
    if (released_q && $isunknown(value_i)) begin
      $error("%s: control output unknown after reset: %h", NAME, value_i);
    end
    released_q <= (rst_ni === 1'b1);
    if (rst_ni === 1'b1) seen_release <= 1'b1;
  end

  final begin
    if (!seen_release) $error("%s: never left reset", NAME);
  end

endmodule
