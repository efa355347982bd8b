// Rotation between a group's own tile order and bank order
//
// Tile i of group g sits in bank (i + g) mod 18. TO_BANKS moves a group's
// tiles into bank order, and the other direction brings bank order back to
// the group's order. Each element is WIDTH bits of one tile, so a window core
// of reduced width rotates only the bits it holds.

module cyb_window_rotate
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned WIDTH    = 1,
    parameter bit          TO_BANKS = 1'b1
) (
    input  logic   [NUM_BANKS-1:0][WIDTH-1:0] data_i,
    input  group_t                            group_i,
    output logic   [NUM_BANKS-1:0][WIDTH-1:0] data_o
);

  always_comb begin
    for (int unsigned j = 0; j < NUM_BANKS; j++) begin
      if (TO_BANKS) begin
        data_o[j] = data_i[mod_sub(j, int'(group_i))];
      end else begin
        data_o[j] = data_i[mod_add(j, int'(group_i))];
      end
    end
  end

endmodule
