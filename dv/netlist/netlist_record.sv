// Port trace of a unit in its RTL unit test, for the replay on its netlist

module netlist_record #(
    parameter int unsigned IN_WIDTH = 1,
    parameter int unsigned OUT_WIDTH = 1,
    parameter string PATH = "ports.trace",
    // Benches that drive while the clock is high start with a rising edge,
    // whose inputs (often the reset) would be lost, so that edge gets a line
    // of its own.
    parameter bit FIRST_EDGE = 1'b0
) (
    input logic                 clk_i,
    input logic [ IN_WIDTH-1:0] in_i,
    input logic [OUT_WIDTH-1:0] out_i
);

  // The file goes to the working folder, because the unit benches do not
  // pass their plusargs to the model's own context.
  int file = 0;

  initial begin
    file = $fopen(PATH, "w");
    if (file == 0) $fatal(1, "cannot write %s", PATH);
  end

  // The benches change inputs only while the clock is low, so at the falling
  // edge the inputs are those of the last rising edge and the outputs are
  // the ones that edge produced.
  always @(negedge clk_i) begin
    $fwrite(file, "%h %h\n", in_i, out_i);
  end

  bit edge_seen = 1'b0;

  always @(posedge clk_i) begin
    if (FIRST_EDGE && !edge_seen) $fwrite(file, "%h %h\n", in_i, out_i);
    edge_seen = 1'b1;
  end

  final begin
    $fclose(file);
  end

endmodule
