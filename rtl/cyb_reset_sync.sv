// Reset synchronizer
//
// Both edges of the reset request are taken through STAGES flops of clk_i,
// so the internal reset asserts and releases on a clock edge. An
// asynchronous assertion would clear one domain's flops at skewed times
// while the other domain is still sampling them. The internal reset comes
// straight from a flop, and its reset-to-Q paths are timed like data.

module cyb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  // Deliberately without reset: this is the reset source.
  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[STAGES-2:0], rst_ni};
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
