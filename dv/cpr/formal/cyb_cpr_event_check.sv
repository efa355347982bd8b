// Events of one polarization against a calendar of their exit ticks

`include "cyb_assert.svh"

module cyb_cpr_event_check
  import cyb_cpr_pkg::*;
#(
    parameter bit EXIT = 1'b0,
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned LEAD = OUT_DEPTH - 1 - EVENT_DEPTH,
    localparam int unsigned STAMP_W = $clog2(LEAD + 1) + 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input cpr_event_t event_i,

    // queue outputs
    input logic  [1:0] due_i,
    input lane_t [1:0] lane_i,
    input quad_t [1:0] value_i,

    // queue state, for the lemmas
    input logic  [COUNT_W-1:0]              count_i,
    input logic  [STAMP_W-1:0]              now_i,
    input logic  [  DEPTH-1:0][STAMP_W-1:0] stamp_i,
    input lane_t [  DEPTH-1:0]              entry_lane_i,
    input quad_t [  DEPTH-1:0]              entry_value_i,
    input logic                             push_i,

    // exit, with EXIT set
    input quad_t [LANES-1:0] lane_correction_i,
    input quad_t             correction_i,
    input logic              slip_i,
    input logic  [ LEAD-1:0] restart_valid_i,
    input quad_t [ LEAD-1:0] restart_value_i
);

  localparam int unsigned Slots = 2;
  localparam int unsigned KW = $clog2(LEAD + 1);

  typedef struct packed {
    logic  valid;
    lane_t lane;
    quad_t value;
  } entry_t;

  // Calendar: k ticks from now the cycle of slot s stands in the exit stage.
  // Slot 0 was issued first. The queue must offer exactly the events of
  // k = 0, and with EXIT set the exit must turn each lane by the newest of
  // them at or before it.
  entry_t   [ LEAD-1:0][Slots-1:0] calendar_q;
  restart_t [ LEAD-1:0]            restart_q;
  quad_t                           out_correction_q;
  logic                            slip_q;

  // exit tick of the new event after this tick's shift, and what is filed
  // there already
  logic     [   KW-1:0]            event_k;
  entry_t   [Slots-1:0]            event_filed;
  logic                            event_slot;
  logic                            restart_new;

  assign event_k     = KW'(LEAD - 1) - KW'(event_i.back);
  assign event_filed = (32'(event_k) + 1 < LEAD) ? calendar_q[event_k+1] : '0;
  assign event_slot  = event_filed[0].valid;
  assign restart_new = EXIT && event_i.restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calendar_q <= '0;
      restart_q  <= '0;
    end else begin
      calendar_q <= {entry_t'('0), entry_t'('0), calendar_q[LEAD-1:1]};
      restart_q  <= {restart_t'('0), restart_q[LEAD-1:1]};
      if (event_i.valid && 32'(event_i.back) < LEAD) begin
        calendar_q[event_k][event_slot] <= '{
            valid: 1'b1,
            lane: event_i.lane,
            value: event_i.value
        };
      end
      if (restart_new) begin
        restart_q[LEAD-1] <= '{valid: 1'b1, value: event_i.restart_value};
      end
    end
  end

  // The newest event filed, which no new one may precede. A restart lies at
  // lane 0 of its own cycle.
  logic                 newest_valid;
  logic        [KW-1:0] newest_k;
  lane_t                newest_lane;
  int unsigned          filed;

  always_comb begin
    newest_valid = 1'b0;
    newest_k = '0;
    newest_lane = '0;
    filed = 0;
    for (int unsigned k = 0; k < LEAD; k++) begin
      if (restart_q[k].valid) begin
        newest_valid = 1'b1;
        newest_k = KW'(k);
        newest_lane = '0;
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        if (calendar_q[k][s].valid) begin
          newest_valid = 1'b1;
          newest_k = KW'(k);
          newest_lane = calendar_q[k][s].lane;
          filed++;
        end
      end
    end
  end

  // Promises of the spec on the events: back within BACK_LIMIT, lanes in
  // range, positions in issue order with a restart at lane 0 of its cycle
  // ahead of the event issued with it, and at most two events besides the
  // restart in one output cycle
  logic event_in_range;
  logic event_in_order;
  logic event_room;

  assign event_in_range = !event_i.valid
      || ((event_i.back <= BACK_W'(BACK_LIMIT)) && (event_i.lane < lane_t'(LANES)));
  assign event_in_order = !event_i.valid
      || (restart_new ? (event_i.back == '0)
          : (!newest_valid || (32'(event_k) + 1 > 32'(newest_k))
             || ((32'(event_k) + 1 == 32'(newest_k)) && (event_i.lane >= newest_lane))));
  assign event_room = !event_i.valid || !event_filed[1].valid;

  // due events and their order
  logic [Slots-1:0] due_ok;
  logic             no_drop_ok;
  logic             occupancy_ok;

  for (genvar s = 0; s < Slots; s++) begin : g_due
    assign due_ok[s] = (due_i[s] == calendar_q[0][s].valid)
        && (!due_i[s] || ((lane_i[s] == calendar_q[0][s].lane)
                          && (value_i[s] == calendar_q[0][s].value)));
  end

  assign no_drop_ok   = !event_i.valid || push_i;
  assign occupancy_ok = count_i <= COUNT_W'(LEAD);

  // Lemmas: the queue holds the filed events in rank order, the second slot
  // of a tick only behind the first, and at most LEAD - j events wait j
  // ticks or more, because one enters per tick and waits at most LEAD.
  logic                       count_ok;
  logic [LEAD-1:0]            slots_ok;
  logic [LEAD-1:0]            rate_ok;
  logic [LEAD-1:0][Slots-1:0] entry_ok;

  always_comb begin
    int unsigned rank;
    int unsigned later;

    rank = 0;
    for (int unsigned k = 0; k < LEAD; k++) begin
      slots_ok[k] = !calendar_q[k][1].valid || calendar_q[k][0].valid;
      for (int unsigned s = 0; s < Slots; s++) begin
        entry_ok[k][s] = 1'b1;
        if (calendar_q[k][s].valid) begin
          entry_ok[k][s] = (rank < DEPTH) && (rank < 32'(count_i))
              && (stamp_i[rank] == now_i + STAMP_W'(k))
              && (entry_lane_i[rank] == calendar_q[k][s].lane)
              && (entry_value_i[rank] == calendar_q[k][s].value);
          rank++;
        end
      end
    end

    later = 0;
    for (int k = LEAD - 1; k >= 0; k--) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        later += int'(calendar_q[k][s].valid);
      end
      rate_ok[k] = later <= LEAD - k;
    end
  end

  assign count_ok = 32'(count_i) == filed;

  // Exit: lane l takes the newest event of the cycle at or before it, or the
  // restart or c_out on entry. c_out then takes lane 111's value.
  quad_t [LANES-1:0] expected_correction;
  logic  [LANES-1:0] lane_ok;
  logic              out_correction_ok;
  logic              slip_ok;
  logic  [ LEAD-1:0] restart_ok;

  always_comb begin
    quad_t entering;
    entering = restart_q[0].valid ? restart_q[0].value : out_correction_q;
    for (int unsigned l = 0; l < LANES; l++) begin
      expected_correction[l] = entering;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (calendar_q[0][s].valid && (calendar_q[0][s].lane <= lane_t'(l))) begin
          expected_correction[l] = calendar_q[0][s].value;
        end
      end
      lane_ok[l] = !EXIT || (lane_correction_i[l] == expected_correction[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_correction_q <= '0;
      slip_q <= 1'b0;
    end else begin
      out_correction_q <= expected_correction[LANES-1];
      slip_q <= calendar_q[0][0].valid || restart_q[0].valid;
    end
  end

  assign out_correction_ok = !EXIT || (correction_i == out_correction_q);
  assign slip_ok = !EXIT || (slip_i == slip_q);

  for (genvar k = 0; k < LEAD; k++) begin : g_restart
    assign restart_ok[k] = !EXIT || ((restart_valid_i[k] == restart_q[k].valid)
        && (!restart_q[k].valid || (restart_value_i[k] == restart_q[k].value)));
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      EventInRange : assume (event_in_range);
      EventInOrder : assume (event_in_order);
      EventRoom : assume (event_room);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef CYB_CHECK_QUEUE
      DueOnTime0 : assert (due_ok[0]);
      DueOnTime1 : assert (due_ok[1]);
      NoEventDropped : assert (no_drop_ok);
      OccupancyBound : assert (occupancy_ok);
`endif
`ifdef CYB_CHECK_EXIT
      CorrectionCarried : assert (out_correction_ok);
      SlipWithEvent : assert (slip_ok);
`endif
`ifdef CYB_LEMMAS
      LemmaCount : assert (count_ok);
`endif
    end
  end

  for (genvar k = 0; k < LEAD; k++) begin : g_lemma
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
`ifdef CYB_LEMMAS
        LemmaSlots : assert (slots_ok[k]);
        LemmaRate : assert (rate_ok[k]);
        LemmaEntry0 : assert (entry_ok[k][0]);
        LemmaEntry1 : assert (entry_ok[k][1]);
`ifdef CYB_CHECK_EXIT
        LemmaRestart : assert (restart_ok[k]);
`endif
`endif
      end
    end
  end

`ifdef CYB_CHECK_EXIT
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LaneCorrection : assert (lane_ok[l]);
      end
    end
  end
`endif

`else
  // simulation: the promises are checked on the testbench's events
  `CYB_ASSERT(EventInRange, event_in_range, clk_i, rst_ni)
  `CYB_ASSERT(EventInOrder, event_in_order, clk_i, rst_ni)
  `CYB_ASSERT(EventRoom, event_room, clk_i, rst_ni)
  `CYB_ASSERT(DueOnTime0, due_ok[0], clk_i, rst_ni)
  `CYB_ASSERT(DueOnTime1, due_ok[1], clk_i, rst_ni)
  `CYB_ASSERT(NoEventDropped, no_drop_ok, clk_i, rst_ni)
  `CYB_ASSERT(OccupancyBound, occupancy_ok, clk_i, rst_ni)
  `CYB_ASSERT(CorrectionCarried, out_correction_ok, clk_i, rst_ni)
  `CYB_ASSERT(SlipWithEvent, slip_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaCount, count_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaSlots, &slots_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaRate, &rate_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaEntry, &entry_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaRestart, &restart_ok, clk_i, rst_ni)
  `CYB_ASSERT(LaneCorrection, &lane_ok, clk_i, rst_ni)
`endif

endmodule
