// The carrier recovery top with its pipeline checks bound in

module cyb_cpr_formal_top
  import cyb_cpr_pkg::*;
#(
    parameter int unsigned TAGS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    output logic                     ready_o,
    input  logic                     in_valid_i,
    input  logic                     in_frame_start_i,
    input  sym_lanes_t [NUM_POL-1:0] data_i,
    input  logic                     pick_i,
    input  sym_t       [   TAGS-1:0] noise_i,

    input  logic [APB_AW-1:0] paddr_i,
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_DW-1:0] pwdata_i,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pslverr_o
);

  // tag lanes: polarization and lane
  localparam int unsigned TagPol[4] = '{POL_X, POL_Y, POL_X, POL_Y};
  localparam int unsigned TagLane[4] = '{0, LANES - 1, LANES - 1, 0};
  localparam sym_t Mark = '{i: sample_t'(4 * AMP), q: '0};

  logic clk;
  logic ready;

`ifdef FORMAL
  // The proofs run on their own clock and start in the datapath reset. Only
  // the solver sees this initial value.
  logic started_q = 1'b0;

  cyb_formal_clock u_clock (.clk_o(clk));

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (!ready);
    end
  end
`else
  assign clk = clk_i;
`endif

  // A tag lane holds the mark in the tracked cycle, zero in every other
  // taken cycle, and anything while no cycle is taken.
  logic                     mark;
  logic                     taken;
  sym_lanes_t [NUM_POL-1:0] in_sym;

  assign taken = in_valid_i && ready;

  always_comb begin
    in_sym = data_i;
    for (int t = 0; t < TAGS; t++) begin
      in_sym[TagPol[t]][TagLane[t]] = mark ? Mark : (taken ? '0 : noise_i[t]);
    end
  end

  logic                     out_valid;
  logic                     out_frame_start;
  sym_lanes_t               out_x;
  sym_lanes_t               out_y;
  logic       [NUM_POL-1:0] out_lock;
  logic       [NUM_POL-1:0] out_slip;
  logic                     pready;
  logic                     irq;

  cyb_cpr u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .presetn_i        (presetn_i),
      .ready_o          (ready),
      .in_valid_i       (in_valid_i),
      .in_frame_start_i (in_frame_start_i),
      .in_x_i           (in_sym[POL_X]),
      .in_y_i           (in_sym[POL_Y]),
      .out_valid_o      (out_valid),
      .out_frame_start_o(out_frame_start),
      .out_x_o          (out_x),
      .out_y_o          (out_y),
      .out_lock_o       (out_lock),
      .out_slip_o       (out_slip),
      .paddr_i          (paddr_i),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          ('1),
      .pprot_i          ('0),
      .prdata_o         (prdata_o),
      .pready_o         (pready),
      .pslverr_o        (pslverr_o),
      .irq_o            (irq)
  );

  assign ready_o = ready;

`ifdef CYB_CHECK_LATENCY
  // tag lanes at every depth, and the rotation factors of their sub-blocks
  sym_t [TAGS-1:0]                               out_tag;
  sym_t [TAGS-1:0][OUT_DEPTH:0]                  depth_data;
  logic [TAGS-1:0][        1:0][ROT_CONST_W-1:0] factor;

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    localparam int unsigned Pol = TagPol[t];
    localparam int unsigned Lane = TagLane[t];
    localparam int unsigned Sub = Lane / SUB;

    assign out_tag[t] = (Pol == POL_X) ? out_x[Lane] : out_y[Lane];
    assign depth_data[t][0] = u_dut.in_sym_q[Pol][Lane];
    for (genvar d = 1; d < ROT_DEPTH; d++) begin : g_line
      assign depth_data[t][d] = u_dut.g_pol[Pol].u_rotate.line_q[d][Lane];
    end
    assign depth_data[t][ROT_DEPTH] = u_dut.g_pol[Pol].u_rotate.stream_q[Lane];
    for (genvar d = ROT_DEPTH + 1; d < OUT_DEPTH; d++) begin : g_delay
      assign depth_data[t][d] = u_dut.g_pol[Pol].u_delay.line_q[d][Lane];
    end
    assign depth_data[t][OUT_DEPTH] = u_dut.g_pol[Pol].u_delay.out_q[Lane];
    assign factor[t][0] = u_dut.g_pol[Pol].u_rotate.factor_q[Sub][0][0];
    assign factor[t][1] = u_dut.g_pol[Pol].u_rotate.factor_q[Sub][1][0];
  end

  cyb_cpr_latency_check #(
      .TAGS(TAGS)
  ) u_latency (
      .clk_i      (clk),
      .ready_i    (ready),
      .in_valid_i (in_valid_i),
      .pick_i     (pick_i),
      .mark_o     (mark),
      .out_valid_i(out_valid),
      .out_tag_i  (out_tag),
      .adv_i      (u_dut.adv_q),
      .ticks_i    (u_dut.ticks_q),
      .depth_i    (depth_data),
      .factor_i   (factor)
  );
`else
  assign mark = 1'b0;
`endif

`ifdef CYB_CHECK_EPOCH
  logic  [ROT_DEPTH:FRAME_DEPTH]                                     accepted;
  logic  [          NUM_POL-1:0]                                     rotate_bypass;
  logic  [          NUM_POL-1:0][           OUT_DEPTH-1:ROT_DEPTH+1] line_bypass;
  vote_t [          NUM_POL-1:0]                                     pilot_t;
  logic  [          NUM_POL-1:0]                                     pilot_corr_en;
  logic  [          NUM_POL-1:0][$clog2(ROT_DEPTH+BACK_LIMIT+1)-1:0] pilot_entered;

  for (genvar d = FRAME_DEPTH; d <= ROT_DEPTH; d++) begin : g_accepted
    assign accepted[d] = u_dut.info_at[d].accepted;
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_bypass
    assign rotate_bypass[p] = u_dut.g_pol[p].u_rotate.bypass_q;
    assign line_bypass[p]   = u_dut.g_pol[p].u_delay.bypass_q;
    assign pilot_t[p]       = u_dut.g_pol[p].u_pilot.entry_t_q;
    assign pilot_corr_en[p] = u_dut.g_pol[p].u_pilot.entry_corr_en_q;
    assign pilot_entered[p] = u_dut.g_pol[p].u_pilot.entered_q;
  end

  cyb_cpr_epoch_check u_epoch (
      .clk_i          (clk),
      .ready_i        (ready),
      .take_i         (u_dut.take),
      .active_i       (u_dut.active),
      .epoch_i        (u_dut.active_epoch),
      .settings_i     (u_dut.settings_at),
      .epoch_at_i     (u_dut.epoch_at),
      .accepted_i     (accepted),
      .clk_tick_i     (u_dut.clk_tick),
      .rst_tick_ni    (u_dut.rst_dp_n),
      .rotate_bypass_i(rotate_bypass),
      .line_bypass_i  (line_bypass),
      .pilot_t_i      (pilot_t),
      .pilot_corr_en_i(pilot_corr_en),
      .pilot_entered_i(pilot_entered)
  );
`endif

endmodule
