// One set and one epoch per frame at every depth of the top

`include "cyb_assert.svh"

module cyb_cpr_epoch_check
  import cyb_cpr_pkg::*;
#(
    localparam int unsigned ENTERED_MAX = ROT_DEPTH + BACK_LIMIT,
    localparam int unsigned ENTERED_W   = $clog2(ENTERED_MAX + 1)
) (
    input logic clk_i,
    input logic ready_i,

    input logic      take_i,
    input settings_t active_i,
    input epoch_t    epoch_i,

    input settings_t [ROT_DEPTH:FRAME_DEPTH] settings_i,
    input epoch_t    [ROT_DEPTH:FRAME_DEPTH] epoch_at_i,
    input logic      [ROT_DEPTH:FRAME_DEPTH] accepted_i,

    // bypass flags of each polarization in the rotator and the delay line
    input logic                                        clk_tick_i,
    input logic                                        rst_tick_ni,
    input logic [NUM_POL-1:0]                          rotate_bypass_i,
    input logic [NUM_POL-1:0][OUT_DEPTH-1:ROT_DEPTH+1] line_bypass_i,

    // T and CORR_EN in the pilot detector's entry register, depth 11
    input vote_t [NUM_POL-1:0] pilot_t_i,
    input logic  [NUM_POL-1:0] pilot_corr_en_i,

    // the pilot detector's count of ticks since the reset, for a lemma
    input logic [NUM_POL-1:0][ENTERED_W-1:0] pilot_entered_i
);

  localparam int unsigned LineStart = ROT_DEPTH + 1;
  localparam int unsigned ExitDepth = OUT_DEPTH - 1;

  // values of the previous cycle
  logic                                                   ready_q;
  logic                                                   take_q;
  settings_t                                              active_q;
  epoch_t                                                 epoch_q;
  logic                                                   seen_q;
  settings_t [ROT_DEPTH:FRAME_DEPTH]                      settings_q;
  epoch_t    [ROT_DEPTH:FRAME_DEPTH]                      epoch_at_q;
  logic      [          NUM_POL-1:0][ExitDepth:LineStart] line_bypass_q;
  vote_t     [          NUM_POL-1:0]                      pilot_t_q;
  logic      [          NUM_POL-1:0]                      pilot_corr_q;

  always_ff @(posedge clk_i) begin
    ready_q       <= ready_i;
    take_q        <= take_i;
    active_q      <= active_i;
    epoch_q       <= epoch_i;
    settings_q    <= settings_i;
    epoch_at_q    <= epoch_at_i;
    line_bypass_q <= line_bypass_i;
    pilot_t_q     <= pilot_t_i;
    pilot_corr_q  <= pilot_corr_en_i;
  end

  // an accepted frame start has reached depth 1 since the reset
  always_ff @(posedge clk_i) begin
    if (!ready_i) begin
      seen_q <= 1'b0;
    end else if (take_i) begin
      seen_q <= 1'b1;
    end
  end

  // Accepted flags of the delay line's depths, and the ticks since the
  // reset. The pilot detector's entry register clears CORR_EN until the
  // stream reaches it.
  localparam int unsigned FillW = $clog2(OUT_DEPTH + 1);

  logic [ExitDepth:LineStart] line_accepted_q;
  logic [          FillW-1:0] fill_q;

  always_ff @(posedge clk_tick_i or negedge rst_tick_ni) begin
    if (!rst_tick_ni) begin
      line_accepted_q <= '0;
      fill_q <= '0;
    end else begin
      line_accepted_q <= {line_accepted_q[ExitDepth-1:LineStart], accepted_i[ROT_DEPTH]};
      if (fill_q != FillW'(OUT_DEPTH)) fill_q <= fill_q + 1'b1;
    end
  end

  // Depths of the top
  //
  // Neighbouring depths hold neighbouring input cycles, so they carry the
  // same set and epoch unless the younger cycle is an accepted frame start.
  logic steady;
  logic snapshot_ok;
  logic reset_set_ok;
  logic [ROT_DEPTH:FRAME_DEPTH] change_ok;
  logic [ROT_DEPTH:FRAME_DEPTH] neighbour_ok;

  assign steady = ready_i && ready_q;
  assign snapshot_ok = !take_q || ((settings_i[FRAME_DEPTH] == active_q)
                                   && (epoch_at_i[FRAME_DEPTH] == epoch_q));
  assign reset_set_ok = seen_q || (settings_i[FRAME_DEPTH] == SETTINGS_RESET);

  for (genvar d = FRAME_DEPTH; d <= ROT_DEPTH; d++) begin : g_depth
    assign change_ok[d] = !steady || accepted_i[d]
        || ((settings_i[d] == settings_q[d]) && (epoch_at_i[d] == epoch_at_q[d]));
    if (d < ROT_DEPTH) begin : g_older
      assign neighbour_ok[d] = accepted_i[d]
          || ((settings_i[d] == settings_i[d+1]) && (epoch_at_i[d] == epoch_at_i[d+1]));
    end else begin : g_last
      assign neighbour_ok[d] = 1'b1;
    end
  end

  // bypass in the rotator and the delay line
  logic [NUM_POL-1:0]                      rotate_ok;
  logic [NUM_POL-1:0][ExitDepth:LineStart] line_change_ok;
  logic [NUM_POL-1:0][ExitDepth:LineStart] line_neighbour_ok;

  logic [NUM_POL-1:0]                      pilot_change_ok;
  logic [NUM_POL-1:0]                      pilot_neighbour_ok;
  logic [NUM_POL-1:0]                      pilot_ticks_ok;
  logic                                    pilot_filled;

  assign pilot_filled = fill_q > FillW'(LineStart);

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    assign pilot_change_ok[p] = !steady || line_accepted_q[LineStart]
        || ((pilot_t_i[p] == pilot_t_q[p])
            && (!pilot_filled || (pilot_corr_en_i[p] == pilot_corr_q[p])));
    assign pilot_neighbour_ok[p] = accepted_i[ROT_DEPTH]
        || ((pilot_t_i[p] == settings_i[ROT_DEPTH].t)
            && ((fill_q < FillW'(LineStart)) || (pilot_corr_en_i[p] == settings_i[ROT_DEPTH].corr_en)));
    assign rotate_ok[p] = rotate_bypass_i[p] == settings_i[ROT_DEPTH-1].bypass;
    assign pilot_ticks_ok[p] = (fill_q <= FillW'(OUT_DEPTH)) && (32'(pilot_entered_i[p])
        == ((32'(fill_q) > ENTERED_MAX) ? ENTERED_MAX : 32'(fill_q)));
    for (genvar d = LineStart; d <= ExitDepth; d++) begin : g_line
      logic younger;

      assign younger = (d == LineStart) ? settings_i[ROT_DEPTH].bypass : line_bypass_i[p][d-1];
      assign line_change_ok[p][d] = !steady || line_accepted_q[d]
          || (line_bypass_i[p][d] == line_bypass_q[p][d]);
      assign line_neighbour_ok[p][d] = ((d == LineStart) ? accepted_i[ROT_DEPTH]
                                        : line_accepted_q[d-1]) || (younger == line_bypass_i[p][d]);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (ready_i) begin
      SnapshotOfActiveSet : assert (snapshot_ok);
      ResetSetBeforeFrames : assert (reset_set_ok);
      RotatorBypassX : assert (rotate_ok[POL_X]);
      RotatorBypassY : assert (rotate_ok[POL_Y]);
      PilotEntryChangesAtFrameStartX : assert (pilot_change_ok[POL_X]);
      PilotEntryChangesAtFrameStartY : assert (pilot_change_ok[POL_Y]);
      FrameKeepsPilotEntryX : assert (pilot_neighbour_ok[POL_X]);
      FrameKeepsPilotEntryY : assert (pilot_neighbour_ok[POL_Y]);
`ifdef CYB_LEMMAS
      LemmaPilotTicksX : assert (pilot_ticks_ok[POL_X]);
      LemmaPilotTicksY : assert (pilot_ticks_ok[POL_Y]);
`endif
    end
  end

  for (genvar d = FRAME_DEPTH; d <= ROT_DEPTH; d++) begin : g_assert
    always_ff @(posedge clk_i) begin
      if (ready_i) begin
        SetChangesAtFrameStart : assert (change_ok[d]);
        FrameKeepsItsSet : assert (neighbour_ok[d]);
      end
    end
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_line_assert
    for (genvar d = LineStart; d <= ExitDepth; d++) begin : g_depth
      always_ff @(posedge clk_i) begin
        if (ready_i) begin
          BypassChangesAtFrameStart : assert (line_change_ok[p][d]);
          FrameKeepsItsBypass : assert (line_neighbour_ok[p][d]);
        end
      end
    end
  end
`else
  `CYB_ASSERT(SnapshotOfActiveSet, snapshot_ok, clk_i, ready_i)
  `CYB_ASSERT(ResetSetBeforeFrames, reset_set_ok, clk_i, ready_i)
  `CYB_ASSERT(RotatorBypass, &rotate_ok, clk_i, ready_i)
  `CYB_ASSERT(PilotEntryChangesAtFrameStart, &pilot_change_ok, clk_i, ready_i)
  `CYB_ASSERT(FrameKeepsPilotEntry, &pilot_neighbour_ok, clk_i, ready_i)
  `CYB_ASSERT(LemmaPilotTicks, &pilot_ticks_ok, clk_i, ready_i)
  `CYB_ASSERT(SetChangesAtFrameStart, &change_ok, clk_i, ready_i)
  `CYB_ASSERT(FrameKeepsItsSet, &neighbour_ok, clk_i, ready_i)
  `CYB_ASSERT(BypassChangesAtFrameStart, &line_change_ok, clk_i, ready_i)
  `CYB_ASSERT(FrameKeepsItsBypass, &line_neighbour_ok, clk_i, ready_i)
`endif

endmodule
