// Copy pipeline at the entrance of a slice
//
// A forwarded column group takes COPY_TICKS ticks from the previous stage's
// column read to its landing in this slice's storage, which is the spacing
// e_s between the two stages. That way two buffers per slice are enough. A
// row write of the previous stage that lands while its tile is in the
// pipeline is merged into the stage that holds the tile, because the tile
// has already left the previous slice and is not yet in this one.

`include "cyb_assert.svh"

module cyb_window_copy
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned COPY_TICKS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input fwd_t fwd_i,

    // previous stage's row write-back, bank order
    input logic                      wb_row_en_i,
    input group_t                    wb_group_i,
    input tag_t                      wb_tag_i,
    input tile_ext_t [NUM_BANKS-1:0] wb_banks_i,

    output fwd_t copy_o
);

  localparam int unsigned Depth = COPY_TICKS - 1;

  if (COPY_TICKS < 2) begin : g_too_short
    $error("the copy needs a read register and at least one pipeline stage");
  end

  // stage k holds the group forwarded k ticks ago; stage 0 is fwd_i
  fwd_t                 stage   [Depth+1];
  logic [NUM_BANKS-1:0] merge   [Depth+1];
  logic [      Depth:1] valid_q;

  assign stage[0] = fwd_i;
  assign merge[0] = '0;

  for (genvar k = 1; k <= Depth; k++) begin : g_stage
    fwd_t stage_d;
    fwd_t stage_q;

    always_comb begin
      stage_d = stage[k-1];
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        merge[k][bank] = wb_row_en_i && (row_delta(wb_group_i, bank) == k);
        if (merge[k][bank]) stage_d.ext_row[bank] = wb_banks_i[bank];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[k] <= 1'b0;
      end else begin
        valid_q[k] <= stage[k-1].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      stage_q <= stage_d;
    end

    always_comb begin
      stage[k]       = stage_q;
      stage[k].valid = valid_q[k];
    end
  end

  assign copy_o = stage[Depth];

  // a merged write must find its tile in the pipeline
`ifndef SYNTHESIS
  logic [Depth:1][NUM_BANKS-1:0] merge_missed;

  for (genvar k = 1; k <= Depth; k++) begin : g_check
    always_comb begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        merge_missed[k][bank] = merge[k][bank] && !(stage[k-1].valid
            && stage[k-1].resident[bank] && (stage[k-1].tag == wb_tag_i)
            && (bank_addr(stage[k-1].group, 1'b1, bank) == wb_group_i));
      end
    end
  end
`endif

  `CYB_ASSERT(MergedWriteInCopy, merge_missed == '0, clk_i, rst_ni)

endmodule
