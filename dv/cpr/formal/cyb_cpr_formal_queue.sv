// Event queue of one polarization with free events

module cyb_cpr_formal_queue
  import cyb_cpr_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input cpr_event_t event_i
);

  localparam int unsigned Lead = OUT_DEPTH - 1 - EVENT_DEPTH;

  // The proof starts in reset. Only the solver sees this initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic  [1:0] due;
  lane_t [1:0] lane;
  quad_t [1:0] value;

  cyb_cpr_queue #(
      .DEPTH(QUEUE_DEPTH),
      .LEAD (Lead),
      .HEADS(2)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(event_i),
      .due_o  (due),
      .lane_o (lane),
      .value_o(value)
  );

  cyb_cpr_event_check #(
      .EXIT (1'b0),
      .DEPTH(QUEUE_DEPTH),
      .LEAD (Lead)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .event_i          (event_i),
      .due_i            (due),
      .lane_i           (lane),
      .value_i          (value),
      .count_i          (u_queue.count_q),
      .now_i            (u_queue.now_q),
      .stamp_i          (u_queue.stamp_q),
      .entry_lane_i     (u_queue.lane_q),
      .entry_value_i    (u_queue.value_q),
      .push_i           (u_queue.push),
      .lane_correction_i('0),
      .correction_i     ('0),
      .slip_i           (1'b0),
      .restart_valid_i  ('0),
      .restart_value_i  ('0)
  );

endmodule
