// Reset from X and the three-frame worked example on a gate-level netlist
module nat_netlist_tb;
  timeunit 1ns / 1ps;

  import nat_pkg::*;

  // Size of the netlist, given again when it is simulated
  parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS;
  parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT;
  parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS;
  parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS;
  parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS;
  parameter int unsigned RESET_CYCLES = 4;
  parameter int unsigned CHECK_CYCLES = 64;
  parameter int unsigned TIMEOUT_CYCLES = 20_000;

  localparam int unsigned NUM_OFFERS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned PORT_W = width_of(NUM_PORTS);
  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam realtime PERIOD = 2083ps;
  localparam realtime DRIVE_DELAY = 200ps;

  // Worked example of the interface specification. Ports, queue and group are
  // taken as close to the example as the size allows.
  localparam int unsigned STREAM = 17;
  localparam int unsigned GROUP = (NUM_GROUPS > 57) ? 57 : NUM_GROUPS - 1;
  localparam int unsigned EGRESS = (NUM_PORTS > 3) ? 3 : NUM_PORTS - 1;
  localparam int unsigned INGRESS = (NUM_PORTS > 5) ? 5 : NUM_PORTS - 1;
  localparam int unsigned CLASS = 1;
  localparam int unsigned QUEUE = EGRESS * QUEUES_PER_PORT + ((QUEUES_PER_PORT > 9) ? 9 : QUEUES_PER_PORT - 1);
  localparam int unsigned KEY = (EGRESS << (PORT_W + 1)) + INGRESS * 2 + CLASS;
  localparam int unsigned OFFER = 2 * EGRESS + CLASS;
  localparam int unsigned FRAMES = 3;
  localparam length_t FRAME_LENGTH = 14'd1522;
  localparam logic [RATE_W-1:0] NS_PER_BIT = RATE_W'(500) << 24;
  localparam logic [BURST_W-1:0] BURST = 24'd12176;
  localparam logic [MRT_W-1:0] MRT = 28'd10_000_000;
  localparam logic [63:0] NS = 64'd1 << TIME_FRAC_W;

  // Arrival of frame 1 at 1 s, frames 12.336 us apart as on a 1 Gb/s port,
  // and the stream written 1 us before frame 1
  localparam logic [63:0] FIRST_ARRIVAL = 64'd1_000_000_000 * NS;
  localparam logic [63:0] FRAME_SPACING = 64'd808_452_096;
  localparam logic [63:0] WRITE_TIME = FIRST_ARRIVAL - 64'd1_000 * NS;

  // Frame 2 is due 6.088 ms after frame 1 in the worked example
  localparam logic [63:0] SECOND_DELAY = 64'd6_088_000 * NS;

  // Local time advances about one real clock period per cycle, and 2^30 LSB
  // (16.4 us) per cycle while the test waits for frame 2
  localparam timestamp_t TIME_STEP = 48'd136_512;
  localparam timestamp_t FAST_STEP = 48'd1 << 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timestamp_t local_time = timestamp_t'(WRITE_TIME - 64'd2_000 * NS);

  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic in_valid = 1'b0;
  logic in_ready;
  buffer_t in_buffer = '0;
  length_t in_length = '0;
  logic [STREAM_W-1:0] in_stream = '0;
  logic [PORT_W-1:0] in_ingress_port = '0;
  logic [PORT_W-1:0] in_egress_port = '0;
  logic in_class = 1'b0;
  timestamp_t in_arrival_time = '0;

  logic [NUM_OFFERS-1:0] offer_valid;
  logic [NUM_OFFERS-1:0] offer_ready = '1;
  logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer;
  logic [NUM_OFFERS*LENGTH_W-1:0] offer_length;
  logic [NUM_OFFERS*STREAM_W-1:0] offer_stream;
  logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time;

  logic release_valid;
  logic release_ready = 1'b1;
  buffer_t release_buffer;

  int unsigned errors = 0;

  // The netlist has no parameters, so the size goes to the RTL only
`ifdef NAT_NETLIST_RTL
  nat_ats #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) dut (
`else
  nat_ats dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_buffer(in_buffer),
      .in_length(in_length),
      .in_stream(in_stream),
      .in_ingress_port(in_ingress_port),
      .in_egress_port(in_egress_port),
      .in_class(in_class),
      .in_arrival_time(in_arrival_time),
      .offer_valid(offer_valid),
      .offer_ready(offer_ready),
      .offer_buffer(offer_buffer),
      .offer_length(offer_length),
      .offer_stream(offer_stream),
      .offer_eligibility_time(offer_eligibility_time),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer)
  );

  always #(PERIOD / 2) clk = ~clk;

  // Inputs change well after the rising edge, because the netlist runs without
  // delays and its clock tree must settle first
  timestamp_t time_step = TIME_STEP;
  timestamp_t jump_target;
  bit jump_pending = 1'b0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    #(DRIVE_DELAY);
    if (jump_pending) begin
      local_time = jump_target;
      jump_pending = 1'b0;
    end else begin
      local_time = local_time + time_step;
    end
    cycle++;
  end

  task automatic jump_time(input timestamp_t target);
    jump_target = target;
    jump_pending = 1'b1;
    @(posedge clk);
    wait (!jump_pending);
  endtask

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Reference arithmetic of the interface specification, in 64-bit integers
  function automatic logic [63:0] wrap(input logic [63:0] value);
    return value & ((64'd1 << TIME_W) - 1);
  endfunction

  function automatic bit at_or_before(input logic [63:0] x, input logic [63:0] y);
    return wrap(y - x) < (64'd1 << (TIME_W - 1));
  endfunction

  function automatic logic [63:0] later_of(input logic [63:0] x, input logic [63:0] y);
    return at_or_before(x, y) ? y : x;
  endfunction

  typedef struct {
    logic [63:0] bucket;
    logic [63:0] group_time;
    bit group_valid;
  } model_state_t;

  typedef struct {
    bit keep;
    logic [63:0] eligibility;
  } model_result_t;

  function automatic logic [63:0] model_e2f();
    return (64'(BURST) * 64'(NS_PER_BIT)) >> 8;
  endfunction

  function automatic model_result_t model_frame(inout model_state_t state,
                                                input logic [63:0] arrival,
                                                input length_t length);
    logic [63:0] bits;
    logic [63:0] recovery;
    logic [63:0] start;
    logic [63:0] full;
    logic [63:0] eligibility;
    model_result_t result;

    bits = 64'd8 * 64'(length);
    recovery = (bits * 64'(NS_PER_BIT) + 64'd255) >> 8;
    start = wrap(state.bucket + recovery);
    full = wrap(state.bucket + model_e2f());
    eligibility = state.group_valid ? later_of(later_of(arrival, state.group_time), start)
        : later_of(arrival, start);

    result.eligibility = eligibility;
    result.keep = bits <= 64'(BURST) && at_or_before(eligibility, wrap(arrival + 64'(MRT) * NS));
    if (result.keep) begin
      state.group_time = eligibility;
      state.group_valid = 1'b1;
      if (at_or_before(eligibility, full) && eligibility != full) state.bucket = start;
      else if (bits == 64'(BURST)) state.bucket = eligibility;
      else state.bucket = wrap(eligibility - model_e2f() + recovery);
    end
    return result;
  endfunction

  // APB master. An access may wait as long as a stream command can.
  function automatic int unsigned wait_limit(input bit write, input logic [APB_ADDR_W-1:0] address);
    return 300;
  endfunction

  `include "nat_netlist_apb.svh"

  // Control outputs, sampled in mid-cycle
  task automatic check_outputs(input string phase, input bit in_reset);
    logic [4+NUM_OFFERS-1:0] control;
    control = {in_ready, release_valid, pready, pslverr, offer_valid};
    if ($isunknown(control)) begin
      fail($sformatf(
           "%s: control output unknown: in_ready %b release_valid %b pready %b pslverr %b offer_valid %b",
           phase, in_ready, release_valid, pready, pslverr, offer_valid));
    end else if (in_reset && control != '0) begin
      fail($sformatf("%s: control output high in reset: %b", phase, control));
    end
  endtask

  // Offers and releases seen at the ports
  buffer_t frame_buffer[FRAMES] = '{16'h0A11, 16'h0A12, 16'h0A13};
  int unsigned offered[FRAMES] = '{default: 0};
  int unsigned offer_cycle[FRAMES];
  timestamp_t offered_time[FRAMES];
  int unsigned released[FRAMES] = '{default: 0};
  int unsigned other_offers = 0;
  int unsigned other_releases = 0;
  timestamp_t previous_local_time;
  bit monitoring = 1'b0;

  always @(negedge clk) begin
    if (monitoring) begin
      for (int unsigned i = 0; i < NUM_OFFERS; i++) begin
        if (offer_valid[i] === 1'b1) begin
          automatic int frame = -1;
          for (int unsigned f = 0; f < FRAMES; f++) begin
            if (offer_buffer[i*BUFFER_W+:BUFFER_W] === frame_buffer[f]) frame = f;
          end
          if (i != OFFER || frame < 0) begin
            other_offers++;
            fail($sformatf("offer %0d: unexpected buffer %h", i, offer_buffer[i*BUFFER_W+:BUFFER_W]));
          end else begin
            if (offered[frame] == 0) begin
              offer_cycle[frame] = cycle;
              offered_time[frame] = offer_eligibility_time[i*TIME_W+:TIME_W];
            end
            offered[frame]++;
            if (offer_length[i*LENGTH_W+:LENGTH_W] !== FRAME_LENGTH
                || offer_stream[i*STREAM_W+:STREAM_W] !== STREAM_W'(STREAM)) begin
              fail($sformatf("frame %0d offered with length %0d stream %0d", frame + 1,
                             offer_length[i*LENGTH_W+:LENGTH_W], offer_stream[i*STREAM_W+:STREAM_W]));
            end
            if (!at_or_before(64'(offer_eligibility_time[i*TIME_W+:TIME_W]), 64'(previous_local_time))) begin
              fail($sformatf("frame %0d offered early: eligibility %h, local time %h", frame + 1,
                             offer_eligibility_time[i*TIME_W+:TIME_W], previous_local_time));
            end
          end
        end
      end

      if (release_valid === 1'b1) begin
        automatic int frame = -1;
        for (int unsigned f = 0; f < FRAMES; f++) begin
          if (release_buffer === frame_buffer[f]) frame = f;
        end
        if (frame < 0) begin
          other_releases++;
          fail($sformatf("release of unknown buffer %h", release_buffer));
        end else begin
          released[frame]++;
        end
      end
    end
    previous_local_time = local_time;
  end

  // Reset from X
  task automatic run_reset();
    // Before the first edge the data outputs must still be unknown. Known
    // values here mean the flops did not start from X, and the test proves
    // nothing.
    #1ps;
    if (!$isunknown({offer_buffer, release_buffer, prdata})) begin
      fail("start: data outputs are known before the first clock edge");
    end

    repeat (RESET_CYCLES) @(posedge clk);

    @(negedge clk);
    check_outputs("reset", 1'b1);
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;

    @(negedge clk);
    check_outputs("first cycle", 1'b0);
    if (in_ready !== 1'b1) fail($sformatf("first cycle: in_ready is %b", in_ready));

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs("after reset", 1'b0);
    end
  endtask

  // Three back-to-back frames of one burst each on a 2 Mb/s stream
  task automatic run_example();
    model_state_t state;
    model_result_t expected[FRAMES];
    logic [63:0] arrival[FRAMES];
    logic [63:0] e2f;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    int unsigned due_cycle;
    int unsigned waited;

    // Expected outcome
    e2f = model_e2f();
    state.bucket = wrap(WRITE_TIME - (64'd1 << 40) - e2f);
    state.group_valid = 1'b0;
    state.group_time = '0;
    for (int unsigned f = 0; f < FRAMES; f++) begin
      arrival[f] = FIRST_ARRIVAL + f * FRAME_SPACING;
      expected[f] = model_frame(state, arrival[f], FRAME_LENGTH);
    end
    if (!expected[0].keep || expected[0].eligibility != arrival[0]
        || !expected[1].keep || expected[1].eligibility != arrival[0] + SECOND_DELAY
        || expected[2].keep) begin
      fail("the reference arithmetic disagrees with the worked example");
    end
    $display("example: stream %0d group %0d queue %0d (egress %0d ingress %0d class %0d) offer %0d",
             STREAM, GROUP, QUEUE, EGRESS, INGRESS, CLASS, OFFER);
    $display("example: e2f %0d LSB, eligibility %h and %h", e2f, expected[0].eligibility,
             expected[1].eligibility);

    // Configuration
    monitoring = 1'b1;
    apb_write(REG_GROUP_MRT_BASE + APB_ADDR_W'(4 * GROUP), APB_DATA_W'(MRT));
    apb_write(REG_QMAP_BASE + APB_ADDR_W'(4 * KEY), (32'd1 << QMAP_VALID_BIT) | QUEUE);
    apb_write(REG_STREAM_RATE_LO, NS_PER_BIT[31:0]);
    apb_write(REG_STREAM_RATE_HI, 32'(NS_PER_BIT[RATE_W-1:32]));
    apb_write(REG_STREAM_BURST, 32'(BURST));
    apb_write(REG_STREAM_CONFIG, (32'd1 << CONFIG_ENABLE_BIT) | GROUP);

    // Local time stands still through the WRITE, so that its bucket start is exact
    jump_time(timestamp_t'(WRITE_TIME));
    time_step = '0;
    repeat (4) @(posedge clk);
    apb_write(REG_STREAM_COMMAND, (32'd1 << COMMAND_OP_LSB) | STREAM);
    repeat (4) @(posedge clk);
    time_step = TIME_STEP;
    expect_register(REG_STREAM_E2F_LO, "e2f low", e2f[31:0]);
    expect_register(REG_STREAM_E2F_HI, "e2f high", e2f[63:32]);

    // Frames, back to back once local time has passed the third arrival
    jump_time(timestamp_t'(arrival[FRAMES-1]));
    for (int unsigned f = 0; f < FRAMES; f++) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      in_valid = 1'b1;
      in_buffer = frame_buffer[f];
      in_length = FRAME_LENGTH;
      in_stream = STREAM_W'(STREAM);
      in_ingress_port = PORT_W'(INGRESS);
      in_egress_port = PORT_W'(EGRESS);
      in_class = 1'(CLASS);
      in_arrival_time = timestamp_t'(arrival[f]);
      waited = 0;
      do begin
        @(negedge clk);
        if (++waited > 100) fail($sformatf("frame %0d: in_ready stays low", f + 1));
      end while (in_ready !== 1'b1 && waited <= 100);
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    in_valid = 1'b0;

    // Frame 1 is due at once, frame 3 is released
    waited = 0;
    while ((offered[0] == 0 || released[2] == 0) && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    if (offered[0] == 0) fail("frame 1 is not offered");
    else if (offered_time[0] !== timestamp_t'(expected[0].eligibility)) begin
      fail($sformatf("frame 1 offered with eligibility time %h, expected %h", offered_time[0],
                     expected[0].eligibility));
    end
    if (released[2] == 0) fail("frame 3 is not released");
    if (offered[1] != 0) fail("frame 2 is offered before its eligibility time");

    // Fast forward to just before frame 2, then cross its eligibility time at the normal step
    time_step = FAST_STEP;
    while (at_or_before(64'(local_time) + 64'(FAST_STEP) + 64'd8 * TIME_STEP,
                        expected[1].eligibility)) begin
      @(negedge clk);
    end
    jump_time(timestamp_t'(expected[1].eligibility - 64'd4 * TIME_STEP));
    time_step = TIME_STEP;
    while (!at_or_before(expected[1].eligibility, 64'(local_time))) @(negedge clk);
    due_cycle = cycle;

    waited = 0;
    while (offered[1] == 0 && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    if (offered[1] == 0) begin
      fail("frame 2 is not offered");
    end else begin
      if (offered_time[1] !== timestamp_t'(expected[1].eligibility)) begin
        fail($sformatf("frame 2 offered with eligibility time %h, expected %h", offered_time[1],
                       expected[1].eligibility));
      end
      $display("example: frame 2 due in cycle %0d, offered in cycle %0d", due_cycle, offer_cycle[1]);
      if (offer_cycle[1] > due_cycle + 6) begin
        fail($sformatf("frame 2 offered %0d cycles after it fell due", offer_cycle[1] - due_cycle));
      end
    end

    // Counters after the frames
    repeat (16) @(negedge clk);
    apb_write(REG_STREAM_COMMAND, STREAM);
    expect_register(REG_STREAM_PASS, "pass counter", 32'd2);
    expect_register(REG_STREAM_DISCARD, "discard counter", 32'd1);
    apb_read(REG_STREAM_BUCKET_LO, low);
    apb_read(REG_STREAM_BUCKET_HI, high);
    if ({high[15:0], low} !== timestamp_t'(state.bucket)) begin
      fail($sformatf("bucket reads %h, expected %h", {high[15:0], low}, state.bucket));
    end
    expect_register(REG_COUNT_UNCONFIGURED, "unconfigured count", '0);
    expect_register(REG_COUNT_UNMAPPED, "unmapped count", '0);
    expect_register(REG_COUNT_ARRIVAL, "arrival count", '0);
    expect_register(REG_COUNT_POOL, "pool count", '0);
    expect_register(REG_STATUS, "status", '0);

    // Each frame seen once, on its own port
    for (int unsigned f = 0; f < FRAMES; f++) begin
      if (expected[f].keep && released[f] != 0) fail($sformatf("frame %0d released", f + 1));
      if (!expected[f].keep && offered[f] != 0) fail($sformatf("frame %0d offered", f + 1));
      if (offered[f] > 1) fail($sformatf("frame %0d offered in %0d cycles", f + 1, offered[f]));
      if (released[f] > 1) fail($sformatf("frame %0d released in %0d cycles", f + 1, released[f]));
    end
    monitoring = 1'b0;
  endtask

  initial begin
    int unsigned reset_errors;

    if (NUM_STREAMS <= STREAM) fail($sformatf("stream %0d is not in a netlist of %0d streams", STREAM, NUM_STREAMS));
    run_reset();
    reset_errors = errors;
    $display("reset from X: %0d checks failed", reset_errors);

    run_example();
    $display("worked example: %0d checks failed", errors - reset_errors);

    if (errors == 0) $display("TEST PASSED netlist");
    else $display("TEST FAILED netlist: %0d checks failed", errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAILED netlist: time-out after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

endmodule
