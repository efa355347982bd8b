// Synthesis part: bank 0 of a window tile array, the other banks tied off

module cyb_window_store_bank
  import cyb_window_pkg::*;
#(
    parameter int unsigned                 NUM_BUFS   = SOFT_BUFS,
    parameter int unsigned                 WIDTH      = 1,
    parameter int unsigned                 NUM_WRITES = 1,
    parameter int unsigned                 NUM_READS  = 1,
    parameter bit                          MASKED     = 1'b0,
    // addresses of bank 0 that the last write port reaches
    parameter logic        [NUM_ADDRS-1:0] LAST_REACH = '1,
    parameter int unsigned                 BUF_W      = (NUM_BUFS > 1) ? $clog2(NUM_BUFS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_WRITES-1:0]            wr_en_i,
    input logic  [NUM_WRITES-1:0][BUF_W-1:0] wr_buf_i,
    input addr_t [NUM_WRITES-1:0]            wr_addr_i,
    input logic  [NUM_WRITES-1:0][WIDTH-1:0] wr_mask_i,
    input logic  [NUM_WRITES-1:0][WIDTH-1:0] wr_data_i,

    input  logic  [NUM_READS-1:0][BUF_W-1:0] rd_buf_i,
    input  addr_t [NUM_READS-1:0]            rd_addr_i,
    output logic  [NUM_READS-1:0][WIDTH-1:0] rd_data_o
);

  logic  [NUM_WRITES-1:0][NUM_BANKS-1:0]            wr_en;
  addr_t [NUM_WRITES-1:0][NUM_BANKS-1:0]            wr_addr;
  logic  [NUM_WRITES-1:0][NUM_BANKS-1:0][WIDTH-1:0] wr_mask;
  logic  [NUM_WRITES-1:0][NUM_BANKS-1:0][WIDTH-1:0] wr_data;
  addr_t [ NUM_READS-1:0][NUM_BANKS-1:0]            rd_addr;
  logic  [ NUM_READS-1:0][NUM_BANKS-1:0][WIDTH-1:0] rd_data;

  typedef logic [NUM_WRITES-1:0][NUM_BANKS-1:0][NUM_ADDRS-1:0] reach_t;

  function automatic reach_t last_port_reach();
    reach_t reach;
    reach = '1;
    reach[NUM_WRITES-1][0] = LAST_REACH;
    return reach;
  endfunction

  localparam reach_t Reach = last_port_reach();

  // Unmasked arrays get whole-tile masks, as in the slices.
  always_comb begin
    wr_en   = '0;
    wr_addr = '0;
    wr_mask = '0;
    wr_data = '0;
    rd_addr = '0;
    for (int unsigned port = 0; port < NUM_WRITES; port++) begin
      wr_en[port][0]   = wr_en_i[port];
      wr_addr[port][0] = wr_addr_i[port];
      wr_mask[port][0] = MASKED ? wr_mask_i[port] : '1;
      wr_data[port][0] = wr_data_i[port];
    end
    for (int unsigned port = 0; port < NUM_READS; port++) begin
      rd_addr[port][0] = rd_addr_i[port];
      rd_data_o[port]  = rd_data[port][0];
    end
  end

  cyb_window_store #(
      .NUM_BUFS   (NUM_BUFS),
      .WIDTH      (WIDTH),
      .NUM_WRITES (NUM_WRITES),
      .NUM_READS  (NUM_READS),
      .WRITE_REACH(Reach)
  ) u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_buf_i (wr_buf_i),
      .wr_addr_i(wr_addr),
      .wr_mask_i(wr_mask),
      .wr_data_i(wr_data),
      .rd_buf_i (rd_buf_i),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

endmodule
