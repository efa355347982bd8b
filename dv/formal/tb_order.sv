// Random traffic for the concurrent twins of the order proofs

`timescale 1ns / 1ps

module tb_order;
  import cyb_pkg::*;

  localparam int unsigned Cycles = 400000;
  localparam int unsigned ProfileW = $bits(profile_t);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                       rst_n = 1'b1;
  logic                                       in_valid = 1'b0;
  logic                                       in_start = 1'b0;
  profile_t                                   active = '0;
  epoch_t                                     epoch = '0;
  ctl_t     [NUM_STAGES-1:0]                  wb_ctl;
  logic     [NUM_STAGES-1:0][CW_PER_TICK-1:0] wb_uncorr = '0;
  logic                                       out_valid;
  logic                                       out_block_start;
  logic                                       status_valid;
  status_t                                    status;

  cyb_formal_front #(
      .NUM_TRACKERS(RING_DEPTH),
      .PICK_BY_TAG (1'b1)
  ) u_front (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (in_valid),
      .in_block_start_i (in_start),
      .active_i         (active),
      .epoch_i          (epoch),
      .wb_ctl_i         (wb_ctl),
      .wb_uncorr_i      (wb_uncorr),
      .pick_i           ('0),
      .out_valid_o      (out_valid),
      .out_block_start_o(out_block_start),
      .status_valid_o   (status_valid),
      .status_o         (status)
  );

  // The stages are delay lines of their control word, L_SOFT or L_HARD ticks
  // from the ring's read to the write-back.
  ctl_t [NUM_STAGES-1:0][L_SOFT-1:0] stage_pipe;

  always_ff @(posedge u_front.clk_tick or negedge rst_n) begin
    if (!rst_n) begin
      stage_pipe <= '0;
    end else begin
      for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
        stage_pipe[stage] <= {stage_pipe[stage][L_SOFT-2:0], u_front.stage_ctl[stage]};
      end
    end
  end

  always_comb begin
    for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
      wb_ctl[stage] = stage_pipe[stage][((stage<NUM_SOFT)?L_SOFT : L_HARD)-1];
    end
  end

  // counts
  int unsigned accepted = 0;
  int unsigned aborted = 0;
  int unsigned left = 0;
  int unsigned resets = 0;

  always_ff @(posedge clk) begin
    if (rst_n && u_front.adv && u_front.desc_wr) accepted <= accepted + 1;
    if (rst_n && u_front.adv && u_front.abort) aborted <= aborted + 1;
    if (rst_n && status_valid) left <= left + 1;
  end

  // framer
  int unsigned row = 0;
  int unsigned seed = 1;
  int unsigned gap_percent = 30;
  int unsigned reset_at = 0;

  // waves on request, for a build with tracing
  string waves;

  initial begin
    if ($value$plusargs("waves=%s", waves)) begin
      $dumpfile(waves);
      $dumpvars(0, tb_order);
    end
  end

  // The reset falls after time 0, because the flops behind the gated clock
  // see no clock edge in reset and take the reset only from its falling edge.
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);

      // traffic phases: full rate, light gaps, heavy gaps
      if (cycle % 20000 == 0) gap_percent = (cycle / 20000 % 3 == 0) ? 0 : $urandom_range(5, 60);

      // one datapath reset in mid-traffic in every 40,000 cycles
      if (cycle % 40000 == 0) reset_at = cycle + $urandom_range(1000, 39999);
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        resets++;
        row = 0;
      end else begin
        rst_n <= 1'b1;
      end

      active <= profile_t'(ProfileW'({$urandom(), $urandom()}));
      if ($urandom_range(0, 99) < 5) epoch <= epoch + epoch_t'(1);
      for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
        wb_uncorr[stage] <= CW_PER_TICK'($urandom());
      end

      if ($urandom_range(0, 99) < gap_percent) begin
        in_valid <= 1'b0;
        in_start <= $urandom_range(0, 1);
      end else begin
        in_valid <= 1'b1;
        in_start <= (row == 0);
        // misplaced, missing or stray block-starts
        if ($urandom_range(0, 999) < 3) in_start <= (row != 0);
        row = (row == NUM_GROUPS - 1) ? 0 : row + 1;
        if ($urandom_range(0, 999) < 2) row = $urandom_range(0, NUM_GROUPS - 1);
      end
    end

    $display("accepted %0d, aborted %0d, left %0d, datapath resets %0d", accepted, aborted, left,
             resets);
    if (left > 1000 && aborted > 10 && resets > 3) begin
      $display("PASS order_sva");
    end else begin
      $display("FAIL order_sva: too little traffic reached the checks");
    end
    $finish;
  end

endmodule
