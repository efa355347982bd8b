// Checks sw/cyb_sdfec_regs.h against the behaviour of cyb_ctrl over APB

module tb_cyb_ctrl_header;
  import cyb_pkg::*;

  parameter int unsigned TP_LANES = 93;
  parameter int unsigned SEED = 1;

  ctrl_bench #(
      .TP_LANES(TP_LANES),
      .SEED(SEED),
      .WATCHDOG_CYCLES(1_000_000)
  ) bench ();

  `include "cyb_sdfec_regs.svh"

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

  function automatic int field_of_bit(input int r, input int b);
    for (int f = 0; f < HDR_NUM_FIELDS; f++) begin
      if (hdr_field_reg(f) == r && hdr_field_mask(f) [b]) return f;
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

  // Each bit is flipped from the current value and read back. Where the
  // flip gives an illegal value, the field is first set to 1 (3 for its
  // lowest bit), which is legal for every checked field.
  task automatic probe_read_write(input int r);
    bit [11:0] addr = reg_addr(r);
    bit [31:0] writable = '0;
    logic [31:0] base;
    logic [31:0] later;
    bit error;
    for (int b = 0; b < 32; b++) begin
      bench.read_ok(addr, base);
      bench.write_reg(addr, base ^ (32'h1 << b), error);
      if (error) begin
        int f = field_of_bit(r, b);
        bench.check(f >= 0, $sformatf("%s: flip of reserved bit %0d refused", hdr_reg_name(r), b));
        if (f >= 0) begin
          int lsb = hdr_field_shift(f);
          base = (base & ~hdr_field_mask(f)) |
              (((b == lsb) ? 32'h3 : 32'h1) << lsb & hdr_field_mask(f));
          bench.write_ok(addr, base);
          bench.write_ok(addr, base ^ (32'h1 << b));
        end
      end
      bench.read_ok(addr, later);
      if ((later ^ base) == (32'h1 << b)) writable[b] = 1'b1;
      else
        bench.check(later == base, $sformatf(
                    "%s: flip of bit %0d changed %08h to %08h", hdr_reg_name(r), b, base, later));
    end
    bench.check(
        writable == reg_fields(r), $sformatf(
        "%s: writable bits %08h, header fields %08h", hdr_reg_name(r), writable, reg_fields(r)));
    bench.write_ok(addr, hdr_reg_reset(r));
  endtask

  task automatic test_read_write();
    bench.begin_test("header_read_write");
    for (int r = 0; r < HDR_NUM_REGS; r++) begin
      if (hdr_reg_access(r) == ACCESS_RW) probe_read_write(r);
    end
    bench.end_test();
  endtask

  // ACT_x mirrors x after COMMIT, with the same fields
  task automatic test_active();
    logic [31:0] shadow;
    logic [31:0] mirror;
    bit error;
    int pairs = 0;
    bench.begin_test("header_active");
    for (int a = 0; a < HDR_NUM_REGS; a++) begin
      string name = hdr_reg_name(a);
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
        // the field at all ones, zero or one, the first that differs from
        // reset and is legal
        begin
          bit [31:0] candidates[3] = '{hdr_field_mask(f), 32'h0, 32'h1 << hdr_field_shift(f)};
          bit written = 1'b0;
          foreach (candidates[c]) begin
            if (!written && candidates[c] != (hdr_reg_reset(r) & hdr_field_mask(f))) begin
              bench.write_reg(reg_addr(r), (hdr_reg_reset(r) & ~hdr_field_mask(f)) | candidates[c],
                              error);
              written = !error;
            end
          end
          bench.check(written, $sformatf(
                      "no value of %s.%s was accepted", hdr_reg_name(r), hdr_field_name(f)));
        end
        commit();
        bench.read_ok(reg_addr(r), shadow);
        bench.read_ok(reg_addr(a), mirror);
        bench.check(
            mirror == shadow && field_get(f, mirror) != field_get(f, hdr_reg_reset(a)), $sformatf(
            "%s reads %08h after COMMIT of %s = %08h", name, mirror, hdr_reg_name(r), shadow));
        bench.write_ok(reg_addr(r), hdr_reg_reset(r));
      end
    end
    bench.check(pairs == 5, $sformatf("%0d ACT_ registers, expected 5", pairs));
    commit();
    bench.end_test();
  endtask

  // COMMIT.GO advances EPOCH.VALUE, over its whole width
  task automatic test_commit_epoch();
    int go = need_field("COMMIT", "GO");
    int value = need_field("EPOCH", "VALUE");
    bit [31:0] earlier;
    bit [31:0] later;
    bit [31:0] top;
    bench.begin_test("header_commit_epoch");
    if (go >= 0 && value >= 0) begin
      read_field(value, earlier);
      bench.write_ok(reg_addr(hdr_field_reg(go)), ~hdr_field_mask(go));
      read_field(value, later);
      bench.check(later == earlier, "a COMMIT write without GO advanced the epoch");
      commit();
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

  // the status word and events that give each counter its own count
  function automatic int counter_expect(input string name);
    case (name)
      "UNC1": return 11;
      "UNC2": return 12;
      "UNC3": return 13;
      "UNC4": return 14;
      "UNC5": return 15;
      "ONES": return 16;
      "ZEROS": return 17;
      "BLOCKS": return 2;
      "FLAGGED": return 1;
      "MISSING": return 3;
      "MISPLACED": return 4;
      default: return -1;
    endcase
  endfunction

  task automatic counter_stimulus();
    status_t word = '0;
    for (int s = 0; s < NUM_STAGES; s++) word.uncorr[s] = unc_t'(11 + s);
    word.corr_ones  = 16;
    word.corr_zeros = 17;
    word.chain_end  = 1'b1;
    bench.send(word, make_event(1'b1, 1'b1));
    bench.send('0, make_event(1'b1, 1'b1));
    bench.send_event(make_event(1'b1, 1'b1));
    bench.send_event(make_event(1'b0, 1'b1));
  endtask

  function automatic sync_event_t make_event(input bit missing, input bit misplaced);
    sync_event_t event_out;
    event_out.missing   = missing;
    event_out.misplaced = misplaced;
    return event_out;
  endfunction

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
    bench.check(found == 11, $sformatf("%0d counters in the header, expected 11", found));

    // CNT_CLEAR without GO clears nothing
    if (clear_go >= 0) begin
      int blocks = need_field("CNT_BLOCKS_LO", "VALUE");
      bench.write_ok(reg_addr(hdr_field_reg(clear_go)), ~hdr_field_mask(clear_go));
      if (blocks >= 0) begin
        read_field(blocks, value);
        bench.check(value == 2, "a CNT_CLEAR write without GO cleared CNT_BLOCKS");
      end
    end
    bench.end_test();
  endtask

  // LO over all 32 bits and the first bit of HI, with the LO read latching HI
  task automatic test_counter_width();
    int ones_lo = need_field("CNT_ONES_LO", "VALUE");
    int ones_hi = need_field("CNT_ONES_HI", "VALUE");
    int zeros_lo = need_field("CNT_ZEROS_LO", "VALUE");
    int zeros_hi = need_field("CNT_ZEROS_HI", "VALUE");
    status_t word = '0;
    bit [31:0] value;
    bench.begin_test("header_counter_width");
    if (ones_lo >= 0 && ones_hi >= 0 && zeros_lo >= 0 && zeros_hi >= 0) begin
      clear_counters();
      word.corr_ones  = 16'hFFFF;
      word.corr_zeros = 16'hFFFF;
      repeat (65537) bench.send(word, '0);
      read_field(ones_lo, value);
      bench.check(value == hdr_field_mask(ones_lo) >> hdr_field_shift(ones_lo), $sformatf(
                  "CNT_ONES_LO reads %08h at 2^32 - 1", value));
      word.corr_ones  = 16'h1;
      word.corr_zeros = 16'h1;
      bench.send(word, '0);
      read_field(ones_hi, value);
      bench.check(value == 0, "CNT_ONES_HI changed without a LO read");
      read_field(ones_lo, value);
      bench.check(value == 0, "CNT_ONES_LO did not wrap at bit 32");
      read_field(ones_hi, value);
      bench.check(value == 1, $sformatf("CNT_ONES_HI reads %0d at 2^32", value));
      read_field(zeros_lo, value);
      read_field(zeros_hi, value);
      bench.check(value == 1, $sformatf("CNT_ZEROS_HI reads %0d at 2^32", value));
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
        status_t word = '0;
        if (hdr_field_reg(f) != status_reg) continue;
        enable_field = need_field("IRQ_ENABLE", hdr_field_name(f));
        bench.write_ok(reg_addr(status_reg), reg_fields(status_reg));
        bench.write_ok(reg_addr(enable_reg), '0);
        case (hdr_field_name(
            f
        ))
          "UNCORR": begin
            word.uncorr[0] = 1;
            bench.send(word, '0);
          end
          "RESYNC": bench.send_event(make_event(1'b1, 1'b0));
          default: bench.check(0, $sformatf("no event known for IRQ_STATUS.%s", hdr_field_name(f)));
        endcase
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

  // CAPS.TP_LANES is the TP limit that SOFT1 enforces
  task automatic test_caps();
    int lanes_field = need_field("CAPS", "TP_LANES");
    int tp_field = need_field("SOFT1", "TP");
    bit [31:0] lanes;
    bit error;
    bench.begin_test("header_caps");
    if (lanes_field >= 0 && tp_field >= 0) begin
      read_field(lanes_field, lanes);
      bench.check(lanes == TP_LANES, $sformatf("CAPS.TP_LANES reads %0d", lanes));
      bench.write_reg(reg_addr(hdr_field_reg(tp_field)), lanes << hdr_field_shift(tp_field), error);
      bench.check(!error, "SOFT1.TP = CAPS.TP_LANES refused");
      if (((lanes + 1) << hdr_field_shift(tp_field) & ~hdr_field_mask(tp_field)) == 0) begin
        bench.write_reg(reg_addr(hdr_field_reg(tp_field)), (lanes + 1) << hdr_field_shift(tp_field),
                        error);
        bench.check(error, "SOFT1.TP = CAPS.TP_LANES + 1 accepted");
      end
      bench.write_ok(reg_addr(hdr_field_reg(tp_field)), hdr_reg_reset(hdr_field_reg(tp_field)));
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
    test_layout();
    test_reset();
    test_map();
    test_read_only();
    test_read_write();
    test_write_only();
    test_active();
    test_commit_epoch();
    test_counters();
    test_counter_width();
    test_interrupt();
    test_caps();
    $display("%0d mismatches in %0d cycles", bench.errors, bench.cycle_count);
    if (bench.errors != 0) $fatal(1, "mismatches");
    $finish;
  end

endmodule
