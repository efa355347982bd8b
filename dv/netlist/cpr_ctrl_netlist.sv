// cyb_cpr_ctrl in place of the RTL: the synthesis netlist, renamed cyb_cpr_ctrl_netlist

module cyb_cpr_ctrl
  import cyb_cpr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  APB_AW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [  APB_PW-1:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output settings_t active_o,
    output epoch_t    epoch_o,
    input  logic      take_i,

    input logic                        report_valid_i,
    input frame_report_t               frame_report_i,
    input det_report_t   [NUM_POL-1:0] det_report_i,

    output logic irq_o
);

  localparam int unsigned LowWidth = 16;
  localparam int unsigned UpperWidth = CNT_W - LowWidth;

  cyb_cpr_ctrl_netlist u_netlist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .active_o(active_o),
      .epoch_o(epoch_o),
      .take_i(take_i),
      .report_valid_i(report_valid_i),
      .frame_report_i(frame_report_i),
      .det_report_i(det_report_i),
      .irq_o(irq_o)
  );

  // Counter loads
  //
  // The bench loads a counter by forcing the RTL's low_q, carry_q and
  // upper_q for a moment. Here those names are nets that rest at x, and
  // while the bench forces them, the netlist's flops of that counter are set
  // or cleared to the same value by their asynchronous set and clear. Those
  // forces name the netlist's instances, so the make rule writes them from
  // the netlist into cpr_ctrl_loads.svh.
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : gen_counter
    wire [  LowWidth-1:0] low_q = 'x;
    wire                  carry_q = 1'bx;
    wire [UpperWidth-1:0] upper_q = 'x;
    wire [       CNT_W:0] value = {upper_q, carry_q, low_q};
    wire                  load = !$isunknown(value);
  end

  initial begin
    `include "cpr_ctrl_loads.svh"
  end

  // Known control outputs
  //
  // Every register starts at x. From the first edge after the reset has
  // released, every control output must be 0 or 1.
  logic released_q = 1'b0;

  always @(posedge clk_i) begin
    if (released_q && $isunknown({pready_o, pslverr_o, irq_o, active_o, epoch_o})) begin
      $error(
          "netlist control output unknown after reset: pready %b pslverr %b irq %b active %h epoch %h",
          pready_o, pslverr_o, irq_o, active_o, epoch_o);
    end
    released_q <= (rst_ni === 1'b1);
  end

  final begin
    if (!released_q) $error("netlist never left reset");
  end

endmodule
