// Clock, reset, cyb_ctrl instance and the APB and datapath drivers that the ctrl testbenches share

module ctrl_bench
  import cyb_pkg::*;
#(
    parameter int unsigned TP_LANES = 93,
    parameter int unsigned SEED = 1,
    parameter longint unsigned WATCHDOG_CYCLES = 1_000_000
);


  // Every task starts and ends at a falling edge. Tests set their inputs there,
  // the datapath driver follows one time unit later, and results are sampled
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
  logic [2:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;

  profile_t active;
  epoch_t epoch;
  logic status_valid;
  status_t status;
  sync_event_t sync_event;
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

  cyb_ctrl #(
      .TP_LANES(TP_LANES)
  ) u_dut (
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
      .status_valid_i(status_valid),
      .status_i(status),
      .event_i(sync_event),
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
    if (errors == test_errors) $display("PASS ctrl_%s", test_name);
    else $display("FAIL ctrl_%s (%0d mismatches)", test_name, errors - test_errors);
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
      $display("FAIL ctrl_watchdog (%0d cycles)", cycle_count);
      $fatal(1, "cycle watchdog");
    end
  end

  // datapath driver
  //
  // A test schedules a status word or an event for the cycle it is in. Without
  // one the driver sends random traffic when traffic_on is set, and random
  // content with status_valid low otherwise.
  longint unsigned sched_cycle = '1;
  logic sched_status_valid;
  status_t sched_status;
  sync_event_t sched_event;
  bit traffic_on = 0;
  int traffic_percent = 30;

  function automatic status_t random_status();
    status_t word;
    word = status_t'({random32(), random32(), random32()});
    for (int s = 0; s < NUM_STAGES; s++) begin
      case (random_below(
          4
      ))
        0: word.uncorr[s] = '0;
        1: word.uncorr[s] = unc_t'(random_below(8));
        default: ;
      endcase
    end
    if (random_below(4) != 0) begin
      word.chain_start = 1'b0;
      word.chain_next  = 1'b0;
      word.chain_end   = 1'b0;
    end
    return word;
  endfunction

  task automatic schedule(input logic valid, input status_t word, input sync_event_t event_in);
    sched_cycle = cycle_count;
    sched_status_valid = valid;
    sched_status = word;
    sched_event = event_in;
  endtask

  always @(negedge clk) begin
    #(DRIVE_DELAY);
    if (sched_cycle == cycle_count) begin
      status_valid <= sched_status_valid;
      status <= sched_status;
      sync_event <= sched_event;
    end else if (traffic_on) begin
      status_valid <= random_below(100) < traffic_percent;
      status <= random_status();
      sync_event.missing <= random_below(100) < 3;
      sync_event.misplaced <= random_below(100) < 3;
    end else begin
      status_valid <= 1'b0;
      status <= status_t'({random32(), random32(), random32()});
      sync_event <= '0;
    end
  end

  function automatic status_t quiet_status();
    status_t word;
    word = '0;
    word.epoch = epoch_t'(random32());
    return word;
  endfunction

  // one cycle carrying a status word and an event
  task automatic send(input status_t word, input sync_event_t event_in);
    schedule(1'b1, word, event_in);
    @(negedge clk);
  endtask

  task automatic send_event(input sync_event_t event_in);
    schedule(1'b0, quiet_status(), event_in);
    @(negedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // APB master
  //
  // A transfer can carry a status word and an event into its setup or access
  // phase, so that a test makes a register access and a datapath event meet.
  bit meet_pending = 0;
  bit meet_in_setup;
  logic meet_valid;
  status_t meet_status;
  sync_event_t meet_event;
  bit xfer_waited;

  task automatic meet(input bit in_setup, input logic valid, input status_t word,
                      input sync_event_t event_in);
    meet_pending = 1'b1;
    meet_in_setup = in_setup;
    meet_valid = valid;
    meet_status = word;
    meet_event = event_in;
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
    pprot = 3'(random32());
    if (meet_pending && meet_in_setup) schedule(meet_valid, meet_status, meet_event);
    @(negedge clk);

    penable = 1'b1;
    if (meet_pending && !meet_in_setup) schedule(meet_valid, meet_status, meet_event);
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
    pstrb = 4'(random32());
  endtask

  task automatic write_reg(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                           output bit error);
    logic [APB_DW-1:0] unused;
    apb(1'b1, addr, data, 4'hF, unused, error);
  endtask

  task automatic read_reg(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data,
                          output bit error);
    apb(1'b0, addr, '0, 4'h0, data, error);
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
    $display("seed %0d, TP_LANES %0d", seed, TP_LANES);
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
