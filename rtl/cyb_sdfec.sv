// Cayambe-SDFEC soft-decision staircase decoder
//
// The ingress turns taken input cycles into ticks, and the registered advance
// gates the clock of everything behind it, so the whole pipeline steps once
// per tick. Three soft stages and two hard stages each read a codeword group
// per tick from their window slice and write their results back into the
// window L_SOFT or L_HARD ticks later. The egress reads the finished block
// from the hard plane, and cyb_ctrl holds the profile and the counters.

`include "cyb_assert.svh"

module cyb_sdfec
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned TP_LANES = TP_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    output logic ready_o,

    input logic                                in_valid_i,
    input logic                                in_block_start_i,
    input llr_t [GROUP_ROWS-1:0][BLK_COLS-1:0] in_llr_i,

    output logic                                       out_valid_o,
    output logic                                       out_block_start_o,
    output logic    [GROUP_ROWS-1:0][PAYLOAD_COLS-1:0] out_data_o,
    output logic                                       status_valid_o,
    output status_t                                    status_o,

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

  typedef ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] ext_port_t;
  typedef llr_t [GROUP_ROWS-1:0][CW_LEN-1:0] llr_port_t;
  typedef logic [GROUP_ROWS-1:0][CW_LEN-1:0] bit_port_t;

  // internal resets
  logic rst_dp_n;
  logic rst_apb_n;

  cyb_reset_sync #(
      .STAGES(2)
  ) u_rst_dp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_dp_n)
  );

  cyb_reset_sync #(
      .STAGES(2)
  ) u_rst_apb (
      .clk_i (clk_i),
      .rst_ni(presetn_i),
      .rst_no(rst_apb_n)
  );

  // control and registers
  profile_t    active;
  epoch_t      epoch;
  sync_event_t sync_event;

  cyb_ctrl #(
      .TP_LANES(TP_LANES)
  ) u_ctrl (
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
      .epoch_o       (epoch),
      .status_valid_i(status_valid_o),
      .status_i      (status_o),
      .event_i       (sync_event),
      .irq_o         (irq_o)
  );

  // ingress and the advance
  logic      adv;
  half_llr_t row_llr;
  group_t    row_group;
  logic      row_real;
  tag_t      row_tag;
  logic      desc_wr;
  desc_t     desc;
  logic      abort;
  logic      end_wr;
  tag_t      end_tag;

  cyb_ingress u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_dp_n),
      .ready_o         (ready_o),
      .in_valid_i      (in_valid_i),
      .in_block_start_i(in_block_start_i),
      .in_llr_i        (in_llr_i),
      .active_i        (active),
      .epoch_i         (epoch),
      .event_o         (sync_event),
      .adv_o           (adv),
      .row_llr_o       (row_llr),
      .row_group_o     (row_group),
      .row_real_o      (row_real),
      .row_tag_o       (row_tag),
      .desc_wr_o       (desc_wr),
      .desc_o          (desc),
      .abort_o         (abort),
      .end_wr_o        (end_wr),
      .end_tag_o       (end_tag)
  );

  // The pipeline clock also runs while the datapath reset is active, so that
  // every flop behind the gate sees clock edges in reset, also in simulation
  // from a random start state where the reset has no falling edge.
  logic clk_tick;
  logic tick_en;

  assign tick_en = adv || !rst_dp_n;

  cyb_clock_gate u_adv_gate (
      .clk_i    (clk_i),
      .en_i     (tick_en),
      .test_en_i(1'b0),
      .clk_o    (clk_tick)
  );

  // descriptor ring and pass sequencing
  ctl_t    [NUM_STAGES-1:0]                  stage_ctl;
  ctl_t    [NUM_STAGES-1:0]                  wb_ctl;
  logic    [NUM_STAGES-1:0][CW_PER_TICK-1:0] wb_uncorr;
  logic    [RING_DEPTH-1:0]                  aborted;
  logic    [RING_DEPTH-1:0]                  live;
  ctl_t                                      egress_ctl;
  status_t                                   egress_status;

  cyb_desc_ring u_ring (
      .clk_i          (clk_tick),
      .rst_ni         (rst_dp_n),
      .desc_wr_i      (desc_wr),
      .desc_i         (desc),
      .abort_i        (abort),
      .abort_tag_i    (row_tag),
      .end_wr_i       (end_wr),
      .end_tag_i      (end_tag),
      .stage_ctl_o    (stage_ctl),
      .wb_ctl_i       (wb_ctl),
      .wb_uncorr_i    (wb_uncorr),
      .aborted_o      (aborted),
      .live_o         (live),
      .egress_ctl_o   (egress_ctl),
      .egress_status_o(egress_status)
  );

  // Write enables of each stage. The ring's aborted bit is read in the
  // landing tick, and a chain start writes no column part.
  logic [NUM_STAGES-1:0] wb_row_en;
  logic [NUM_STAGES-1:0] wb_col_en;
  logic [  NUM_SOFT-1:0] soft_wr;

  always_comb begin
    for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
      logic allowed;
      if (stage < NUM_SOFT) begin
        allowed = soft_wr[stage];
      end else begin
        allowed = wb_ctl[stage].valid && wb_ctl[stage].desc.valid
            && !wb_ctl[stage].desc.profile.bypass;
      end
      wb_row_en[stage] = allowed && !aborted[wb_ctl[stage].desc.tag];
      wb_col_en[stage] = wb_row_en[stage] && !wb_ctl[stage].desc.chain_start;
    end
  end

  // soft stages and their slices
  ctl_t      [NUM_SOFT-1:0] soft_ctl;
  llr_port_t [NUM_SOFT-1:0] soft_llr;
  ext_port_t [NUM_SOFT-1:0] soft_ext_in;
  ext_port_t [NUM_SOFT-1:0] soft_ext_out;
  fwd_t      [NUM_SOFT-1:0] fwd;

  cyb_window_entry u_slice1 (
      .clk_i      (clk_tick),
      .rst_ni     (rst_dp_n),
      .row_valid_i(row_real),
      .row_group_i(row_group),
      .row_tag_i  (row_tag),
      .row_llr_i  (row_llr),
      .live_i     (live),
      .ctl_i      (stage_ctl[0]),
      .rd_ctl_o   (soft_ctl[0]),
      .rd_llr_o   (soft_llr[0]),
      .rd_ext_o   (soft_ext_in[0]),
      .wb_ctl_i   (wb_ctl[0]),
      .wb_row_en_i(wb_row_en[0]),
      .wb_ext_i   (soft_ext_out[0]),
      .fwd_o      (fwd[0])
  );

  for (genvar stage = 1; stage < NUM_SOFT; stage++) begin : g_soft_slice
    cyb_window_soft #(
        .COPY_TICKS(E_GAP[stage-1])
    ) u_slice (
        .clk_i           (clk_tick),
        .rst_ni          (rst_dp_n),
        .fwd_i           (fwd[stage-1]),
        .live_i          (live),
        .prev_wb_ctl_i   (wb_ctl[stage-1]),
        .prev_wb_row_en_i(wb_row_en[stage-1]),
        .prev_wb_col_en_i(wb_col_en[stage-1]),
        .prev_wb_ext_i   (soft_ext_out[stage-1]),
        .ctl_i           (stage_ctl[stage]),
        .rd_ctl_o        (soft_ctl[stage]),
        .rd_llr_o        (soft_llr[stage]),
        .rd_ext_o        (soft_ext_in[stage]),
        .wb_ctl_i        (wb_ctl[stage]),
        .wb_row_en_i     (wb_row_en[stage]),
        .wb_ext_i        (soft_ext_out[stage]),
        .fwd_o           (fwd[stage])
    );
  end

  for (genvar stage = 0; stage < NUM_SOFT; stage++) begin : g_soft
    cyb_soft_stage #(
        .STAGE(stage),
        .LANES(TP_LANES)
    ) u_stage (
        .clk_i   (clk_tick),
        .rst_ni  (rst_dp_n),
        .ctl_i   (soft_ctl[stage]),
        .llr_i   (soft_llr[stage]),
        .ext_i   (soft_ext_in[stage]),
        .ctl_o   (wb_ctl[stage]),
        .wr_o    (soft_wr[stage]),
        .ext_o   (soft_ext_out[stage]),
        .uncorr_o(wb_uncorr[stage])
    );
  end

  // stage 4 slice and the hard plane
  ctl_t                         hard_ctl4;
  half_bit_t                    dec_row4;
  half_bit_t                    dec_col4;
  plane_copy_t                  plane_copy;
  plane_update_t                plane_update;
  ctl_t                         hard_ctl5;
  bit_port_t                    dec5;
  bit_port_t                    dec4;
  bit_port_t     [NUM_HARD-1:0] flip;
  bit_port_t     [NUM_HARD-1:0] flip_val;
  half_bit_t                    plane_ch;
  half_bit_t                    plane_d;

  cyb_window_last u_slice4 (
      .clk_i           (clk_tick),
      .rst_ni          (rst_dp_n),
      .fwd_i           (fwd[NUM_SOFT-1]),
      .live_i          (live),
      .prev_wb_ctl_i   (wb_ctl[NUM_SOFT-1]),
      .prev_wb_row_en_i(wb_row_en[NUM_SOFT-1]),
      .prev_wb_col_en_i(wb_col_en[NUM_SOFT-1]),
      .prev_wb_ext_i   (soft_ext_out[NUM_SOFT-1]),
      .ctl_i           (stage_ctl[NUM_SOFT]),
      .rd_ctl_o        (hard_ctl4),
      .dec_row_o       (dec_row4),
      .copy_o          (plane_copy),
      .update_o        (plane_update)
  );

  cyb_window_hard u_plane (
      .clk_i         (clk_tick),
      .rst_ni        (rst_dp_n),
      .copy_i        (plane_copy),
      .update_i      (plane_update),
      .live_i        (live),
      .ctl4_i        (stage_ctl[NUM_SOFT]),
      .dec_col4_o    (dec_col4),
      .ctl5_i        (stage_ctl[NUM_SOFT+1]),
      .rd_ctl5_o     (hard_ctl5),
      .dec5_o        (dec5),
      .wb4_ctl_i     (wb_ctl[NUM_SOFT]),
      .wb4_row_en_i  (wb_row_en[NUM_SOFT]),
      .wb4_col_en_i  (wb_col_en[NUM_SOFT]),
      .wb4_flip_i    (flip[0]),
      .wb4_flip_val_i(flip_val[0]),
      .wb5_ctl_i     (wb_ctl[NUM_SOFT+1]),
      .wb5_row_en_i  (wb_row_en[NUM_SOFT+1]),
      .wb5_col_en_i  (wb_col_en[NUM_SOFT+1]),
      .wb5_flip_i    (flip[1]),
      .wb5_flip_val_i(flip_val[1]),
      .egress_ctl_i  (egress_ctl),
      .plane_ch_o    (plane_ch),
      .plane_d_o     (plane_d)
  );

  always_comb begin
    for (int unsigned u = 0; u < GROUP_ROWS; u++) dec4[u] = {dec_row4[u], dec_col4[u]};
  end

  // hard stages
  ctl_t      [NUM_HARD-1:0] hard_ctl;
  bit_port_t [NUM_HARD-1:0] hard_dec;

  assign hard_ctl[0] = hard_ctl4;
  assign hard_ctl[1] = hard_ctl5;
  assign hard_dec[0] = dec4;
  assign hard_dec[1] = dec5;

  for (genvar stage = 0; stage < NUM_HARD; stage++) begin : g_hard
    cyb_hiho #(
        .STAGE(stage)
    ) u_stage (
        .clk_i     (clk_tick),
        .rst_ni    (rst_dp_n),
        .ctl_i     (hard_ctl[stage]),
        .dec_i     (hard_dec[stage]),
        .ctl_o     (wb_ctl[NUM_SOFT+stage]),
        .flip_o    (flip[stage]),
        .flip_val_o(flip_val[stage]),
        .uncorr_o  (wb_uncorr[NUM_SOFT+stage])
    );
  end

  // egress
  cyb_egress u_egress (
      .clk_i            (clk_i),
      .clk_tick_i       (clk_tick),
      .rst_ni           (rst_dp_n),
      .adv_i            (adv),
      .read_valid_i     (egress_ctl.valid),
      .read_group_i     (egress_ctl.group),
      .status_i         (egress_status),
      .plane_ch_i       (plane_ch),
      .plane_d_i        (plane_d),
      .out_valid_o      (out_valid_o),
      .out_block_start_o(out_block_start_o),
      .out_data_o       (out_data_o),
      .status_valid_o   (status_valid_o),
      .status_o         (status_o)
  );

  // advance and descriptor handshakes
  `CYB_ASSERT(NoAdvanceInReset, !rst_dp_n |-> !adv, clk_i, 1'b1)
  `CYB_ASSERT(NoInputTakenInReset, !rst_dp_n |-> !ready_o, clk_i, 1'b1)
  `CYB_ASSERT(RowGroupMatchesStage1,
              row_real |-> stage_ctl[0].valid && (stage_ctl[0].group == row_group), clk_tick,
              rst_dp_n)
  `CYB_ASSERT(RowTagMatchesStage1, row_real |-> stage_ctl[0].desc.tag == row_tag, clk_tick,
              rst_dp_n)
  `CYB_ASSERT(AcceptedBlockReachesStage1,
              desc_wr |-> stage_ctl[0].desc.valid && !stage_ctl[0].desc.aborted, clk_tick, rst_dp_n)
  `CYB_ASSERT(WriteBackCarriesDescriptor, (wb_row_en != '0) |-> wb_valid_desc(wb_ctl, wb_row_en),
              clk_tick, rst_dp_n)

`ifndef SYNTHESIS
  function automatic logic wb_valid_desc(input ctl_t [NUM_STAGES-1:0] ctl,
                                         input logic [NUM_STAGES-1:0] en);
    for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
      if (en[stage] && !(ctl[stage].valid && ctl[stage].desc.valid)) return 1'b0;
    end
    return 1'b1;
  endfunction
`endif

endmodule
