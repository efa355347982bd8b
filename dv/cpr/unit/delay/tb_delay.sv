// Unit testbench top of the delay line and exit: plain ports for the C++ driver

module tb_delay
  import cyb_cpr_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [LANES*2*SAMPLE_W-1:0] stream_i,
    input  logic                        bypass_i,
    input  logic                        frame_start_i,
    input  logic                        event_valid_i,
    input  logic [          BACK_W-1:0] event_back_i,
    input  logic [          LANE_W-1:0] event_lane_i,
    input  logic [          QUAD_W-1:0] event_value_i,
    input  logic                        restart_i,
    input  logic [          QUAD_W-1:0] restart_value_i,
    input  logic                        lock_i,
    output logic [LANES*2*SAMPLE_W-1:0] out_o,
    output logic                        frame_start_o,
    output logic                        slip_o,
    output logic                        lock_o
);

  cpr_event_t cpr_event;
  sym_lanes_t out;

  always_comb begin
    cpr_event.valid = event_valid_i;
    cpr_event.back = event_back_i;
    cpr_event.lane = event_lane_i;
    cpr_event.value = event_value_i;
    cpr_event.restart = restart_i;
    cpr_event.restart_value = restart_value_i;
  end

  cyb_cpr_delay u_delay (
      .clk_i,
      .rst_ni,
      .stream_i(sym_lanes_t'(stream_i)),
      .bypass_i,
      .frame_start_i,
      .event_i (cpr_event),
      .lock_i,
      .out_o   (out),
      .frame_start_o,
      .slip_o,
      .lock_o
  );

  assign out_o = out;

endmodule
