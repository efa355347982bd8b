// Delay line and slip correction at the exit of one polarization
//
// The derotated symbols wait in a register line from depth 10 to the exit
// stage at depth 34, long enough for the pilot detector to find a slip and
// place its start. Each event enters the queue stamped with the tick at which
// its cycle sits in the exit stage, and there up to two events split the
// cycle's lanes between the running correction c_out and their new values.
// Every lane is turned by its own correction into the output register at
// depth 35, unless the cycle was bypassed.

`include "cyb_assert.svh"

module cyb_cpr_delay
  import cyb_cpr_pkg::*;
#(
    // lane count, reduced only for layout
    parameter int unsigned NUM_LANES = LANES
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  sym_t       [NUM_LANES-1:0] stream_i,
    input  logic                       bypass_i,
    input  logic                       frame_start_i,
    input  cpr_event_t                 event_i,
    input  logic                       lock_i,
    output sym_t       [NUM_LANES-1:0] out_o,
    output logic                       frame_start_o,
    output logic                       slip_o,
    output logic                       lock_o
);

  localparam int unsigned ExitDepth = OUT_DEPTH - 1;
  localparam int unsigned LineStart = ROT_DEPTH + 1;
  localparam int unsigned ExitEvents = 2;

  typedef sym_t [NUM_LANES-1:0] lanes_t;

  // delay line, depths 11 to 34
  lanes_t [ExitDepth:LineStart] line_q;

  always_ff @(posedge clk_i) begin
    line_q[LineStart] <= stream_i;
    for (int unsigned depth = LineStart + 1; depth <= ExitDepth; depth++) begin
      line_q[depth] <= line_q[depth-1];
    end
  end

  // cycle flags, carried with the line
  logic [     ExitDepth:LineStart] bypass_q;
  logic [     OUT_DEPTH:LineStart] frame_start_q;
  logic [OUT_DEPTH:DECIDE_DEPTH+1] lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q      <= '0;
      frame_start_q <= '0;
      lock_q        <= '0;
    end else begin
      bypass_q      <= {bypass_q[ExitDepth-1:LineStart], bypass_i};
      frame_start_q <= {frame_start_q[OUT_DEPTH-1:LineStart], frame_start_i};
      lock_q        <= {lock_q[OUT_DEPTH-1:DECIDE_DEPTH+1], lock_i};
    end
  end

  // Event queue. An event comes with the cycle at depth 16 and reaches back
  // 16 cycles at most, to depth 32, so it enters the queue at least one tick
  // before its cycle stands in the exit stage.
  logic  [ExitEvents-1:0] event_due;
  lane_t [ExitEvents-1:0] event_lane;
  quad_t [ExitEvents-1:0] event_value;

  cyb_cpr_queue #(
      .DEPTH(QUEUE_DEPTH),
      .LEAD (ExitDepth - EVENT_DEPTH),
      .HEADS(ExitEvents)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(event_i),
      .due_o  (event_due),
      .lane_o (event_lane),
      .value_o(event_value)
  );

  // A restart lies at lane 0 of the deciding cycle itself, which stands at
  // depth 16 beside its event, so it rides down the line with that cycle
  // instead of taking a place in the queue.
  restart_t [ExitDepth:EVENT_DEPTH+1] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
    end else begin
      restart_q <= {
        restart_q[ExitDepth-1:EVENT_DEPTH+1],
        restart_t'{valid: event_i.restart, value: event_i.restart_value}
      };
    end
  end

  // Correction of each lane. Every queued event due in a cycle was issued
  // after its restart, and the queue keeps its events in order, so the
  // second event due never starts before the first and wins from its own
  // lane on.
  quad_t                 correction_q;
  quad_t                 entering;
  quad_t [NUM_LANES-1:0] lane_correction;

  assign entering = restart_q[ExitDepth].valid ? restart_q[ExitDepth].value : correction_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_correction[lane] = entering;
      for (int unsigned head = 0; head < ExitEvents; head++) begin
        if (event_due[head] && lane_t'(lane) >= event_lane[head]) begin
          lane_correction[lane] = event_value[head];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      correction_q <= '0;
    end else begin
      correction_q <= lane_correction[NUM_LANES-1];
    end
  end

  // exit, depth 35
  lanes_t out_q;
  logic   slip_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (bypass_q[ExitDepth]) begin
        out_q[lane] <= line_q[ExitDepth][lane];
      end else begin
        out_q[lane] <= rotate_quarter(line_q[ExitDepth][lane], lane_correction[lane]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_q <= 1'b0;
    end else begin
      slip_q <= event_due[0] || restart_q[ExitDepth].valid;
    end
  end

  assign out_o         = out_q;
  assign frame_start_o = frame_start_q[OUT_DEPTH];
  assign slip_o        = slip_q;
  assign lock_o        = lock_q[OUT_DEPTH];

`ifndef SYNTHESIS
  // events and restarts not yet applied at the exit, for the top's checks
  logic events_pending;

  always_comb begin
    events_pending = (u_queue.count_q != '0);
    for (int unsigned depth = EVENT_DEPTH + 1; depth <= ExitDepth; depth++) begin
      events_pending |= restart_q[depth].valid;
    end
  end
`endif

  // Assertions

  `CYB_ASSERT(SecondEventAfterFirst,
              event_due[1] |-> event_due[0] && event_lane[1] >= event_lane[0], clk_i, rst_ni)
  `CYB_ASSERT(EventLanesInRange, event_due[0] |-> event_lane[0] < lane_t'(LANES), clk_i, rst_ni)
  `CYB_ASSERT(CorrectionHeldWithoutEvent, !event_due[0] && !restart_q[ExitDepth].valid |=> $stable
                                          (correction_q), clk_i, rst_ni)
  `CYB_ASSERT(SlipWithEvent, slip_o |-> $past(event_due[0] || restart_q[ExitDepth].valid), clk_i,
              rst_ni)

  `CYB_COVER(CoverBypassedSlip, event_due[0] && bypass_q[ExitDepth], clk_i, rst_ni)
  `CYB_COVER(CoverTwoEventsOneCycle, event_due[1], clk_i, rst_ni)
  `CYB_COVER(CoverRestartWithEvents, restart_q[ExitDepth].valid && event_due[1], clk_i, rst_ni)
  `CYB_COVER(CoverLastLaneEvent, event_due[0] && event_lane[0] == lane_t'(NUM_LANES - 1), clk_i,
             rst_ni)

endmodule
