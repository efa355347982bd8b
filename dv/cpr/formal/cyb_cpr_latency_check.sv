// Every taken input cycle leaves once, LAT_TICKS ticks later, at the pins

`include "cyb_assert.svh"

module cyb_cpr_latency_check
  import cyb_cpr_pkg::*;
#(
    parameter int unsigned TAGS = 2,
    localparam int unsigned TICKS_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic            clk_i,
    input  logic            ready_i,
    input  logic            in_valid_i,
    input  logic            pick_i,
    output logic            mark_o,
    input  logic            out_valid_i,
    input  sym_t [TAGS-1:0] out_tag_i,

    // pipeline state, for the lemmas
    input logic                                             adv_i,
    input logic [TICKS_W-1:0]                               ticks_i,
    input sym_t [   TAGS-1:0][OUT_DEPTH:0]                  depth_i,
    input logic [   TAGS-1:0][        1:0][ROT_CONST_W-1:0] factor_i
);

  localparam sym_t Mark = '{i: sample_t'(4 * AMP), q: '0};
  localparam int unsigned MarkDepths = ROT_DEPTH;
  localparam logic [ROT_CONST_W-1:0] CosMin = ROT_CONST_W'(181);

  // ticks by the spec: a taken cycle is a tick when the next cycle is
  // outside the datapath reset, and its output follows one cycle later
  logic               taken;
  logic               taken_q;
  logic               tick;
  logic [TICKS_W-1:0] ticks_q;
  logic               expect_q;
  logic               entered_q;

  assign taken = in_valid_i && ready_i;
  assign tick  = taken_q && ready_i;

  always_ff @(posedge clk_i) begin
    if (!ready_i) begin
      taken_q   <= 1'b0;
      ticks_q   <= '0;
      expect_q  <= 1'b0;
      entered_q <= 1'b0;
    end else begin
      taken_q   <= taken;
      expect_q  <= tick && (ticks_q >= TICKS_W'(LAT_TICKS));
      entered_q <= entered_q || taken;
      if (tick && (ticks_q != TICKS_W'(OUT_DEPTH))) begin
        ticks_q <= ticks_q + 1'b1;
      end
    end
  end

  // The tracker takes one taken cycle at a time and counts the ticks that
  // move it, one depth each. The wrapper puts the mark in the tag lanes of
  // that cycle and zero in those of every other taken cycle.
  logic               busy_q;
  logic               newest_q;
  logic [TICKS_W-1:0] age_q;

  assign mark_o = taken && pick_i && !busy_q;

  // The input register keeps the newest taken cycle, however many ticks
  // have passed.
  always_ff @(posedge clk_i) begin
    if (!ready_i) begin
      newest_q <= 1'b0;
    end else if (taken) begin
      newest_q <= mark_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ready_i) begin
      busy_q <= 1'b0;
      age_q  <= '0;
    end else if (mark_o) begin
      busy_q <= 1'b1;
      age_q  <= '0;
    end else if (busy_q && tick) begin
      if (age_q == TICKS_W'(OUT_DEPTH)) begin
        busy_q <= 1'b0;
      end
      age_q <= age_q + 1'b1;
    end
  end

  // outputs
  logic            valid_ok;
  logic [TAGS-1:0] tag_ok;
  logic            at_exit;

  assign at_exit  = busy_q && (age_q == TICKS_W'(OUT_DEPTH));
  assign valid_ok = out_valid_i == (expect_q && ready_i);

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    assign tag_ok[t] = !out_valid_i || ((out_tag_i[t] != '0) == at_exit);
  end

  // Lemmas: the pipeline counts the same ticks, and depth d holds the marked
  // cycle exactly when the tracker has counted d ticks, once d ticks of this
  // reset's stream have passed. Up to the rotation the tag lanes hold the
  // mark or zero, and from there a mark stays nonzero, because every
  // rotation keeps a factor of at least 181 on the mark's part.
  logic                         pipeline_ok;
  logic                         tracker_ok;
  logic [TAGS-1:0][OUT_DEPTH:0] depth_ok;
  logic [TAGS-1:0]              factor_ok;

  assign pipeline_ok = !ready_i
      || ((adv_i == taken_q) && (ticks_i == ticks_q) && (ticks_q <= TICKS_W'(OUT_DEPTH))
          && (entered_q || (!taken_q && (ticks_q == '0))));
  assign tracker_ok = !busy_q || ((age_q <= ticks_q) && (age_q <= TICKS_W'(OUT_DEPTH)) && entered_q
      && ((age_q != '0) || (taken_q && newest_q))
      && (!newest_q || (age_q == '0) || ((age_q == TICKS_W'(1)) && !taken_q)));

  function automatic logic [ROT_CONST_W-1:0] magnitude(logic [ROT_CONST_W-1:0] value);
    magnitude = value[ROT_CONST_W-1] ? -value : value;
  endfunction

  for (genvar t = 0; t < TAGS; t++) begin : g_lemma
    for (genvar d = 0; d <= OUT_DEPTH; d++) begin : g_depth
      logic filled;
      logic here;

      assign filled = (d == 0) ? entered_q : (ticks_q >= TICKS_W'(d));
      assign here   = busy_q && ((d == 0) ? newest_q : (age_q == TICKS_W'(d)));
      if (d < MarkDepths) begin : g_mark
        assign depth_ok[t][d] = !ready_i || !filled || (depth_i[t][d] == (here ? Mark : '0));
      end else begin : g_turned
        assign depth_ok[t][d] = !ready_i || !filled || ((depth_i[t][d] != '0) == here);
      end
    end

    assign factor_ok[t] = (magnitude(
        factor_i[t][0]
    ) >= CosMin) || (magnitude(
        factor_i[t][1]
    ) >= CosMin);
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (ready_i) begin
      OutValidOnTicks : assert (valid_ok);
`ifdef CYB_LEMMAS
      LemmaPipeline : assert (pipeline_ok);
      LemmaTracker : assert (tracker_ok);
`endif
    end
  end

  for (genvar t = 0; t < TAGS; t++) begin : g_assert
    always_ff @(posedge clk_i) begin
      if (ready_i) begin
        LeaveOnceOnTime : assert (tag_ok[t]);
`ifdef CYB_LEMMAS
        LemmaFactor : assert (factor_ok[t]);
`endif
      end
    end

    for (genvar d = 0; d <= OUT_DEPTH; d++) begin : g_depth
      always_ff @(posedge clk_i) begin
        if (ready_i) begin
`ifdef CYB_LEMMAS
          LemmaDepth : assert (depth_ok[t][d]);
`endif
        end
      end
    end
  end
`else
  `CYB_ASSERT(OutValidOnTicks, valid_ok, clk_i, ready_i)
  `CYB_ASSERT(LeaveOnceOnTime, &tag_ok, clk_i, ready_i)
  `CYB_ASSERT(LemmaPipeline, pipeline_ok, clk_i, ready_i)
  `CYB_ASSERT(LemmaTracker, tracker_ok, clk_i, ready_i)
  `CYB_ASSERT(LemmaDepth, &depth_ok, clk_i, ready_i)
  `CYB_ASSERT(LemmaFactor, &factor_ok, clk_i, ready_i)
`endif

endmodule
