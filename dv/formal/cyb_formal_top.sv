// Top of the order proofs: the front end on the proofs' free-running clock

module cyb_formal_top
  import cyb_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 1
) (
    input logic rst_ni,

    input logic in_valid_i,
    input logic in_block_start_i,

    input profile_t active_i,
    input epoch_t   epoch_i,

    input ctl_t [NUM_STAGES-1:0]                  wb_ctl_i,
    input logic [NUM_STAGES-1:0][CW_PER_TICK-1:0] wb_uncorr_i,

    input logic [NUM_TRACKERS-1:0] pick_i
);

  logic    clk;
  logic    out_valid;
  logic    out_block_start;
  logic    status_valid;
  status_t status;

  cyb_formal_clock u_clock (.clk_o(clk));

  cyb_formal_front #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .PICK_BY_TAG (1'b0)
  ) u_front (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_block_start_i (in_block_start_i),
      .active_i         (active_i),
      .epoch_i          (epoch_i),
      .wb_ctl_i         (wb_ctl_i),
      .wb_uncorr_i      (wb_uncorr_i),
      .pick_i           (pick_i),
      .out_valid_o      (out_valid),
      .out_block_start_o(out_block_start),
      .status_valid_o   (status_valid),
      .status_o         (status)
  );

endmodule
