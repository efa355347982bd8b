// Unit testbench of the LRP tournament cyb_lrp_sort
//
// A new codeword enters every cycle, so the pipeline is always full, and
// every output is compared each cycle with a plain selection of the 8
// smallest (excluded, magnitude, position) of the codeword sent D_LRP - 1
// cycles before. The stimulus mixes random words with the cases that stress
// ties, exclusions and the lists that wait out a level.

`timescale 1ns / 1ps

module tb_lrp_sort;
  import cyb_pkg::*;

  localparam int unsigned Latency = D_LRP - 1;
  localparam int unsigned NumBlocks = CW_LEN / LRP_NUM;
  localparam int unsigned NumKinds = 14;
  localparam int unsigned ReportLimit = 10;

  typedef mag_t [CW_LEN-1:0] mags_t;
  typedef logic [CW_LEN-1:0] flags_t;
  typedef pos_t [LRP_NUM-1:0] result_t;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  mags_t   mag;
  flags_t  excluded;
  result_t lrp_pos;

  cyb_lrp_sort u_dut (
      .clk_i     (clk),
      .mag_i     (mag),
      .excluded_i(excluded),
      .lrp_pos_o (lrp_pos)
  );

  // Reference: 8 passes of a minimum search

  function automatic result_t reference(input mags_t mags, input flags_t flags);
    logic [CW_LEN-1:0] taken;
    result_t result;
    taken = '0;
    for (int unsigned rank = 0; rank < LRP_NUM; rank++) begin
      int best;
      best = -1;
      for (int unsigned p = 0; p < CW_LEN; p++) begin
        if (!taken[p]) begin
          if (best < 0 || {flags[p], mags[p]} < {flags[best], mags[best]}) best = int'(p);
        end
      end
      taken[best]  = 1'b1;
      result[rank] = pos_t'(best);
    end
    return result;
  endfunction

  // Stimulus

  function automatic int unsigned pick(input int unsigned n);
    return $urandom % n;
  endfunction

  // a block where the lists wait or meet late: first, middle and last ones
  function automatic int unsigned edge_block();
    int unsigned choices[10] = '{0, 1, 26, 27, 47, 48, 51, 52, 53, 31};
    return pick(2) == 0 ? choices[pick(10)] : pick(NumBlocks);
  endfunction

  task automatic make_word(input int unsigned kind, output mags_t mags, output flags_t flags);
    int unsigned base;
    int unsigned spread;
    int unsigned count;
    mags  = '0;
    flags = '0;
    base  = pick(32);
    case (kind)
      // uniform, a few exclusions
      0: begin
        for (int unsigned p = 0; p < CW_LEN; p++) begin
          mags[p]  = mag_t'(pick(32));
          flags[p] = pick(16) == 0;
        end
      end

      // two or three magnitudes
      1: begin
        spread = 2 + pick(2);
        for (int unsigned p = 0; p < CW_LEN; p++) begin
          mags[p] = mag_t'((base + pick(spread)) % 32);
        end
      end

      // exclusions in runs over few magnitudes
      2: begin
        logic state;
        state = pick(2) == 0;
        for (int unsigned p = 0; p < CW_LEN; p++) begin
          if (pick(24) == 0) state = !state;
          flags[p] = state;
          mags[p]  = mag_t'((base + pick(3)) % 32);
        end
      end

      // all equal
      3: begin
        mags = {CW_LEN{mag_t'(base)}};
      end

      // all equal and all excluded
      4: begin
        mags  = {CW_LEN{mag_t'(base)}};
        flags = '1;
      end

      // all excluded, random magnitudes
      5: begin
        for (int unsigned p = 0; p < CW_LEN; p++) mags[p] = mag_t'(pick(4));
        flags = '1;
      end

      // reverse order, strictly falling where the magnitude allows
      6: begin
        for (int unsigned p = 0; p < CW_LEN; p++) begin
          mags[p] = mag_t'(31 - (p * 32) / CW_LEN);
        end
        if (pick(2) == 0) begin
          for (int unsigned p = 0; p < CW_LEN; p++) flags[p] = p < CW_LEN - 16;
        end
      end

      // chain start: the column half known zero
      7: begin
        for (int unsigned p = 0; p < CW_LEN; p++) begin
          if (p < CW_HALF) begin
            mags[p]  = mag_t'(LLR_LIMIT);
            flags[p] = 1'b1;
          end else begin
            mags[p] = mag_t'((base + pick(4)) % 32);
          end
        end
      end

      // one magnitude, excluded or not at random
      8: begin
        mags = {CW_LEN{mag_t'(base)}};
        for (int unsigned p = 0; p < CW_LEN; p++) flags[p] = pick(4) != 0;
      end

      // a few small entries in a high background, crowded into edge blocks
      9: begin
        mags  = {CW_LEN{mag_t'(31 - pick(2))}};
        count = pick(13);
        for (int unsigned n = 0; n < count; n++) begin
          int unsigned p;
          p = edge_block() * LRP_NUM + pick(LRP_NUM);
          mags[p] = mag_t'(pick(2));
          flags[p] = pick(6) == 0;
        end
      end

      // two whole blocks below the rest, lower, equal or higher than each other
      10: begin
        int unsigned first;
        int unsigned second;
        int unsigned low;
        int unsigned high;
        mags   = {CW_LEN{mag_t'(31)}};
        first  = edge_block();
        second = edge_block();
        low    = pick(3);
        high   = pick(3);
        for (int unsigned i = 0; i < LRP_NUM; i++) begin
          mags[first*LRP_NUM+i]  = mag_t'(low + (pick(4) == 0));
          mags[second*LRP_NUM+i] = mag_t'(high + (pick(4) == 0));
        end
      end

      // equal keys within a block, one excluded in between
      11: begin
        for (int unsigned b = 0; b < NumBlocks; b++) begin
          int unsigned value;
          value = pick(4);
          for (int unsigned i = 0; i < LRP_NUM; i++) begin
            mags[b*LRP_NUM+i]  = mag_t'(value);
            flags[b*LRP_NUM+i] = pick(8) == 0;
          end
        end
      end

      // excluded zeros against non-excluded 31s
      12: begin
        for (int unsigned p = 0; p < CW_LEN; p++) begin
          flags[p] = pick(2) == 0;
          mags[p]  = flags[p] ? mag_t'(0) : mag_t'(31);
        end
      end

      // exactly 8 or fewer below the rest, anywhere
      default: begin
        mags  = {CW_LEN{mag_t'(20 + pick(12))}};
        count = 1 + pick(LRP_NUM);
        for (int unsigned n = 0; n < count; n++) mags[pick(CW_LEN)] = mag_t'(pick(20));
      end
    endcase
  endtask

  // Run

  int unsigned cycles;
  int unsigned seed;
  int unsigned errors;
  int unsigned checked;
  int unsigned kind_count[NumKinds];
  result_t expected[$];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    errors  = 0;
    checked = 0;
    for (int unsigned k = 0; k < NumKinds; k++) kind_count[k] = 0;

    for (int unsigned cycle = 0; cycle < cycles + Latency; cycle++) begin
      @(negedge clk);

      if (cycle >= Latency) begin
        result_t want;
        want = expected.pop_front();
        for (int unsigned rank = 0; rank < LRP_NUM; rank++) begin
          checked++;
          if (lrp_pos[rank] !== want[rank]) begin
            errors++;
            if (errors <= ReportLimit) begin
              $display("word %0d LRP %0d: got %0d, expected %0d", cycle - Latency, rank,
                       lrp_pos[rank], want[rank]);
            end
          end
        end
      end

      if (cycle < cycles) begin
        int unsigned kind;
        kind = pick(NumKinds);
        kind_count[kind]++;
        make_word(kind, mag, excluded);
        expected.push_back(reference(mag, excluded));
      end else begin
        mag      = 'x;
        excluded = 'x;
      end
    end

    $display("words %0d, outputs checked %0d, errors %0d", cycles, checked, errors);
    for (int unsigned k = 0; k < NumKinds; k++) begin
      $display("kind %0d: %0d words", k, kind_count[k]);
      if (kind_count[k] == 0) begin
        errors++;
        $display("kind %0d never drawn", k);
      end
    end
    if (errors == 0) $display("PASS lrp_sort");
    else $display("FAIL lrp_sort");
    $finish;
  end

endmodule
