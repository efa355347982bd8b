// Random write-backs for the concurrent twins of the window budgets

`timescale 1ns / 1ps

module tb_window;
  import cyb_pkg::*;
  import cyb_window_pkg::*;

  localparam int unsigned Ticks = 100000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b1;
  logic update_en = 1'b0;
  logic row_en4 = 1'b0;
  logic col_en4 = 1'b0;
  logic row_en5 = 1'b0;
  logic col_en5 = 1'b0;
  // Every slot brings a whole block, because an aborted slot writes nothing
  // back, which free enables would not follow.
  logic [3:0] arrive_en = '1;
  logic [3:0] prev_row_en = '0;
  logic [3:0] prev_col_en = '0;
  logic [3:0] row_en = '0;

  cyb_formal_plane u_front (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .update_en_i(update_en),
      .row_en4_i  (row_en4),
      .col_en4_i  (col_en4),
      .row_en5_i  (row_en5),
      .col_en5_i  (col_en5)
  );

  for (genvar slice = 0; slice < 4; slice++) begin : g_slice
    cyb_formal_slice #(
        .STAGE(slice)
    ) u_slice (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .arrive_en_i  (arrive_en[slice]),
        .prev_row_en_i(prev_row_en[slice]),
        .prev_col_en_i(prev_col_en[slice]),
        .row_en_i     (row_en[slice])
    );
  end

  // the bank arithmetic on random groups, banks, tiles and ticks
  group_t            arith_group;
  group_t            arith_index;
  group_t            arith_other_index;
  group_t            arith_bank;
  tiles_bit_t        arith_tiles;
  logic       [11:0] arith_tick;

  cyb_window_banks_check u_banks (
      .clk_i        (clk),
      .group_i      (arith_group),
      .index_i      (arith_index),
      .other_index_i(arith_other_index),
      .tiles_i      (arith_tiles),
      .tick_i       (arith_tick),
      .bank_i       (arith_bank)
  );

  always_ff @(posedge clk) begin
    arith_group       <= group_t'($urandom_range(0, NUM_GROUPS - 1));
    arith_index       <= group_t'($urandom_range(0, NUM_GROUPS - 1));
    arith_other_index <= group_t'($urandom_range(0, NUM_GROUPS - 1));
    arith_bank        <= group_t'($urandom_range(0, NUM_BANKS - 1));
    arith_tick        <= 12'($urandom());
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      arith_tiles[bank] <= tile_bit_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
    end
  end

  // ticks where the copy or an R4 flip met an update on one tile
  int unsigned copy_meets = 0;
  int unsigned flip_meets = 0;
  int unsigned resets = 0;

  function automatic logic meets(input int unsigned port, input int unsigned other);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (u_front.u_plane.wr_valid[port] && u_front.u_plane.wr_valid[other]
          && (u_front.u_plane.wr_mask[port][bank] != '0)
          && (u_front.u_plane.wr_mask[other][bank] != '0)
          && (u_front.u_plane.wr_buf[port] == u_front.u_plane.wr_buf[other])
          && (u_front.u_plane.wr_addr[port][bank] == u_front.u_plane.wr_addr[other][bank])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ticks where slice 4 landed tiles from its hold registers
  int unsigned held_landings = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (g_slice[3].u_slice.g_last.u_slice.u_hold.land_en_o != '0)) begin
      held_landings <= held_landings + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && meets(0, 1)) copy_meets <= copy_meets + 1;
    if (rst_n && meets(1, 2)) flip_meets <= flip_meets + 1;
  end

  int unsigned seed = 1;
  int unsigned reset_at = 0;

  // The reset falls after time 0, so that every flop sees its falling edge.
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned tick = 0; tick < Ticks; tick++) begin
      @(posedge clk);
      // one datapath reset in every 20,000 ticks, at a random tick
      if (tick % 20000 == 0) reset_at = tick + $urandom_range(1000, 19999);
      if (tick == reset_at) begin
        rst_n <= 1'b0;
        resets++;
      end else begin
        rst_n <= 1'b1;
      end
      update_en <= $urandom_range(0, 3) != 0;
      row_en4   <= $urandom_range(0, 3) != 0;
      col_en4   <= $urandom_range(0, 3) != 0;
      row_en5   <= $urandom_range(0, 3) != 0;
      col_en5   <= $urandom_range(0, 3) != 0;
      for (int unsigned slice = 0; slice < 4; slice++) begin
        prev_row_en[slice] <= $urandom_range(0, 3) != 0;
        prev_col_en[slice] <= $urandom_range(0, 3) != 0;
        row_en[slice]      <= $urandom_range(0, 3) != 0;
      end
    end

    $display("copy and update met %0d times, update and R4 flip %0d times, datapath resets %0d",
             copy_meets, flip_meets, resets);
    $display("held tiles landed in slice 4 in %0d ticks", held_landings);
    if (copy_meets > 100 && flip_meets > 100 && held_landings > 100 && resets > 1) begin
      $display("PASS window_sva");
    end else begin
      $display("FAIL window_sva: too few meetings, held tiles or resets");
    end
    $finish;
  end

endmodule
