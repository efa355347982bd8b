// Event queue and exit of one polarization with free events

module cyb_cpr_formal_exit
  import cyb_cpr_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input cpr_event_t event_i,
    input logic       bypass_i,
    input logic       frame_start_i,
    input logic       lock_i
);

  localparam int unsigned ExitDepth = OUT_DEPTH - 1;
  localparam int unsigned Lead = ExitDepth - EVENT_DEPTH;

  // The proof starts in reset. Only the solver sees this initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The symbols are tied to zero and the outputs left open, so the line
  // drops out and the exit's lane corrections are what the check reads.
  sym_lanes_t out;
  logic       frame_start;
  logic       slip;
  logic       lock;

  cyb_cpr_delay u_delay (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stream_i     ('0),
      .bypass_i     (bypass_i),
      .frame_start_i(frame_start_i),
      .event_i      (event_i),
      .lock_i       (lock_i),
      .out_o        (out),
      .frame_start_o(frame_start),
      .slip_o       (slip),
      .lock_o       (lock)
  );

  logic  [Lead-1:0] restart_valid;
  quad_t [Lead-1:0] restart_value;

  for (genvar k = 0; k < Lead; k++) begin : g_restart
    assign restart_valid[k] = u_delay.restart_q[ExitDepth-k].valid;
    assign restart_value[k] = u_delay.restart_q[ExitDepth-k].value;
  end

  cyb_cpr_event_check #(
      .EXIT (1'b1),
      .DEPTH(QUEUE_DEPTH),
      .LEAD (Lead)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .event_i          (event_i),
      .due_i            (u_delay.event_due),
      .lane_i           (u_delay.event_lane),
      .value_i          (u_delay.event_value),
      .count_i          (u_delay.u_queue.count_q),
      .now_i            (u_delay.u_queue.now_q),
      .stamp_i          (u_delay.u_queue.stamp_q),
      .entry_lane_i     (u_delay.u_queue.lane_q),
      .entry_value_i    (u_delay.u_queue.value_q),
      .push_i           (u_delay.u_queue.push),
      .lane_correction_i(u_delay.lane_correction),
      .correction_i     (u_delay.correction_q),
      .slip_i           (slip),
      .restart_valid_i  (restart_valid),
      .restart_value_i  (restart_value)
  );

endmodule
