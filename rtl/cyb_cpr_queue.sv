// Event queue of one polarization, in the order the events were issued
//
// Each event is stamped on entry with the tick at which its cycle reaches
// the exit stage, taken from a free-running tick count. The queue shifts
// towards its head, so the two oldest events always sit in entries 0 and 1,
// and those whose stamp matches the count are offered to the exit and leave
// at the same edge. Up to two events leave per tick and one enters.

`include "cyb_assert.svh"

module cyb_cpr_queue
  import cyb_cpr_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    // ticks from an event with back = 0 to its cycle in the exit stage
    parameter int unsigned LEAD  = OUT_DEPTH - 1 - EVENT_DEPTH,
    parameter int unsigned HEADS = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  cpr_event_t             event_i,
    output logic       [HEADS-1:0] due_o,
    output lane_t      [HEADS-1:0] lane_o,
    output quad_t      [HEADS-1:0] value_o
);

  // The stamp wraps. It has one bit more than the longest wait needs, so an
  // entry that missed its tick shows as a wait past LEAD.
  localparam int unsigned StampW = $clog2(LEAD + 1) + 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [CountW-1:0] count_t;

  // tick count
  stamp_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + stamp_t'(1);
    end
  end

  // entries and occupancy
  count_t             count_q;
  stamp_t [DEPTH-1:0] stamp_q;
  lane_t  [DEPTH-1:0] lane_q;
  quad_t  [DEPTH-1:0] value_q;

  // heads due in this tick
  logic   [HEADS-1:0] head_match;

  always_comb begin
    for (int unsigned head = 0; head < HEADS; head++) begin
      head_match[head] = (count_q > count_t'(head)) && (stamp_q[head] == now_q);
    end
  end

  // A head is taken only behind the heads before it.
  for (genvar head = 0; head < HEADS; head++) begin : g_due
    assign due_o[head] = &head_match[head:0];
  end

  assign lane_o  = lane_q[HEADS-1:0];
  assign value_o = value_q[HEADS-1:0];

  // pops, then the push behind the entries kept
  count_t pops;
  count_t kept;
  logic   push;
  stamp_t push_stamp;

  always_comb begin
    pops = '0;
    for (int unsigned head = 0; head < HEADS; head++) begin
      pops += count_t'(due_o[head]);
    end
  end

  // Restarts ride down the delay line with their own cycle.
  logic unused_restart;
  assign unused_restart = ^{event_i.restart, event_i.restart_value};

  assign kept           = count_q - pops;
  assign push           = event_i.valid && (kept < count_t'(DEPTH));
  assign push_stamp     = now_q + stamp_t'(LEAD) - stamp_t'(event_i.back);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= kept + count_t'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (push && kept == count_t'(entry)) begin
        stamp_q[entry] <= push_stamp;
        lane_q[entry]  <= event_i.lane;
        value_q[entry] <= event_i.value;
      end else begin
        for (int unsigned shift = 1; shift <= HEADS; shift++) begin
          if (pops == count_t'(shift) && entry + shift < DEPTH) begin
            stamp_q[entry] <= stamp_q[entry+shift];
            lane_q[entry]  <= lane_q[entry+shift];
            value_q[entry] <= value_q[entry+shift];
          end
        end
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Ticks until an entry's cycle reaches the exit stage. An entry that was
  // not taken there wraps to a value past LEAD.
  function automatic stamp_t wait_ticks(stamp_t stamp, stamp_t now);
    return stamp - now;
  endfunction

  count_t tail;
  logic   entries_waiting;
  logic   push_in_order;
  logic   third_due;

  assign tail = count_q - count_t'(1);

  always_comb begin
    entries_waiting = 1'b1;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (count_q > count_t'(entry) && wait_ticks(stamp_q[entry], now_q) > stamp_t'(LEAD)) begin
        entries_waiting = 1'b0;
      end
    end
    push_in_order = 1'b1;
    if (count_q != '0) begin
      if (wait_ticks(push_stamp, now_q) < wait_ticks(stamp_q[tail], now_q)) begin
        push_in_order = 1'b0;
      end else if (push_stamp == stamp_q[tail] && event_i.lane < lane_q[tail]) begin
        push_in_order = 1'b0;
      end
    end
    third_due = count_q > count_t'(HEADS) && stamp_q[HEADS] == now_q && due_o[HEADS-1];
  end
`endif

  `CYB_ASSERT(EventBackInRange, event_i.valid |-> (event_i.back <= BACK_W'(BACK_LIMIT)), clk_i,
              rst_ni)
  `CYB_ASSERT(EventBeforeExit, event_i.valid |-> (int'(event_i.back) < int'(LEAD)), clk_i, rst_ni)
  `CYB_ASSERT(EventLaneInRange, event_i.valid |-> (event_i.lane < lane_t'(LANES)), clk_i, rst_ni)
  `CYB_ASSERT(NoOverflow, event_i.valid |-> (kept < count_t'(DEPTH)), clk_i, rst_ni)
  `CYB_ASSERT(EventsInOrder, event_i.valid |-> push_in_order, clk_i, rst_ni)
  `CYB_ASSERT(NoEntryMissesExit, entries_waiting, clk_i, rst_ni)
  `CYB_ASSERT(AtMostTwoPerCycle, !third_due, clk_i, rst_ni)
  `CYB_ASSERT(HeadsInOrder, head_match[1] |-> head_match[0], clk_i, rst_ni)
  `CYB_ASSERT(CountInRange, count_q <= count_t'(DEPTH), clk_i, rst_ni)

  `CYB_COVER(CoverTwoDue, due_o[1], clk_i, rst_ni)
  `CYB_COVER(CoverPushAndPop, push && due_o[0], clk_i, rst_ni)
  `CYB_COVER(CoverFarBack, event_i.valid && event_i.back == BACK_W'(BACK_LIMIT), clk_i, rst_ni)
  `CYB_COVER(CoverDeep, count_q >= count_t'(BACK_LIMIT), clk_i, rst_ni)

endmodule
