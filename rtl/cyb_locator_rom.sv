// Locator X_p = alpha^(431 - p) of a codeword position

`include "cyb_assert.svh"

module cyb_locator_rom
  import cyb_pkg::*;
(
    input  pos_t pos_i,
    output gf_t  loc_o
);

  typedef gf_t [CW_LEN-1:0] locator_table_t;

  function automatic locator_table_t locator_table();
    locator_table_t table_value;
    for (int unsigned position = 0; position < CW_LEN; position++) begin
      table_value[position] = pos_locator(position);
    end
    return table_value;
  endfunction

  localparam locator_table_t LOCATORS = locator_table();

  // Positions past 431 never occur and read as zero, which is no locator.
  assign loc_o = (pos_i < pos_t'(CW_LEN)) ? LOCATORS[pos_i] : '0;

  // Every position has a locator, and no two share one.
  function automatic logic locators_distinct();
    logic [2**GF_M-1:0] seen;
    seen = '0;
    for (int unsigned position = 0; position < CW_LEN; position++) begin
      if (LOCATORS[position] == '0 || seen[LOCATORS[position]]) return 1'b0;
      seen[LOCATORS[position]] = 1'b1;
    end
    return 1'b1;
  endfunction

  if (!locators_distinct()) begin : g_table_check
    $error("cyb_locator_rom: the locator table has a zero or repeated entry");
  end

endmodule
