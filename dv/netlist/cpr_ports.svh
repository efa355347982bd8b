// Port lists of the carrier recovery benches in trace order, each input list led by the reset

`ifndef CPR_PORTS_SVH
`define CPR_PORTS_SVH

`define CPR_FRAME_IN \
  rst_ni, adv_i, frame_start_i, k_i, psel_i, v_i, t_i, f_i, seed_x_i, seed_y_i, corr_en_i, \
  bypass_i, epoch_i

`define CPR_FRAME_OUT \
  take_o, k_o, psel_o, v_o, t_o, f_o, seed_x_o, seed_y_o, corr_en_o, bypass_o, epoch_o, framed_o, \
  boundary_o, accepted_o, votes_o, pilot_o, sign_x_o, sign_y_o, report_accepted_o, \
  report_missing_o, report_unexpected_o, report_framed_o

`define CPR_PILOT_IN \
  rst_ni, framed_i, boundary_i, accepted_i, votes_i, pilot_slot_i, info_sign_x_i, info_sign_y_i, \
  pilot_i, sign_i, step_up_i, step_down_i, k_i, psel_i, v_i, t_i, f_i, seed_x_i, seed_y_i, \
  corr_en_i, bypass_i

`define CPR_PILOT_OUT \
  slip_o, acq_o, loss_o, lock_o, pilots_o, mismatches_o, event_valid_o, event_back_o, \
  event_lane_o, event_value_o, restart_o, restart_value_o

`define CPR_DELAY_IN \
  rst_ni, stream_i, bypass_i, frame_start_i, event_valid_i, event_back_i, event_lane_i, \
  event_value_i, restart_i, restart_value_i, lock_i

`define CPR_DELAY_OUT out_o, frame_start_o, slip_o, lock_o

`define CPR_BPS_IN rst_ni, sym_i, k_i

`define CPR_BPS_OUT b_o, q_o, up_o, down_o, metric_o

`define CPR_TOP_IN \
  rst_ni, presetn_i, in_valid_i, in_frame_start_i, in_x_i, in_y_i, paddr_i, psel_i, penable_i, \
  pwrite_i, pwdata_i, pstrb_i, pprot_i

`define CPR_TOP_OUT \
  ready_o, out_valid_o, out_frame_start_o, out_x_o, out_y_o, out_lock_o, out_slip_o, prdata_o, \
  pready_o, pslverr_o, irq_o

`endif
