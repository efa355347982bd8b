// Syndrome (S1, S3, S5, S7) of one 432-bit word

module cyb_synd432
  import cyb_pkg::*;
(
    input  logic  [CW_LEN-1:0] word_i,
    output synd_t              synd_o
);

  localparam int unsigned SYND_W = $bits(synd_t);

  typedef logic [SYND_W-1:0][CW_LEN-1:0] column_masks_t;

  // bit p of mask b is bit b of the column syndrome of position p
  function automatic column_masks_t column_masks();
    column_masks_t masks;
    synd_t column;

    for (int unsigned position = 0; position < CW_LEN; position++) begin
      column = pos_synd(position);
      for (int unsigned b = 0; b < SYND_W; b++) masks[b][position] = column[b];
    end
    return masks;
  endfunction

  localparam column_masks_t COLUMN_MASKS = column_masks();

  for (genvar b = 0; b < SYND_W; b++) begin : g_bit
    assign synd_o[b] = ^(word_i & COLUMN_MASKS[b]);
  end

endmodule
