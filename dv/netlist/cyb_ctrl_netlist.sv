// cyb_ctrl in place of the RTL: the synthesis netlist, renamed cyb_ctrl_netlist

module cyb_ctrl
  import cyb_pkg::*;
#(
    parameter int unsigned TP_LANES = TP_MAX
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  APB_AW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output profile_t active_o,
    output epoch_t   epoch_o,

    input logic        status_valid_i,
    input status_t     status_i,
    input sync_event_t event_i,

    output logic irq_o
);

  cyb_ctrl_netlist u_netlist (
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
      .status_valid_i(status_valid_i),
      .status_i(status_i),
      .event_i(event_i),
      .irq_o(irq_o)
  );

  // The netlist is built at TP_MAX lanes only.
  initial begin
    if (TP_LANES != TP_MAX)
      $fatal(1, "netlist built for TP_LANES = %0d, bench asks %0d", TP_MAX, TP_LANES);
  end

  // Known control outputs
  //
  // Every register starts at X. From the first edge after the internal reset
  // has released, every control output must be 0 or 1.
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
