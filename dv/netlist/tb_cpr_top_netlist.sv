// Replay of a top-level test of the carrier recovery on the netlist of cyb_cpr

`timescale 1ns / 1ps

`include "cpr_ports.svh"

module tb_cpr_top_netlist;
  import cyb_cpr_pkg::*;

  logic                      clk_i;
  logic                      rst_ni;
  logic                      presetn_i;
  logic                      in_valid_i;
  logic                      in_frame_start_i;
  sym_lanes_t                in_x_i;
  sym_lanes_t                in_y_i;
  logic       [  APB_AW-1:0] paddr_i;
  logic                      psel_i;
  logic                      penable_i;
  logic                      pwrite_i;
  logic       [  APB_DW-1:0] pwdata_i;
  logic       [APB_DW/8-1:0] pstrb_i;
  logic       [  APB_PW-1:0] pprot_i;

  typedef struct packed {
    logic               ready;
    logic               out_valid;
    logic               out_frame_start;
    sym_lanes_t         out_x;
    sym_lanes_t         out_y;
    logic [NUM_POL-1:0] out_lock;
    logic [NUM_POL-1:0] out_slip;
    logic [APB_DW-1:0]  prdata;
    logic               pready;
    logic               pslverr;
    logic               irq;
  } outputs_t;

  localparam int unsigned InWidth = $bits({`CPR_TOP_IN});

  outputs_t result;
  outputs_t expected;

  cyb_cpr u_dut (
      .clk_i,
      .rst_ni,
      .presetn_i,
      .ready_o          (result.ready),
      .in_valid_i,
      .in_frame_start_i,
      .in_x_i,
      .in_y_i,
      .out_valid_o      (result.out_valid),
      .out_frame_start_o(result.out_frame_start),
      .out_x_o          (result.out_x),
      .out_y_o          (result.out_y),
      .out_lock_o       (result.out_lock),
      .out_slip_o       (result.out_slip),
      .paddr_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o         (result.prdata),
      .pready_o         (result.pready),
      .pslverr_o        (result.pslverr),
      .irq_o            (result.irq)
  );

  // Every control output and the APB read data are checked on every cycle,
  // and the symbols with the output strobe.
  function automatic outputs_t care_mask(input outputs_t rtl);
    outputs_t mask;
    mask       = '1;
    mask.out_x = rtl.out_valid ? '1 : '0;
    mask.out_y = rtl.out_valid ? '1 : '0;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH (InWidth),
      .OUT_WIDTH($bits(outputs_t))
  ) u_replay (
      .clk_o     (clk_i),
      .in_o      ({`CPR_TOP_IN}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(expected))
  );

endmodule
