// Pass sequencer of one reader: slot and group read in each tick

`include "cyb_assert.svh"

module cyb_sched
  import cyb_pkg::*;
#(
    parameter int unsigned OFFSET = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          valid_o,
    output logic [$clog2(NUM_GROUPS)-1:0] group_o,
    output tag_t                          tag_o
);

  localparam int unsigned WarmSlots = (OFFSET + SLOT_TICKS - 1) / SLOT_TICKS;
  localparam int unsigned StartGroup = WarmSlots * SLOT_TICKS - OFFSET;
  localparam int unsigned WarmW = (WarmSlots > 0) ? $clog2(WarmSlots + 1) : 1;

  typedef logic [WarmW-1:0] warm_t;

  // The reader starts slot 0 in tick OFFSET. We start the group count at
  // -OFFSET mod 18 and count down whole warm-up slots before the tag moves,
  // so no divider is needed.
  group_t group_q;
  warm_t  warm_q;
  tag_t   tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= group_t'(StartGroup);
      warm_q  <= warm_t'(WarmSlots);
      tag_q   <= '0;
    end else if (group_q == LastGroup) begin
      group_q <= '0;
      if (warm_q != '0) begin
        warm_q <= warm_q - warm_t'(1);
      end else begin
        tag_q <= tag_q + tag_t'(1);
      end
    end else begin
      group_q <= group_q + group_t'(1);
    end
  end

  assign valid_o = (warm_q == '0);
  assign group_o = group_q;
  assign tag_o   = tag_q;

  `CYB_ASSERT(GroupInRange, group_q <= LastGroup, clk_i, rst_ni)
  `CYB_ASSERT(TagHeldInWarmUp, !valid_o |-> (tag_q == '0), clk_i, rst_ni)

endmodule
