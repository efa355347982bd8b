// Random traffic and commits for the concurrent twins at the carrier recovery top

`timescale 1ns / 1ps

module tb_cpr_top;
  import cyb_cpr_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned Tags = 4;
  localparam int unsigned ExitDepth = OUT_DEPTH - 1;
  localparam int unsigned Lead = ExitDepth - EVENT_DEPTH;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                     rst_n = 1'b1;
  logic                     presetn = 1'b1;
  logic                     ready;
  logic                     in_valid = 1'b0;
  logic                     in_frame_start = 1'b0;
  sym_lanes_t [NUM_POL-1:0] data = '0;
  logic                     pick = 1'b0;
  sym_t       [   Tags-1:0] noise = '0;
  logic       [ APB_AW-1:0] paddr = '0;
  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic       [ APB_DW-1:0] pwdata = '0;
  logic       [ APB_DW-1:0] prdata;
  logic                     pslverr;

  cyb_cpr_formal_top #(
      .TAGS(Tags)
  ) u_top (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .presetn_i       (presetn),
      .ready_o         (ready),
      .in_valid_i      (in_valid),
      .in_frame_start_i(in_frame_start),
      .data_i          (data),
      .pick_i          (pick),
      .noise_i         (noise),
      .paddr_i         (paddr),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .pwdata_i        (pwdata),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr)
  );

  // unwrapping and exit checks of each polarization, on the tick clock
  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    logic  [Lead-1:0] restart_valid;
    quad_t [Lead-1:0] restart_value;

    for (genvar k = 0; k < Lead; k++) begin : g_restart
      assign restart_valid[k] = u_top.u_dut.g_pol[p].u_delay.restart_q[ExitDepth-k].valid;
      assign restart_value[k] = u_top.u_dut.g_pol[p].u_delay.restart_q[ExitDepth-k].value;
    end

    cyb_cpr_unwrap_check u_unwrap (
        .clk_i  (u_top.u_dut.clk_tick),
        .rst_ni (u_top.u_dut.rst_dp_n),
        .phase_i(u_top.u_dut.g_pol[p].u_estimate.phase_q),
        .est_i  (u_top.u_dut.g_pol[p].estimate),
        .fill_i (u_top.u_dut.g_pol[p].u_estimate.fill_q)
    );

    cyb_cpr_event_check #(
        .EXIT (1'b1),
        .DEPTH(QUEUE_DEPTH),
        .LEAD (Lead)
    ) u_events (
        .clk_i            (u_top.u_dut.clk_tick),
        .rst_ni           (u_top.u_dut.rst_dp_n),
        .event_i          (u_top.u_dut.g_pol[p].slip_event),
        .due_i            (u_top.u_dut.g_pol[p].u_delay.event_due),
        .lane_i           (u_top.u_dut.g_pol[p].u_delay.event_lane),
        .value_i          (u_top.u_dut.g_pol[p].u_delay.event_value),
        .count_i          (u_top.u_dut.g_pol[p].u_delay.u_queue.count_q),
        .now_i            (u_top.u_dut.g_pol[p].u_delay.u_queue.now_q),
        .stamp_i          (u_top.u_dut.g_pol[p].u_delay.u_queue.stamp_q),
        .entry_lane_i     (u_top.u_dut.g_pol[p].u_delay.u_queue.lane_q),
        .entry_value_i    (u_top.u_dut.g_pol[p].u_delay.u_queue.value_q),
        .push_i           (u_top.u_dut.g_pol[p].u_delay.u_queue.push),
        .lane_correction_i(u_top.u_dut.g_pol[p].u_delay.lane_correction),
        .correction_i     (u_top.u_dut.g_pol[p].u_delay.correction_q),
        .slip_i           (u_top.u_dut.g_pol[p].u_delay.slip_q),
        .restart_valid_i  (restart_valid),
        .restart_value_i  (restart_value)
    );
  end

  // counts
  int unsigned tracked = 0;
  int unsigned outputs = 0;
  int unsigned frames = 0;
  int unsigned commits = 0;
  int unsigned events = 0;
  int unsigned resets = 0;
  int unsigned apb_resets = 0;

  always_ff @(posedge clk) begin
    if (ready) begin
      outputs <= outputs + int'(u_top.out_valid);
      tracked <= tracked + int'(u_top.out_valid && u_top.u_latency.at_exit);
      frames  <= frames + int'(u_top.u_dut.take);
    end
  end

  always_ff @(posedge u_top.u_dut.clk_tick) begin
    if (u_top.u_dut.rst_dp_n) begin
      events <= events + int'(u_top.u_dut.g_pol[POL_X].slip_event.valid)
          + int'(u_top.u_dut.g_pol[POL_Y].slip_event.valid);
    end
  end

  // APB writes, each a setup and an access phase
  task automatic apb_write(input logic [APB_AW-1:0] address, input logic [APB_DW-1:0] value);
    paddr   <= address;
    pwrite  <= 1'b1;
    pwdata  <= value;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // a legal set, with short frames so that frame starts come often
  task automatic commit_random();
    int unsigned v;
    int unsigned t;
    v = $urandom_range(1, HISTORY);
    t = $urandom_range(v / 2 + 1, v);
    apb_write(ADDR_EST, APB_DW'($urandom_range(0, 3) | ($urandom_range(0, 3
              ) << 4) | (v << 8) | (t << 12)));
    apb_write(ADDR_FRAME, APB_DW'($urandom_range(2, 12)));
    apb_write(ADDR_SEED_X, APB_DW'($urandom_range(1, 32767)));
    apb_write(ADDR_SEED_Y, APB_DW'($urandom_range(1, 32767)));
    apb_write(ADDR_CTRL, APB_DW'($urandom_range(0, 3)));
    apb_write(ADDR_COMMIT, 32'd1);
    commits++;
  endtask

  int unsigned seed = 1;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    #0.5 presetn = 1'b0;
    repeat (4) @(posedge clk);
    presetn <= 1'b1;
    repeat (4) @(posedge clk);
    forever begin
      repeat ($urandom_range(20, 400)) @(posedge clk);
      if ($urandom_range(0, 49) == 0) begin
        presetn <= 1'b0;
        apb_resets++;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        presetn <= 1'b1;
        repeat (4) @(posedge clk);
      end else begin
        commit_random();
      end
    end
  end

  // traffic: gaps, frame starts every F taken cycles with a stray or missing
  // one now and then, random constellation points, and datapath resets
  int unsigned frame_length = 256;
  int unsigned frame_cycle = 0;
  int unsigned gap_percent = 0;
  int unsigned reset_at = 0;

  function automatic sample_t level();
    return sample_t'((2 * $urandom_range(0, 3) - 3) * AMP);
  endfunction

  initial begin
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);

      if (cycle % 4000 == 0) gap_percent = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(5, 60);
      if (cycle % 10000 == 0) reset_at = cycle + $urandom_range(100, 9999);
      rst_n <= (cycle != reset_at);
      if (cycle == reset_at) resets++;

      // the framer follows the committed F
      if (cycle % 500 == 0) frame_length = int'(u_top.u_dut.active.f);

      pick <= ($urandom_range(0, 2) == 0);
      for (int t = 0; t < Tags; t++) noise[t] <= sym_t'($urandom());
      if ($urandom_range(0, 99) < gap_percent) begin
        in_valid <= 1'b0;
        in_frame_start <= $urandom_range(0, 1);
      end else begin
        in_valid <= 1'b1;
        in_frame_start <= (frame_cycle == 0);
        if ($urandom_range(0, 199) == 0) in_frame_start <= (frame_cycle != 0);
        frame_cycle = (frame_cycle + 1 >= frame_length) ? 0 : frame_cycle + 1;
        for (int p = 0; p < NUM_POL; p++) begin
          for (int l = 0; l < LANES; l++) begin
            data[p][l] <= '{i: level(), q: level()};
          end
        end
      end
    end

    $display("outputs %0d, tracked cycles out %0d, frame starts %0d, commits %0d, events %0d",
             outputs, tracked, frames, commits, events);
    $display("datapath resets %0d, APB resets %0d", resets, apb_resets);
    if (tracked > 300 && frames > 1000 && commits > 50 && events > 100 && resets > 2) begin
      $display("PASS cpr_formal_top_sva");
    end else begin
      $display("FAIL cpr_formal_top_sva: too little traffic reached the checks");
    end
    $finish;
  end

endmodule
