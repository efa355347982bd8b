// Egress: leaving row groups, corrected-bit counts and block status
//
// The read register takes the leaving row group from the last hard plane at
// the tick edge. In the following cycle we count the corrected ones and
// zeros of that group and load the ungated output register, so a row group
// reaches the pins two cycles after its tick and the status word of a block
// leaves together with its row group 17.

`include "cyb_assert.svh"

module cyb_egress
  import cyb_pkg::*;
(
    input logic clk_i,
    input logic clk_tick_i,
    input logic rst_ni,
    input logic adv_i,

    // descriptor ring, tick cycle
    input logic                             read_valid_i,
    input logic    [$clog2(NUM_GROUPS)-1:0] read_group_i,
    input status_t                          status_i,

    // last hard plane, tick cycle
    input logic [GROUP_ROWS-1:0][BLK_COLS-1:0] plane_ch_i,
    input logic [GROUP_ROWS-1:0][BLK_COLS-1:0] plane_d_i,

    // pins
    output logic                                       out_valid_o,
    output logic                                       out_block_start_o,
    output logic    [GROUP_ROWS-1:0][PAYLOAD_COLS-1:0] out_data_o,
    output logic                                       status_valid_o,
    output status_t                                    status_o
);

  localparam int unsigned RowCountW = $clog2(BLK_COLS + 1);
  localparam int unsigned GroupCountW = $clog2(GROUP_ROWS * BLK_COLS + 1);
  localparam int unsigned BlockPositions = BLK_ROWS * BLK_COLS;

  typedef logic [RowCountW-1:0] row_count_t;
  typedef logic [GroupCountW-1:0] group_count_t;
  typedef logic [CORR_W-1:0] corr_t;

  // read register, on the tick edge
  logic                                       read_valid_q;
  group_t                                     read_group_q;
  status_t                                    read_status_q;
  logic    [GROUP_ROWS-1:0][PAYLOAD_COLS-1:0] read_d_q;

  always_ff @(posedge clk_tick_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_group_q <= '0;
    end else begin
      read_valid_q <= read_valid_i;
      read_group_q <= read_group_i;
    end
  end

  // Corrected ones (ch 1, d 0) and zeros (ch 0, d 1) are counted per row on
  // the way into the read register. One sum of 2,592 bits was beyond the
  // equivalence proof of the layout, and twelve of 216 bits are not.
  row_count_t [GROUP_ROWS-1:0] row_ones_d;
  row_count_t [GROUP_ROWS-1:0] row_zeros_d;
  row_count_t [GROUP_ROWS-1:0] row_ones_q;
  row_count_t [GROUP_ROWS-1:0] row_zeros_q;

  always_comb begin
    for (int unsigned row = 0; row < GROUP_ROWS; row++) begin
      row_ones_d[row]  = '0;
      row_zeros_d[row] = '0;
      for (int unsigned col = 0; col < BLK_COLS; col++) begin
        row_ones_d[row] += row_count_t'(plane_ch_i[row][col] && !plane_d_i[row][col]);
        row_zeros_d[row] += row_count_t'(!plane_ch_i[row][col] && plane_d_i[row][col]);
      end
    end
  end

  always_ff @(posedge clk_tick_i) begin
    read_status_q <= status_i;
    row_ones_q    <= row_ones_d;
    row_zeros_q   <= row_zeros_d;
    for (int unsigned row = 0; row < GROUP_ROWS; row++) begin
      read_d_q[row] <= plane_d_i[row][PAYLOAD_COLS-1:0];
    end
  end

  // The read register holds between ticks, so a row group leaves only in the
  // cycle right after its tick.
  logic tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= adv_i;
    end
  end

  logic leave;
  logic first_group;
  logic last_group;

  assign leave       = tick_q && read_valid_q;
  assign first_group = (read_group_q == '0);
  assign last_group  = (read_group_q == LastGroup);

  // group counts
  group_count_t group_ones;
  group_count_t group_zeros;

  always_comb begin
    group_ones  = '0;
    group_zeros = '0;
    for (int unsigned row = 0; row < GROUP_ROWS; row++) begin
      group_ones += group_count_t'(row_ones_q[row]);
      group_zeros += group_count_t'(row_zeros_q[row]);
    end
  end

  // block totals
  corr_t ones_q;
  corr_t zeros_q;
  corr_t ones_sum;
  corr_t zeros_sum;

  assign ones_sum  = (first_group ? '0 : ones_q) + corr_t'(group_ones);
  assign zeros_sum = (first_group ? '0 : zeros_q) + corr_t'(group_zeros);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ones_q  <= '0;
      zeros_q <= '0;
    end else if (leave) begin
      ones_q  <= ones_sum;
      zeros_q <= zeros_sum;
    end
  end

  // output register
  logic                                       out_valid_q;
  logic                                       out_start_q;
  logic    [GROUP_ROWS-1:0][PAYLOAD_COLS-1:0] out_data_q;
  logic                                       status_valid_q;
  status_t                                    status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_start_q    <= 1'b0;
      status_valid_q <= 1'b0;
    end else begin
      out_valid_q    <= leave;
      out_start_q    <= leave && first_group;
      status_valid_q <= leave && last_group;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < GROUP_ROWS; row++) begin
      out_data_q[row] <= read_d_q[row];
    end
    if (leave && last_group) begin
      status_q            <= read_status_q;
      status_q.corr_ones  <= ones_sum;
      status_q.corr_zeros <= zeros_sum;
    end
  end

  assign out_valid_o       = out_valid_q;
  assign out_block_start_o = out_start_q;
  assign out_data_o        = out_data_q;
  assign status_valid_o    = status_valid_q;
  assign status_o          = status_q;

`ifndef SYNTHESIS
  // row group expected to leave next
  group_t check_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_group_q <= '0;
    end else if (leave) begin
      check_group_q <= last_group ? '0 : read_group_q + group_t'(1);
    end
  end
`endif

  `CYB_ASSERT(GroupsLeaveInOrder, leave |-> (read_group_q == check_group_q), clk_i, rst_ni)
  `CYB_ASSERT(LeaveAfterTick, out_valid_o |-> $past(tick_q), clk_i, rst_ni)
  `CYB_ASSERT(StartWithValid, out_block_start_o |-> out_valid_o, clk_i, rst_ni)
  `CYB_ASSERT(StatusWithValid, status_valid_o |-> out_valid_o, clk_i, rst_ni)
  `CYB_ASSERT(GroupInRange, read_group_q <= LastGroup, clk_i, rst_ni)
  `CYB_ASSERT(
      CountsFitBlock,
      status_valid_o |-> (int'(status_o.corr_ones) + int'(status_o.corr_zeros) <= BlockPositions),
      clk_i, rst_ni)

  `CYB_COVER(CoverStatus, status_valid_o, clk_i, rst_ni)

endmodule
