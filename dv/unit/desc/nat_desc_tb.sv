`timescale 1ps / 1ps
// Descriptor manager testbench with a reference queue per shaped queue
module nat_desc_tb;
  import nat_pkg::*;

  parameter int unsigned NUM_PORTS = 4;
  parameter int unsigned QUEUES_PER_PORT = 2;
  parameter int unsigned NUM_STREAMS = 4;
  parameter int unsigned NUM_DESCRIPTORS = 32;

  localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1);
  localparam int unsigned LANES = 2;
  localparam time PERIOD = 2084;
  localparam int unsigned INSTALL_BOUND = 64;
  localparam int unsigned QUIET_CYCLES = 12;

  typedef struct packed {
    buffer_t buffer;
    length_t length;
    logic [STREAM_W-1:0] stream;
    timestamp_t eligibility_time;
    epoch_t eligibility_epoch;
  } entry_t;

  // Clock, reset and local time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned now_ext = 64'h0000_7FFF_FF00_0000;

  always #(PERIOD / 2) clk = ~clk;

  nat_enqueue_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) enqueue_bus ();

  nat_head_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) head_bus ();

  nat_status_if #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) status_bus ();

  nat_power_if power_bus ();

  nat_desc #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enqueue(enqueue_bus),
      .head(head_bus),
      .status(status_bus),
      .power(power_bus)
  );

  // Test control
  string test_name = "random";
  int unsigned seed = 1;
  int unsigned errors = 0;
  string first_error = "";
  longint unsigned cycle_budget = 200000;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Reference state
  entry_t model_queue[NUM_QUEUES][$];
  bit installed[NUM_QUEUES];
  int unsigned install_wait[NUM_QUEUES];
  int unsigned enqueued_total = 0;
  int unsigned accepted_total = 0;
  int unsigned returned_total = 0;
  int unsigned installed_total = 0;
  int unsigned quiet = 0;
  int unsigned accepts_in_one_cycle_max = 0;
  logic [15:0] next_buffer = 16'h0100;

  // Driven values, applied one step after each rising edge
  logic drive_enqueue = 1'b0;
  entry_t drive_entry;
  logic [QUEUE_W-1:0] drive_queue = '0;
  logic [NUM_QUEUES-1:0] drive_accept = '0;
  logic drive_gate_force = 1'b0;
  logic [QUEUE_W-1:0] occupancy_probe = '0;

  always_comb begin
    enqueue_bus.valid = drive_enqueue;
    enqueue_bus.queue = drive_queue;
    enqueue_bus.buffer = drive_entry.buffer;
    enqueue_bus.length = drive_entry.length;
    enqueue_bus.stream = drive_entry.stream;
    enqueue_bus.eligibility_time = drive_entry.eligibility_time;
    enqueue_bus.eligibility_epoch = drive_entry.eligibility_epoch;
    head_bus.accept = drive_accept;
    status_bus.occupancy_queue = occupancy_probe;
    power_bus.now = now_ext[TIME_W-1:0];
    power_bus.now_epoch = now_ext[TIME_W+:EPOCH_W];
    power_bus.gate_force = drive_gate_force;
    power_bus.gate_enable = 1'b1;
    power_bus.gate_test = 1'b0;
    power_bus.sweep_interval = SWEEP_INTERVAL_RESET;
  end

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_queue[q].delete();
      installed[q] = 1'b0;
      install_wait[q] = 0;
    end
    enqueued_total = 0;
    accepted_total = 0;
    returned_total = 0;
  endfunction

  function automatic int unsigned model_occupancy(int unsigned queue);
    return model_queue[queue].size();
  endfunction

  function automatic int unsigned outstanding();
    return enqueued_total - returned_total;
  endfunction

  // Monitor: everything seen in the cycle that ends at this edge
  always @(posedge clk) begin
    logic [NUM_QUEUES-1:0] accept_seen;
    int unsigned accept_count;
    bit busy;
    cycle <= cycle + 1;
    busy = 1'b0;
    if (!rst_n) begin
      if (head_bus.install_valid != '0) fail("install while in reset");
      if (enqueue_bus.credit_return) fail("credit return while in reset");
    end else begin
      // Occupancy, compared only once the queues have been still for a while
      if (quiet >= QUIET_CYCLES && accepted_total == returned_total) begin
        if (status_bus.occupancy_count != COUNT_W'(model_occupancy(occupancy_probe)))
          fail($sformatf(
               "queue %0d occupancy: expected %0d, seen %0d",
               occupancy_probe,
               model_occupancy(
                   occupancy_probe
               ),
               status_bus.occupancy_count
               ));
      end

      // Enqueue first, so a same-cycle bypass install finds its entry
      if (enqueue_bus.valid) begin
        entry_t entry;
        entry.buffer = enqueue_bus.buffer;
        entry.length = enqueue_bus.length;
        entry.stream = enqueue_bus.stream;
        entry.eligibility_time = enqueue_bus.eligibility_time;
        entry.eligibility_epoch = enqueue_bus.eligibility_epoch;
        model_queue[enqueue_bus.queue].push_back(entry);
        enqueued_total++;
        busy = 1'b1;
      end

      // Installs, checked before this cycle's accepts
      if (head_bus.install_valid == 2'b11 && head_bus.install_queue[0] == head_bus.install_queue[1])
        fail($sformatf("both install lanes name queue %0d", head_bus.install_queue[0]));
      for (int lane = 0; lane < LANES; lane++) begin
        if (head_bus.install_valid[lane]) begin
          int unsigned q;
          entry_t seen;
          q = head_bus.install_queue[lane];
          seen.buffer = head_bus.install_buffer[lane];
          seen.length = head_bus.install_length[lane];
          seen.stream = head_bus.install_stream[lane];
          seen.eligibility_time = head_bus.install_time[lane];
          seen.eligibility_epoch = head_bus.install_epoch[lane];
          busy = 1'b1;
          installed_total++;
          if (q >= NUM_QUEUES) fail($sformatf("install names queue %0d", q));
          else if (installed[q])
            fail($sformatf(
                 "lane %0d installs queue %0d (buffer %h) over an unaccepted head",
                 lane,
                 q,
                 seen.buffer
                 ));
          else if (model_queue[q].size() == 0)
            fail($sformatf("lane %0d installs buffer %h into empty queue %0d", lane, seen.buffer, q
                 ));
          else if (seen != model_queue[q][0])
            fail($sformatf(
                 "queue %0d head: expected buffer %h length %0d stream %0d time %h epoch %h, seen buffer %h length %0d stream %0d time %h epoch %h",
                 q,
                 model_queue[q][0].buffer,
                 model_queue[q][0].length,
                 model_queue[q][0].stream,
                 model_queue[q][0].eligibility_time,
                 model_queue[q][0].eligibility_epoch,
                 seen.buffer,
                 seen.length,
                 seen.stream,
                 seen.eligibility_time,
                 seen.eligibility_epoch
                 ));
          else begin
            installed[q] = 1'b1;
            install_wait[q] = 0;
          end
        end
      end

      // Accepts free the head
      accept_seen  = head_bus.accept;
      accept_count = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (accept_seen[q]) begin
          accept_count++;
          busy = 1'b1;
          if (!installed[q]) fail($sformatf("testbench accepted queue %0d without a head", q));
          else begin
            installed[q] = 1'b0;
            void'(model_queue[q].pop_front());
            accepted_total++;
          end
        end
      end
      if (accept_count > accepts_in_one_cycle_max) accepts_in_one_cycle_max = accept_count;

      if (enqueue_bus.credit_return) begin
        returned_total++;
        busy = 1'b1;
        if (returned_total > accepted_total)
          fail($sformatf(
               "credit return %0d with only %0d heads accepted", returned_total, accepted_total));
      end

      // A waiting queue must get its head within the bound
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!installed[q] && model_queue[q].size() != 0) begin
          install_wait[q]++;
          if (install_wait[q] == INSTALL_BOUND)
            fail($sformatf(
                 "queue %0d holds %0d frames but no head after %0d cycles",
                 q,
                 model_queue[q].size(),
                 INSTALL_BOUND
                 ));
        end else begin
          install_wait[q] = 0;
        end
      end

      quiet = busy ? 0 : quiet + 1;
    end
  end

  // Free count of each bank against the descriptors the bank holds. The count steers
  // the bank choice only, so no port shows it; the check reads it inside the block.
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = NUM_DESCRIPTORS / BANKS;
  localparam int unsigned INDEX_W = $clog2(NUM_DESCRIPTORS);
  bit bank_check = 1'b0;
  int unsigned bank_held[BANKS];
  longint unsigned refill_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (bank_held[bank]) bank_held[bank] = 0;
    end else if (bank_check) begin
      // A release counts as free in the cycle it is registered
      if (dut.release_valid) bank_held[dut.release_index[INDEX_W-1]]--;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (dut.free_count[bank] != BANK_DEPTH - bank_held[bank])
          fail($sformatf(
               "bank %0d free count %0d, expected %0d",
               bank,
               dut.free_count[bank],
               BANK_DEPTH - bank_held[bank]
               ));
      end
      if (dut.free_read_in_flight != '0) refill_cycles++;
      if (dut.incoming_valid) bank_held[dut.allocate_bank]++;
    end
  end

  // Stimulus helpers
  task automatic step();
    @(posedge clk);
    #1;
    drive_enqueue = 1'b0;
    drive_accept = '0;
    occupancy_probe = QUEUE_W'((occupancy_probe + 1) % NUM_QUEUES);
    now_ext += 64'd136_532;
  endtask

  function automatic entry_t new_entry();
    entry_t entry;
    entry.buffer = next_buffer;
    next_buffer++;
    entry.length = LENGTH_W'($urandom_range(64, 16383));
    entry.stream = STREAM_W'($urandom_range(0, NUM_STREAMS - 1));
    entry.eligibility_time = {$urandom, $urandom} & {TIME_W{1'b1}};
    entry.eligibility_epoch = EPOCH_W'($urandom);
    return entry;
  endfunction

  // Drive one enqueue in the current cycle if a credit is free
  function automatic bit try_enqueue(int unsigned queue);
    if (outstanding() + (drive_enqueue ? 1 : 0) >= NUM_DESCRIPTORS) return 1'b0;
    drive_enqueue = 1'b1;
    drive_queue   = QUEUE_W'(queue);
    drive_entry   = new_entry();
    return 1'b1;
  endfunction

  // Accept installed heads, each with the given chance in percent
  function automatic void accept_random(int unsigned percent);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (installed[q] && $urandom_range(0, 99) < percent) drive_accept[q] = 1'b1;
    end
  endfunction

  function automatic bit all_drained();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (model_queue[q].size() != 0) return 1'b0;
    end
    return returned_total == enqueued_total;
  endfunction

  task automatic do_reset(int unsigned cycles);
    #1;
    rst_n = 1'b0;
    drive_enqueue = 1'b0;
    drive_accept = '0;
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    rst_n = 1'b1;
  endtask

  // Accept everything until every queue is empty and every credit is back
  task automatic drain(int unsigned percent);
    int unsigned budget = 20000;
    while (!all_drained() && budget != 0) begin
      accept_random(percent);
      step();
      budget--;
    end
    if (!all_drained())
      fail($sformatf(
           "drain incomplete: %0d enqueued, %0d accepted, %0d credits returned",
           enqueued_total,
           accepted_total,
           returned_total
           ));
    repeat (QUIET_CYCLES + 2 * NUM_QUEUES) step();
  endtask

  // Every queue reads empty and the pool holds every descriptor
  task automatic check_conservation();
    if (enqueued_total != returned_total)
      fail($sformatf(
           "conservation: %0d enqueued, %0d credits returned", enqueued_total, returned_total));
    if (accepted_total != enqueued_total)
      fail($sformatf("conservation: %0d enqueued, %0d accepted", enqueued_total, accepted_total));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      occupancy_probe = QUEUE_W'(q);
      #1;
      if (status_bus.occupancy_count != '0)
        fail($sformatf("queue %0d occupancy %0d after the drain", q, status_bus.occupancy_count));
    end
  endtask

  // Probe every queue within the current cycle
  task automatic check_all_occupancy(string where);
    logic [QUEUE_W-1:0] saved = occupancy_probe;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      occupancy_probe = QUEUE_W'(q);
      #1;
      if (status_bus.occupancy_count != COUNT_W'(model_occupancy(q)))
        fail($sformatf(
             "%s: queue %0d occupancy expected %0d, seen %0d",
             where,
             q,
             model_occupancy(
                 q
             ),
             status_bus.occupancy_count
             ));
    end
    occupancy_probe = saved;
  endtask

  task automatic wait_quiet();
    int unsigned budget = 2000;
    while (quiet < QUIET_CYCLES && budget != 0) begin
      step();
      budget--;
    end
  endtask

  // Tests
  task automatic test_random();
    for (int phase = 0; phase < 8; phase++) begin
      int unsigned enqueue_percent = $urandom_range(10, 100);
      int unsigned accept_percent = $urandom_range(5, 100);
      int unsigned hot_queue = $urandom_range(0, NUM_QUEUES - 1);
      int unsigned hot_percent = $urandom_range(0, 90);
      drive_gate_force = 1'(phase % 2);
      repeat (1500) begin
        if ($urandom_range(0, 99) < enqueue_percent)
          void'(try_enqueue(
              ($urandom_range(0, 99) < hot_percent) ? hot_queue : $urandom_range(0, NUM_QUEUES - 1)
          ));
        accept_random(accept_percent);
        step();
      end
    end
    drain(60);
    check_conservation();
  endtask

  // An enqueue at every cycle offset around the dequeue of a one- and two-frame queue
  task automatic test_dr1();
    for (int depth = 1; depth <= 2; depth++) begin
      for (int offset = -4; offset <= 6; offset++) begin
        for (int other = 0; other < 2; other++) begin
          int unsigned q = $urandom_range(0, NUM_QUEUES - 1);
          int unsigned start;
          int unsigned accept_at;
          int unsigned enqueue_at;
          for (int n = 0; n < depth; n++) begin
            void'(try_enqueue(q));
            step();
          end
          wait_quiet();
          if (!installed[q]) fail($sformatf("dr1 depth %0d: queue %0d has no head", depth, q));
          accept_at  = 4;
          enqueue_at = 4 + offset;
          for (int t = 0; t <= 10; t++) begin
            if (t == accept_at && installed[q]) drive_accept[q] = 1'b1;
            if (t == enqueue_at) void'(try_enqueue(q));
            // A second queue working in the same cycles
            if (other == 1 && t == accept_at) void'(try_enqueue((q + 1) % NUM_QUEUES));
            step();
          end
          drain(100);
        end
      end
    end
    check_conservation();
  endtask

  // One queue held at depth one to two, at line rate
  task automatic test_single_queue();
    int unsigned q = $urandom_range(0, NUM_QUEUES - 1);
    repeat (4000) begin
      if (model_queue[q].size() < 2 && $urandom_range(0, 99) < 70) void'(try_enqueue(q));
      accept_random(100);
      step();
    end
    drain(100);
    check_conservation();
  endtask

  // Every installed head accepted in one cycle, again and again
  task automatic test_dr7();
    for (int round = 0; round < 6; round++) begin
      int unsigned per_queue = NUM_DESCRIPTORS / NUM_QUEUES;
      for (int n = 0; n < per_queue; n++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          void'(try_enqueue(q));
          step();
        end
      end
      wait_quiet();
      while (!all_drained()) begin
        bit all_up = 1'b1;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (model_queue[q].size() != 0 && !installed[q]) all_up = 1'b0;
        end
        // Either wait for a full set of heads or fire whatever is there
        if (all_up || round % 2 == 1) accept_random(100);
        step();
        if (cycle > cycle_budget) break;
      end
      repeat (QUIET_CYCLES) step();
    end
    // A transferred frame leaves the occupancy within NUM_QUEUES + 8 cycles
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < NUM_DESCRIPTORS / NUM_QUEUES; n++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          void'(try_enqueue(q));
          step();
        end
      end
      wait_quiet();
      accept_random(100);
      repeat (NUM_QUEUES + 8) step();
      check_all_occupancy("occupancy bound after accepts");
      drain(100);
    end
    if (accepts_in_one_cycle_max < NUM_QUEUES)
      fail($sformatf("dr7 stimulus reached only %0d accepts in one cycle", accepts_in_one_cycle_max
           ));
    check_conservation();
  endtask

  // The pool emptied completely, then drained, twice
  task automatic test_pool();
    for (int round = 0; round < 3; round++) begin
      while (outstanding() < NUM_DESCRIPTORS) begin
        void'(try_enqueue($urandom_range(0, NUM_QUEUES - 1)));
        step();
      end
      repeat (20) step();
      drain(round == 0 ? 100 : 30);
    end
    check_conservation();
  endtask

  // Reset alone in mid-traffic, then an enqueue in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      repeat ($urandom_range(
          50, 400
      )) begin
        if ($urandom_range(0, 99) < 60) void'(try_enqueue($urandom_range(0, NUM_QUEUES - 1)));
        accept_random(30);
        step();
      end
      do_reset($urandom_range(1, 5));
      void'(try_enqueue($urandom_range(0, NUM_QUEUES - 1)));
      accept_random(100);
      step();
      repeat (200) begin
        if ($urandom_range(0, 99) < 50) void'(try_enqueue($urandom_range(0, NUM_QUEUES - 1)));
        accept_random(50);
        step();
      end
    end
    drain(50);
    check_conservation();
  endtask

  // Bank free counts every cycle, with the free lists spilling into RAM and refilling
  task automatic test_bank_free();
    bank_check = 1'b1;
    for (int round = 0; round < 4; round++) begin
      while (outstanding() < NUM_DESCRIPTORS) begin
        void'(try_enqueue($urandom_range(0, NUM_QUEUES - 1)));
        accept_random(10);
        step();
      end
      drain(round % 2 == 0 ? 100 : 20);
      repeat (1000) begin
        if ($urandom_range(0, 99) < 70) void'(try_enqueue($urandom_range(0, NUM_QUEUES - 1)));
        accept_random(40);
        step();
      end
      drain(60);
    end
    check_conservation();
    if (refill_cycles == 0) fail("no free-list refill from RAM was ever in flight");
    bank_check = 1'b0;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > cycle_budget) begin
      $display("TEST FAILED %s: watchdog", test_name);
      $error("watchdog");
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model_reset();
    drive_entry = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // One process, and so one coroutine of the coverage build, for each test
    // verilog_format: off
    case (test_name)
      "desc_random": fork test_random(); join
      "desc_dr1": fork test_dr1(); join
      "desc_single_queue": fork test_single_queue(); join
      "desc_dr7": fork test_dr7(); join
      "desc_pool": fork test_pool(); join
      "desc_reset": fork test_reset(); join
      "desc_bank_free": fork test_bank_free(); join
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    // verilog_format: on
    if (installed_total == 0) fail("no head was ever installed");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
