// Random events for the concurrent twins of the queue and exit proofs

`timescale 1ns / 1ps

module tb_cpr_exit;
  import cyb_cpr_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned ExitDepth = OUT_DEPTH - 1;
  localparam int unsigned Lead = ExitDepth - EVENT_DEPTH;
  localparam int unsigned Ring = 64;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic       rst_n = 1'b1;
  sym_lanes_t stream = '0;
  logic       bypass = 1'b0;
  logic       frame_start = 1'b0;
  logic       lock = 1'b0;
  cpr_event_t slip_event = '0;
  sym_lanes_t out;
  logic       out_frame_start;
  logic       out_slip;
  logic       out_lock;

  cyb_cpr_delay u_delay (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stream_i     (stream),
      .bypass_i     (bypass),
      .frame_start_i(frame_start),
      .event_i      (slip_event),
      .lock_i       (lock),
      .out_o        (out),
      .frame_start_o(out_frame_start),
      .slip_o       (out_slip),
      .lock_o       (out_lock)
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
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .event_i          (slip_event),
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
      .slip_i           (out_slip),
      .restart_valid_i  (restart_valid),
      .restart_value_i  (restart_value)
  );

  // counts
  int unsigned events = 0;
  int unsigned restarts = 0;
  int unsigned pairs = 0;
  int unsigned deepest = 0;
  int unsigned resets = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      events <= events + int'(slip_event.valid);
      restarts <= restarts + int'(slip_event.restart);
      pairs <= pairs + int'(u_delay.event_due[1]);
      if (int'(u_delay.u_queue.count_q) > deepest) deepest <= int'(u_delay.u_queue.count_q);
    end
  end

  // The generator keeps its own record of the newest position and of the
  // events filed per exit tick, so that every event keeps the spec's
  // promises: back up to BACK_LIMIT, positions in issue order, a restart at
  // lane 0 of its own cycle ahead of the event issued with it, and at most
  // two events besides the restart in one output cycle.
  int unsigned seed = 1;
  int unsigned reset_at = 0;
  int unsigned rate = 50;
  logic fill = 1'b0;
  int unsigned tick = 0;
  int unsigned newest_tick = 0;
  int unsigned newest_lane = 0;
  int unsigned filed[Ring];

  function automatic cpr_event_t random_event(int unsigned now, logic restart, logic fill);
    cpr_event_t  next;
    int unsigned back;
    int unsigned target;
    int unsigned lane;
    int unsigned low_lane;

    next = '0;
    if (restart) begin
      next.restart = 1'b1;
      next.restart_value = quad_t'($urandom());
      newest_tick = now + Lead;
      newest_lane = 0;
    end

    // Far backs fill the queue, near ones pair up in one output cycle.
    back = (restart || fill || ($urandom_range(0, 1) == 0)) ? 0 : $urandom_range(0, BACK_LIMIT);
    if (!fill && ($urandom_range(0, 3) == 0) && (newest_tick + BACK_LIMIT >= now + Lead)) begin
      back = now + Lead - newest_tick;
    end
    target = now + Lead - back;
    if (target < newest_tick) return next;
    low_lane = (target == newest_tick) ? newest_lane : 0;
    if (filed[target%Ring] >= 2) return next;

    lane = ($urandom_range(0, 3) == 0) ? low_lane : $urandom_range(low_lane, LANES - 1);
    next.valid = 1'b1;
    next.back = BACK_W'(back);
    next.lane = lane_t'(lane);
    next.value = quad_t'($urandom());
    filed[target%Ring]++;
    newest_tick = target;
    newest_lane = lane;
    return next;
  endfunction

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    foreach (filed[i]) filed[i] = 0;
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // The reset is released in the first turn, so that the first event meets
    // tick 0 of the queue, as after every later reset.
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);

      // one reset in every 25,000 cycles, and rates from sparse to every tick
      if (cycle % 25000 == 0) reset_at = cycle + $urandom_range(100, 24999);
      if (cycle % 3000 == 0) begin
        rate = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(5, 90);
        fill = (rate == 100) && ($urandom_range(0, 1) == 0);
      end
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        slip_event <= '0;
        resets++;
        tick = 0;
        newest_tick = 0;
        newest_lane = 0;
        foreach (filed[i]) filed[i] = 0;
        continue;
      end
      rst_n <= 1'b1;

      // the entry of the exit tick that has just passed is free again
      filed[(tick+Ring-1)%Ring] = 0;
      if ($urandom_range(0, 99) < rate) begin
        slip_event <= random_event(tick, !fill && ($urandom_range(0, 99) < 3), fill);
      end else begin
        slip_event <= '0;
      end
      tick++;

      stream <= {LANES{sym_t'($urandom())}};
      if ($urandom_range(0, 99) < 5) bypass <= !bypass;
      frame_start <= ($urandom_range(0, 15) == 0);
      lock <= $urandom_range(0, 1);
    end

    $display("events %0d, restarts %0d, cycles with two due %0d, deepest queue %0d, resets %0d",
             events, restarts, pairs, deepest, resets);
    if (events > 50000 && restarts > 1000 && pairs > 1000 && deepest == Lead && resets > 3) begin
      $display("PASS cpr_formal_exit_sva");
    end else begin
      $display("FAIL cpr_formal_exit_sva: too little event traffic reached the checks");
    end
    $finish;
  end

endmodule
