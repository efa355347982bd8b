// cyb_ctrl unit testbench: directed and random APB and datapath traffic against a register model

module tb_cyb_ctrl;
  import cyb_pkg::*;

  parameter int unsigned TP_LANES = 93;
  parameter int unsigned SEED = 1;

  ctrl_bench #(
      .TP_LANES(TP_LANES),
      .SEED(SEED),
      .WATCHDOG_CYCLES(3_000_000)
  ) bench ();

  // register map and constants as the specification gives them
  localparam bit [11:0] ADDR_ID = 12'h000;
  localparam bit [11:0] ADDR_CAPS = 12'h004;
  localparam bit [11:0] ADDR_SCHED = 12'h008;
  localparam bit [11:0] ADDR_SOFT1 = 12'h010;
  localparam bit [11:0] ADDR_SOFT2 = 12'h014;
  localparam bit [11:0] ADDR_SOFT3 = 12'h018;
  localparam bit [11:0] ADDR_HARD = 12'h01C;
  localparam bit [11:0] ADDR_BYPASS = 12'h020;
  localparam bit [11:0] ADDR_COMMIT = 12'h024;
  localparam bit [11:0] ADDR_EPOCH = 12'h028;
  localparam bit [11:0] ADDR_ACT_SOFT1 = 12'h030;
  localparam bit [11:0] ADDR_ACT_HARD = 12'h03C;
  localparam bit [11:0] ADDR_ACT_BYPASS = 12'h040;
  localparam bit [11:0] ADDR_IRQ_STATUS = 12'h050;
  localparam bit [11:0] ADDR_IRQ_ENABLE = 12'h054;
  localparam bit [11:0] ADDR_IRQ_CFG = 12'h058;
  localparam bit [11:0] ADDR_CNT_CLEAR = 12'h05C;
  localparam bit [11:0] ADDR_CNT = 12'h100;
  localparam int COUNTERS = 11;
  localparam int MAPPED_REGS = 41;

  localparam int CNT_ONES_INDEX = 5;
  localparam int CNT_ZEROS_INDEX = 6;
  localparam int CNT_BLOCKS_INDEX = 7;
  localparam int CNT_FLAGGED_INDEX = 8;
  localparam int CNT_MISSING_INDEX = 9;
  localparam int CNT_MISPLACED_INDEX = 10;

  localparam int SPEC_L_SOFT = 22;
  localparam int SPEC_L_HARD = 11;
  localparam int SPEC_LAT_TICKS = 214;
  localparam int SPEC_FLUSH_BLOCKS = 12;
  localparam int SPEC_STAGES = 5;
  localparam bit [31:0] SOFT_FIELDS = 32'h001F_1F7F;
  localparam bit [31:0] IRQ_CFG_FIELDS = 32'h0000_FF07;

  function automatic bit [11:0] addr_soft(input int stage);
    return ADDR_SOFT1 + 12'(4 * stage);
  endfunction

  function automatic bit [11:0] addr_act_soft(input int stage);
    return ADDR_ACT_SOFT1 + 12'(4 * stage);
  endfunction

  function automatic bit [11:0] addr_lo(input int counter);
    return ADDR_CNT + 12'(8 * counter);
  endfunction

  function automatic bit [11:0] addr_hi(input int counter);
    return ADDR_CNT + 12'(8 * counter + 4);
  endfunction

  function automatic int min_int(input int a, input int b);
    return a < b ? a : b;
  endfunction

  // model state
  typedef struct packed {
    bit [2:0][6:0] tp;
    bit [2:0][4:0] alpha;
    bit [2:0][4:0] beta;
    bit [3:0] hard;
    bit bypass;
  } model_profile_t;

  model_profile_t m_shadow;
  model_profile_t m_active;
  bit [15:0] m_epoch;
  bit [1:0] m_irq_status;
  bit [1:0] m_irq_enable;
  bit [2:0] m_stage;
  bit [7:0] m_threshold;
  bit [47:0] m_count[COUNTERS];
  bit [15:0] m_latch[COUNTERS];

  // scenario counts, checked at the end
  int cover_clear_meets_increment = 0;
  int cover_lo_read_meets_increment = 0;
  int cover_w1c_meets_set = 0;
  int cover_commit = 0;
  int cover_failed_write = 0;
  int cover_low_carry_read = 0;

  function automatic model_profile_t reset_profile();
    model_profile_t p;
    p.tp[0] = 7'(min_int(42, TP_LANES));
    p.tp[1] = 7'(min_int(15, TP_LANES));
    p.tp[2] = 7'(min_int(15, TP_LANES));
    p.alpha[0] = 5'd8;
    p.alpha[1] = 5'd10;
    p.alpha[2] = 5'd12;
    p.beta[0] = 5'd8;
    p.beta[1] = 5'd10;
    p.beta[2] = 5'd12;
    p.hard = 4'hB;
    p.bypass = 1'b0;
    return p;
  endfunction

  function automatic void model_reset();
    m_shadow = reset_profile();
    m_active = reset_profile();
    m_epoch = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_stage = 3'd1;
    m_threshold = '0;
    for (int k = 0; k < COUNTERS; k++) begin
      m_count[k] = '0;
      m_latch[k] = '0;
    end
  endfunction

  function automatic bit [31:0] soft_word(input model_profile_t p, input int stage);
    return {11'b0, p.beta[stage], 3'b0, p.alpha[stage], 1'b0, p.tp[stage]};
  endfunction

  function automatic profile_t port_profile(input model_profile_t p);
    profile_t port;
    for (int s = 0; s < 3; s++) begin
      port.soft_stage[s].tp = p.tp[s];
      port.soft_stage[s].alpha = p.alpha[s];
      port.soft_stage[s].beta = p.beta[s];
    end
    port.hard_en = p.hard[1:0];
    port.anchor  = p.hard[3:2];
    port.bypass  = p.bypass;
    return port;
  endfunction

  function automatic bit [31:0] caps_word();
    return {8'b0, 8'(SPEC_L_HARD), 8'(SPEC_L_SOFT), 8'(TP_LANES)};
  endfunction

  function automatic bit is_counter(input bit [11:0] addr, output int index, output bit high);
    for (int k = 0; k < COUNTERS; k++) begin
      if (addr == addr_lo(k) || addr == addr_hi(k)) begin
        index = k;
        high  = addr == addr_hi(k);
        return 1'b1;
      end
    end
    index = 0;
    high  = 1'b0;
    return 1'b0;
  endfunction

  // read value and whether the address is mapped
  function automatic bit [31:0] model_read(input bit [11:0] addr, output bit mapped);
    int index;
    bit high;
    mapped = 1'b1;
    if (addr == ADDR_ID) return 32'hCA5D_FEC1;
    if (addr == ADDR_CAPS) return caps_word();
    if (addr == ADDR_SCHED) return {16'b0, 8'(SPEC_FLUSH_BLOCKS), 8'(SPEC_LAT_TICKS)};
    for (int s = 0; s < 3; s++) begin
      if (addr == addr_soft(s)) return soft_word(m_shadow, s);
      if (addr == addr_act_soft(s)) return soft_word(m_active, s);
    end
    if (addr == ADDR_HARD) return {28'b0, m_shadow.hard};
    if (addr == ADDR_BYPASS) return {31'b0, m_shadow.bypass};
    if (addr == ADDR_COMMIT) return '0;
    if (addr == ADDR_EPOCH) return {16'b0, m_epoch};
    if (addr == ADDR_ACT_HARD) return {28'b0, m_active.hard};
    if (addr == ADDR_ACT_BYPASS) return {31'b0, m_active.bypass};
    if (addr == ADDR_IRQ_STATUS) return {30'b0, m_irq_status};
    if (addr == ADDR_IRQ_ENABLE) return {30'b0, m_irq_enable};
    if (addr == ADDR_IRQ_CFG) return {16'b0, m_threshold, 5'b0, m_stage};
    if (addr == ADDR_CNT_CLEAR) return '0;
    if (is_counter(addr, index, high)) return high ? {16'b0, m_latch[index]} : m_count[index][31:0];
    mapped = 1'b0;
    return '0;
  endfunction

  function automatic bit is_read_only(input bit [11:0] addr);
    int index;
    bit high;
    if (addr inside {ADDR_ID, ADDR_CAPS, ADDR_SCHED, ADDR_EPOCH, ADDR_ACT_HARD, ADDR_ACT_BYPASS})
      return 1'b1;
    for (int s = 0; s < 3; s++) if (addr == addr_act_soft(s)) return 1'b1;
    return is_counter(addr, index, high);
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strobe);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // expected outcome of an access phase
  function automatic void model_access(
      input bit write, input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strobe,
      output bit [31:0] rdata, output bit error, output bit [31:0] merged);
    bit mapped;
    bit [31:0] mask;
    rdata  = model_read(addr, mapped);
    mask   = strobe_mask(strobe);
    merged = (rdata & ~mask) | (wdata & mask);
    error  = !mapped;
    if (write && mapped) begin
      if (is_read_only(addr)) error = 1'b1;
      for (int s = 0; s < 3; s++) begin
        if (addr == addr_soft(s) && (merged[6:0] == 0 || int'(merged[6:0]) > TP_LANES))
          error = 1'b1;
      end
      if (addr == ADDR_IRQ_CFG && (merged[2:0] == 0 || int'(merged[2:0]) > SPEC_STAGES))
        error = 1'b1;
    end
  endfunction

  // sampled inputs of the current cycle
  bit s_in_reset;
  bit s_access;
  bit s_write;
  bit [11:0] s_addr;
  bit [31:0] s_wdata;
  bit [3:0] s_strobe;
  bit s_valid;
  status_t s_status;
  sync_event_t s_event;

  // state update at the edge that ends the cycle
  function automatic void model_step();
    model_profile_t n_shadow = m_shadow;
    model_profile_t n_active = m_active;
    bit [15:0] n_epoch = m_epoch;
    bit [1:0] n_irq_enable = m_irq_enable;
    bit [2:0] n_stage = m_stage;
    bit [7:0] n_threshold = m_threshold;
    bit [15:0] n_latch[COUNTERS] = m_latch;
    bit [1:0] w1c = '0;
    bit [1:0] set = '0;
    bit clear = 1'b0;
    bit [47:0] increment[COUNTERS];
    bit flagged;
    bit [31:0] rdata;
    bit [31:0] merged;
    bit [31:0] bits;
    bit error;
    int index;
    bit high;
    bit any_increment;

    if (s_access) begin
      model_access(s_write, s_addr, s_wdata, s_strobe, rdata, error, merged);
      bits = s_wdata & strobe_mask(s_strobe);
      if (error && s_write) cover_failed_write++;
      if (!error && !s_write && is_counter(s_addr, index, high) && !high) begin
        n_latch[index] = m_count[index][47:32];
      end
      if (!error && s_write) begin
        for (int s = 0; s < 3; s++) begin
          if (s_addr == addr_soft(s)) begin
            n_shadow.tp[s] = merged[6:0];
            n_shadow.alpha[s] = merged[12:8];
            n_shadow.beta[s] = merged[20:16];
          end
        end
        if (s_addr == ADDR_HARD) n_shadow.hard = merged[3:0];
        if (s_addr == ADDR_BYPASS) n_shadow.bypass = merged[0];
        if (s_addr == ADDR_COMMIT && bits[0]) begin
          n_active = m_shadow;
          n_epoch  = m_epoch + 1'b1;
          cover_commit++;
        end
        if (s_addr == ADDR_IRQ_STATUS) w1c = bits[1:0];
        if (s_addr == ADDR_IRQ_ENABLE) n_irq_enable = merged[1:0];
        if (s_addr == ADDR_IRQ_CFG) begin
          n_stage = merged[2:0];
          n_threshold = merged[15:8];
        end
        if (s_addr == ADDR_CNT_CLEAR) clear = bits[0];
      end
    end

    // counters
    flagged = s_status.chain_start || s_status.chain_next || s_status.chain_end;
    for (int k = 0; k < COUNTERS; k++) increment[k] = '0;
    if (s_valid) begin
      for (int s = 0; s < 5; s++) increment[s] = 48'(s_status.uncorr[s]);
      increment[CNT_ONES_INDEX] = 48'(s_status.corr_ones);
      increment[CNT_ZEROS_INDEX] = 48'(s_status.corr_zeros);
      increment[CNT_BLOCKS_INDEX] = 48'd1;
      increment[CNT_FLAGGED_INDEX] = 48'(flagged);
    end
    increment[CNT_MISSING_INDEX] = 48'(s_event.missing);
    increment[CNT_MISPLACED_INDEX] = 48'(s_event.misplaced);

    any_increment = 1'b0;
    for (int k = 0; k < COUNTERS; k++) if (increment[k] != 0) any_increment = 1'b1;
    if (clear && any_increment) cover_clear_meets_increment++;
    if (s_access && !s_write && is_counter(s_addr, index, high) && !high && increment[index] != 0)
      cover_lo_read_meets_increment++;

    for (int k = 0; k < COUNTERS; k++) begin
      if (clear) begin
        m_count[k] = increment[k];
        n_latch[k] = '0;
      end else begin
        m_count[k] = m_count[k] + increment[k];
      end
    end

    // interrupt causes
    set[0] = s_valid && !flagged && (s_status.uncorr[m_stage-1] > m_threshold);
    set[1] = s_event.missing || s_event.misplaced;
    if ((set & w1c) != 0) cover_w1c_meets_set++;
    m_irq_status = (m_irq_status & ~w1c) | set;

    m_shadow = n_shadow;
    m_active = n_active;
    m_epoch = n_epoch;
    m_irq_enable = n_irq_enable;
    m_stage = n_stage;
    m_threshold = n_threshold;
    m_latch = n_latch;
  endfunction

  // per-cycle comparison of every output with the model, from the end of
  // the first reset on
  bit checking = 0;

  always @(negedge bench.clk) begin
    bit [31:0] rdata;
    bit [31:0] merged;
    bit error;
    #(bench.CHECK_DELAY);
    s_in_reset = (bench.rst_n !== 1'b1);
    s_access = bench.psel && bench.penable;
    s_write = bench.pwrite;
    s_addr = bench.paddr;
    s_wdata = bench.pwdata;
    s_strobe = bench.pstrb;
    s_valid = bench.status_valid;
    s_status = bench.status;
    s_event = bench.sync_event;
    if (!checking) begin
      model_reset();
    end else if (s_in_reset) begin
      model_reset();
      bench.check(bench.pready === 1'b0 && bench.pslverr === 1'b0 && bench.irq === 1'b0,
                  "pready, pslverr and irq must be low in reset");
    end else begin
      bench.check(bench.pready === 1'b1, "pready low outside reset");
      bench.check(bench.irq === |(m_irq_status & m_irq_enable), $sformatf(
                  "irq_o %b, status %b enable %b", bench.irq, m_irq_status, m_irq_enable));
      if (s_access) begin
        model_access(s_write, s_addr, s_wdata, s_strobe, rdata, error, merged);
        bench.check(bench.pslverr === error, $sformatf(
                    "%s %03h: pslverr %b, expected %b",
                    s_write ? "write" : "read",
                    s_addr,
                    bench.pslverr,
                    error
                    ));
        if (!s_write && !error) begin
          bench.check(bench.prdata === rdata, $sformatf(
                      "read %03h: prdata %08h, expected %08h", s_addr, bench.prdata, rdata));
        end
      end else begin
        bench.check(bench.pslverr === 1'b0, "pslverr outside an access phase");
      end
    end
    if (checking) begin
      bench.check(bench.active === port_profile(m_active), "active_o differs from the active set");
      bench.check(bench.epoch === m_epoch, $sformatf(
                  "epoch_o %04h, expected %04h", bench.epoch, m_epoch));
    end
  end

  always @(posedge bench.clk) begin
    if (checking && !s_in_reset) model_step();
  end

  // helpers for the tests
  task automatic write_expect_error(input bit [11:0] addr, input bit [31:0] data,
                                    input bit [3:0] strobe, input bit expected);
    bit error;
    logic [31:0] unused;
    bench.apb(1'b1, addr, data, strobe, unused, error);
    bench.check(
        error === expected, $sformatf(
        "write %08h/%b to %03h: pslverr %b, expected %b", data, strobe, addr, error, expected));
  endtask

  task automatic commit();
    bench.write_ok(ADDR_COMMIT, 32'h1);
  endtask

  task automatic clear_counters();
    bench.write_ok(ADDR_CNT_CLEAR, 32'h1);
  endtask

  task automatic read_counter(input int index, output bit [47:0] value);
    logic [31:0] low;
    logic [31:0] high;
    bench.read_ok(addr_lo(index), low);
    bench.read_ok(addr_hi(index), high);
    bench.check(high[31:16] == 0, "reserved bits of a counter HI word set");
    value = {high[15:0], low};
  endtask

  task automatic expect_counter(input int index, input bit [47:0] expected);
    bit [47:0] value;
    read_counter(index, value);
    bench.check(value == expected, $sformatf(
                "counter %0d: %012h, expected %012h", index, value, expected));
  endtask

  function automatic status_t make_status(input int u1, input int u2, input int u3, input int u4,
                                          input int u5, input int ones, input int zeros);
    status_t word = bench.quiet_status();
    word.uncorr[0]  = unc_t'(u1);
    word.uncorr[1]  = unc_t'(u2);
    word.uncorr[2]  = unc_t'(u3);
    word.uncorr[3]  = unc_t'(u4);
    word.uncorr[4]  = unc_t'(u5);
    word.corr_ones  = 16'(ones);
    word.corr_zeros = 16'(zeros);
    return word;
  endfunction

  function automatic sync_event_t make_event(input bit missing, input bit misplaced);
    sync_event_t event_out;
    event_out.missing   = missing;
    event_out.misplaced = misplaced;
    return event_out;
  endfunction

  function automatic bit [31:0] spec_reset_word(input bit [11:0] addr);
    model_profile_t p = reset_profile();
    int index;
    bit high;
    if (addr == ADDR_ID) return 32'hCA5D_FEC1;
    if (addr == ADDR_CAPS) return caps_word();
    if (addr == ADDR_SCHED) return {16'b0, 8'(SPEC_FLUSH_BLOCKS), 8'(SPEC_LAT_TICKS)};
    for (int s = 0; s < 3; s++) begin
      if (addr == addr_soft(s) || addr == addr_act_soft(s)) return soft_word(p, s);
    end
    if (addr == ADDR_HARD || addr == ADDR_ACT_HARD) return 32'hB;
    if (addr == ADDR_IRQ_CFG) return 32'h1;
    return '0;
  endfunction

  // every mapped address, HI words ahead of their LO word
  function automatic bit [11:0] mapped_addr(input int index);
    bit [11:0] list[19] = '{
        ADDR_ID,
        ADDR_CAPS,
        ADDR_SCHED,
        ADDR_SOFT1,
        ADDR_SOFT1 + 12'h4,
        ADDR_SOFT1 + 12'h8,
        ADDR_HARD,
        ADDR_BYPASS,
        ADDR_COMMIT,
        ADDR_EPOCH,
        ADDR_ACT_SOFT1,
        ADDR_ACT_SOFT1 + 12'h4,
        ADDR_ACT_SOFT1 + 12'h8,
        ADDR_ACT_HARD,
        ADDR_ACT_BYPASS,
        ADDR_IRQ_STATUS,
        ADDR_IRQ_ENABLE,
        ADDR_IRQ_CFG,
        ADDR_CNT_CLEAR
    };
    if (index < 19) return list[index];
    index -= 19;
    return (index % 2 == 0) ? addr_hi(index / 2) : addr_lo(index / 2);
  endfunction

  task automatic expect_reset_values();
    for (int i = 0; i < MAPPED_REGS; i++)
      bench.expect_read(mapped_addr(i), spec_reset_word(mapped_addr(i)));
    bench.check(bench.active === port_profile(reset_profile()),
                "active_o is not the reset profile");
    bench.check(bench.epoch === '0 && bench.irq === 1'b0, "epoch_o or irq_o not at reset value");
  endtask

  // tests

  task automatic test_reset_values();
    bench.begin_test("reset_values");
    expect_reset_values();
    bench.expect_read(ADDR_ID, 32'hCA5D_FEC1);
    if (TP_LANES == 93) begin
      bench.expect_read(ADDR_CAPS, 32'h000B_165D);
      bench.expect_read(ADDR_SCHED, 32'h0000_0CD6);
      bench.expect_read(ADDR_SOFT1, 32'h0008_082A);
      bench.expect_read(ADDR_SOFT1 + 12'h4, 32'h000A_0A0F);
      bench.expect_read(ADDR_SOFT1 + 12'h8, 32'h000C_0C0F);
    end
    bench.end_test();
  endtask

  task automatic test_registers();
    bit [11:0] rw_list[7] = '{
        ADDR_SOFT1,
        ADDR_SOFT1 + 12'h4,
        ADDR_SOFT1 + 12'h8,
        ADDR_HARD,
        ADDR_BYPASS,
        ADDR_IRQ_ENABLE,
        ADDR_IRQ_CFG
    };
    bit [31:0] field_mask[7] = '{
        SOFT_FIELDS,
        SOFT_FIELDS,
        SOFT_FIELDS,
        32'hF,
        32'h1,
        32'h3,
        IRQ_CFG_FIELDS
    };
    logic [31:0] earlier;
    logic [31:0] later;
    bit [31:0] data;
    bench.begin_test("registers");

    // read-write: random legal values and all ones
    foreach (rw_list[i]) begin
      for (int n = 0; n < 40; n++) begin
        data = (n == 0) ? 32'hFFFF_FFFF : bench.random32();
        if (i < 3) data[6:0] = 7'(1 + bench.random_below(TP_LANES));
        if (rw_list[i] == ADDR_IRQ_CFG) data[2:0] = 3'(1 + bench.random_below(SPEC_STAGES));
        bench.write_ok(rw_list[i], data);
        bench.expect_read(rw_list[i], data & field_mask[i]);
      end
    end

    // read-only: the write fails and changes nothing
    for (int i = 0; i < MAPPED_REGS; i++) begin
      if (!is_read_only(mapped_addr(i))) continue;
      bench.read_ok(mapped_addr(i), earlier);
      write_expect_error(mapped_addr(i), bench.random32(), 4'hF, 1'b1);
      bench.read_ok(mapped_addr(i), later);
      bench.check(earlier == later, $sformatf("read-only %03h changed by a write", mapped_addr(i)));
    end

    // write-only: reads return zero without error
    bench.expect_read(ADDR_COMMIT, '0);
    bench.expect_read(ADDR_CNT_CLEAR, '0);
    bench.end_test();
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    logic [31:0] snapshot[MAPPED_REGS];
    bit error;
    int mapped = 0;
    bench.begin_test("unmapped");
    for (int addr = 0; addr < 4096; addr++) begin
      bench.read_reg(12'(addr), data, error);
      if (!error) mapped++;
    end
    bench.check(mapped == MAPPED_REGS, $sformatf(
                "%0d addresses answer, expected %0d", mapped, MAPPED_REGS));

    for (int i = 0; i < MAPPED_REGS; i++) bench.read_ok(mapped_addr(i), snapshot[i]);
    for (int addr = 0; addr < 4096; addr++) begin
      bit map;
      void'(model_read(12'(addr), map));
      if (!map) write_expect_error(12'(addr), bench.random32(), 4'(bench.random32()), 1'b1);
    end
    for (int i = 0; i < MAPPED_REGS; i++) begin
      bench.read_ok(mapped_addr(i), data);
      bench.check(data == snapshot[i], $sformatf("%03h changed by unmapped writes", mapped_addr(i)
                  ));
    end
    bench.end_test();
  endtask

  task automatic test_illegal_values();
    bench.begin_test("illegal_values");
    for (int s = 0; s < 3; s++) begin
      bit [11:0] addr = addr_soft(s);
      int legal_tp = min_int(5, TP_LANES);
      bench.write_ok(addr, {11'b0, 5'd4, 3'b0, 5'd3, 1'b0, 7'(legal_tp)});
      write_expect_error(addr, {11'b0, 5'd9, 3'b0, 5'd7, 8'd0}, 4'hF, 1'b1);
      if (TP_LANES < 127) begin
        write_expect_error(addr, {11'b0, 5'd9, 3'b0, 5'd7, 8'(TP_LANES + 1)}, 4'hF, 1'b1);
      end
      write_expect_error(addr, {11'b0, 5'd9, 3'b0, 5'd7, 8'd127}, 4'hF, 1'b1);
      bench.expect_read(addr, {11'b0, 5'd4, 3'b0, 5'd3, 1'b0, 7'(legal_tp)});

      // bit 7 is reserved, so TP stays legal
      write_expect_error(addr, {24'h0, 8'(TP_LANES) | 8'h80}, 4'hF, 1'b0);
      write_expect_error(addr, 32'h0000_0001, 4'hF, 1'b0);

      // the check applies to the merged value
      write_expect_error(addr, {11'b0, 5'd21, 3'b0, 5'd9, 8'd0}, 4'b1110, 1'b0);
      bench.expect_read(addr, {11'b0, 5'd21, 3'b0, 5'd9, 8'd1});
      write_expect_error(addr, {11'b0, 5'd2, 3'b0, 5'd2, 8'd0}, 4'b0001, 1'b1);
      bench.expect_read(addr, {11'b0, 5'd21, 3'b0, 5'd9, 8'd1});
    end

    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_1203);
    for (int stage = 0; stage < 8; stage++) begin
      write_expect_error(ADDR_IRQ_CFG, 32'h0000_3400 | stage, 4'hF,
                         stage == 0 || stage > SPEC_STAGES);
    end
    bench.expect_read(ADDR_IRQ_CFG, 32'h0000_3405);
    write_expect_error(ADDR_IRQ_CFG, 32'h0000_5600, 4'b0010, 1'b0);
    bench.expect_read(ADDR_IRQ_CFG, 32'h0000_5605);
    write_expect_error(ADDR_IRQ_CFG, 32'h0000_78F8, 4'b0011, 1'b1);
    write_expect_error(ADDR_IRQ_CFG, 32'h0000_78F9, 4'b0011, 1'b0);
    bench.expect_read(ADDR_IRQ_CFG, 32'h0000_7801);
    bench.end_test();
  endtask

  task automatic test_byte_strobes();
    bit [11:0] rw_list[7] = '{
        ADDR_SOFT1,
        ADDR_SOFT1 + 12'h4,
        ADDR_SOFT1 + 12'h8,
        ADDR_HARD,
        ADDR_BYPASS,
        ADDR_IRQ_ENABLE,
        ADDR_IRQ_CFG
    };
    logic [31:0] data;
    logic [31:0] old;
    logic [31:0] epoch_before;
    bit [3:0] strobe;
    bit [31:0] mask;
    bench.begin_test("byte_strobes");
    for (int n = 0; n < 300; n++) begin
      int i = bench.random_below(7);
      bit [31:0] value = bench.random32();
      bit [31:0] expected;
      strobe = 4'(bench.random32());
      if (i < 3) value[6:0] = 7'(1 + bench.random_below(TP_LANES));
      if (rw_list[i] == ADDR_IRQ_CFG) value[2:0] = 3'(1 + bench.random_below(SPEC_STAGES));
      bench.read_ok(rw_list[i], old);
      write_expect_error(rw_list[i], value, strobe, 1'b0);
      mask = strobe_mask(strobe);
      expected = (old & ~mask) | (value & mask);
      if (i < 3) expected &= SOFT_FIELDS;
      else if (rw_list[i] == ADDR_IRQ_CFG) expected &= IRQ_CFG_FIELDS;
      else if (rw_list[i] == ADDR_HARD) expected &= 32'hF;
      else expected &= (rw_list[i] == ADDR_BYPASS) ? 32'h1 : 32'h3;
      bench.expect_read(rw_list[i], expected);
    end

    // command bits in a byte without strobe count as zero
    bench.read_ok(ADDR_EPOCH, epoch_before);
    write_expect_error(ADDR_COMMIT, 32'hFFFF_FFFF, 4'b1110, 1'b0);
    write_expect_error(ADDR_COMMIT, 32'hFFFF_FFFF, 4'b0000, 1'b0);
    bench.expect_read(ADDR_EPOCH, epoch_before);
    write_expect_error(ADDR_COMMIT, 32'h0000_0001, 4'b0001, 1'b0);
    bench.expect_read(ADDR_EPOCH, epoch_before + 1);

    bench.send(make_status(1, 1, 1, 1, 1, 1, 1), make_event(1'b1, 1'b0));
    write_expect_error(ADDR_CNT_CLEAR, 32'hFFFF_FFFF, 4'b1110, 1'b0);
    bench.read_ok(addr_lo(CNT_BLOCKS_INDEX), data);
    bench.check(data != 0, "CNT_CLEAR without strobe on byte 0 cleared the counters");
    bench.read_ok(ADDR_IRQ_STATUS, old);
    bench.check(old[1], "RESYNC not set by a missing block-start");
    write_expect_error(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110, 1'b0);
    bench.expect_read(ADDR_IRQ_STATUS, old);
    write_expect_error(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0001, 1'b0);
    bench.expect_read(ADDR_IRQ_STATUS, '0);

    bench.read_ok(ADDR_SOFT1, old);
    write_expect_error(ADDR_SOFT1, 32'h0, 4'b0000, 1'b0);
    bench.expect_read(ADDR_SOFT1, old);
    bench.end_test();
  endtask

  task automatic test_commit_epoch();
    logic [31:0] epoch_before;
    model_profile_t want;
    profile_t earlier;
    bench.begin_test("commit_epoch");
    bench.read_ok(ADDR_EPOCH, epoch_before);
    for (int s = 0; s < 3; s++) begin
      want.tp[s] = 7'(1 + bench.random_below(TP_LANES));
      want.alpha[s] = 5'(bench.random32());
      want.beta[s] = 5'(bench.random32());
      bench.write_ok(addr_soft(s), soft_word(want, s));
    end
    want.hard   = 4'b0001;
    want.bypass = 1'b1;
    bench.write_ok(ADDR_HARD, 32'h1);
    bench.write_ok(ADDR_BYPASS, 32'h1);

    // nothing reaches the active set before COMMIT
    earlier = bench.active;
    bench.idle(3);
    bench.check(bench.active === earlier, "active_o changed without COMMIT");
    bench.write_ok(ADDR_COMMIT, 32'h0);
    bench.write_ok(ADDR_COMMIT, 32'hFFFF_FFFE);
    bench.check(bench.active === earlier, "COMMIT without bit 0 changed the active set");
    bench.expect_read(ADDR_EPOCH, epoch_before);

    // it takes effect at the edge that ends the access phase
    commit();
    bench.check(bench.active === port_profile(want), "active_o is not the committed shadow set");
    bench.check(bench.epoch === 16'(epoch_before + 1),
                "epoch_o did not advance at the commit edge");
    bench.expect_read(ADDR_EPOCH, {16'b0, 16'(epoch_before + 1)});
    for (int s = 0; s < 3; s++) bench.expect_read(addr_act_soft(s), soft_word(want, s));
    bench.expect_read(ADDR_ACT_HARD, 32'h1);
    bench.expect_read(ADDR_ACT_BYPASS, 32'h1);
    bench.end_test();
  endtask

  task automatic test_two_commits();
    logic [31:0] epoch_before;
    bench.begin_test("two_commits");
    bench.read_ok(ADDR_EPOCH, epoch_before);
    bench.write_ok(ADDR_SOFT1, 32'h0003_0201);
    commit();
    bench.write_ok(ADDR_SOFT1, {16'h0004, 8'h05, 8'(min_int(6, TP_LANES))});
    commit();
    bench.expect_read(ADDR_EPOCH, {16'b0, 16'(epoch_before + 2)});
    bench.expect_read(ADDR_ACT_SOFT1, {16'h0004, 8'h05, 8'(min_int(6, TP_LANES))});

    // back to back
    bench.write_ok(ADDR_BYPASS, 32'h0);
    commit();
    commit();
    bench.expect_read(ADDR_EPOCH, {16'b0, 16'(epoch_before + 4)});
    bench.expect_read(ADDR_ACT_BYPASS, 32'h0);
    bench.end_test();
  endtask

  task automatic test_counters();
    logic [31:0] data;
    bench.begin_test("counters");
    clear_counters();

    bench.send(make_status(1, 2, 3, 4, 5, 600, 700), make_event(1'b0, 1'b0));
    begin
      status_t word = make_status(255, 0, 17, 0, 9, 65535, 1);
      word.chain_end = 1'b1;
      bench.send(word, make_event(1'b1, 1'b0));
    end
    bench.send_event(make_event(1'b0, 1'b1));
    bench.send_event(make_event(1'b1, 1'b1));
    bench.idle(2);
    expect_counter(0, 256);
    expect_counter(1, 2);
    expect_counter(2, 20);
    expect_counter(3, 4);
    expect_counter(4, 14);
    expect_counter(CNT_ONES_INDEX, 66135);
    expect_counter(CNT_ZEROS_INDEX, 701);
    expect_counter(CNT_BLOCKS_INDEX, 2);
    expect_counter(CNT_FLAGGED_INDEX, 1);
    expect_counter(CNT_MISSING_INDEX, 2);
    expect_counter(CNT_MISPLACED_INDEX, 2);

    // a status word with status_valid low counts nothing
    bench.schedule(1'b0, make_status(9, 9, 9, 9, 9, 9, 9), make_event(1'b0, 1'b0));
    bench.idle(1);
    expect_counter(CNT_BLOCKS_INDEX, 2);

    // the count is visible to a read in the next cycle, here across the
    // carry out of the low 16 bits
    clear_counters();
    repeat (257) bench.send(make_status(255, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    expect_counter(0, 48'hFFFF);
    bench.meet(1'b1, 1'b1, make_status(1, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.read_ok(addr_lo(0), data);
    bench.check(data == 32'h1_0000, $sformatf("read after a carry out of bit 15: %08h", data));
    cover_low_carry_read++;

    // random traffic with reads of every counter
    bench.traffic_on = 1;
    for (int n = 0; n < 3000; n++) begin
      bit error;
      bench.read_reg(bench.random_below(2) != 0 ? addr_lo(bench.random_below(COUNTERS)) : addr_hi(
                     bench.random_below(COUNTERS)), data, error);
      if (bench.random_below(200) == 0) clear_counters();
    end
    bench.traffic_on = 0;
    bench.idle(2);
    bench.end_test();
  endtask

  task automatic test_counter_carry();
    logic [31:0] data;
    bench.begin_test("counter_carry");
    clear_counters();
    repeat (65537) bench.send(make_status(0, 0, 0, 0, 0, 65535, 65535), make_event(1'b0, 1'b0));
    bench.expect_read(addr_lo(CNT_ONES_INDEX), 32'hFFFF_FFFF);
    bench.expect_read(addr_hi(CNT_ONES_INDEX), 32'h0);

    // the carry into bit 32 lands between the LO and the HI read
    bench.send(make_status(0, 0, 0, 0, 0, 1, 0), make_event(1'b0, 1'b0));
    bench.expect_read(addr_hi(CNT_ONES_INDEX), 32'h0);
    bench.expect_read(addr_lo(CNT_ONES_INDEX), 32'h0);
    bench.expect_read(addr_hi(CNT_ONES_INDEX), 32'h1);

    // a LO read meeting the increment returns and latches the old value
    bench.meet(1'b0, 1'b1, make_status(0, 0, 0, 0, 0, 0, 1), make_event(1'b0, 1'b0));
    bench.read_ok(addr_lo(CNT_ZEROS_INDEX), data);
    bench.check(data == 32'hFFFF_FFFF, $sformatf("LO read meeting an increment: %08h", data));
    bench.expect_read(addr_hi(CNT_ZEROS_INDEX), 32'h0);
    bench.expect_read(addr_lo(CNT_ZEROS_INDEX), 32'h0);
    bench.expect_read(addr_hi(CNT_ZEROS_INDEX), 32'h1);
    bench.expect_read(addr_hi(CNT_ONES_INDEX), 32'h1);
    bench.end_test();
  endtask

  task automatic test_clear_meets_increment();
    status_t word;
    bench.begin_test("clear_meets_increment");
    bench.expect_read(addr_hi(CNT_ONES_INDEX), 32'h1);
    word = make_status(1, 2, 3, 4, 5, 6, 7);
    word.chain_next = 1'b1;
    bench.meet(1'b0, 1'b1, word, make_event(1'b1, 1'b0));
    bench.write_ok(ADDR_CNT_CLEAR, 32'h1);

    // HI first: the latches are cleared as well
    bench.expect_read(addr_hi(CNT_ONES_INDEX), 32'h0);
    bench.expect_read(addr_hi(CNT_ZEROS_INDEX), 32'h0);
    for (int s = 0; s < 5; s++) expect_counter(s, 48'(s + 1));
    expect_counter(CNT_ONES_INDEX, 6);
    expect_counter(CNT_ZEROS_INDEX, 7);
    expect_counter(CNT_BLOCKS_INDEX, 1);
    expect_counter(CNT_FLAGGED_INDEX, 1);
    expect_counter(CNT_MISSING_INDEX, 1);
    expect_counter(CNT_MISPLACED_INDEX, 0);
    bench.end_test();
  endtask

  task automatic expect_irq(input bit [1:0] status_bits, input bit line);
    bench.expect_read(ADDR_IRQ_STATUS, {30'b0, status_bits});
    bench.check(bench.irq === line, $sformatf("irq_o %b, expected %b", bench.irq, line));
  endtask

  task automatic test_interrupt();
    status_t word;
    bench.begin_test("interrupt");
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h0);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h3);
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0502);

    // raised but masked, then enabled and cleared
    bench.send(make_status(0, 6, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b01, 1'b0);
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h1);
    bench.check(bench.irq === 1'b1, "irq_o not raised in the cycle after the enable write");
    expect_irq(2'b01, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h1);
    bench.check(bench.irq === 1'b0, "irq_o not lowered in the cycle after the clear");
    expect_irq(2'b00, 1'b0);

    // threshold and stage selection
    bench.send(make_status(0, 5, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.send(make_status(200, 0, 200, 200, 200, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b00, 1'b0);
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0A05);
    bench.send(make_status(0, 0, 0, 0, 10, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b00, 1'b0);
    bench.send(make_status(0, 0, 0, 0, 11, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b01, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h1);
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_FF03);
    bench.send(make_status(255, 255, 255, 255, 255, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b00, 1'b0);
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0001);
    bench.send(make_status(1, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b01, 1'b1);

    // resync cause
    bench.write_ok(ADDR_IRQ_STATUS, 32'h3);
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h2);
    bench.send_event(make_event(1'b1, 1'b0));
    expect_irq(2'b10, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h2);
    expect_irq(2'b00, 1'b0);
    bench.send_event(make_event(1'b0, 1'b1));
    expect_irq(2'b10, 1'b1);
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h1);
    expect_irq(2'b10, 1'b0);
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h3);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h0);
    expect_irq(2'b10, 1'b1);

    // a clear meeting a new event of its cause keeps the cause
    bench.send(make_status(4, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b11, 1'b1);
    bench.meet(1'b0, 1'b1, make_status(4, 0, 0, 0, 0, 0, 0), make_event(1'b1, 1'b0));
    bench.write_ok(ADDR_IRQ_STATUS, 32'h3);
    expect_irq(2'b11, 1'b1);
    bench.meet(1'b0, 1'b0, make_status(0, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b1));
    bench.write_ok(ADDR_IRQ_STATUS, 32'h3);
    expect_irq(2'b10, 1'b1);
    bench.meet(1'b0, 1'b1, make_status(9, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.write_ok(ADDR_IRQ_STATUS, 32'h2);
    expect_irq(2'b01, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h1);
    expect_irq(2'b00, 1'b0);

    // a status word meeting an IRQ_CFG write is judged by the old setting
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0001);
    bench.meet(1'b0, 1'b1, make_status(5, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_FF01);
    expect_irq(2'b01, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h1);
    bench.meet(1'b0, 1'b1, make_status(5, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0001);
    expect_irq(2'b00, 1'b0);
    bench.meet(1'b0, 1'b1, make_status(0, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0005);
    bench.meet(1'b0, 1'b1, make_status(1, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0001);
    expect_irq(2'b00, 1'b0);
    bench.send(make_status(1, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b01, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h1);

    // a status word with status_valid low raises nothing
    word = make_status(200, 200, 200, 200, 200, 0, 0);
    bench.schedule(1'b0, word, make_event(1'b0, 1'b0));
    bench.idle(1);
    expect_irq(2'b00, 1'b0);
    bench.end_test();
  endtask

  task automatic test_flagged();
    status_t word;
    bit [47:0] unc_before;
    bit [47:0] flagged_before;
    bench.begin_test("flagged");
    bench.write_ok(ADDR_IRQ_CFG, 32'h0000_0001);
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h3);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h3);
    read_counter(0, unc_before);
    read_counter(CNT_FLAGGED_INDEX, flagged_before);
    for (int flag = 0; flag < 3; flag++) begin
      word = make_status(200, 200, 200, 200, 200, 0, 0);
      word.chain_start = flag == 0;
      word.chain_next = flag == 1;
      word.chain_end = flag == 2;
      bench.send(word, make_event(1'b0, 1'b0));
      expect_irq(2'b00, 1'b0);
    end
    expect_counter(0, unc_before + 600);
    expect_counter(CNT_FLAGGED_INDEX, flagged_before + 3);
    bench.send(make_status(200, 0, 0, 0, 0, 0, 0), make_event(1'b0, 1'b0));
    expect_irq(2'b01, 1'b1);
    bench.write_ok(ADDR_IRQ_STATUS, 32'h1);
    bench.end_test();
  endtask

  // An access phase that waits through the reset completes in the first
  // cycle with pready high.
  task automatic access_across_release(input bit write, input bit [11:0] addr,
                                       input bit [31:0] data, output logic [31:0] rdata);
    bit error;
    bench.presetn = 1'b0;
    while (bench.rst_n !== 1'b0) @(negedge bench.clk);
    bench.idle(2);
    fork
      bench.apb(write, addr, data, 4'hF, rdata, error);
      begin
        bench.idle(2);
        bench.presetn = 1'b1;
      end
    join
    bench.check(bench.xfer_waited, "the transfer did not wait through the reset");
    bench.check(!error, "transfer in the first cycle after reset failed");
  endtask

  task automatic test_first_cycle_after_reset();
    logic [31:0] data;
    bench.begin_test("first_cycle_after_reset");
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h3);
    bench.send_event(make_event(1'b1, 1'b0));
    bench.check(bench.irq === 1'b1, "irq_o not raised before the reset");

    access_across_release(1'b1, ADDR_COMMIT, 32'h1, data);
    bench.expect_read(ADDR_EPOCH, 32'h1);
    bench.expect_read(ADDR_IRQ_STATUS, 32'h0);

    access_across_release(1'b1, ADDR_SOFT2, 32'h0001_0203, data);
    bench.expect_read(ADDR_SOFT2, 32'h0001_0203);
    bench.expect_read(ADDR_EPOCH, 32'h0);

    bench.write_ok(ADDR_SOFT1, 32'h0000_0001);
    access_across_release(1'b0, ADDR_SOFT1, 32'h0, data);
    bench.check(data == spec_reset_word(ADDR_SOFT1), $sformatf(
                "read in the first cycle after reset: %08h", data));

    // setup phase in the first cycle after release
    bench.presetn = 1'b0;
    bench.idle(4);
    bench.apb_reset(1);
    commit();
    bench.expect_read(ADDR_EPOCH, 32'h1);
    bench.expect_read(ADDR_ACT_SOFT1, spec_reset_word(ADDR_SOFT1));
    bench.end_test();
  endtask

  task automatic random_access();
    bit [11:0] addr;
    bit [31:0] data;
    logic [31:0] rdata;
    bit error;
    int pick = bench.random_below(100);
    if (pick < 80) addr = mapped_addr(bench.random_below(MAPPED_REGS));
    else if (pick < 90) addr = 12'(bench.random32());
    else addr = mapped_addr(bench.random_below(MAPPED_REGS)) | 12'(1 + bench.random_below(3));
    if (addr == ADDR_CNT_CLEAR && bench.random_below(20) != 0) addr = ADDR_COMMIT;
    data = bench.random32();
    if (bench.random_below(10) != 0) begin
      data[6:0] = 7'(1 + bench.random_below(TP_LANES));
      if (addr == ADDR_IRQ_CFG) data[2:0] = 3'(1 + bench.random_below(SPEC_STAGES));
      if (addr == ADDR_IRQ_CFG) data[15:8] = 8'(bench.random_below(12));
    end
    if (bench.random_below(3) == 0 && addr != ADDR_CNT_CLEAR) data = 1;
    if (bench.random_below(8) == 0) begin
      bench.meet(bench.random_below(2) != 0, bench.random_below(2) != 0, bench.random_status(),
                 make_event(bench.random_below(4) == 0, bench.random_below(4) == 0));
    end
    bench.apb(bench.random_below(2) != 0, addr, data, bench.random_below(4
              ) == 0 ? 4'(bench.random32()) : 4'hF, rdata, error);
    if (bench.random_below(4) == 0) bench.idle(bench.random_below(4));
  endtask

  task automatic test_mid_run_reset();
    logic [31:0] data;
    bench.begin_test("mid_run_reset");
    bench.write_ok(ADDR_SOFT3, 32'h0011_0101);
    commit();
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h3);
    bench.traffic_on = 1;
    repeat (400) random_access();
    bench.write_ok(ADDR_IRQ_ENABLE, 32'h3);
    bench.send_event(make_event(1'b1, 1'b0));
    bench.write_ok(ADDR_HARD, 32'h0);
    bench.read_ok(addr_lo(CNT_BLOCKS_INDEX), data);
    bench.check(data != 0, "no block counted before the reset");
    bench.check(bench.irq === 1'b1, "irq_o not set before the reset");

    // traffic goes on through the reset and is lost
    bench.presetn = 1'b0;
    bench.idle(6);
    bench.presetn = 1'b1;
    while (bench.rst_n !== 1'b1) @(negedge bench.clk);
    bench.traffic_on = 0;
    expect_reset_values();
    bench.end_test();
  endtask

  task automatic test_epoch_wrap();
    logic [31:0] start;
    bench.begin_test("epoch_wrap");
    bench.read_ok(ADDR_EPOCH, start);
    repeat (65535 - int'(start[15:0])) commit();
    bench.expect_read(ADDR_EPOCH, 32'h0000_FFFF);
    commit();
    bench.expect_read(ADDR_EPOCH, 32'h0);
    bench.check(bench.epoch === '0, "epoch_o did not wrap to zero");
    repeat (int'(start[15:0])) commit();
    bench.expect_read(ADDR_EPOCH, start);
    bench.end_test();
  endtask

  task automatic test_random();
    bench.begin_test("random");
    bench.traffic_on = 1;
    for (int n = 0; n < 20000; n++) begin
      bench.traffic_percent = (n / 2000) % 2 == 0 ? 30 : 90;
      random_access();
      if (bench.random_below(5000) == 0) begin
        bench.presetn = 1'b0;
        bench.idle(1 + bench.random_below(5));
        bench.presetn = 1'b1;
      end
    end
    bench.traffic_on = 0;
    bench.apb_reset(1);
    bench.end_test();
  endtask

  task automatic test_coverage();
    bench.begin_test("scenarios_hit");
    bench.check(cover_clear_meets_increment > 0, "no CNT_CLEAR met an increment");
    bench.check(cover_lo_read_meets_increment > 1, "no LO read met an increment");
    bench.check(cover_w1c_meets_set > 1, "no W1C met a new event");
    bench.check(cover_commit > 65536, "too few commits");
    bench.check(cover_failed_write > 100, "too few failed writes");
    bench.check(cover_low_carry_read > 0, "no read right after a low-half carry");
    $display(
        "scenarios: clear+increment %0d, LO read+increment %0d, W1C+event %0d, commits %0d, failed writes %0d",
        cover_clear_meets_increment, cover_lo_read_meets_increment, cover_w1c_meets_set,
        cover_commit, cover_failed_write);
    bench.end_test();
  endtask

  initial begin
    bench.bench_init();
    checking = 1;
    test_reset_values();
    test_registers();
    test_unmapped();
    test_illegal_values();
    test_byte_strobes();
    test_commit_epoch();
    test_two_commits();
    test_counters();
    test_counter_carry();
    test_clear_meets_increment();
    test_interrupt();
    test_flagged();
    test_first_cycle_after_reset();
    test_mid_run_reset();
    test_epoch_wrap();
    test_random();
    test_coverage();
    $display("%0d mismatches in %0d cycles", bench.errors, bench.cycle_count);
    if (bench.errors != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
