// Clock, reset, cyb_cpr_ctrl instance and the APB and report drivers that the register block's testbenches share

module cpr_ctrl_bench
  import cyb_cpr_pkg::*;
  import cpr_ctrl_tb_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter longint unsigned WATCHDOG_CYCLES = 1_000_000
);

  // Every task starts and ends at a falling edge. Tests set their inputs there,
  // the report driver follows one time unit later, and results are sampled
  // just before the rising edge.
  localparam int CLOCK_HALF = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 4;

  logic clk;
  logic presetn;
  logic rst_n;

  logic [APB_AW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DW-1:0] pwdata;
  logic [APB_DW/8-1:0] pstrb;
  logic [APB_PW-1:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;

  settings_t active;
  epoch_t epoch;
  logic take;
  logic report_valid;
  frame_report_t frame_report;
  det_report_t [NUM_POL-1:0] det_report;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // The APB reset reaches the block through the same synchronizer as at the top.
  cyb_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk_i (clk),
      .rst_ni(presetn),
      .rst_no(rst_n)
  );

  cyb_cpr_ctrl u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .active_o(active),
      .epoch_o(epoch),
      .take_i(take),
      .report_valid_i(report_valid),
      .frame_report_i(frame_report),
      .det_report_i(det_report),
      .irq_o(irq)
  );

  // random numbers, xorshift64
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic void seed_random(input int unsigned seed);
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (longint'(seed) * 64'h9E37_79B9_7F4A_7C15);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic bit [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random32() % limit;
  endfunction

  // results
  int errors = 0;
  int test_errors = 0;
  string test_name = "setup";

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = errors;
  endtask

  task automatic end_test();
    if (errors == test_errors) $display("PASS cpr_ctrl_%s", test_name);
    else $display("FAIL cpr_ctrl_%s (%0d mismatches)", test_name, errors - test_errors);
  endtask

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR %0t %s: %s", $time, test_name, what);
    end
  endfunction

  // cycle count and watchdog
  longint unsigned cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count >= WATCHDOG_CYCLES) begin
      $display("FAIL cpr_ctrl_watchdog (%0d cycles)", cycle_count);
      $fatal(1, "cycle watchdog");
    end
  end

  // report driver
  //
  // A test schedules the reports and take for the cycle it is in. Without a
  // schedule the driver sends random reports when traffic_on is set, and
  // random report contents with report_valid and take low otherwise. The
  // framed and lock bits are random in every cycle unless a test holds them.
  longint unsigned sched_cycle = '1;
  reports_t sched_reports;
  bit traffic_on = 0;
  int traffic_percent = 30;
  int event_percent = 10;
  bit hold_status = 0;

  // reports that obey the report types' own rules: one framing event and
  // one decision per polarization at most, and no more mismatches than pilots
  function automatic reports_t random_reports(input int percent);
    reports_t reports;
    reports.take = random_below(100) < 5;
    reports.valid = random_below(100) < traffic_percent;
    reports.frame = '0;
    reports.frame.framed = random32() [0];
    if (random_below(100) < percent) begin
      case (random_below(
          3
      ))
        0: reports.frame.accepted = 1'b1;
        1: reports.frame.missing = 1'b1;
        default: reports.frame.unexpected = 1'b1;
      endcase
    end
    for (int p = 0; p < NUM_POL; p++) begin
      reports.det[p] = '0;
      reports.det[p].lock = random32() [0];
      if (random_below(100) < percent) begin
        case (random_below(
            3
        ))
          0: reports.det[p].slip = 1'b1;
          1: reports.det[p].acq = 1'b1;
          default: reports.det[p].loss = 1'b1;
        endcase
      end
      reports.det[p].pilots = PILOT_COUNT_W'(random_below(PILOT_SLOTS + 1));
      reports.det[p].mismatches = PILOT_COUNT_W'(random_below(32'(reports.det[p].pilots) + 1));
    end
    return reports;
  endfunction

  function automatic reports_t quiet_reports();
    reports_t reports;
    reports = '0;
    reports.frame.framed = frame_report.framed;
    for (int p = 0; p < NUM_POL; p++) reports.det[p].lock = det_report[p].lock;
    return reports;
  endfunction

  task automatic schedule(input reports_t reports);
    sched_cycle   = cycle_count;
    sched_reports = reports;
  endtask

  always @(negedge clk) begin
    reports_t reports;
    #(DRIVE_DELAY);
    if (sched_cycle == cycle_count) begin
      reports = sched_reports;
    end else if (traffic_on) begin
      reports = random_reports(event_percent);
    end else begin
      reports = random_reports(event_percent);
      reports.valid = 1'b0;
      reports.take = 1'b0;
    end
    if (hold_status && sched_cycle != cycle_count) begin
      reports.frame.framed = frame_report.framed;
      for (int p = 0; p < NUM_POL; p++) reports.det[p].lock = det_report[p].lock;
    end
    take <= reports.take;
    report_valid <= reports.valid;
    frame_report <= reports.frame;
    det_report <= reports.det;
  end

  // one cycle carrying reports
  task automatic send(input reports_t reports);
    schedule(reports);
    @(negedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // APB master
  //
  // A transfer can carry reports into its setup or access phase, so that a
  // test makes a register access and a datapath report meet.
  bit meet_pending = 0;
  bit meet_in_setup;
  reports_t meet_reports;
  bit xfer_waited;

  task automatic meet(input bit in_setup, input reports_t reports);
    meet_pending  = 1'b1;
    meet_in_setup = in_setup;
    meet_reports  = reports;
  endtask

  task automatic apb(input bit write, input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                     input logic [APB_DW/8-1:0] strobe, output logic [APB_DW-1:0] rdata,
                     output bit error);
    bit ready;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : random32();
    pstrb = write ? strobe : '0;
    pprot = APB_PW'(random32());
    if (meet_pending && meet_in_setup) schedule(meet_reports);
    @(negedge clk);

    penable = 1'b1;
    if (meet_pending && !meet_in_setup) schedule(meet_reports);
    meet_pending = 1'b0;
    xfer_waited  = 1'b0;
    forever begin
      #(CHECK_DELAY);
      rdata = prdata;
      error = pslverr;
      ready = pready;
      @(negedge clk);
      if (ready) break;
      xfer_waited = 1'b1;
    end

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'(random32());
    paddr = APB_AW'(random32());
    pwdata = random32();
    pstrb = (APB_DW / 8)'(random32());
  endtask

  task automatic write_reg(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                           output bit error);
    logic [APB_DW-1:0] unused;
    apb(1'b1, addr, data, '1, unused, error);
  endtask

  task automatic read_reg(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data,
                          output bit error);
    apb(1'b0, addr, '0, '0, data, error);
  endtask

  // writes that must be accepted, reads that must succeed
  task automatic write_ok(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data);
    bit error;
    write_reg(addr, data, error);
    check(!error, $sformatf("write of %08h to %03h failed", data, addr));
  endtask

  task automatic read_ok(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data);
    bit error;
    read_reg(addr, data, error);
    check(!error, $sformatf("read of %03h failed", addr));
  endtask

  task automatic expect_read(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] expected);
    logic [APB_DW-1:0] data;
    read_ok(addr, data);
    check(data === expected, $sformatf("read %03h: %08h, expected %08h", addr, data, expected));
  endtask

  // APB reset through the synchronizer; returns at the first falling edge
  // after the internal reset has released
  task automatic apb_reset(input int cycles);
    presetn = 1'b0;
    idle(cycles);
    presetn = 1'b1;
    while (rst_n !== 1'b1) @(negedge clk);
  endtask

  task automatic bench_init();
    int unsigned seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    seed_random(seed);
    $display("seed %0d", seed);
    // The synchronizer and the block start in a random state, so their
    // assertions wait for the first reset.
    $assertoff(0, u_dut);
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    idle(4);
    apb_reset(2);
    $asserton(0, u_dut);
  endtask

endmodule
