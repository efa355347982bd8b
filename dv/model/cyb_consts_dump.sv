// Prints the package constants that the reference model copies

module cyb_consts_dump;
  import cyb_pkg::*;

  initial begin
    $display("BLK_ROWS=%0d", BLK_ROWS);
    $display("BLK_COLS=%0d", BLK_COLS);
    $display("PAYLOAD_COLS=%0d", PAYLOAD_COLS);
    $display("GROUP_ROWS=%0d", GROUP_ROWS);
    $display("NUM_GROUPS=%0d", NUM_GROUPS);
    $display("CW_LEN=%0d", CW_LEN);
    $display("GF_POLY_LOW=%0d", GF_POLY_LOW);
    $display("LRP_NUM=%0d", LRP_NUM);
    $display("TP_MAX=%0d", TP_MAX);
    $display("LLR_LIMIT=%0d", LLR_LIMIT);
    $display("ALPHA_FRAC=%0d", ALPHA_FRAC);
    $display("L_SOFT=%0d", L_SOFT);
    $display("L_HARD=%0d", L_HARD);
    for (int s = 0; s < NUM_STAGES - 1; s++) $display("E_GAP%0d=%0d", s + 1, E_GAP[s]);
    for (int s = 0; s < NUM_STAGES; s++) $display("O_STAGE%0d=%0d", s + 1, O_STAGE[s]);
    $display("LAT_TICKS=%0d", LAT_TICKS);
    $display("R_IN=%0d", R_IN);
    $display("R_OUT=%0d", R_OUT);
    $display("LATENCY_FULL=%0d", LATENCY_FULL);
    $display("FLUSH_BLOCKS=%0d", FLUSH_BLOCKS);
    $display("RING_DEPTH=%0d", RING_DEPTH);
    $display("EPOCH_W=%0d", EPOCH_W);
    $display("UNC_W=%0d", UNC_W);
    $display("CORR_W=%0d", CORR_W);
    $display("COUNT_W=%0d", COUNT_W);
    $display("CYB_ID=%0d", CYB_ID);
    $display("STATUS_BITS=%0d", $bits(status_t));
    for (int s = 0; s < NUM_SOFT; s++) begin
      $display("TP_DEFAULT%0d=%0d", s + 1, tp_default(s, TP_MAX));
      $display("ALPHA_DEFAULT%0d=%0d", s + 1, ALPHA_DEFAULT[s]);
      $display("BETA_DEFAULT%0d=%0d", s + 1, BETA_DEFAULT[s]);
    end
    $display("REG_ID=%0d", REG_ID);
    $display("REG_CAPS=%0d", REG_CAPS);
    $display("REG_SCHED=%0d", REG_SCHED);
    $display("REG_SOFT1=%0d", REG_SOFT1);
    $display("REG_SOFT2=%0d", REG_SOFT2);
    $display("REG_SOFT3=%0d", REG_SOFT3);
    $display("REG_HARD=%0d", REG_HARD);
    $display("REG_BYPASS=%0d", REG_BYPASS);
    $display("REG_COMMIT=%0d", REG_COMMIT);
    $display("REG_EPOCH=%0d", REG_EPOCH);
    $display("REG_ACT_SOFT1=%0d", REG_ACT_SOFT1);
    $display("REG_ACT_SOFT2=%0d", REG_ACT_SOFT2);
    $display("REG_ACT_SOFT3=%0d", REG_ACT_SOFT3);
    $display("REG_ACT_HARD=%0d", REG_ACT_HARD);
    $display("REG_ACT_BYPASS=%0d", REG_ACT_BYPASS);
    $display("REG_IRQ_STATUS=%0d", REG_IRQ_STATUS);
    $display("REG_IRQ_ENABLE=%0d", REG_IRQ_ENABLE);
    $display("REG_IRQ_CFG=%0d", REG_IRQ_CFG);
    $display("REG_CNT_CLEAR=%0d", REG_CNT_CLEAR);
    $display("REG_CNT_UNC1_LO=%0d", REG_CNT_UNC1_LO);
    $display("REG_CNT_MISP_HI=%0d", REG_CNT_MISP_HI);
    $display("NUM_COUNTERS=%0d", NUM_COUNTERS);
    $display("NUM_PATTERNS=%0d", cyb_pattern_pkg::NUM_PATTERNS);
    for (int k = 0; k < cyb_pattern_pkg::NUM_PATTERNS; k++) begin
      $display("PATTERN%0d=%0d", k, cyb_pattern_pkg::PATTERN[k]);
    end
    $finish;
  end
endmodule
