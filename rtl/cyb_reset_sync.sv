// Reset synchronizer

`include "cyb_assert.svh"

module cyb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  // Both edges of the request go through the flops, because an asynchronous
  // assertion would clear one domain's flops at skewed times while the other
  // domain still samples them. The output comes straight from a flop, so its
  // reset paths are timed like data. The chain has no reset of its own.
  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[STAGES-2:0], rst_ni};
  end

  assign rst_no = sync_q[STAGES-1];

  // Assertions

  `CYB_ASSERT(AssertWithinStages, !rst_ni |-> ##STAGES !rst_no, clk_i, 1'b1)
  `CYB_ASSERT(ReleaseAfterStages, $rose(rst_no) |-> $past(rst_ni, STAGES), clk_i, rst_ni)

endmodule
