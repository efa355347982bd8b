// Types that the register block's testbenches share

package cpr_ctrl_tb_pkg;
  import cyb_cpr_pkg::*;

  // the report inputs of one cycle
  typedef struct packed {
    logic take;
    logic valid;
    frame_report_t frame;
    det_report_t [NUM_POL-1:0] det;
  } reports_t;

endpackage
