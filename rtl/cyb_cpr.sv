// Carrier phase recovery, dual polarization
//
// Taken input cycles are registered on clk_i, and the registered advance
// opens the tick clock, so every unit behind the input register steps once
// per tick and holds otherwise. Each polarization runs blind phase search on
// seven sub-blocks, derotates, checks the derotated pilots and corrects slips
// in its delay line. The frame unit gives every cycle the settings of its
// frame, and we carry them down with the cycle to the depth of each unit.

`include "cyb_assert.svh"

module cyb_cpr
  import cyb_cpr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    output logic ready_o,

    input logic       in_valid_i,
    input logic       in_frame_start_i,
    input sym_lanes_t in_x_i,
    input sym_lanes_t in_y_i,

    output logic                     out_valid_o,
    output logic                     out_frame_start_o,
    output sym_lanes_t               out_x_o,
    output sym_lanes_t               out_y_o,
    output logic       [NUM_POL-1:0] out_lock_o,
    output logic       [NUM_POL-1:0] out_slip_o,

    input  logic [  APB_AW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [  APB_PW-1:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_o
);

  localparam int unsigned TICKS_W = $clog2(OUT_DEPTH + 1);

  // internal resets
  logic rst_dp_n;
  logic rst_apb_n;

  cyb_reset_sync #(
      .STAGES(RESET_STAGES)
  ) u_rst_dp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_dp_n)
  );

  cyb_reset_sync #(
      .STAGES(RESET_STAGES)
  ) u_rst_apb (
      .clk_i (clk_i),
      .rst_ni(presetn_i),
      .rst_no(rst_apb_n)
  );

  // input register and advance
  logic taken;
  sym_lanes_t [NUM_POL-1:0] in_sym_q;
  logic in_frame_start_q;
  logic adv_q;
  logic fresh_q;
  logic [TICKS_W-1:0] ticks_q;
  logic out_valid_q;
  logic output_started;

  assign ready_o = rst_dp_n;
  assign taken   = in_valid_i && ready_o;

  always_ff @(posedge clk_i) begin
    if (taken) begin
      in_sym_q[POL_X] <= in_x_i;
      in_sym_q[POL_Y] <= in_y_i;
    end
  end

  // The tick count saturates at the output depth, where the first input
  // cycle reaches the output register.
  always_ff @(posedge clk_i or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      in_frame_start_q <= 1'b0;
      adv_q <= 1'b0;
      fresh_q <= 1'b0;
      ticks_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (taken) in_frame_start_q <= in_frame_start_i;
      adv_q   <= taken;
      fresh_q <= adv_q;
      if (adv_q && ticks_q != TICKS_W'(OUT_DEPTH)) ticks_q <= ticks_q + 1'b1;
      out_valid_q <= adv_q && (ticks_q >= TICKS_W'(LAT_TICKS));
    end
  end

  assign output_started = ticks_q == TICKS_W'(OUT_DEPTH);

  // The tick clock also runs while the datapath reset is active, so that
  // every flop behind the gate sees clock edges in reset, also in simulation
  // from a random start state where the reset has no falling edge.
  logic clk_tick;
  logic tick_en;

  assign tick_en = adv_q || !rst_dp_n;

  cyb_clock_gate u_tick_gate (
      .clk_i    (clk_i),
      .en_i     (tick_en),
      .test_en_i(1'b0),
      .clk_o    (clk_tick)
  );

  // registers
  settings_t active;
  epoch_t active_epoch;
  logic take;
  frame_report_t frame_report;
  det_report_t [NUM_POL-1:0] det_report;

  cyb_cpr_ctrl u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_apb_n),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .active_o      (active),
      .epoch_o       (active_epoch),
      .take_i        (take),
      .report_valid_i(fresh_q),
      .frame_report_i(frame_report),
      .det_report_i  (det_report),
      .irq_o         (irq_o)
  );

  // framing and the settings of each cycle
  settings_t   frame_settings;
  epoch_t      frame_epoch;
  frame_info_t frame_info;

  cyb_cpr_frame u_frame (
      .clk_i        (clk_tick),
      .rst_ni       (rst_dp_n),
      .adv_i        (adv_q),
      .frame_start_i(in_frame_start_q),
      .active_i     (active),
      .epoch_i      (active_epoch),
      .take_o       (take),
      .settings_o   (frame_settings),
      .epoch_o      (frame_epoch),
      .info_o       (frame_info),
      .report_o     (frame_report)
  );

  // The set, epoch and framing of the cycle at each depth from the frame
  // unit's register down to the pilot and delay units. The epoch has no
  // reader but the assertions, so synthesis drops it.
  settings_t   [  ROT_DEPTH:FRAME_DEPTH] settings_at;
  epoch_t      [  ROT_DEPTH:FRAME_DEPTH] epoch_at;
  frame_info_t [  ROT_DEPTH:FRAME_DEPTH] info_at;
  settings_t   [ROT_DEPTH:FRAME_DEPTH+1] settings_q;
  epoch_t      [ROT_DEPTH:FRAME_DEPTH+1] epoch_q;
  frame_info_t [ROT_DEPTH:FRAME_DEPTH+1] info_q;

  always_ff @(posedge clk_tick or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      settings_q <= {(ROT_DEPTH - FRAME_DEPTH) {SETTINGS_RESET}};
      epoch_q <= '0;
      info_q <= '0;
    end else begin
      settings_q <= settings_at[ROT_DEPTH-1:FRAME_DEPTH];
      epoch_q <= epoch_at[ROT_DEPTH-1:FRAME_DEPTH];
      info_q <= info_at[ROT_DEPTH-1:FRAME_DEPTH];
    end
  end

  assign settings_at = {settings_q, frame_settings};
  assign epoch_at = {epoch_q, frame_epoch};
  assign info_at = {info_q, frame_info};

  // polarizations
  sym_lanes_t [NUM_POL-1:0] out_sym;
  logic       [NUM_POL-1:0] out_boundary;
  logic       [NUM_POL-1:0] out_slip;
  logic       [NUM_POL-1:0] out_lock;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    metric_cycle_t metric;
    estimate_t estimate;
    sym_lanes_t stream;
    sym_t [PILOT_SLOTS-1:0] pilot;
    cpr_event_t slip_event;

    // sub-block metrics
    for (genvar j = 0; j < NUM_SUB; j++) begin : g_metric
      cyb_cpr_metric u_metric (
          .clk_i (clk_tick),
          .rst_ni(rst_dp_n),
          .sym_i (in_sym_q[p][SUB*j+:SUB]),
          .sum_o (metric[j])
      );
    end

    // estimate and derotation
    cyb_cpr_estimate u_estimate (
        .clk_i   (clk_tick),
        .rst_ni  (rst_dp_n),
        .metric_i(metric),
        .k_i     (settings_at[METRIC_DEPTH+1].k),
        .est_o   (estimate)
    );

    cyb_cpr_rotate u_rotate (
        .clk_i   (clk_tick),
        .rst_ni  (rst_dp_n),
        .sym_i   (in_sym_q[p]),
        .est_i   (estimate),
        .bypass_i(settings_at[EST_DEPTH].bypass),
        .stream_o(stream),
        .pilot_o (pilot)
    );

    // unwrap steps from the estimate's depth to the pilot unit's
    step_cycle_t [ROT_DEPTH:EST_DEPTH+1] step_q;

    always_ff @(posedge clk_tick or negedge rst_dp_n) begin
      if (!rst_dp_n) begin
        step_q <= '0;
      end else begin
        step_q <= {step_q[ROT_DEPTH-1:EST_DEPTH+1], estimate.step};
      end
    end

    // pilot detector and slip correction
    logic [2*PILOT_SLOTS-1:0] pilot_sign;

    assign pilot_sign = (p == POL_X) ? info_at[ROT_DEPTH].sign_x : info_at[ROT_DEPTH].sign_y;

    cyb_cpr_pilot u_pilot (
        .clk_i     (clk_tick),
        .rst_ni    (rst_dp_n),
        .info_i    (info_at[ROT_DEPTH]),
        .pilot_i   (pilot),
        .sign_i    (pilot_sign),
        .step_i    (step_q[ROT_DEPTH]),
        .settings_i(settings_at[ROT_DEPTH]),
        .report_o  (det_report[p]),
        .event_o   (slip_event)
    );

    cyb_cpr_delay u_delay (
        .clk_i        (clk_tick),
        .rst_ni       (rst_dp_n),
        .stream_i     (stream),
        .bypass_i     (settings_at[ROT_DEPTH].bypass),
        .frame_start_i(info_at[ROT_DEPTH].boundary),
        .event_i      (slip_event),
        .lock_i       (det_report[p].lock),
        .out_o        (out_sym[p]),
        .frame_start_o(out_boundary[p]),
        .slip_o       (out_slip[p]),
        .lock_o       (out_lock[p])
    );
  end

  // outputs
  assign out_valid_o = out_valid_q;
  assign out_frame_start_o = out_valid_q && out_boundary[POL_X];
  assign out_x_o = out_sym[POL_X];
  assign out_y_o = out_sym[POL_Y];
  assign out_slip_o = out_valid_q ? out_slip : '0;
  assign out_lock_o = output_started ? out_lock : '0;

  // resets and the advance
  `CYB_ASSERT(NoInputTakenInReset, !rst_dp_n |-> !ready_o, clk_i, 1'b1)
  `CYB_ASSERT(NoAdvanceInReset, !rst_dp_n |-> (!adv_q && !fresh_q && !take), clk_i, 1'b1)
  `CYB_ASSERT(
      OutputsLowInReset,
      !rst_dp_n |-> (!out_valid_o && !out_frame_start_o && out_slip_o == '0 && out_lock_o == '0),
      clk_i, 1'b1)
  `CYB_ASSERT(TakeOnAdvance, take |-> adv_q, clk_i, rst_dp_n)
  `CYB_ASSERT(AdvanceControlKnown, !$isunknown({in_valid_i, adv_q, take}), clk_i, rst_dp_n)

  // output pattern
  `CYB_ASSERT(OutputAfterAdvance, out_valid_o |-> fresh_q, clk_i, rst_dp_n)
  `CYB_ASSERT(OutputEveryTickAfterLatency, (fresh_q && output_started) |-> out_valid_o, clk_i,
              rst_dp_n)
  `CYB_ASSERT(StrobesWithOutput, (out_frame_start_o || out_slip_o != '0) |-> out_valid_o, clk_i,
              rst_dp_n)
  `CYB_ASSERT(LockHeldBetweenOutputs, (rst_dp_n && $past(rst_dp_n) && !out_valid_o) |-> $stable
                                      (out_lock_o), clk_i, rst_dp_n)
  `CYB_ASSERT(PolarizationsShareFrames,
              out_valid_o |-> (out_boundary[POL_X] == out_boundary[POL_Y]), clk_i, rst_dp_n)
  `CYB_ASSERT(OutputStrobesKnown, !$isunknown({out_valid_o, out_frame_start_o, out_slip_o,
                                               out_lock_o}), clk_i, rst_dp_n)

  // One set and one epoch per frame at every depth. Depth d holds a cycle of
  // this reset's traffic once more than d advances have passed, so the first
  // comparisons at each depth wait for that.
  for (genvar d = FRAME_DEPTH; d <= ROT_DEPTH; d++) begin : g_depth_check
    `CYB_ASSERT(
        EpochChangesAtFrameStart,
        (ticks_q > TICKS_W'(d) && epoch_at[d] != $past(epoch_at[d])) |-> info_at[d].accepted,
        clk_tick, rst_dp_n)
    `CYB_ASSERT(
        SettingsChangeAtFrameStart,
        (ticks_q > TICKS_W'(d) && settings_at[d] != $past(settings_at[d])) |-> info_at[d].accepted,
        clk_tick, rst_dp_n)
    `CYB_ASSERT(AcceptedIsBoundary, info_at[d].accepted |-> info_at[d].boundary, clk_tick, rst_dp_n)
  end

`ifndef SYNTHESIS
  // Correction and frame starts of the cycles from the pilot unit's entry to
  // the exit, which the datapath does not carry.
  logic [OUT_DEPTH-1:ROT_DEPTH+1] correction_on_q;
  logic [OUT_DEPTH-1:ROT_DEPTH+1] accepted_q;

  always_ff @(posedge clk_tick or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      correction_on_q <= {(OUT_DEPTH - ROT_DEPTH - 1) {SETTINGS_RESET.corr_en}};
      accepted_q <= '0;
    end else begin
      correction_on_q <= {correction_on_q[OUT_DEPTH-2:ROT_DEPTH+1], settings_at[ROT_DEPTH].corr_en};
      accepted_q <= {accepted_q[OUT_DEPTH-2:ROT_DEPTH+1], info_at[ROT_DEPTH].accepted};
    end
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol_check
    quad_t                           reference;
    quad_t                           correction;
    logic                            pending;
    vote_t                           entry_t;
    logic                            entry_corr_en;
    logic  [OUT_DEPTH-1:ROT_DEPTH+1] line_bypass;

    assign reference = g_pol[p].u_pilot.c_ref_q;
    assign correction = g_pol[p].u_delay.correction_q;
    assign pending = g_pol[p].u_pilot.events_pending || g_pol[p].u_delay.events_pending;
    assign entry_t = g_pol[p].u_pilot.entry_t_q;
    assign entry_corr_en = g_pol[p].u_pilot.entry_corr_en_q;
    assign line_bypass = g_pol[p].u_delay.bypass_q;

    // Once every decision's events have been applied, and none of them was
    // withheld because the correction was off, the exit turns by c_ref.
    `CYB_ASSERT(ExitCorrectionIsReference,
                (&correction_on_q && !pending) |-> (correction == reference), clk_tick, rst_dp_n)
    `CYB_COVER(CorrectionCaughtUp, &correction_on_q && !pending && (reference != '0), clk_tick,
               rst_dp_n)

    // the pilot unit's settings at its entry register
    `CYB_ASSERT(PilotSettingsChangeAtFrameStart,
                (ticks_q > TICKS_W'(ROT_DEPTH + 1) && {entry_t, entry_corr_en} != $past(
                    {entry_t, entry_corr_en}
                )) |-> accepted_q[ROT_DEPTH+1],
                clk_tick, rst_dp_n)

    for (genvar d = ROT_DEPTH + 1; d < OUT_DEPTH; d++) begin : g_line_check
      `CYB_ASSERT(
          BypassChangesAtFrameStart,
          (ticks_q > TICKS_W'(d) && line_bypass[d] != $past(line_bypass[d])) |-> accepted_q[d],
          clk_tick, rst_dp_n)
    end
  end
`endif

  `CYB_COVER(FrameStartLeaves, out_frame_start_o, clk_i, rst_dp_n)
  `CYB_COVER(SlipLeaves, out_slip_o != '0, clk_i, rst_dp_n)
  `CYB_COVER(TakeAfterGap, take && !fresh_q, clk_i, rst_dp_n)

endmodule
