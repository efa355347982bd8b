// Test plan cover points of the register block

`include "cyb_assert.svh"

module cyb_ctrl_cover
  import cyb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      read_access,
    input logic                      cnt_clear,
    input logic [  NUM_COUNTERS-1:0] cnt_lo_sel,
    input logic [  NUM_COUNTERS-1:0] cnt_hi_sel,
    input logic [       COUNT_W-1:0] count_value [NUM_COUNTERS],
    input logic [COUNT_W-APB_DW-1:0] latch_value [NUM_COUNTERS],
    input logic [       IRQ_NUM-1:0] irq_set,
    input logic [       IRQ_NUM-1:0] irq_status_q,
    input logic [       IRQ_NUM-1:0] irq_enable_q,
    input logic                      irq_o
);

  // A HI read that follows a LO read of the same counter and returns a latch
  // that no longer matches bits 47:32, so a carry landed between the reads.
  logic [NUM_COUNTERS-1:0] low_read_q;
  logic [NUM_COUNTERS-1:0] carry_between_reads;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_read_q <= '0;
    end else if (cnt_clear) begin
      low_read_q <= '0;
    end else if (read_access) begin
      low_read_q <= low_read_q | cnt_lo_sel;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      carry_between_reads[k] = read_access && cnt_hi_sel[k] && low_read_q[k]
          && (latch_value[k] != count_value[k][COUNT_W-1:APB_DW]);
    end
  end

  `CYB_COVER(counter_carry_between_reads, |carry_between_reads, clk_i, rst_ni)

  // interrupt causes
  `CYB_COVER(irq_uncorr_set, irq_set[IRQ_UNCORR], clk_i, rst_ni)
  `CYB_COVER(irq_resync_set, irq_set[IRQ_RESYNC], clk_i, rst_ni)
  `CYB_COVER(irq_uncorr_raised, irq_o && irq_status_q[IRQ_UNCORR] && irq_enable_q[IRQ_UNCORR],
             clk_i, rst_ni)
  `CYB_COVER(irq_resync_raised, irq_o && irq_status_q[IRQ_RESYNC] && irq_enable_q[IRQ_RESYNC],
             clk_i, rst_ni)

endmodule

bind cyb_ctrl cyb_ctrl_cover u_coverage (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_access (read_access),
    .cnt_clear   (cnt_clear),
    .cnt_lo_sel  (cnt_lo_sel),
    .cnt_hi_sel  (cnt_hi_sel),
    .count_value (count_value),
    .latch_value (latch_value),
    .irq_set     (irq_set),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq_o       (irq_o)
);
