// Checks sw/cyb_cpr_regs.h against the behaviour of cyb_cpr_ctrl over APB and at its ports

module tb_cyb_cpr_ctrl_header;
  import cyb_cpr_pkg::*;
  import cpr_ctrl_tb_pkg::*;

  parameter int unsigned SEED = 1;

  cpr_ctrl_bench #(
      .SEED(SEED),
      .WATCHDOG_CYCLES(1_000_000)
  ) bench ();

  `include "cyb_cpr_regs.svh"

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_WO = 2;
  localparam int ACCESS_W1C = 3;

  // header look-ups
  function automatic int find_reg(input string name);
    for (int r = 0; r < HDR_NUM_REGS; r++) if (hdr_reg_name(r) == name) return r;
    return -1;
  endfunction

  function automatic int find_field(input int r, input string name);
    for (int f = 0; f < HDR_NUM_FIELDS; f++) begin
      if (hdr_field_reg(f) == r && hdr_field_name(f) == name) return f;
    end
    return -1;
  endfunction

  function automatic bit [31:0] reg_fields(input int r);
    bit [31:0] mask = '0;
    for (int f = 0; f < HDR_NUM_FIELDS; f++) if (hdr_field_reg(f) == r) mask |= hdr_field_mask(f);
    return mask;
  endfunction

  function automatic bit [11:0] reg_addr(input int r);
    return hdr_reg_offset(r) [11:0];
  endfunction

  function automatic bit [31:0] field_get(input int f, input bit [31:0] value);
    return (value & hdr_field_mask(f)) >> hdr_field_shift(f);
  endfunction

  function automatic bit [31:0] field_put(input int f, input bit [31:0] word,
                                          input bit [31:0] value);
    return (word & ~hdr_field_mask(f)) | ((value << hdr_field_shift(f)) & hdr_field_mask(f));
  endfunction

  // register and field by name; a missing one fails the test that needs it
  function automatic int need_reg(input string name);
    int r = find_reg(name);
    bench.check(r >= 0, $sformatf("the header has no register %s", name));
    return r;
  endfunction

  function automatic int need_field(input string reg_name, input string field_name);
    int r = find_reg(reg_name);
    int f = (r < 0) ? -1 : find_field(r, field_name);
    bench.check(f >= 0, $sformatf("the header has no field %s.%s", reg_name, field_name));
    return f;
  endfunction

  task automatic read_field(input int f, output bit [31:0] value);
    logic [31:0] data;
    bench.read_ok(reg_addr(hdr_field_reg(f)), data);
    value = field_get(f, data);
  endtask

  task automatic commit();
    int f = need_field("COMMIT", "GO");
    if (f >= 0) bench.write_ok(reg_addr(hdr_field_reg(f)), hdr_field_mask(f));
  endtask

  // report inputs of one cycle: nothing counted, status bits low
  function automatic reports_t quiet();
    return '0;
  endfunction

  function automatic reports_t take_reports();
    reports_t reports = '0;
    reports.take = 1'b1;
    return reports;
  endfunction

  // tests

  task automatic test_layout();
    bench.begin_test("header_layout");
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      bench.check(
          hdr_reg_offset(r) [1:0] == 0 && hdr_reg_offset(r) < 32'h1000, $sformatf(
          "%s offset %h is not a word address of the block", hdr_reg_name(r), hdr_reg_offset(r)));
      for (int q = 0; q < r; q++) begin
        bench.check(hdr_reg_offset(q) != hdr_reg_offset(r), $sformatf(
                    "%s and %s share an offset", hdr_reg_name(q), hdr_reg_name(r)));
      end
      bench.check((hdr_reg_reset(r) & ~reg_fields(r)) == 0, $sformatf(
                  "%s reset value sets bits outside its fields", hdr_reg_name(r)));
      bench.check(hdr_reg_access(r) inside {[ACCESS_RO : ACCESS_W1C]}, $sformatf(
                  "%s access type unknown", hdr_reg_name(r)));
    end
    for (int f = 0; f < HDR_NUM_FIELDS; f++) begin
      bit [31:0] mask = hdr_field_mask(f);
      bit [31:0] shifted = mask >> hdr_field_shift(f);
      bench.check(mask != 0 && mask[hdr_field_shift(f)] && ((shifted + 1) & shifted) == 0,
                  $sformatf(
                  "field %s.%s: mask %h does not start at shift %0d or has a gap",
                  hdr_reg_name(
                      hdr_field_reg(f)
                  ),
                  hdr_field_name(
                      f
                  ),
                  mask,
                  hdr_field_shift(
                      f
                  )
                  ));
      for (int g = 0; g < f; g++) begin
        if (hdr_field_reg(g) == hdr_field_reg(f)) begin
          bench.check((hdr_field_mask(g) & mask) == 0, $sformatf(
                      "fields %s and %s of %s overlap",
                      hdr_field_name(
                          g
                      ),
                      hdr_field_name(
                          f
                      ),
                      hdr_reg_name(
                          hdr_field_reg(f)
                      )
                      ));
        end
      end
    end
    bench.end_test();
  endtask

  task automatic test_reset();
    logic [31:0] data;
    bench.begin_test("header_reset");
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      bench.read_ok(reg_addr(r), data);
      bench.check(
          data === hdr_reg_reset(r), $sformatf(
          "%s reads %08h after reset, the header says %08h", hdr_reg_name(r), data, hdr_reg_reset(r)
          ));
    end
    bench.end_test();
  endtask

  task automatic test_map();
    logic [31:0] data;
    bit error;
    bit listed;
    bench.begin_test("header_map");
    for (int addr = 0; addr < 4096; addr++) begin
      listed = 1'b0;
      for (int r = 0; r < HDR_NUM_REGS; r++) if (hdr_reg_offset(r) == addr) listed = 1'b1;
      bench.read_reg(12'(addr), data, error);
      bench.check(error == !listed, $sformatf(
                  "address %03h: pslverr %b on read, but the header %s it",
                  addr,
                  error,
                  listed ? "lists" : "does not list"
                  ));
    end
    bench.end_test();
  endtask

  task automatic test_read_only();
    logic [31:0] earlier;
    logic [31:0] later;
    logic [31:0] unused;
    bit error;
    bench.begin_test("header_read_only");
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      if (hdr_reg_access(r) != ACCESS_RO) continue;
      bench.read_ok(reg_addr(r), earlier);
      bench.apb(1'b1, reg_addr(r), ~earlier, 4'hF, unused, error);
      bench.read_ok(reg_addr(r), later);
      bench.check(error && later == earlier, $sformatf(
                  "%s is RO in the header, but a write %s",
                  hdr_reg_name(
                      r
                  ),
                  error ? "changed it" : "was accepted"
                  ));
    end
    bench.end_test();
  endtask

  // Random words, all ones and the reset value are written. Every accepted
  // one must read back as itself within the header's fields and zero
  // outside them, a refused one must change nothing, and every field bit
  // must be seen at 0 and at 1. Some settings registers refuse most values,
  // hence the many tries.
  localparam int PROBE_WORDS = 2000;

  task automatic probe_read_write(input int r);
    bit [11:0] addr = reg_addr(r);
    bit [31:0] fields = reg_fields(r);
    bit [31:0] seen_one = '0;
    bit [31:0] seen_zero = '0;
    logic [31:0] previous;
    logic [31:0] later;
    bit [31:0] word;
    bit error;
    int accepted = 0;
    for (int n = 0; n < PROBE_WORDS; n++) begin
      word = (n == 0) ? 32'hFFFF_FFFF : bench.random32();
      bench.read_ok(addr, previous);
      bench.write_reg(addr, word, error);
      bench.read_ok(addr, later);
      if (error) begin
        bench.check(
            later == previous, $sformatf(
            "%s: refused write of %08h changed %08h to %08h", hdr_reg_name(r), word, previous, later
            ));
      end else begin
        accepted++;
        bench.check(
            later == (word & fields), $sformatf(
            "%s: wrote %08h, read %08h, header fields %08h", hdr_reg_name(r), word, later, fields));
        seen_one |= later;
        seen_zero |= ~later;
      end
    end
    bench.check((seen_one & fields) == fields && (seen_zero & fields) == fields, $sformatf(
                "%s: field bits seen at 1 %08h and at 0 %08h of %08h, in %0d accepted writes",
                hdr_reg_name(
                    r
                ),
                seen_one & fields,
                seen_zero & fields,
                fields,
                accepted
                ));
    bench.write_ok(addr, hdr_reg_reset(r));
  endtask

  task automatic test_read_write();
    bench.begin_test("header_read_write");
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      if (hdr_reg_access(r) == ACCESS_RW) probe_read_write(r);
    end
    bench.end_test();
  endtask

  // a shadow field as the active set drives it to the frame unit
  function automatic int port_field(input string reg_name, input string field_name,
                                    input settings_t set);
    case ({
      reg_name, ".", field_name
    })
      "EST.K": return int'(set.k);
      "EST.PSEL": return int'(set.psel);
      "EST.V": return int'(set.v);
      "EST.T": return int'(set.t);
      "FRAME.F": return int'(set.f);
      "SEED_X.SEED": return int'(set.seed_x);
      "SEED_Y.SEED": return int'(set.seed_y);
      "CTRL.CORR_EN": return int'(set.corr_en);
      "CTRL.BYPASS": return int'(set.bypass);
      default: return -1;
    endcase
  endfunction

  // ACT_x mirrors x after COMMIT with the same fields, and each field
  // reaches its own part of active_o
  localparam int ACTIVE_TRIES = 2000;

  task automatic test_active();
    logic [31:0] shadow;
    logic [31:0] mirror;
    bit error;
    int pairs = 0;
    bench.begin_test("header_active");
    for (int a = 0; a < HDR_NUM_REGS; a++) begin
      string name = hdr_reg_name(a);
      bit [31:0] changed = '0;
      int r;
      if (name.len() < 5 || name.substr(0, 3) != "ACT_") continue;
      r = find_reg(name.substr(4, name.len() - 1));
      bench.check(r >= 0, $sformatf("%s has no shadow register", name));
      if (r < 0) continue;
      pairs++;
      bench.check(reg_fields(a) == reg_fields(r), $sformatf(
                  "%s and %s differ in fields", name, hdr_reg_name(r)));
      for (int f = 0; f < HDR_NUM_FIELDS; f++) begin
        if (hdr_field_reg(f) != r) continue;
        bench.check(find_field(a, hdr_field_name(f)) >= 0 && hdr_field_mask(
                    find_field(a, hdr_field_name(f))) == hdr_field_mask(f), $sformatf(
                    "%s.%s is not where %s has it", name, hdr_field_name(f), hdr_reg_name(r)));
        bench.check(port_field(hdr_reg_name(r), hdr_field_name(f), bench.active) >= 0, $sformatf(
                    "no port field known for %s.%s", hdr_reg_name(r), hdr_field_name(f)));
      end
      for (int n = 0; n < ACTIVE_TRIES; n++) begin
        bench.write_reg(reg_addr(r), bench.random32(), error);
        if (error) continue;
        commit();
        bench.read_ok(reg_addr(r), shadow);
        bench.read_ok(reg_addr(a), mirror);
        bench.check(mirror == shadow, $sformatf(
                    "%s reads %08h after COMMIT of %s = %08h", name, mirror, hdr_reg_name(r), shadow
                    ));
        for (int f = 0; f < HDR_NUM_FIELDS; f++) begin
          int value;
          if (hdr_field_reg(f) != r) continue;
          value = port_field(hdr_reg_name(r), hdr_field_name(f), bench.active);
          bench.check(value == int'(field_get(f, shadow)), $sformatf(
                      "%s.%s is %0h, active_o has %0h",
                      hdr_reg_name(
                          r
                      ),
                      hdr_field_name(
                          f
                      ),
                      field_get(
                          f, shadow
                      ),
                      value
                      ));
        end
        changed |= mirror ^ hdr_reg_reset(a);
      end
      bench.check((changed & reg_fields(a)) == reg_fields(a), $sformatf(
                  "%s: bits %08h never left their reset value", name, ~changed & reg_fields(a)));
      bench.write_ok(reg_addr(r), hdr_reg_reset(r));
    end
    bench.check(pairs == 5, $sformatf("%0d ACT_ registers, expected 5", pairs));
    commit();
    bench.end_test();
  endtask

  // EST.PSEL's named values give their pilot periods at the port
  task automatic test_values();
    int est = need_reg("EST");
    int psel = need_field("EST", "PSEL");
    int found = 0;
    bench.begin_test("header_values");
    for (int v = 0; v < HDR_NUM_VALUES; v++) begin
      string name = hdr_value_name(v);
      int period;
      bench.check(hdr_reg_name(hdr_value_reg(v)) == "EST" && hdr_value_field(v) == "PSEL",
                  $sformatf(
                  "no behaviour known for the value %s of %s.%s",
                  name,
                  hdr_reg_name(
                      hdr_value_reg(v)
                  ),
                  hdr_value_field(
                      v
                  )
                  ));
      if (est < 0 || psel < 0 || name.len() < 2 || name.getc(0) != "P") continue;
      period = name.substr(1, name.len() - 1).atoi();
      bench.write_ok(reg_addr(est), field_put(psel, hdr_reg_reset(est), hdr_value(v)));
      commit();
      bench.check(pilot_period(bench.active.psel) == period, $sformatf(
                  "EST.PSEL = %s gives P = %0d", name, pilot_period(bench.active.psel)));
      found++;
    end
    bench.check(found == 4, $sformatf("%0d pilot periods in the header, expected 4", found));
    if (est >= 0) bench.write_ok(reg_addr(est), hdr_reg_reset(est));
    commit();
    bench.end_test();
  endtask

  // COMMIT.GO advances EPOCH.VALUE over its whole width and sets
  // STATUS.PENDING, which a take clears
  task automatic test_commit_epoch();
    int go = need_field("COMMIT", "GO");
    int value = need_field("EPOCH", "VALUE");
    int pending = need_field("STATUS", "PENDING");
    bit [31:0] earlier;
    bit [31:0] later;
    bit [31:0] top;
    bench.begin_test("header_commit_epoch");
    if (go >= 0 && value >= 0 && pending >= 0) begin
      read_field(value, earlier);
      bench.write_ok(reg_addr(hdr_field_reg(go)), ~hdr_field_mask(go));
      read_field(value, later);
      bench.check(later == earlier, "a COMMIT write without GO advanced the epoch");
      bench.send(take_reports());
      read_field(pending, later);
      bench.check(later == 0, "STATUS.PENDING set after a take");
      commit();
      read_field(pending, later);
      bench.check(later == 1, "STATUS.PENDING not set by COMMIT.GO");
      read_field(value, later);
      bench.check(later == earlier + 1, "COMMIT.GO did not advance EPOCH.VALUE by one");
      top = hdr_field_mask(value) >> hdr_field_shift(value);
      repeat (top - later) commit();
      read_field(value, later);
      bench.check(later == top, $sformatf("EPOCH.VALUE reads %0h, expected %0h", later, top));
      commit();
      read_field(value, later);
      bench.check(later == 0, "EPOCH.VALUE did not wrap past its mask");
    end
    bench.end_test();
  endtask

  // STATUS fields by name from the report inputs
  task automatic test_status();
    string names[3] = '{"FRAMED", "LOCK_X", "LOCK_Y"};
    logic [31:0] data;
    bench.begin_test("header_status");
    foreach (names[i]) begin
      int f = need_field("STATUS", names[i]);
      reports_t reports = quiet();
      if (f < 0) continue;
      reports.frame.framed = names[i] == "FRAMED";
      reports.det[0].lock  = names[i] == "LOCK_X";
      reports.det[1].lock  = names[i] == "LOCK_Y";
      bench.send(reports);
      bench.read_ok(reg_addr(hdr_field_reg(f)), data);
      bench.check((data & ~32'h1) == hdr_field_mask(f), $sformatf(
                  "STATUS reads %08h with %s alone set", data, names[i]));
    end
    bench.send(quiet());
    bench.end_test();
  endtask

  // the reports that give each counter a count of its own
  function automatic int counter_expect(input string name);
    case (name)
      "SLIP_X": return 1;
      "SLIP_Y": return 2;
      "ACQ_X": return 3;
      "ACQ_Y": return 4;
      "LOSS_X": return 5;
      "LOSS_Y": return 6;
      "FRAMES": return 7;
      "MISSING": return 8;
      "UNEXPECTED": return 9;
      "MISM_X": return 10;
      "MISM_Y": return 11;
      "PILOT_X": return 40;
      "PILOT_Y": return 42;
      default: return -1;
    endcase
  endfunction

  task automatic counter_stimulus();
    for (int n = 0; n < 24; n++) begin
      reports_t reports = quiet();
      reports.valid = 1'b1;
      reports.frame.accepted = n < 7;
      reports.frame.missing = n >= 7 && n < 15;
      reports.frame.unexpected = n >= 15;
      reports.det[0].slip = n < 1;
      reports.det[0].acq = n >= 1 && n < 4;
      reports.det[0].loss = n >= 4 && n < 9;
      reports.det[1].slip = n < 2;
      reports.det[1].acq = n >= 2 && n < 6;
      reports.det[1].loss = n >= 6 && n < 12;
      reports.det[0].pilots = (n < 10) ? 3'd4 : 3'd0;
      reports.det[0].mismatches = (n < 10) ? 3'd1 : 3'd0;
      reports.det[1].pilots = (n < 14) ? 3'd3 : 3'd0;
      reports.det[1].mismatches = (n < 11) ? 3'd1 : 3'd0;
      bench.send(reports);
    end
  endtask

  task automatic clear_counters();
    int go = need_field("CNT_CLEAR", "GO");
    if (go >= 0) bench.write_ok(reg_addr(hdr_field_reg(go)), hdr_field_mask(go));
  endtask

  task automatic test_counters();
    int found = 0;
    int clear_go = need_field("CNT_CLEAR", "GO");
    bit [31:0] value;
    bench.begin_test("header_counters");
    clear_counters();
    counter_stimulus();
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      string name = hdr_reg_name(r);
      string counter;
      int lo_value;
      int hi_value;
      if (name.len() < 8 || name.substr(
              0, 3
          ) != "CNT_" || name.substr(
              name.len() - 3, name.len() - 1
          ) != "_LO")
        continue;
      counter = name.substr(4, name.len() - 4);
      bench.check(counter_expect(counter) >= 0, $sformatf(
                  "no stimulus known for counter %s", counter));
      lo_value = need_field(name, "VALUE");
      hi_value = need_field({"CNT_", counter, "_HI"}, "VALUE");
      if (lo_value < 0 || hi_value < 0) continue;
      found++;
      read_field(lo_value, value);
      bench.check(value == counter_expect(counter), $sformatf(
                  "%s reads %0d, expected %0d", name, value, counter_expect(counter)));
      read_field(hi_value, value);
      bench.check(value == 0, $sformatf("CNT_%s_HI reads %0d", counter, value));
    end
    bench.check(found == 13, $sformatf("%0d counters in the header, expected 13", found));

    // CNT_CLEAR without GO clears nothing
    if (clear_go >= 0) begin
      int frames = need_field("CNT_FRAMES_LO", "VALUE");
      bench.write_ok(reg_addr(hdr_field_reg(clear_go)), ~hdr_field_mask(clear_go));
      if (frames >= 0) begin
        read_field(frames, value);
        bench.check(value == 7, "a CNT_CLEAR write without GO cleared CNT_FRAMES");
      end
    end
    bench.end_test();
  endtask

  // LO over all 32 bits and HI over all 16, with the LO read latching HI.
  // Counting that far takes too long, so the counter flops of CNT_PILOT_X
  // are loaded directly at a falling edge.
  task automatic preload_pilot_x(input bit [47:0] value);
    force bench.u_dut.gen_counter[CNT_PILOT_X].low_q = value[15:0];
    force bench.u_dut.gen_counter[CNT_PILOT_X].carry_q = 1'b0;
    force bench.u_dut.gen_counter[CNT_PILOT_X].upper_q = value[47:16];
    #(bench.DRIVE_DELAY);
    release bench.u_dut.gen_counter[CNT_PILOT_X].low_q;
    release bench.u_dut.gen_counter[CNT_PILOT_X].carry_q;
    release bench.u_dut.gen_counter[CNT_PILOT_X].upper_q;
  endtask

  task automatic test_counter_width();
    int lo = need_field("CNT_PILOT_X_LO", "VALUE");
    int hi = need_field("CNT_PILOT_X_HI", "VALUE");
    reports_t reports = quiet();
    bit [31:0] value;
    bench.begin_test("header_counter_width");
    if (lo >= 0 && hi >= 0) begin
      clear_counters();
      bench.idle(1);
      preload_pilot_x(48'hFFFF_FFFF_FFFE);
      reports.valid = 1'b1;
      reports.det[0].pilots = 3'd1;
      bench.send(reports);
      read_field(lo, value);
      bench.check(value == hdr_field_mask(lo) >> hdr_field_shift(lo), $sformatf(
                  "CNT_PILOT_X_LO reads %08h at 2^48 - 1", value));
      read_field(hi, value);
      bench.check(value == hdr_field_mask(hi) >> hdr_field_shift(hi), $sformatf(
                  "CNT_PILOT_X_HI reads %08h at 2^48 - 1", value));
      bench.send(reports);
      read_field(hi, value);
      bench.check(value != 0, "CNT_PILOT_X_HI changed without a LO read");
      read_field(lo, value);
      bench.check(value == 0, "CNT_PILOT_X_LO did not wrap");
      read_field(hi, value);
      bench.check(value == 0, "CNT_PILOT_X_HI did not wrap");
      clear_counters();
    end
    bench.end_test();
  endtask

  // each IRQ_STATUS cause sits where the header has it, and IRQ_ENABLE too
  task automatic test_interrupt();
    int status_reg = need_reg("IRQ_STATUS");
    int enable_reg = need_reg("IRQ_ENABLE");
    logic [31:0] data;
    bench.begin_test("header_interrupt");
    if (status_reg >= 0 && enable_reg >= 0) begin
      bench.check(hdr_reg_access(status_reg) == ACCESS_W1C, "IRQ_STATUS is not W1C in the header");
      for (int f = 0; f < HDR_NUM_FIELDS; f++) begin
        int enable_field;
        reports_t reports = quiet();
        if (hdr_field_reg(f) != status_reg) continue;
        enable_field = need_field("IRQ_ENABLE", hdr_field_name(f));
        bench.write_ok(reg_addr(status_reg), reg_fields(status_reg));
        bench.write_ok(reg_addr(enable_reg), '0);
        reports.valid = 1'b1;
        case (hdr_field_name(
            f
        ))
          "SLIP_X": reports.det[0].slip = 1'b1;
          "SLIP_Y": reports.det[1].slip = 1'b1;
          "LOSS_X": reports.det[0].loss = 1'b1;
          "LOSS_Y": reports.det[1].loss = 1'b1;
          "FRAMING": reports.frame.missing = 1'b1;
          default: bench.check(0, $sformatf("no event known for IRQ_STATUS.%s", hdr_field_name(f)));
        endcase
        bench.send(reports);
        bench.read_ok(reg_addr(status_reg), data);
        bench.check(data == hdr_field_mask(f), $sformatf(
                    "IRQ_STATUS reads %08h after a %s event", data, hdr_field_name(f)));
        bench.check(bench.irq === 1'b0, "irq_o raised with IRQ_ENABLE clear");
        if (enable_field >= 0) begin
          bench.write_ok(reg_addr(enable_reg), hdr_field_mask(enable_field));
          bench.check(bench.irq === 1'b1, $sformatf(
                      "IRQ_ENABLE.%s does not enable its cause", hdr_field_name(f)));
          bench.write_ok(reg_addr(enable_reg), '0);
        end
        bench.write_ok(reg_addr(status_reg), ~hdr_field_mask(f));
        bench.expect_read(reg_addr(status_reg), hdr_field_mask(f));
        bench.write_ok(reg_addr(status_reg), hdr_field_mask(f));
        bench.expect_read(reg_addr(status_reg), '0);
      end
    end
    bench.end_test();
  endtask

  // CAPS and SCHED fields hold the specification's constants
  task automatic test_caps();
    string names[6] = '{
        "CAPS.LANES",
        "CAPS.SUB",
        "CAPS.PHASES",
        "CAPS.QUEUE_DEPTH",
        "SCHED.LAT_TICKS",
        "SCHED.DET_TICKS"
    };
    int expected[6] = '{112, 16, 16, 20, 34, 12};
    bit [31:0] value;
    bench.begin_test("header_caps");
    foreach (names[i]) begin
      int dot = 0;
      int f;
      while (names[i].getc(dot) != ".") dot++;
      f = need_field(names[i].substr(0, dot - 1), names[i].substr(dot + 1, names[i].len() - 1));
      if (f < 0) continue;
      read_field(f, value);
      bench.check(value == expected[i], $sformatf(
                  "%s reads %0d, expected %0d", names[i], value, expected[i]));
    end
    bench.end_test();
  endtask

  // write-only registers read as zero
  task automatic test_write_only();
    int known = 0;
    bench.begin_test("header_write_only");
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      if (hdr_reg_access(r) != ACCESS_WO) continue;
      bench.check(hdr_reg_name(r) inside {"COMMIT", "CNT_CLEAR"}, $sformatf(
                  "no behaviour known for WO register %s", hdr_reg_name(r)));
      bench.expect_read(reg_addr(r), '0);
      known++;
    end
    bench.check(known == 2, $sformatf("%0d WO registers, expected 2", known));
    bench.end_test();
  endtask

  initial begin
    bench.bench_init();
    // The status inputs stay low unless a test sets them.
    bench.hold_status = 1;
    bench.send(quiet());
    test_layout();
    test_reset();
    test_map();
    test_read_only();
    test_read_write();
    test_write_only();
    test_active();
    test_values();
    test_commit_epoch();
    test_status();
    test_counters();
    test_counter_width();
    test_interrupt();
    test_caps();
    $display("%0d mismatches in %0d cycles", bench.errors, bench.cycle_count);
    if (bench.errors != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
