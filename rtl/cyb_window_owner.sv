// Tile ownership of a window slice: resident bit and block tag per tile
//
// An arrival makes a tile resident for the arriving block's tag and a release
// ends its residence, both at the closing edge of the tick. A write looks up
// its tile and is applied only where the tile holds the write's own block,
// which includes a tile arriving in the same tick. A tile being released in
// this tick is reported apart, because only the forward copy may take a
// write then.

`include "cyb_assert.svh"

module cyb_window_owner
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned NUM_BUFS     = SOFT_BUFS,
    parameter int unsigned NUM_ARRIVALS = 1,
    parameter int unsigned NUM_RELEASES = 1,
    parameter int unsigned NUM_LOOKUPS  = 1,
    parameter int unsigned BUF_W        = (NUM_BUFS > 1) ? $clog2(NUM_BUFS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // arrivals
    input logic  [NUM_ARRIVALS-1:0][NUM_BANKS-1:0] arrive_en_i,
    input logic  [NUM_ARRIVALS-1:0][    BUF_W-1:0] arrive_buf_i,
    input addr_t [NUM_ARRIVALS-1:0][NUM_BANKS-1:0] arrive_addr_i,
    input tag_t  [NUM_ARRIVALS-1:0]                arrive_tag_i,
    input logic  [NUM_ARRIVALS-1:0][NUM_BANKS-1:0] arrive_resident_i,

    // the tile an arrival replaces, while it is still resident
    output logic [NUM_ARRIVALS-1:0][NUM_BANKS-1:0] arrive_busy_o,
    output tag_t [NUM_ARRIVALS-1:0][NUM_BANKS-1:0] arrive_busy_tag_o,

    // end of residence
    input logic  [NUM_RELEASES-1:0][NUM_BANKS-1:0] release_en_i,
    input logic  [NUM_RELEASES-1:0][    BUF_W-1:0] release_buf_i,
    input addr_t [NUM_RELEASES-1:0][NUM_BANKS-1:0] release_addr_i,

    // the tile at a release port
    output logic [NUM_RELEASES-1:0][NUM_BANKS-1:0] release_resident_o,
    output tag_t [NUM_RELEASES-1:0][NUM_BANKS-1:0] release_tag_o,

    // write look-ups
    input  logic  [NUM_LOOKUPS-1:0][    BUF_W-1:0] look_buf_i,
    input  addr_t [NUM_LOOKUPS-1:0][NUM_BANKS-1:0] look_addr_i,
    input  tag_t  [NUM_LOOKUPS-1:0]                look_tag_i,
    output logic  [NUM_LOOKUPS-1:0][NUM_BANKS-1:0] look_ok_o,
    output logic  [NUM_LOOKUPS-1:0][NUM_BANKS-1:0] look_leaving_o
);

  logic resident_q[NUM_BUFS][NUM_BANKS][NUM_ADDRS];
  tag_t tag_q     [NUM_BUFS][NUM_BANKS][NUM_ADDRS];

  // releases in this tick
  logic released  [NUM_BUFS][NUM_BANKS][NUM_ADDRS];

  always_comb begin
    for (int unsigned buffer = 0; buffer < NUM_BUFS; buffer++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned addr = 0; addr < NUM_ADDRS; addr++) begin
          released[buffer][bank][addr] = 1'b0;
        end
      end
    end
    for (int unsigned port = 0; port < NUM_RELEASES; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (release_en_i[port][bank]) begin
          released[release_buf_i[port]][bank][release_addr_i[port][bank]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned buffer = 0; buffer < NUM_BUFS; buffer++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          for (int unsigned addr = 0; addr < NUM_ADDRS; addr++) begin
            resident_q[buffer][bank][addr] <= 1'b0;
            tag_q[buffer][bank][addr]      <= '0;
          end
        end
      end
    end else begin
      for (int unsigned port = 0; port < NUM_RELEASES; port++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          if (release_en_i[port][bank]) begin
            resident_q[release_buf_i[port]][bank][release_addr_i[port][bank]] <= 1'b0;
          end
        end
      end
      for (int unsigned port = 0; port < NUM_ARRIVALS; port++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          if (arrive_en_i[port][bank]) begin
            resident_q[arrive_buf_i[port]][bank][arrive_addr_i[port][bank]] <=
                arrive_resident_i[port][bank];
            tag_q[arrive_buf_i[port]][bank][arrive_addr_i[port][bank]] <= arrive_tag_i[port];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_ARRIVALS; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        logic  [BUF_W-1:0] buffer;
        addr_t             addr;
        buffer = arrive_buf_i[port];
        addr = arrive_addr_i[port][bank];
        arrive_busy_o[port][bank] = arrive_en_i[port][bank] && resident_q[buffer][bank][addr]
            && !released[buffer][bank][addr];
        arrive_busy_tag_o[port][bank] = tag_q[buffer][bank][addr];
      end
    end
    for (int unsigned port = 0; port < NUM_RELEASES; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        release_resident_o[port][bank] =
            resident_q[release_buf_i[port]][bank][release_addr_i[port][bank]];
        release_tag_o[port][bank] = tag_q[release_buf_i[port]][bank][release_addr_i[port][bank]];
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_LOOKUPS; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        logic  [BUF_W-1:0] buffer;
        addr_t             addr;
        logic              held;
        logic              arriving;
        logic              leaving;
        buffer = look_buf_i[port];
        addr = look_addr_i[port][bank];
        held = resident_q[buffer][bank][addr] && (tag_q[buffer][bank][addr] == look_tag_i[port]);
        leaving = released[buffer][bank][addr];
        arriving = 1'b0;
        for (int unsigned arrival = 0; arrival < NUM_ARRIVALS; arrival++) begin
          if (arrive_en_i[arrival][bank] && arrive_resident_i[arrival][bank]
              && (arrive_buf_i[arrival] == buffer) && (arrive_addr_i[arrival][bank] == addr)
              && (arrive_tag_i[arrival] == look_tag_i[port])) begin
            arriving = 1'b1;
          end
        end
        look_ok_o[port][bank] = (held && !leaving) || arriving;
        look_leaving_o[port][bank] = held && leaving;
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  logic arrivals_clash;

  always_comb begin
    arrivals_clash = 1'b0;
    for (int unsigned first = 0; first < NUM_ARRIVALS; first++) begin
      for (int unsigned second = first + 1; second < NUM_ARRIVALS; second++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          if (arrive_en_i[first][bank] && arrive_en_i[second][bank]
              && (arrive_buf_i[first] == arrive_buf_i[second])
              && (arrive_addr_i[first][bank] == arrive_addr_i[second][bank])) begin
            arrivals_clash = 1'b1;
          end
        end
      end
    end
  end
`endif

  `CYB_ASSERT(ArrivalsApart, !arrivals_clash, clk_i, rst_ni)

endmodule
