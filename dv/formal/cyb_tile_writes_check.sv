// Write budget of a window store, on the write ports of a slice

`include "cyb_assert.svh"

module cyb_tile_writes_check
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned                             NUM_WRITES        = 2,
    parameter int unsigned                             BUF_W             = 1,
    parameter int unsigned                             MAX_BUFFER_WRITES = NUM_WRITES,
    // bit (p * NUM_WRITES + q) allows ports p < q to meet on one tile
    parameter logic        [NUM_WRITES*NUM_WRITES-1:0] ALLOWED           = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_WRITES-1:0][NUM_BANKS-1:0] wr_en_i,
    input logic  [NUM_WRITES-1:0][    BUF_W-1:0] wr_buf_i,
    input tag_t  [NUM_WRITES-1:0]                wr_tag_i,
    input addr_t [NUM_WRITES-1:0][NUM_BANKS-1:0] wr_addr_i
);

  // A write counts where its source is valid and touches the tile, before the
  // ownership check, which never drops a write in correct operation.
  logic [NUM_BANKS-1:0] tile_ok;
  logic [NUM_BANKS-1:0] buffer_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      tile_ok[bank]   = 1'b1;
      buffer_ok[bank] = 1'b1;
      for (int unsigned port = 0; port < NUM_WRITES; port++) begin
        int unsigned same_buffer;
        same_buffer = 0;
        for (int unsigned other = 0; other < NUM_WRITES; other++) begin
          logic both;
          both = wr_en_i[port][bank] && wr_en_i[other][bank] && (wr_buf_i[port] == wr_buf_i[other]);
          if (both) same_buffer++;
          if (both && (other > port) && (wr_addr_i[port][bank] == wr_addr_i[other][bank])
              && !(ALLOWED[port*NUM_WRITES+other] && (wr_tag_i[port] == wr_tag_i[other]))) begin
            tile_ok[bank] = 1'b0;
          end
        end
        if (same_buffer > MAX_BUFFER_WRITES) buffer_ok[bank] = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      TileWrites : assert (tile_ok == '1);
      BufferWrites : assert (buffer_ok == '1);
    end
  end
`else
  `CYB_ASSERT(TileWrites, tile_ok == '1, clk_i, rst_ni)
  `CYB_ASSERT(BufferWrites, buffer_ok == '1, clk_i, rst_ni)
`endif

endmodule
