// Window tile array: one field of NUM_BUFS blocks in 18 banks of 18 tiles
//
// Each write port writes at most one tile per bank and tick, through a
// per-bit mask. Ports apply in port order, so where two ports meet on one
// tile the later one wins on the bits it masks in. Every tile has its own
// write enable, and synthesis turns each enable into the tile's clock gate.
// Reads are combinational, one tile per bank and read port.

`include "cyb_assert.svh"

module cyb_window_store
  import cyb_window_pkg::*;
#(
    parameter int unsigned NUM_BUFS = SOFT_BUFS,
    parameter int unsigned WIDTH = 1,
    parameter int unsigned NUM_WRITES = 1,
    parameter int unsigned NUM_READS = 1,
    parameter int unsigned MAX_BUF_WRITES = NUM_WRITES,
    parameter int unsigned MAX_TILE_WRITES = NUM_WRITES,
    // tiles that each write port can reach, by port, bank and address
    parameter logic [NUM_WRITES-1:0][NUM_BANKS-1:0][NUM_ADDRS-1:0] WRITE_REACH = '1,
    parameter int unsigned BUF_W = (NUM_BUFS > 1) ? $clog2(NUM_BUFS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_WRITES-1:0][NUM_BANKS-1:0]            wr_en_i,
    input logic  [NUM_WRITES-1:0][    BUF_W-1:0]            wr_buf_i,
    input addr_t [NUM_WRITES-1:0][NUM_BANKS-1:0]            wr_addr_i,
    input logic  [NUM_WRITES-1:0][NUM_BANKS-1:0][WIDTH-1:0] wr_mask_i,
    input logic  [NUM_WRITES-1:0][NUM_BANKS-1:0][WIDTH-1:0] wr_data_i,

    input  logic  [NUM_READS-1:0][    BUF_W-1:0]            rd_buf_i,
    input  addr_t [NUM_READS-1:0][NUM_BANKS-1:0]            rd_addr_i,
    output logic  [NUM_READS-1:0][NUM_BANKS-1:0][WIDTH-1:0] rd_data_o
);

  typedef logic [WIDTH-1:0] tile_t;

  // Indexed by buffer, bank and address apart, so that an address beyond the
  // bank's last tile never reaches the next bank and each bank's decoder
  // covers its own NUM_ADDRS words only.
  tile_t mem_q[NUM_BUFS][NUM_BANKS][NUM_ADDRS];

  // A port builds no write path to a tile outside its reach.
  logic [NUM_WRITES-1:0][NUM_BANKS-1:0] wr_en;

  always_comb begin
    for (int unsigned port = 0; port < NUM_WRITES; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        wr_en[port][bank] = wr_en_i[port][bank] && WRITE_REACH[port][bank][wr_addr_i[port][bank]];
      end
    end
  end

  // Each tile merges the ports that address it and reads only its own word.
  // Indexing the array by a port's address here would put a read multiplexer
  // in front of every write. Matching the address first keeps the rolled
  // loops short in the simulator.
  always_ff @(posedge clk_i) begin
    /*verilator unroll_disable*/
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      /*verilator unroll_disable*/
      for (int unsigned addr = 0; addr < NUM_ADDRS; addr++) begin
        logic [NUM_WRITES-1:0] at_addr;
        for (int unsigned port = 0; port < NUM_WRITES; port++) begin
          at_addr[port] = wr_en[port][bank] && (wr_addr_i[port][bank] == addr_t'(addr));
        end
        if (at_addr != '0) begin
          /*verilator unroll_disable*/
          for (int unsigned buffer = 0; buffer < NUM_BUFS; buffer++) begin
            logic [NUM_WRITES-1:0] hit;
            for (int unsigned port = 0; port < NUM_WRITES; port++) begin
              hit[port] = at_addr[port] && (wr_buf_i[port] == BUF_W'(buffer));
            end
            if (hit != '0) begin
              tile_t next;
              next = mem_q[buffer][bank][addr];
              for (int unsigned port = 0; port < NUM_WRITES; port++) begin
                if (hit[port]) begin
                  next = (next & ~wr_mask_i[port][bank])
                      | (wr_data_i[port][bank] & wr_mask_i[port][bank]);
                end
              end
              mem_q[buffer][bank][addr] <= next;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_READS; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        rd_data_o[port][bank] = mem_q[rd_buf_i[port]][bank][rd_addr_i[port][bank]];
      end
    end
  end

  // port budget per bank
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] over_buf_budget;
  logic [NUM_BANKS-1:0] over_tile_budget;
  logic [NUM_BANKS-1:0] bad_buf;
  logic [NUM_BANKS-1:0] out_of_reach;

  always_comb begin
    over_buf_budget  = '0;
    over_tile_budget = '0;
    bad_buf          = '0;
    out_of_reach     = '0;
    /*verilator unroll_disable*/
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned port = 0; port < NUM_WRITES; port++) begin
        int unsigned same_buf;
        int unsigned same_addr;
        same_buf  = 0;
        same_addr = 0;
        for (int unsigned other = 0; other < NUM_WRITES; other++) begin
          if (wr_en_i[port][bank] && wr_en_i[other][bank]
              && (wr_buf_i[port] == wr_buf_i[other])) begin
            same_buf++;
            if (wr_addr_i[port][bank] == wr_addr_i[other][bank]) same_addr++;
          end
        end
        if (same_buf > MAX_BUF_WRITES) over_buf_budget[bank] = 1'b1;
        if (same_addr > MAX_TILE_WRITES) over_tile_budget[bank] = 1'b1;
        if (wr_en_i[port][bank] && (int'(wr_buf_i[port]) >= int'(NUM_BUFS))) bad_buf[bank] = 1'b1;
        if (wr_en_i[port][bank] && !wr_en[port][bank]) out_of_reach[bank] = 1'b1;
      end
    end
  end
`endif

  `CYB_ASSERT(WritesPerBankAndBuffer, over_buf_budget == '0, clk_i, rst_ni)
  `CYB_ASSERT(WritesPerTile, over_tile_budget == '0, clk_i, rst_ni)
  `CYB_ASSERT(WriteBufferInRange, bad_buf == '0, clk_i, rst_ni)
  `CYB_ASSERT(WriteWithinReach, out_of_reach == '0, clk_i, rst_ni)

endmodule
