// cyb_cpr_ctrl unit testbench: directed and random APB and report traffic against a register model

module tb_cyb_cpr_ctrl;
  import cyb_cpr_pkg::*;
  import cpr_ctrl_tb_pkg::*;

  parameter int unsigned SEED = 1;

  cpr_ctrl_bench #(
      .SEED(SEED),
      .WATCHDOG_CYCLES(4_000_000)
  ) bench ();

  // register map and reset values as the specification gives them
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CAPS = 12'h004;
  localparam bit [11:0] REG_SCHED = 12'h008;
  localparam bit [11:0] REG_SETTINGS = 12'h010;
  localparam bit [11:0] REG_COMMIT = 12'h024;
  localparam bit [11:0] REG_EPOCH = 12'h028;
  localparam bit [11:0] REG_STATUS = 12'h02C;
  localparam bit [11:0] REG_ACT_SETTINGS = 12'h030;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h050;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h054;
  localparam bit [11:0] REG_CNT_CLEAR = 12'h05C;
  localparam bit [11:0] REG_CNT = 12'h100;

  localparam bit [31:0] SPEC_ID = 32'hCA5D_CB51;
  localparam bit [31:0] SPEC_CAPS = 32'h1410_1070;
  localparam bit [31:0] SPEC_SCHED = 32'h0000_0C22;

  // settings registers in map order: EST, FRAME, SEED_X, SEED_Y, CTRL
  localparam int NUM_SETTINGS = 5;
  localparam int S_EST = 0;
  localparam int S_FRAME = 1;
  localparam int S_SEED_X = 2;
  localparam int S_SEED_Y = 3;
  localparam int S_CTRL = 4;
  localparam bit [31:0] SETTING_FIELDS[NUM_SETTINGS] = '{
      32'h0000_FF33,
      32'h0000_FFFF,
      32'h0000_7FFF,
      32'h0000_7FFF,
      32'h0000_0003
  };
  localparam bit [31:0] SETTING_RESET[NUM_SETTINGS] = '{
      32'h0000_3412,
      32'h0000_0100,
      32'h0000_7FFF,
      32'h0000_5A5A,
      32'h0000_0001
  };

  // counters in map order
  localparam int COUNTERS = 13;
  localparam int C_SLIP_X = 0;
  localparam int C_SLIP_Y = 1;
  localparam int C_ACQ_X = 2;
  localparam int C_ACQ_Y = 3;
  localparam int C_LOSS_X = 4;
  localparam int C_LOSS_Y = 5;
  localparam int C_PILOT_X = 6;
  localparam int C_PILOT_Y = 7;
  localparam int C_MISM_X = 8;
  localparam int C_MISM_Y = 9;
  localparam int C_FRAMES = 10;
  localparam int C_MISSING = 11;
  localparam int C_UNEXPECTED = 12;

  localparam int CAUSES = 5;
  localparam int MAPPED_REGS = 19 + 2 * COUNTERS;

  function automatic bit [11:0] addr_setting(input int index);
    return REG_SETTINGS + 12'(4 * index);
  endfunction

  function automatic bit [11:0] addr_active(input int index);
    return REG_ACT_SETTINGS + 12'(4 * index);
  endfunction

  function automatic bit [11:0] addr_lo(input int counter);
    return REG_CNT + 12'(8 * counter);
  endfunction

  function automatic bit [11:0] addr_hi(input int counter);
    return REG_CNT + 12'(8 * counter + 4);
  endfunction

  // model state
  bit [31:0] m_shadow[NUM_SETTINGS];
  bit [31:0] m_active[NUM_SETTINGS];
  bit [15:0] m_epoch;
  bit m_pending;
  bit m_framed;
  bit [1:0] m_lock;
  bit [CAUSES-1:0] m_irq_status;
  bit [CAUSES-1:0] m_irq_enable;
  bit [47:0] m_count[COUNTERS];
  bit [15:0] m_latch[COUNTERS];

  // scenario counts, checked at the end
  int cover_commit = 0;
  int cover_commit_meets_take = 0;
  int cover_take_clears = 0;
  int cover_clear_meets_increment = 0;
  int cover_lo_read_meets_increment = 0;
  int cover_w1c_meets_set = 0;
  int cover_failed_write = 0;
  int cover_reset_drops_event = 0;
  int cover_four_pilots = 0;

  function automatic void model_reset();
    m_shadow = SETTING_RESET;
    m_active = SETTING_RESET;
    m_epoch = '0;
    m_pending = 1'b0;
    m_framed = 1'b0;
    m_lock = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    for (int k = 0; k < COUNTERS; k++) begin
      m_count[k] = '0;
      m_latch[k] = '0;
    end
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
    if (addr == REG_ID) return SPEC_ID;
    if (addr == REG_CAPS) return SPEC_CAPS;
    if (addr == REG_SCHED) return SPEC_SCHED;
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      if (addr == addr_setting(s)) return m_shadow[s];
      if (addr == addr_active(s)) return m_active[s];
    end
    if (addr == REG_COMMIT) return '0;
    if (addr == REG_EPOCH) return {16'b0, m_epoch};
    if (addr == REG_STATUS) return {28'b0, m_lock, m_framed, m_pending};
    if (addr == REG_IRQ_STATUS) return {27'b0, m_irq_status};
    if (addr == REG_IRQ_ENABLE) return {27'b0, m_irq_enable};
    if (addr == REG_CNT_CLEAR) return '0;
    if (is_counter(addr, index, high)) return high ? {16'b0, m_latch[index]} : m_count[index][31:0];
    mapped = 1'b0;
    return '0;
  endfunction

  function automatic bit is_read_only(input bit [11:0] addr);
    int index;
    bit high;
    if (addr inside {REG_ID, REG_CAPS, REG_SCHED, REG_EPOCH, REG_STATUS}) return 1'b1;
    for (int s = 0; s < NUM_SETTINGS; s++) if (addr == addr_active(s)) return 1'b1;
    return is_counter(addr, index, high);
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strobe);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // the legality rules of a settings register on its merged value
  function automatic bit setting_legal(input int index, input bit [31:0] merged);
    int v = int'(merged[11:8]);
    int t = int'(merged[15:12]);
    case (index)
      S_EST: return v >= 1 && v <= 8 && 2 * t > v && t <= v;
      S_FRAME: return merged[15:0] != 0;
      S_SEED_X, S_SEED_Y: return merged[14:0] != 0;
      default: return 1'b1;
    endcase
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
      for (int s = 0; s < NUM_SETTINGS; s++) begin
        if (addr == addr_setting(s) && !setting_legal(s, merged)) error = 1'b1;
      end
    end
  endfunction

  // sampled inputs of the current cycle
  bit s_in_reset;
  bit s_access;
  bit s_write;
  bit [11:0] s_addr;
  bit [31:0] s_wdata;
  bit [3:0] s_strobe;
  reports_t s_reports;

  // state update at the edge that ends the cycle
  function automatic void model_step();
    bit [31:0] n_shadow[NUM_SETTINGS] = m_shadow;
    bit [CAUSES-1:0] n_irq_enable = m_irq_enable;
    bit [15:0] n_latch[COUNTERS] = m_latch;
    bit [CAUSES-1:0] w1c = '0;
    bit [CAUSES-1:0] set = '0;
    bit commit = 1'b0;
    bit clear = 1'b0;
    bit [47:0] increment[COUNTERS];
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
        for (int s = 0; s < NUM_SETTINGS; s++) begin
          if (s_addr == addr_setting(s)) n_shadow[s] = merged & SETTING_FIELDS[s];
        end
        if (s_addr == REG_COMMIT) commit = bits[0];
        if (s_addr == REG_IRQ_STATUS) w1c = bits[CAUSES-1:0];
        if (s_addr == REG_IRQ_ENABLE) n_irq_enable = merged[CAUSES-1:0];
        if (s_addr == REG_CNT_CLEAR) clear = bits[0];
      end
    end

    // commit and pending
    if (commit) begin
      m_active = m_shadow;
      m_epoch  = m_epoch + 1'b1;
      cover_commit++;
      if (s_reports.take) cover_commit_meets_take++;
    end else if (s_reports.take && m_pending) begin
      cover_take_clears++;
    end
    m_pending = commit || (m_pending && !s_reports.take);

    // status follows the reports in every cycle
    m_framed  = s_reports.frame.framed;
    m_lock[0] = s_reports.det[0].lock;
    m_lock[1] = s_reports.det[1].lock;

    // counters
    for (int k = 0; k < COUNTERS; k++) increment[k] = '0;
    if (s_reports.valid) begin
      for (int p = 0; p < 2; p++) begin
        increment[C_SLIP_X+p]  = 48'(s_reports.det[p].slip);
        increment[C_ACQ_X+p]   = 48'(s_reports.det[p].acq);
        increment[C_LOSS_X+p]  = 48'(s_reports.det[p].loss);
        increment[C_PILOT_X+p] = 48'(s_reports.det[p].pilots);
        increment[C_MISM_X+p]  = 48'(s_reports.det[p].mismatches);
        if (s_reports.det[p].pilots == 4) cover_four_pilots++;
      end
      increment[C_FRAMES] = 48'(s_reports.frame.accepted);
      increment[C_MISSING] = 48'(s_reports.frame.missing);
      increment[C_UNEXPECTED] = 48'(s_reports.frame.unexpected);
    end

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
    if (s_reports.valid) begin
      set[0] = s_reports.det[0].slip;
      set[1] = s_reports.det[1].slip;
      set[2] = s_reports.det[0].loss;
      set[3] = s_reports.det[1].loss;
      set[4] = s_reports.frame.missing || s_reports.frame.unexpected;
    end
    if ((set & w1c) != 0) cover_w1c_meets_set++;
    m_irq_status = (m_irq_status & ~w1c) | set;

    m_shadow = n_shadow;
    m_irq_enable = n_irq_enable;
    m_latch = n_latch;
  endfunction

  // the active set as the register block drives it to the frame unit
  function automatic bit active_matches(input settings_t port);
    return port.k == m_active[S_EST][1:0] && port.psel == psel_e'(m_active[S_EST][5:4]) &&
        port.v == m_active[S_EST][11:8] && port.t == m_active[S_EST][15:12] &&
        port.f == m_active[S_FRAME][15:0] && port.seed_x == m_active[S_SEED_X][14:0] &&
        port.seed_y == m_active[S_SEED_Y][14:0] && port.corr_en == m_active[S_CTRL][0] &&
        port.bypass == m_active[S_CTRL][1];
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
    s_reports.take = bench.take;
    s_reports.valid = bench.report_valid;
    s_reports.frame = bench.frame_report;
    s_reports.det = bench.det_report;
    if (!checking) begin
      model_reset();
    end else if (s_in_reset) begin
      if (s_reports.valid && (s_reports.frame.accepted || s_reports.det[0].slip)) begin
        cover_reset_drops_event++;
      end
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
      end
    end
    if (checking) begin
      bench.check(active_matches(bench.active), "active_o differs from the active set");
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
    bench.write_ok(REG_COMMIT, 32'h1);
  endtask

  task automatic clear_counters();
    bench.write_ok(REG_CNT_CLEAR, 32'h1);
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

  // reports of one cycle with nothing to count, and the framed and lock
  // bits kept
  function automatic reports_t quiet();
    return bench.quiet_reports();
  endfunction

  function automatic reports_t with_take();
    reports_t reports = quiet();
    reports.take = 1'b1;
    return reports;
  endfunction

  // a counted report: polarization decisions as "s" slip, "a" acquisition,
  // "l" loss or "-" none, with pilots and mismatches
  function automatic det_report_t decision(input byte kind, input int pilots, input int mismatches,
                                           input bit lock);
    det_report_t report = '0;
    report.slip = kind == "s";
    report.acq = kind == "a";
    report.loss = kind == "l";
    report.lock = lock;
    report.pilots = PILOT_COUNT_W'(pilots);
    report.mismatches = PILOT_COUNT_W'(mismatches);
    return report;
  endfunction

  function automatic reports_t counted(input byte frame_kind, input det_report_t x,
                                       input det_report_t y);
    reports_t reports = quiet();
    reports.valid = 1'b1;
    reports.frame.accepted = frame_kind == "a";
    reports.frame.missing = frame_kind == "m";
    reports.frame.unexpected = frame_kind == "u";
    reports.det[0] = x;
    reports.det[1] = y;
    return reports;
  endfunction

  function automatic reports_t pilots_only(input int pilots_x, input int pilots_y);
    return counted("-", decision("-", pilots_x, 0, 1'b0), decision("-", pilots_y, 0, 1'b0));
  endfunction

  // Counting to bit 32 or 48 at four per cycle takes far too long, so these
  // load the counter flops of CNT_PILOT_X and CNT_FRAMES directly, and the
  // model with them. They run at a falling edge with no increment pending,
  // and they release half a drive delay later, so that a report scheduled
  // next is in place before the report driver wakes in every simulator.
  task automatic preload_pilot_x(input bit [47:0] value);
    force bench.u_dut.gen_counter[C_PILOT_X].low_q = value[15:0];
    force bench.u_dut.gen_counter[C_PILOT_X].carry_q = 1'b0;
    force bench.u_dut.gen_counter[C_PILOT_X].upper_q = value[47:16];
    #(bench.DRIVE_DELAY / 2.0);
    release bench.u_dut.gen_counter[C_PILOT_X].low_q;
    release bench.u_dut.gen_counter[C_PILOT_X].carry_q;
    release bench.u_dut.gen_counter[C_PILOT_X].upper_q;
    m_count[C_PILOT_X] = value;
  endtask

  task automatic preload_frames(input bit [47:0] value);
    force bench.u_dut.gen_counter[C_FRAMES].low_q = value[15:0];
    force bench.u_dut.gen_counter[C_FRAMES].carry_q = 1'b0;
    force bench.u_dut.gen_counter[C_FRAMES].upper_q = value[47:16];
    #(bench.DRIVE_DELAY / 2.0);
    release bench.u_dut.gen_counter[C_FRAMES].low_q;
    release bench.u_dut.gen_counter[C_FRAMES].carry_q;
    release bench.u_dut.gen_counter[C_FRAMES].upper_q;
    m_count[C_FRAMES] = value;
  endtask

  function automatic bit [31:0] spec_reset_word(input bit [11:0] addr);
    if (addr == REG_ID) return SPEC_ID;
    if (addr == REG_CAPS) return SPEC_CAPS;
    if (addr == REG_SCHED) return SPEC_SCHED;
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      if (addr == addr_setting(s) || addr == addr_active(s)) return SETTING_RESET[s];
    end
    return '0;
  endfunction

  // every mapped address, HI words ahead of their LO word
  function automatic bit [11:0] mapped_addr(input int index);
    bit [11:0] list[19] = '{
        REG_ID,
        REG_CAPS,
        REG_SCHED,
        REG_SETTINGS,
        REG_SETTINGS + 12'h4,
        REG_SETTINGS + 12'h8,
        REG_SETTINGS + 12'hC,
        REG_SETTINGS + 12'h10,
        REG_COMMIT,
        REG_EPOCH,
        REG_STATUS,
        REG_ACT_SETTINGS,
        REG_ACT_SETTINGS + 12'h4,
        REG_ACT_SETTINGS + 12'h8,
        REG_ACT_SETTINGS + 12'hC,
        REG_ACT_SETTINGS + 12'h10,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_CNT_CLEAR
    };
    if (index < 19) return list[index];
    index -= 19;
    return (index % 2 == 0) ? addr_hi(index / 2) : addr_lo(index / 2);
  endfunction

  task automatic expect_reset_values();
    for (int i = 0; i < MAPPED_REGS; i++) begin
      if (mapped_addr(i) == REG_STATUS) continue;
      bench.expect_read(mapped_addr(i), spec_reset_word(mapped_addr(i)));
    end
    bench.check(bench.active === SETTINGS_RESET, "active_o is not the reset set");
    bench.check(bench.epoch === '0 && bench.irq === 1'b0, "epoch_o or irq_o not at reset value");
  endtask

  // a random value for settings register s that passes its checks
  function automatic bit [31:0] legal_setting(input int index);
    bit [31:0] value = bench.random32();
    int v;
    case (index)
      S_EST: begin
        v = 1 + bench.random_below(8);
        value[11:8] = 4'(v);
        value[15:12] = 4'(v / 2 + 1 + bench.random_below(v - v / 2));
      end
      S_FRAME: if (value[15:0] == 0) value[0] = 1'b1;
      S_SEED_X, S_SEED_Y: if (value[14:0] == 0) value[0] = 1'b1;
      default: ;
    endcase
    return value;
  endfunction

  // tests

  task automatic test_reset_values();
    bench.begin_test("reset_values");
    expect_reset_values();
    bench.hold_status = 1;
    bench.send(quiet());
    bench.expect_read(
        REG_STATUS, {
        28'b0, bench.det_report[1].lock, bench.det_report[0].lock, bench.frame_report.framed, 1'b0
        });
    bench.hold_status = 0;
    bench.expect_read(REG_ID, 32'hCA5D_CB51);
    bench.expect_read(REG_CAPS, 32'h1410_1070);
    bench.expect_read(REG_SCHED, 32'h0000_0C22);
    bench.expect_read(addr_setting(S_EST), 32'h0000_3412);
    bench.expect_read(addr_setting(S_FRAME), 32'h0000_0100);
    bench.expect_read(addr_setting(S_SEED_X), 32'h0000_7FFF);
    bench.expect_read(addr_setting(S_SEED_Y), 32'h0000_5A5A);
    bench.expect_read(addr_setting(S_CTRL), 32'h0000_0001);
    bench.check(
        bench.active.k == 2 && bench.active.psel == PSEL_56 && bench.active.v == 4 &&
                bench.active.t == 3 && bench.active.f == 256 && bench.active.corr_en &&
                !bench.active.bypass,
        "the reset set is not K 2, P 56, V 4, T 3, F 256, CORR_EN");
    bench.end_test();
  endtask

  task automatic test_registers();
    logic [31:0] earlier;
    logic [31:0] later;
    bit   [31:0] data;
    bench.begin_test("registers");

    // read-write: random legal values and all ones where legal
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      for (int n = 0; n < 40; n++) begin
        data = legal_setting(s);
        if (n == 0 && s != S_EST) data = 32'hFFFF_FFFF;
        bench.write_ok(addr_setting(s), data);
        bench.expect_read(addr_setting(s), data & SETTING_FIELDS[s]);
      end
    end
    for (int n = 0; n < 40; n++) begin
      data = (n == 0) ? 32'hFFFF_FFFF : bench.random32();
      bench.write_ok(REG_IRQ_ENABLE, data);
      bench.expect_read(REG_IRQ_ENABLE, data & 32'h1F);
    end

    // read-only: the write fails and changes nothing
    for (int i = 0; i < MAPPED_REGS; i++) begin
      if (!is_read_only(mapped_addr(i))) continue;
      bench.read_ok(mapped_addr(i), earlier);
      write_expect_error(mapped_addr(i), bench.random32(), 4'hF, 1'b1);
      bench.read_ok(mapped_addr(i), later);
      bench.check(earlier == later || mapped_addr(i) == REG_STATUS, $sformatf(
                  "read-only %03h changed by a write", mapped_addr(i)));
    end

    // write-only: reads return zero without error
    bench.expect_read(REG_COMMIT, '0);
    bench.expect_read(REG_CNT_CLEAR, '0);
    for (int s = 0; s < NUM_SETTINGS; s++) bench.write_ok(addr_setting(s), SETTING_RESET[s]);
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

    bench.hold_status = 1;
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
    bench.hold_status = 0;
    bench.end_test();
  endtask

  task automatic test_illegal_values();
    bit [11:0] est = addr_setting(S_EST);
    bench.begin_test("illegal_values");

    // every V and T with all strobes
    for (int v = 0; v < 16; v++) begin
      for (int t = 0; t < 16; t++) begin
        bit legal = v >= 1 && v <= 8 && 2 * t > v && t <= v;
        write_expect_error(est, {16'h0, 4'(t), 4'(v), 8'h21}, 4'hF, !legal);
      end
    end

    // the check applies to the merged value
    bench.write_ok(est, 32'h0000_3412);
    write_expect_error(est, 32'hFFFF_0033, 4'b0001, 1'b0);
    bench.expect_read(est, 32'h0000_3433);
    write_expect_error(est, 32'h0000_0800, 4'b0010, 1'b1);
    bench.expect_read(est, 32'h0000_3433);
    write_expect_error(est, 32'h0000_5500, 4'b0010, 1'b0);
    bench.expect_read(est, 32'h0000_5533);
    write_expect_error(est, 32'h0000_0000, 4'b0001, 1'b0);
    write_expect_error(est, 32'h0000_0000, 4'b1100, 1'b0);
    bench.expect_read(est, 32'h0000_5500);
    write_expect_error(est, 32'h0000_0000, 4'b0000, 1'b0);
    bench.expect_read(est, 32'h0000_5500);

    // F of zero, whole or after the merge
    write_expect_error(addr_setting(S_FRAME), 32'h0000_0000, 4'hF, 1'b1);
    write_expect_error(addr_setting(S_FRAME), 32'h0001_0000, 4'hF, 1'b1);
    bench.write_ok(addr_setting(S_FRAME), 32'h0000_0100);
    write_expect_error(addr_setting(S_FRAME), 32'h0000_0000, 4'b0001, 1'b0);
    write_expect_error(addr_setting(S_FRAME), 32'h0000_0000, 4'b0010, 1'b1);
    bench.expect_read(addr_setting(S_FRAME), 32'h0000_0100);
    write_expect_error(addr_setting(S_FRAME), 32'h0000_0001, 4'b0011, 1'b0);
    bench.expect_read(addr_setting(S_FRAME), 32'h0000_0001);

    // a seed of zero; bit 15 is reserved and does not make it legal
    for (int s = S_SEED_X; s <= S_SEED_Y; s++) begin
      write_expect_error(addr_setting(s), 32'h0000_0000, 4'hF, 1'b1);
      write_expect_error(addr_setting(s), 32'hFFFF_8000, 4'hF, 1'b1);
      bench.write_ok(addr_setting(s), 32'h0000_4000);
      write_expect_error(addr_setting(s), 32'h0000_0000, 4'b0001, 1'b0);
      write_expect_error(addr_setting(s), 32'h0000_8000, 4'b0010, 1'b1);
      bench.expect_read(addr_setting(s), 32'h0000_4000);
      write_expect_error(addr_setting(s), 32'h0000_0001, 4'b0011, 1'b0);
      bench.expect_read(addr_setting(s), 32'h0000_0001);
      bench.write_ok(addr_setting(s), SETTING_RESET[s]);
    end

    // CTRL has no illegal value
    for (int value = 0; value < 4; value++)
      write_expect_error(addr_setting(S_CTRL), value, 4'hF, 1'b0);
    bench.write_ok(addr_setting(S_CTRL), SETTING_RESET[S_CTRL]);
    bench.write_ok(est, SETTING_RESET[S_EST]);
    bench.write_ok(addr_setting(S_FRAME), SETTING_RESET[S_FRAME]);
    bench.end_test();
  endtask

  task automatic test_byte_strobes();
    logic [31:0] data;
    logic [31:0] old;
    logic [31:0] epoch_before;
    bit   [ 3:0] strobe;
    bit   [31:0] mask;
    bench.begin_test("byte_strobes");
    for (int n = 0; n < 400; n++) begin
      int s = bench.random_below(NUM_SETTINGS + 1);
      bit [11:0] addr = (s == NUM_SETTINGS) ? REG_IRQ_ENABLE : addr_setting(s);
      bit [31:0] fields = (s == NUM_SETTINGS) ? 32'h1F : SETTING_FIELDS[s];
      bit [31:0] value = (s == NUM_SETTINGS) ? bench.random32() : legal_setting(s);
      bit [31:0] expected;
      strobe = 4'(bench.random32());
      bench.read_ok(addr, old);
      mask = strobe_mask(strobe);
      expected = ((old & ~mask) | (value & mask));
      write_expect_error(addr, value, strobe, (s == NUM_SETTINGS) ? 1'b0 : !setting_legal(
                         s, expected));
      if (s != NUM_SETTINGS && !setting_legal(s, expected)) expected = old;
      bench.expect_read(addr, expected & fields);
    end

    // command bits in a byte without strobe count as zero
    bench.read_ok(REG_EPOCH, epoch_before);
    write_expect_error(REG_COMMIT, 32'hFFFF_FFFF, 4'b1110, 1'b0);
    write_expect_error(REG_COMMIT, 32'hFFFF_FFFF, 4'b0000, 1'b0);
    write_expect_error(REG_COMMIT, 32'hFFFF_FFFE, 4'b1111, 1'b0);
    bench.expect_read(REG_EPOCH, epoch_before);
    write_expect_error(REG_COMMIT, 32'h0000_0001, 4'b0001, 1'b0);
    bench.expect_read(REG_EPOCH, epoch_before + 1);

    bench.send(counted("m", decision("s", 1, 1, 1'b0), decision("-", 0, 0, 1'b0)));
    write_expect_error(REG_CNT_CLEAR, 32'hFFFF_FFFF, 4'b1110, 1'b0);
    bench.read_ok(addr_lo(C_MISSING), data);
    bench.check(data != 0, "CNT_CLEAR without strobe on byte 0 cleared the counters");
    bench.read_ok(REG_IRQ_STATUS, old);
    bench.check(old[4] && old[0], "FRAMING or SLIP_X not set");
    write_expect_error(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110, 1'b0);
    bench.expect_read(REG_IRQ_STATUS, old);
    write_expect_error(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0001, 1'b0);
    bench.expect_read(REG_IRQ_STATUS, '0);
    bench.end_test();
  endtask

  task automatic test_commit_epoch();
    logic [31:0] epoch_before;
    bit [31:0] want[NUM_SETTINGS];
    settings_t earlier;
    bench.begin_test("commit_epoch");
    bench.read_ok(REG_EPOCH, epoch_before);
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      want[s] = legal_setting(s) & SETTING_FIELDS[s];
      bench.write_ok(addr_setting(s), want[s]);
    end

    // nothing reaches the active set before COMMIT
    earlier = bench.active;
    bench.idle(3);
    bench.check(bench.active === earlier, "active_o changed without COMMIT");
    bench.write_ok(REG_COMMIT, 32'h0);
    bench.write_ok(REG_COMMIT, 32'hFFFF_FFFE);
    bench.check(bench.active === earlier, "COMMIT without bit 0 changed the active set");
    bench.expect_read(REG_EPOCH, epoch_before);

    // it takes effect at the edge that ends the access phase
    commit();
    bench.check(bench.active !== earlier, "active_o did not change at the commit edge");
    bench.check(bench.epoch === 16'(epoch_before + 1),
                "epoch_o did not advance at the commit edge");
    bench.expect_read(REG_EPOCH, {16'b0, 16'(epoch_before + 1)});
    for (int s = 0; s < NUM_SETTINGS; s++) bench.expect_read(addr_active(s), want[s]);
    bench.check(
        bench.active.k == want[S_EST][1:0] && bench.active.psel == psel_e'(want[S_EST][5:4]
                ) && bench.active.v == want[S_EST][11:8] && bench.active.t == want[S_EST][15:12] &&
                bench.active.f == want[S_FRAME][15:0] && bench.active.seed_x == want[S_SEED_X][14:0]
                && bench.active.seed_y == want[S_SEED_Y][14:0] &&
                bench.active.corr_en == want[S_CTRL][0] && bench.active.bypass == want[S_CTRL][1],
        "active_o fields differ from the committed registers");

    // each PSEL value reaches the port as its P
    for (int psel = 0; psel < 4; psel++) begin
      bench.write_ok(addr_setting(S_EST), 32'h0000_3402 | (psel << 4));
      commit();
      bench.check(bench.active.psel == psel_e'(psel) && pilot_period(bench.active.psel
                  ) == (28 << psel), $sformatf(
                  "PSEL %0d gives P %0d", psel, pilot_period(bench.active.psel)));
    end
    for (int s = 0; s < NUM_SETTINGS; s++) bench.write_ok(addr_setting(s), SETTING_RESET[s]);
    commit();
    bench.end_test();
  endtask

  task automatic test_two_commits();
    logic [31:0] epoch_before;
    bench.begin_test("two_commits");
    bench.read_ok(REG_EPOCH, epoch_before);
    bench.write_ok(addr_setting(S_FRAME), 32'h0000_0040);
    commit();
    bench.write_ok(addr_setting(S_FRAME), 32'h0000_0080);
    commit();
    bench.expect_read(REG_EPOCH, {16'b0, 16'(epoch_before + 2)});
    bench.expect_read(addr_active(S_FRAME), 32'h0000_0080);
    bench.check(bench.active.f == 16'h0080, "the second shadow set is not active");

    // back to back
    bench.write_ok(addr_setting(S_CTRL), 32'h2);
    commit();
    commit();
    bench.expect_read(REG_EPOCH, {16'b0, 16'(epoch_before + 4)});
    bench.expect_read(addr_active(S_CTRL), 32'h2);
    bench.write_ok(addr_setting(S_CTRL), 32'h1);
    bench.write_ok(addr_setting(S_FRAME), 32'h0000_0100);
    commit();
    bench.end_test();
  endtask

  task automatic expect_pending(input bit expected);
    logic [31:0] data;
    bench.read_ok(REG_STATUS, data);
    bench.check(data[0] == expected, $sformatf("PENDING %b, expected %b", data[0], expected));
  endtask

  task automatic test_pending();
    settings_t old_set;
    logic [31:0] unused;
    bit error;
    bench.begin_test("pending");
    bench.hold_status = 1;

    // set by COMMIT, cleared by a take, and a take alone changes nothing
    expect_pending(1'b1);
    bench.send(with_take());
    expect_pending(1'b0);
    bench.send(with_take());
    expect_pending(1'b0);
    commit();
    expect_pending(1'b1);
    bench.idle(5);
    expect_pending(1'b1);
    bench.send(with_take());
    expect_pending(1'b0);

    // COMMIT in the taken cycle of the frame start: the take follows in the
    // next cycle, sees the new set and clears PENDING
    bench.write_ok(addr_setting(S_SEED_X), 32'h0000_1234);
    commit();
    bench.check(bench.active.seed_x == 15'h1234, "the take cycle does not see the new set");
    bench.send(with_take());
    expect_pending(1'b0);

    // COMMIT in the take cycle: the take sees the old set and PENDING stays
    bench.write_ok(addr_setting(S_SEED_X), 32'h0000_4321);
    old_set = bench.active;
    bench.meet(1'b0, with_take());
    fork
      bench.apb(1'b1, REG_COMMIT, 32'h1, 4'hF, unused, error);
      begin
        @(negedge bench.clk);
        #(bench.CHECK_DELAY);
        bench.check(bench.take === 1'b1 && bench.active === old_set,
                    "the take cycle of a meeting COMMIT does not see the old set");
      end
    join
    bench.check(!error, "COMMIT failed");
    bench.check(bench.active.seed_x == 15'h4321, "COMMIT meeting a take did not apply");
    expect_pending(1'b1);
    bench.send(with_take());
    expect_pending(1'b0);

    // a take in the COMMIT's setup phase clears nothing that follows
    bench.meet(1'b1, with_take());
    commit();
    expect_pending(1'b1);
    bench.send(with_take());
    bench.write_ok(addr_setting(S_SEED_X), SETTING_RESET[S_SEED_X]);
    commit();
    bench.send(with_take());
    expect_pending(1'b0);
    bench.hold_status = 0;
    bench.end_test();
  endtask

  task automatic expect_status(input bit framed, input bit [1:0] lock);
    logic [31:0] data;
    bench.read_ok(REG_STATUS, data);
    bench.check(data[3:1] == {lock, framed} && data[31:4] == 0, $sformatf(
                "STATUS %08h, expected FRAMED %b LOCK %b", data, framed, lock));
  endtask

  function automatic reports_t status_reports(input bit valid, input bit framed,
                                              input bit [1:0] lock);
    reports_t reports = '0;
    reports.valid = valid;
    reports.frame.framed = framed;
    reports.det[0].lock = lock[0];
    reports.det[1].lock = lock[1];
    return reports;
  endfunction

  task automatic test_status();
    logic [31:0] data;
    bench.begin_test("status");
    bench.hold_status = 1;

    // sampled in every cycle, with or without report_valid
    bench.send(status_reports(1'b0, 1'b1, 2'b01));
    expect_status(1'b1, 2'b01);
    bench.send(status_reports(1'b1, 1'b0, 2'b10));
    expect_status(1'b0, 2'b10);
    bench.send(status_reports(1'b0, 1'b1, 2'b11));
    expect_status(1'b1, 2'b11);

    // a change in the setup phase is seen, one in the access phase is not
    bench.meet(1'b1, status_reports(1'b0, 1'b0, 2'b00));
    bench.read_ok(REG_STATUS, data);
    bench.check(data[3:1] == 3'b000, $sformatf("STATUS %08h after a change in the setup phase", data
                ));
    bench.meet(1'b0, status_reports(1'b0, 1'b1, 2'b11));
    bench.read_ok(REG_STATUS, data);
    bench.check(data[3:1] == 3'b000, $sformatf(
                "STATUS %08h after a change in the access phase", data));
    expect_status(1'b1, 2'b11);
    bench.send(status_reports(1'b0, 1'b0, 2'b00));
    bench.hold_status = 0;
    bench.end_test();
  endtask

  task automatic test_counters();
    logic [31:0] data;
    bench.begin_test("counters");
    clear_counters();

    // one of each event, with pilots and mismatches
    bench.send(counted("a", decision("s", 4, 1, 1'b1), decision("a", 2, 0, 1'b0)));
    bench.send(counted("m", decision("a", 1, 1, 1'b1), decision("l", 4, 4, 1'b0)));
    bench.send(counted("u", decision("l", 0, 0, 1'b0), decision("s", 3, 2, 1'b1)));
    bench.send(counted("a", decision("-", 2, 2, 1'b0), decision("s", 1, 0, 1'b1)));
    bench.idle(1);
    expect_counter(C_SLIP_X, 1);
    expect_counter(C_SLIP_Y, 2);
    expect_counter(C_ACQ_X, 1);
    expect_counter(C_ACQ_Y, 1);
    expect_counter(C_LOSS_X, 1);
    expect_counter(C_LOSS_Y, 1);
    expect_counter(C_PILOT_X, 7);
    expect_counter(C_PILOT_Y, 10);
    expect_counter(C_MISM_X, 4);
    expect_counter(C_MISM_Y, 6);
    expect_counter(C_FRAMES, 2);
    expect_counter(C_MISSING, 1);
    expect_counter(C_UNEXPECTED, 1);

    // reports without report_valid count nothing
    begin
      reports_t reports = counted("m", decision("s", 4, 4, 1'b1), decision("l", 4, 4, 1'b1));
      reports.valid = 1'b0;
      repeat (3) bench.send(reports);
    end
    expect_counter(C_SLIP_X, 1);
    expect_counter(C_PILOT_Y, 10);
    expect_counter(C_MISSING, 1);

    // the count is visible to a read in the next cycle, here across the
    // carry out of the low 16 bits
    clear_counters();
    repeat (16383) bench.send(pilots_only(4, 4));
    expect_counter(C_PILOT_X, 48'hFFFC);
    bench.meet(1'b1, pilots_only(4, 3));
    bench.read_ok(addr_lo(C_PILOT_X), data);
    bench.check(data == 32'h1_0000, $sformatf("read after a carry out of bit 15: %08h", data));
    bench.meet(1'b1, pilots_only(4, 0));
    bench.read_ok(addr_lo(C_PILOT_Y), data);
    bench.check(data == 32'hFFFF, $sformatf("CNT_PILOT_Y after 3 in the last cycle: %08h", data));
    expect_counter(C_PILOT_X, 48'h1_0004);

    // random reports with reads of every counter
    bench.traffic_on = 1;
    bench.traffic_percent = 60;
    for (int n = 0; n < 3000; n++) begin
      bit error;
      bench.read_reg(bench.random_below(2) != 0 ? addr_lo(bench.random_below(COUNTERS)) : addr_hi(
                     bench.random_below(COUNTERS)), data, error);
      if (bench.random_below(300) == 0) clear_counters();
    end
    bench.traffic_on = 0;
    bench.idle(2);
    bench.end_test();
  endtask

  task automatic test_counter_width();
    logic [31:0] data;
    bench.begin_test("counter_width");
    clear_counters();
    bench.idle(1);

    // bits 47:32 come through the latch of the LO read
    preload_pilot_x(48'h0000_FFFF_FFFE);
    bench.send(pilots_only(3, 0));
    bench.expect_read(addr_hi(C_PILOT_X), 32'h0);
    bench.expect_read(addr_lo(C_PILOT_X), 32'h1);
    bench.send(pilots_only(4, 0));
    bench.expect_read(addr_hi(C_PILOT_X), 32'h1);
    bench.expect_read(addr_lo(C_PILOT_X), 32'h5);

    // a LO read in the cycle after a carry into bit 16 latches the carry
    // through to bit 32
    bench.idle(1);
    preload_pilot_x(48'h0000_FFFF_FFFE);
    bench.meet(1'b1, pilots_only(3, 0));
    bench.read_ok(addr_lo(C_PILOT_X), data);
    bench.check(data == 32'h1, $sformatf("LO read after a carry into bit 32: %08h", data));
    bench.expect_read(addr_hi(C_PILOT_X), 32'h1);

    // a LO read meeting an increment returns and latches the old value
    bench.idle(1);
    preload_pilot_x(48'h0000_FFFF_FFFF);
    bench.meet(1'b0, pilots_only(2, 0));
    bench.read_ok(addr_lo(C_PILOT_X), data);
    bench.check(data == 32'hFFFF_FFFF, $sformatf("LO read meeting an increment: %08h", data));
    bench.expect_read(addr_hi(C_PILOT_X), 32'h0);
    bench.expect_read(addr_lo(C_PILOT_X), 32'h1);
    bench.expect_read(addr_hi(C_PILOT_X), 32'h1);

    // each latch is its own counter's
    bench.idle(1);
    preload_frames(48'h1234_0000_0007);
    bench.expect_read(addr_lo(C_FRAMES), 32'h7);
    bench.expect_read(addr_hi(C_PILOT_X), 32'h1);
    bench.expect_read(addr_hi(C_FRAMES), 32'h1234);

    // wrap modulo 2^48
    bench.idle(1);
    preload_frames(48'hFFFF_FFFF_FFFF);
    bench.send(counted("a", decision("-", 0, 0, 1'b0), decision("-", 0, 0, 1'b0)));
    bench.expect_read(addr_lo(C_FRAMES), 32'h0);
    bench.expect_read(addr_hi(C_FRAMES), 32'h0);
    bench.idle(1);
    preload_pilot_x(48'hFFFF_FFFF_FFFD);
    bench.send(pilots_only(4, 0));
    bench.expect_read(addr_lo(C_PILOT_X), 32'h1);
    bench.expect_read(addr_hi(C_PILOT_X), 32'h0);

    // CNT_CLEAR clears the latches too
    preload_pilot_x(48'h0005_0000_0000);
    bench.expect_read(addr_lo(C_PILOT_X), 32'h0);
    bench.expect_read(addr_hi(C_PILOT_X), 32'h5);
    clear_counters();
    bench.expect_read(addr_hi(C_PILOT_X), 32'h0);
    bench.end_test();
  endtask

  task automatic test_clear_meets_increment();
    bench.begin_test("clear_meets_increment");
    bench.send(counted("u", decision("s", 4, 4, 1'b0), decision("l", 2, 1, 1'b0)));
    bench.idle(1);
    preload_pilot_x(48'h0003_0000_0000);
    bench.expect_read(addr_lo(C_PILOT_X), 32'h0);
    bench.meet(1'b0, counted("m", decision("a", 3, 2, 1'b0), decision("s", 4, 1, 1'b0)));
    clear_counters();

    // HI first: the latches are cleared as well
    bench.expect_read(addr_hi(C_PILOT_X), 32'h0);
    expect_counter(C_SLIP_X, 0);
    expect_counter(C_SLIP_Y, 1);
    expect_counter(C_ACQ_X, 1);
    expect_counter(C_ACQ_Y, 0);
    expect_counter(C_LOSS_X, 0);
    expect_counter(C_LOSS_Y, 0);
    expect_counter(C_PILOT_X, 3);
    expect_counter(C_PILOT_Y, 4);
    expect_counter(C_MISM_X, 2);
    expect_counter(C_MISM_Y, 1);
    expect_counter(C_FRAMES, 0);
    expect_counter(C_MISSING, 1);
    expect_counter(C_UNEXPECTED, 0);
    bench.end_test();
  endtask

  task automatic expect_irq(input bit [4:0] status_bits, input bit line);
    bench.expect_read(REG_IRQ_STATUS, {27'b0, status_bits});
    bench.check(bench.irq === line, $sformatf("irq_o %b, expected %b", bench.irq, line));
  endtask

  task automatic test_interrupt();
    det_report_t none;
    bench.begin_test("interrupt");
    none = decision("-", 0, 0, 1'b0);
    bench.write_ok(REG_IRQ_ENABLE, 32'h0);
    bench.write_ok(REG_IRQ_STATUS, 32'h1F);
    expect_irq(5'b00000, 1'b0);

    // each cause from its event, raised but masked, then enabled and cleared
    for (int cause = 0; cause < CAUSES; cause++) begin
      reports_t reports;
      case (cause)
        0: reports = counted("-", decision("s", 1, 1, 1'b1), none);
        1: reports = counted("-", none, decision("s", 1, 1, 1'b1));
        2: reports = counted("-", decision("l", 1, 1, 1'b0), none);
        3: reports = counted("-", none, decision("l", 1, 1, 1'b0));
        default: reports = counted(cause == 4 ? "m" : "u", none, none);
      endcase
      bench.send(reports);
      expect_irq(5'(1 << cause), 1'b0);
      bench.write_ok(REG_IRQ_ENABLE, 32'h1F & ~(32'h1 << cause));
      bench.check(bench.irq === 1'b0, "irq_o raised by a cause that is not enabled");
      bench.write_ok(REG_IRQ_ENABLE, 32'h1 << cause);
      bench.check(bench.irq === 1'b1, "irq_o not raised in the cycle after the enable write");
      expect_irq(5'(1 << cause), 1'b1);
      bench.write_ok(REG_IRQ_STATUS, ~(32'h1 << cause));
      expect_irq(5'(1 << cause), 1'b1);
      bench.write_ok(REG_IRQ_STATUS, 32'h1 << cause);
      bench.check(bench.irq === 1'b0, "irq_o not lowered in the cycle after the clear");
      expect_irq(5'b00000, 1'b0);
    end
    bench.send(counted("u", none, none));
    expect_irq(5'b10000, 1'b1);
    bench.write_ok(REG_IRQ_STATUS, 32'h10);

    // acquisitions, accepted frame starts and unflagged reports set nothing
    bench.write_ok(REG_IRQ_ENABLE, 32'h1F);
    bench.send(counted("a", decision("a", 4, 4, 1'b1), decision("a", 4, 0, 1'b1)));
    expect_irq(5'b00000, 1'b0);
    begin
      reports_t reports = counted("m", decision("s", 1, 1, 1'b1), decision("l", 1, 1, 1'b0));
      reports.valid = 1'b0;
      bench.send(reports);
    end
    expect_irq(5'b00000, 1'b0);

    // all at once
    bench.send(counted("m", decision("s", 1, 1, 1'b1), decision("l", 1, 1, 1'b0)));
    bench.send(counted("-", decision("l", 1, 1, 1'b0), decision("s", 1, 1, 1'b1)));
    expect_irq(5'b11111, 1'b1);

    // a clear meeting a new event of its cause keeps the cause
    bench.meet(1'b0, counted("-", decision("s", 1, 1, 1'b1), none));
    bench.write_ok(REG_IRQ_STATUS, 32'h1F);
    expect_irq(5'b00001, 1'b1);
    bench.meet(1'b0, counted("u", none, decision("l", 1, 1, 1'b0)));
    bench.write_ok(REG_IRQ_STATUS, 32'h1F);
    expect_irq(5'b11000, 1'b1);
    bench.meet(1'b0, counted("-", none, decision("s", 1, 1, 1'b0)));
    bench.write_ok(REG_IRQ_STATUS, 32'h08);
    expect_irq(5'b10010, 1'b1);
    bench.write_ok(REG_IRQ_STATUS, 32'h1F);
    expect_irq(5'b00000, 1'b0);

    // an enable write meeting an event: the line follows the registers
    bench.write_ok(REG_IRQ_ENABLE, 32'h0);
    bench.meet(1'b0, counted("-", decision("s", 1, 1, 1'b1), none));
    bench.write_ok(REG_IRQ_ENABLE, 32'h1);
    bench.check(bench.irq === 1'b1, "irq_o not raised by an enable write meeting its event");
    bench.write_ok(REG_IRQ_STATUS, 32'h1F);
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
    bench.write_ok(REG_IRQ_ENABLE, 32'h1F);
    bench.send(counted("m", decision("-", 0, 0, 1'b0), decision("-", 0, 0, 1'b0)));
    bench.check(bench.irq === 1'b1, "irq_o not raised before the reset");

    access_across_release(1'b1, REG_COMMIT, 32'h1, data);
    bench.expect_read(REG_EPOCH, 32'h1);
    bench.expect_read(REG_IRQ_STATUS, 32'h0);
    expect_pending(1'b1);

    access_across_release(1'b1, addr_setting(S_EST), 32'h0000_2311, data);
    bench.expect_read(addr_setting(S_EST), 32'h0000_2311);
    bench.expect_read(REG_EPOCH, 32'h0);
    expect_pending(1'b0);

    bench.write_ok(addr_setting(S_FRAME), 32'h0000_0001);
    access_across_release(1'b0, addr_setting(S_FRAME), 32'h0, data);
    bench.check(data == SETTING_RESET[S_FRAME], $sformatf(
                "read in the first cycle after reset: %08h", data));

    // STATUS copies the datapath from the second cycle after release
    bench.hold_status = 1;
    bench.send(status_reports(1'b0, 1'b1, 2'b11));
    access_across_release(1'b0, REG_STATUS, 32'h0, data);
    bench.check(data == 32'h0, $sformatf("STATUS in the first cycle after reset: %08h", data));
    expect_status(1'b1, 2'b11);
    bench.send(status_reports(1'b0, 1'b0, 2'b00));
    bench.hold_status = 0;

    // setup phase in the first cycle after release
    bench.presetn = 1'b0;
    bench.idle(4);
    bench.apb_reset(1);
    commit();
    bench.expect_read(REG_EPOCH, 32'h1);
    bench.expect_read(addr_active(S_EST), SETTING_RESET[S_EST]);
    bench.end_test();
  endtask

  task automatic test_reset_drops_events();
    bench.begin_test("reset_drops_events");
    clear_counters();
    bench.write_ok(REG_IRQ_ENABLE, 32'h1F);

    // events in every cycle of the reset, and none after it, are lost
    bench.traffic_on = 1;
    bench.traffic_percent = 100;
    bench.event_percent = 100;
    bench.presetn = 1'b0;
    bench.idle(3);
    bench.presetn = 1'b1;
    while (bench.rst_n !== 1'b1) @(negedge bench.clk);
    bench.traffic_on = 0;
    bench.traffic_percent = 30;
    bench.event_percent = 10;
    bench.idle(1);
    for (int k = 0; k < COUNTERS; k++) expect_counter(k, 0);
    bench.expect_read(REG_IRQ_STATUS, 32'h0);

    // an event in the first cycle after the reset is counted
    bench.presetn = 1'b0;
    bench.idle(3);
    bench.presetn = 1'b1;
    while (bench.rst_n !== 1'b1) @(negedge bench.clk);
    bench.send(counted("a", decision("-", 0, 0, 1'b0), decision("-", 0, 0, 1'b0)));
    expect_counter(C_FRAMES, 1);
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
    if (addr == REG_CNT_CLEAR && bench.random_below(20) != 0) addr = REG_COMMIT;
    data = bench.random32();
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      if (addr == addr_setting(s) && bench.random_below(8) != 0) data = legal_setting(s);
    end
    if (bench.random_below(3) == 0 && addr != REG_CNT_CLEAR) data = 1;
    if (bench.random_below(8) == 0) begin
      bench.meet(bench.random_below(2) != 0, bench.random_reports(50));
    end
    bench.apb(bench.random_below(2) != 0, addr, data, bench.random_below(4
              ) == 0 ? 4'(bench.random32()) : 4'hF, rdata, error);
    if (bench.random_below(4) == 0) bench.idle(bench.random_below(4));
  endtask

  task automatic test_mid_run_reset();
    logic [31:0] data;
    bench.begin_test("mid_run_reset");
    bench.write_ok(addr_setting(S_SEED_Y), 32'h0000_0101);
    commit();
    bench.write_ok(REG_IRQ_ENABLE, 32'h1F);
    bench.traffic_on = 1;
    repeat (400) random_access();
    bench.write_ok(REG_IRQ_ENABLE, 32'h1F);
    bench.send(counted("u", decision("-", 0, 0, 1'b0), decision("-", 0, 0, 1'b0)));
    bench.write_ok(addr_setting(S_CTRL), 32'h2);
    bench.read_ok(addr_lo(C_PILOT_X), data);
    bench.check(data != 0, "no pilot counted before the reset");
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
    bench.read_ok(REG_EPOCH, start);
    repeat (65535 - int'(start[15:0])) commit();
    bench.expect_read(REG_EPOCH, 32'h0000_FFFF);
    commit();
    bench.expect_read(REG_EPOCH, 32'h0);
    bench.check(bench.epoch === '0, "epoch_o did not wrap to zero");
    repeat (int'(start[15:0])) commit();
    bench.expect_read(REG_EPOCH, start);
    bench.end_test();
  endtask

  task automatic test_random();
    bench.begin_test("random");
    bench.traffic_on = 1;
    for (int n = 0; n < 20000; n++) begin
      bench.traffic_percent = (n / 2000) % 2 == 0 ? 30 : 90;
      bench.event_percent   = (n / 3000) % 2 == 0 ? 10 : 60;
      random_access();
      if (bench.random_below(4000) == 0) begin
        bench.presetn = 1'b0;
        bench.idle(1 + bench.random_below(5));
        bench.presetn = 1'b1;
      end
    end
    bench.traffic_on = 0;
    bench.traffic_percent = 30;
    bench.event_percent = 10;
    bench.apb_reset(1);
    bench.end_test();
  endtask

  task automatic test_scenarios();
    bench.begin_test("scenarios_hit");
    bench.check(cover_commit > 65536, "too few commits");
    bench.check(cover_commit_meets_take > 1, "no COMMIT met a take");
    bench.check(cover_take_clears > 10, "too few takes clearing PENDING");
    bench.check(cover_clear_meets_increment > 1, "no CNT_CLEAR met an increment");
    bench.check(cover_lo_read_meets_increment > 1, "no LO read met an increment");
    bench.check(cover_w1c_meets_set > 1, "no W1C met a new event");
    bench.check(cover_failed_write > 100, "too few failed writes");
    bench.check(cover_reset_drops_event > 0, "no event met the APB reset");
    bench.check(cover_four_pilots > 100, "too few reports of four pilots");
    $display(
        "scenarios: commits %0d, commit+take %0d, take clears %0d, clear+increment %0d, LO read+increment %0d, W1C+event %0d, failed writes %0d, events in reset %0d",
        cover_commit, cover_commit_meets_take, cover_take_clears, cover_clear_meets_increment,
        cover_lo_read_meets_increment, cover_w1c_meets_set, cover_failed_write,
        cover_reset_drops_event);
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
    test_pending();
    test_status();
    test_counters();
    test_counter_width();
    test_clear_meets_increment();
    test_interrupt();
    test_first_cycle_after_reset();
    test_reset_drops_events();
    test_mid_run_reset();
    test_epoch_wrap();
    test_random();
    test_scenarios();
    $display("%0d mismatches in %0d cycles", bench.errors, bench.cycle_count);
    if (bench.errors != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
