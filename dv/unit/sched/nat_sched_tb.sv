`timescale 1ps / 1ps
// Scheduler and group state testbench, checked against a one-token-at-a-time reference
module nat_sched_tb;
  import nat_pkg::*;
  import nat_sched_ref_pkg::*;

  parameter int unsigned NUM_PORTS = 2;
  parameter int unsigned QUEUES_PER_PORT = 2;
  parameter int unsigned NUM_STREAMS = 4;
  parameter int unsigned NUM_GROUPS = 2;
  parameter int unsigned NUM_DESCRIPTORS = 16;

  localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int unsigned PORT_W = width_of(NUM_PORTS);
  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam int unsigned GROUP_W = width_of(NUM_GROUPS);
  localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1);
  localparam int unsigned NUM_KEYS = 2 ** (2 * PORT_W + 1);
  localparam time PERIOD = 2084;
  localparam int unsigned COMMAND_BOUND = 256;
  localparam int unsigned SETTLE_CYCLES = 40;
  localparam longint unsigned TIME_RANGE = 64'd1 << 48;
  localparam longint unsigned WINDOW = 64'd1 << 40;
  localparam longint unsigned NS = 64'd1 << 16;
  localparam longint unsigned RATE_ONE_NS = 64'd1 << 24;

  typedef relay_types#(STREAM_W, PORT_W)::descriptor_t descriptor_t;

  typedef struct {
    int unsigned at;
    logic [15:0] buffer;
    int unsigned length;
    int unsigned stream;
    int unsigned ingress;
    int unsigned egress;
    bit class_bit;
    longint unsigned arrival;
    longint unsigned accept_cycle;
  } frame_item_t;

  typedef struct {
    int unsigned at;
    logic [1:0] op;
    int unsigned stream;
    longint unsigned rate;
    longint unsigned burst;
    int unsigned group;
    bit enable;
    longint unsigned accept_cycle;
    longint unsigned response_cycle;
    bit responded;
    bit response_configured;
    bit response_enable;
    int unsigned response_group;
    longint unsigned response_rate;
    longint unsigned response_burst;
    longint unsigned response_e2f;
    longint unsigned response_bucket;
    int unsigned response_pass;
    int unsigned response_discard;
  } command_item_t;

  typedef struct {
    int unsigned at;
    int unsigned stream;
    bit urgent;
    longint unsigned accept_cycle;
  } sweep_item_t;

  typedef struct {
    int unsigned queue;
    int unsigned buffer;
    int unsigned length;
    int unsigned stream;
    longint unsigned eligibility_time;
    int unsigned eligibility_epoch;
    longint unsigned cycle;
  } enqueue_seen_t;

  typedef struct {
    int unsigned buffer;
    longint unsigned cycle;
  } release_seen_t;

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned now_ext = 0;

  always #(PERIOD / 2) clk = ~clk;

  // Ingress and release
  logic in_valid = 1'b0;
  logic in_ready;
  descriptor_t in_descriptor = '0;
  logic release_valid;
  logic release_ready = 1'b1;
  buffer_t release_buffer;

  nat_stream_cmd_if #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (NUM_GROUPS)
  ) stream_cmd_bus ();

  nat_tables_if #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_GROUPS(NUM_GROUPS)
  ) tables_bus ();

  nat_status_if #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) status_bus ();

  nat_power_if power_bus ();

  nat_sweep_if #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (NUM_GROUPS)
  ) sweep_bus ();

  nat_group_if #(.NUM_GROUPS(NUM_GROUPS)) group_bus ();

  nat_enqueue_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) enqueue_bus ();

  nat_sched #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_descriptor(in_descriptor),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer),
      .stream_cmd(stream_cmd_bus),
      .tables(tables_bus),
      .status(status_bus),
      .sweep(sweep_bus),
      .group(group_bus),
      .enqueue(enqueue_bus),
      .power(power_bus)
  );

  nat_group #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_group (
      .clk  (clk),
      .rst_n(rst_n),
      .group(group_bus),
      .power(power_bus)
  );

  // Test control
  string test_name = "sched_random";
  bit verbose = 1'b0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  string first_error = "";
  longint unsigned cycle_budget = 400000;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Tables served by the testbench in place of the registers
  bit qmap_valid[NUM_KEYS];
  int unsigned qmap_queue[NUM_KEYS];
  longint unsigned group_mrt[NUM_GROUPS];
  logic qmap_changed = 1'b0;
  logic request_valid = 1'b0;
  command_item_t request_item;
  logic sweep_valid = 1'b0;
  sweep_item_t sweep_item;
  logic credit_return = 1'b0;
  logic gate_force = 1'b0;

  function automatic int unsigned key_of(int unsigned egress, int unsigned ingress, bit class_bit);
    return (egress << (PORT_W + 1)) | (ingress << 1) | class_bit;
  endfunction

  always_comb begin
    int unsigned key;
    key = key_of(tables_bus.qmap_egress, tables_bus.qmap_ingress, tables_bus.qmap_class);
    tables_bus.qmap_hit = qmap_valid[key];
    tables_bus.qmap_queue = QUEUE_W'(qmap_queue[key]);
    tables_bus.mrt_value = mrt_t'(group_mrt[tables_bus.mrt_group]);
    tables_bus.queue_class = '0;
    status_bus.qmap_changed = qmap_changed;
    status_bus.occupancy_queue = '0;
    power_bus.now = now_ext[TIME_W-1:0];
    power_bus.now_epoch = now_ext[TIME_W+:EPOCH_W];
    power_bus.gate_force = gate_force;
    power_bus.gate_enable = 1'b1;
    power_bus.gate_test = 1'b0;
    power_bus.sweep_interval = SWEEP_INTERVAL_RESET;
    stream_cmd_bus.request_valid = request_valid;
    stream_cmd_bus.request_op = stream_op_e'(request_item.op);
    stream_cmd_bus.request_stream = STREAM_W'(request_item.stream);
    stream_cmd_bus.request_rate = rate_t'(request_item.rate);
    stream_cmd_bus.request_burst = burst_t'(request_item.burst);
    stream_cmd_bus.request_e2f =
        e2f_t'(sched_ref::empty_to_full(request_item.burst, request_item.rate));
    stream_cmd_bus.request_group = GROUP_W'(request_item.group);
    stream_cmd_bus.request_enable = request_item.enable;
    sweep_bus.valid = sweep_valid;
    sweep_bus.urgent = sweep_item.urgent;
    sweep_bus.stream = STREAM_W'(sweep_item.stream);
    sweep_bus.group = GROUP_W'(sweep_item.stream % NUM_GROUPS);
    enqueue_bus.credit_return = credit_return;
  end

  // Records of the current burst
  frame_item_t frames_seen[$];
  command_item_t commands_seen[$];
  sweep_item_t sweeps_seen[$];
  bit op_is_command[$];
  int unsigned op_index[$];
  enqueue_seen_t enqueues_seen[$];
  release_seen_t releases_seen[$];
  int unsigned pulses_unconfigured = 0;
  int unsigned pulses_unmapped = 0;
  int unsigned pulses_arrival = 0;
  int unsigned pulses_pool = 0;
  int unsigned frames_accepted = 0;
  int unsigned commands_accepted = 0;
  int unsigned sweeps_accepted = 0;
  int unsigned outputs_seen = 0;
  int unsigned responses_seen = 0;
  longint unsigned last_activity = 0;
  frame_item_t frame_current;
  bit release_hold = 1'b0;
  buffer_t release_held_buffer;
  int unsigned in_ready_low_cycles = 0;
  int unsigned settled_low_cycles = 0;
  longint unsigned last_accept_cycle = 0;
  longint unsigned reset_release_cycle = 0;
  bit release_pressure = 1'b0;
  int unsigned command_gap = 0;

  // Monitor of every port, sampled at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (in_ready) fail("in_ready high in reset");
      if (release_valid) fail("release_valid high in reset");
      if (enqueue_bus.valid) fail("enqueue valid in reset");
      if (stream_cmd_bus.request_ready) fail("request_ready high in reset");
      if (stream_cmd_bus.response_valid) fail("response_valid high in reset");
      if (sweep_bus.ready) fail("sweep ready high in reset");
      release_hold = 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        frame_item_t item;
        item = frame_current;
        item.accept_cycle = cycle;
        frames_seen.push_back(item);
        frames_accepted++;
        last_accept_cycle = cycle;
        last_activity = cycle;
      end
      if (in_valid && !in_ready) in_ready_low_cycles++;

      if (request_valid && stream_cmd_bus.request_ready) begin
        command_item_t item;
        item = request_item;
        item.accept_cycle = cycle;
        item.responded = 1'b0;
        commands_seen.push_back(item);
        op_is_command.push_back(1'b1);
        op_index.push_back(commands_seen.size() - 1);
        commands_accepted++;
        last_activity = cycle;
      end
      if (stream_cmd_bus.response_valid) begin
        int found;
        found = -1;
        foreach (commands_seen[i]) begin
          if (found < 0 && !commands_seen[i].responded) found = i;
        end
        if (found < 0) fail("response without an accepted command");
        else begin
          command_item_t item;
          item = commands_seen[found];
          item.responded = 1'b1;
          item.response_cycle = cycle;
          item.response_configured = stream_cmd_bus.response_configured;
          item.response_enable = stream_cmd_bus.response_enable;
          item.response_group = stream_cmd_bus.response_group;
          item.response_rate = stream_cmd_bus.response_rate;
          item.response_burst = stream_cmd_bus.response_burst;
          item.response_e2f = stream_cmd_bus.response_e2f;
          item.response_bucket = stream_cmd_bus.response_bucket;
          item.response_pass = stream_cmd_bus.response_pass;
          item.response_discard = stream_cmd_bus.response_discard;
          commands_seen[found] = item;
        end
        responses_seen++;
        last_activity = cycle;
      end

      if (sweep_valid && sweep_bus.ready) begin
        sweep_item_t item;
        item = sweep_item;
        item.accept_cycle = cycle;
        sweeps_seen.push_back(item);
        op_is_command.push_back(1'b0);
        op_index.push_back(sweeps_seen.size() - 1);
        sweeps_accepted++;
        last_activity = cycle;
      end

      if (enqueue_bus.valid) begin
        enqueue_seen_t seen;
        seen.queue = enqueue_bus.queue;
        seen.buffer = enqueue_bus.buffer;
        seen.length = enqueue_bus.length;
        seen.stream = enqueue_bus.stream;
        seen.eligibility_time = enqueue_bus.eligibility_time;
        seen.eligibility_epoch = enqueue_bus.eligibility_epoch;
        seen.cycle = cycle;
        enqueues_seen.push_back(seen);
        outputs_seen++;
        last_activity = cycle;
      end

      // Release: held stable until taken
      if (release_hold && (!release_valid || release_buffer != release_held_buffer))
        fail("release_valid fell or release_buffer changed before the transfer");
      release_hold = release_valid && !release_ready;
      release_held_buffer = release_buffer;
      if (release_valid && release_ready) begin
        release_seen_t seen;
        seen.buffer = release_buffer;
        seen.cycle  = cycle;
        releases_seen.push_back(seen);
        outputs_seen++;
        last_activity = cycle;
      end

      if (status_bus.count_unconfigured) pulses_unconfigured++;
      if (status_bus.count_unmapped) pulses_unmapped++;
      if (status_bus.count_arrival) pulses_arrival++;
      if (status_bus.count_pool) pulses_pool++;
      if (!status_bus.lookups_settled) settled_low_cycles++;
    end
  end

  // Reference and its bookkeeping
  sched_ref model;
  longint unsigned credits_returned_total = 0;
  longint unsigned kept_total = 0;
  int unsigned expected_unconfigured = 0;
  int unsigned expected_unmapped = 0;
  int unsigned expected_arrival = 0;
  int unsigned expected_pool = 0;
  int unsigned outcome_count[8];
  int unsigned bursts_checked = 0;
  logic [15:0] next_buffer = 16'h0010;

  // Stimulus of the next burst
  frame_item_t plan_frames[$];
  command_item_t plan_commands[$];
  sweep_item_t plan_sweeps[$];
  longint unsigned burst_start = 0;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_until(int unsigned offset);
    while (cycle < burst_start + offset) step();
  endtask

  task automatic drive_frames();
    foreach (plan_frames[i]) begin
      int unsigned target;
      wait_until(plan_frames[i].at);
      frame_current = plan_frames[i];
      in_descriptor.buffer = plan_frames[i].buffer;
      in_descriptor.length = LENGTH_W'(plan_frames[i].length);
      in_descriptor.stream = STREAM_W'(plan_frames[i].stream);
      in_descriptor.ingress_port = PORT_W'(plan_frames[i].ingress);
      in_descriptor.egress_port = PORT_W'(plan_frames[i].egress);
      in_descriptor.class_bit = plan_frames[i].class_bit;
      in_descriptor.arrival_time = timestamp_t'(plan_frames[i].arrival);
      in_valid = 1'b1;
      target = frames_accepted + 1;
      while (frames_accepted != target) step();
      in_valid = 1'b0;
    end
  endtask

  task automatic drive_commands();
    foreach (plan_commands[i]) begin
      int unsigned target;
      longint unsigned started;
      wait_until(plan_commands[i].at);
      request_item = plan_commands[i];
      request_valid = 1'b1;
      target = commands_accepted + 1;
      started = cycle;
      while (commands_accepted != target) step();
      request_valid = 1'b0;
      target = responses_seen + 1;
      while (responses_seen != target && cycle < started + 4 * COMMAND_BOUND) step();
      if (responses_seen != target)
        fail($sformatf(
             "stream command %0d on stream %0d: no response",
             plan_commands[i].op,
             plan_commands[i].stream
             ));
      else if (cycle > started + COMMAND_BOUND)
        fail($sformatf("stream command took %0d cycles", cycle - started));
      // A gap after the response exposes any second response of the same command
      repeat (command_gap) step();
    end
  endtask

  task automatic drive_sweeps();
    foreach (plan_sweeps[i]) begin
      int unsigned target;
      wait_until(plan_sweeps[i].at);
      sweep_item = plan_sweeps[i];
      sweep_valid = 1'b1;
      target = sweeps_accepted + 1;
      while (sweeps_accepted != target) step();
      sweep_valid = 1'b0;
    end
  endtask

  // Run the planned burst, wait for every outcome and check it against the reference
  task automatic run_burst();
    int unsigned budget;
    int unsigned frames_before;
    int unsigned commands_before;
    frames_before = frames_accepted;
    commands_before = responses_seen;
    burst_start = cycle;
    fork
      drive_frames();
      drive_commands();
      drive_sweeps();
    join
    budget = 4000;
    while (budget != 0 && (outputs_seen != frames_accepted || cycle < last_activity + SETTLE_CYCLES))
    begin
      step();
      budget--;
    end
    if (outputs_seen != frames_accepted)
      fail($sformatf("%0d frames accepted, %0d enqueued or released", frames_accepted, outputs_seen
           ));
    check_burst();
    plan_frames.delete();
    plan_commands.delete();
    plan_sweeps.delete();
  endtask

  function automatic longint unsigned release_cycle_of(int unsigned buffer);
    foreach (releases_seen[i]) begin
      if (releases_seen[i].buffer == buffer) return releases_seen[i].cycle;
    end
    return 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  function automatic void apply_op(int unsigned op);
    if (op_is_command[op]) begin
      command_item_t item = commands_seen[op_index[op]];
      stream_row_t   row;
      case (item.op)
        STREAM_OP_WRITE:
        model.write(item.stream, item.rate, item.burst, item.group, item.enable, xtime_t'(now_ext));
        STREAM_OP_ENABLE: model.set_enable(item.stream, 1'b1);
        STREAM_OP_DISABLE: model.set_enable(item.stream, 1'b0);
        default: ;
      endcase
      row = model.read(item.stream);
      if (!item.responded) return;
      if (item.response_configured != row.configured)
        fail($sformatf(
             "command %0d stream %0d: configured expected %0d, seen %0d",
             item.op,
             item.stream,
             row.configured,
             item.response_configured
             ));
      if (item.op == STREAM_OP_READ) begin
        if (item.response_enable != row.enable ||
            (row.configured && item.response_group != row.group) ||
            item.response_rate != row.rate || item.response_burst != row.burst ||
            item.response_e2f != row.e2f ||
            item.response_bucket != (uword_t'(row.bucket) & (TIME_RANGE - 1)) ||
            item.response_pass != row.pass || item.response_discard != row.discard)
          fail($sformatf(
               "READ stream %0d: expected en %0d grp %0d rate %0d burst %0d e2f %0d B %h pass %0d discard %0d, seen en %0d grp %0d rate %0d burst %0d e2f %0d B %h pass %0d discard %0d",
               item.stream,
               row.enable,
               row.group,
               row.rate,
               row.burst,
               row.e2f,
               uword_t'(row.bucket) & (TIME_RANGE - 1),
               row.pass,
               row.discard,
               item.response_enable,
               item.response_group,
               item.response_rate,
               item.response_burst,
               item.response_e2f,
               item.response_bucket,
               item.response_pass,
               item.response_discard
               ));
      end
    end else begin
      sweep_item_t item = sweeps_seen[op_index[op]];
      model.sweep(item.stream, item.stream % NUM_GROUPS, xtime_t'(now_ext));
    end
  endfunction

  // Burst records, printed with +VERBOSE
  function automatic void dump_burst();
    foreach (frames_seen[i])
    $display(
        "  frame buffer %h stream %0d length %0d key %0d arrival %h accepted %0d",
        frames_seen[i].buffer,
        frames_seen[i].stream,
        frames_seen[i].length,
        key_of(
            frames_seen[i].egress, frames_seen[i].ingress, frames_seen[i].class_bit
        ),
        frames_seen[i].arrival,
        frames_seen[i].accept_cycle
    );
    foreach (commands_seen[i])
    $display(
        "  command op %0d stream %0d rate %0d burst %0d group %0d enable %0d accepted %0d response %0d (%0d)",
        commands_seen[i].op,
        commands_seen[i].stream,
        commands_seen[i].rate,
        commands_seen[i].burst,
        commands_seen[i].group,
        commands_seen[i].enable,
        commands_seen[i].accept_cycle,
        commands_seen[i].response_cycle,
        commands_seen[i].responded
    );
    foreach (sweeps_seen[i])
    $display("  sweep stream %0d accepted %0d", sweeps_seen[i].stream, sweeps_seen[i].accept_cycle);
    foreach (enqueues_seen[i])
    $display(
        "  enqueue buffer %h queue %0d E %h epoch %h at %0d",
        enqueues_seen[i].buffer,
        enqueues_seen[i].queue,
        enqueues_seen[i].eligibility_time,
        enqueues_seen[i].eligibility_epoch,
        enqueues_seen[i].cycle
    );
    foreach (releases_seen[i])
    $display("  release buffer %h at %0d", releases_seen[i].buffer, releases_seen[i].cycle);
  endfunction

  // Merge frames and commands the way the outputs show, then compare
  function automatic void check_burst();
    int unsigned next_op = 0;
    int unsigned next_enqueue = 0;
    int unsigned errors_before = errors;
    if (verbose) begin
      $display("burst %0d at cycle %0d, now %h", bursts_checked, cycle, now_ext);
      dump_burst();
    end
    foreach (frames_seen[f]) begin
      frame_item_t item = frames_seen[f];
      verdict_t verdict;
      int unsigned key = key_of(item.egress, item.ingress, item.class_bit);
      int unsigned group_of_stream;
      // The frame's own outcome on the ports places it after every command of its
      // stream that completed earlier
      begin
        longint unsigned output_cycle = release_cycle_of(item.buffer);
        int last_forced = -1;
        // Copies share a buffer, so the earliest outcome of that buffer is this copy's
        if (next_enqueue < enqueues_seen.size() && enqueues_seen[next_enqueue].buffer == item.buffer &&
            enqueues_seen[next_enqueue].cycle < output_cycle)
          output_cycle = enqueues_seen[next_enqueue].cycle;
        for (int op = next_op; op < op_is_command.size(); op++) begin
          if (op_is_command[op]) begin
            command_item_t command = commands_seen[op_index[op]];
            if (command.stream == item.stream && command.responded &&
                command.response_cycle < output_cycle)
              last_forced = op;
          end
        end
        while (int'(next_op) <= last_forced) begin
          apply_op(next_op);
          next_op++;
        end
      end
      group_of_stream = (item.stream < NUM_STREAMS) ? model.rows[item.stream].group : 0;
      verdict = model.frame(
          item.stream,
          item.buffer,
          item.length,
          item.arrival,
          qmap_valid[key],
          qmap_queue[key],
          group_mrt[group_of_stream],
          xtime_t'(now_ext)
      );

      outcome_count[verdict.outcome]++;
      if (verdict.outcome == OUTCOME_KEPT) begin
        kept_total++;
        if (next_enqueue >= enqueues_seen.size())
          fail($sformatf(
               "frame buffer %h stream %0d: expected enqueue to queue %0d at %h, none seen",
               item.buffer,
               item.stream,
               verdict.queue,
               uword_t'(verdict.eligibility) & (TIME_RANGE - 1)
               ));
        else begin
          enqueue_seen_t seen = enqueues_seen[next_enqueue];
          longint unsigned expected_time = uword_t'(verdict.eligibility) & (TIME_RANGE - 1);
          int unsigned expected_epoch = int'((uword_t'(verdict.eligibility) >> 48) & 16'hFFFF);
          if (seen.queue != verdict.queue || seen.buffer != item.buffer ||
              seen.length != item.length || seen.stream != item.stream ||
              seen.eligibility_time != expected_time || seen.eligibility_epoch != expected_epoch)
            fail($sformatf(
                 "frame buffer %h stream %0d length %0d arrival %h: expected enqueue q%0d E %h epoch %h, seen q%0d buffer %h length %0d stream %0d E %h epoch %h",
                 item.buffer,
                 item.stream,
                 item.length,
                 item.arrival,
                 verdict.queue,
                 expected_time,
                 expected_epoch,
                 seen.queue,
                 seen.buffer,
                 seen.length,
                 seen.stream,
                 seen.eligibility_time,
                 seen.eligibility_epoch
                 ));
          next_enqueue++;
        end
      end else begin
        int found = -1;
        foreach (releases_seen[r]) begin
          if (found < 0 && releases_seen[r].buffer == item.buffer) found = r;
        end
        if (found < 0)
          fail($sformatf(
               "frame buffer %h stream %0d arrival %h: expected release (outcome %s), none seen",
               item.buffer,
               item.stream,
               item.arrival,
               verdict.outcome.name()
               ));
        else releases_seen.delete(found);
      end
    end
    while (next_op < op_is_command.size()) begin
      apply_op(next_op);
      next_op++;
    end
    for (int i = next_enqueue; i < enqueues_seen.size(); i++)
    fail($sformatf(
         "unexpected enqueue of buffer %h to queue %0d",
         enqueues_seen[i].buffer,
         enqueues_seen[i].queue
         ));
    foreach (releases_seen[i])
    fail($sformatf("unexpected release of buffer %h", releases_seen[i].buffer));
    foreach (commands_seen[i]) begin
      if (!commands_seen[i].responded) fail("command without a response");
    end

    // Counter events, credits and settling
    if (pulses_unconfigured != model.count_unconfigured)
      fail($sformatf(
           "unconfigured events: expected %0d, seen %0d",
           model.count_unconfigured,
           pulses_unconfigured
           ));
    if (pulses_unmapped != model.count_unmapped)
      fail($sformatf(
           "unmapped events: expected %0d, seen %0d", model.count_unmapped, pulses_unmapped));
    if (pulses_arrival != model.count_arrival)
      fail($sformatf("arrival events: expected %0d, seen %0d", model.count_arrival, pulses_arrival
           ));
    if (pulses_pool != model.count_pool)
      fail($sformatf("pool events: expected %0d, seen %0d", model.count_pool, pulses_pool));
    if (status_bus.pool_free != COUNT_W'(model.credits))
      fail($sformatf("pool_free: expected %0d, seen %0d", model.credits, status_bus.pool_free));
    if (!status_bus.lookups_settled) fail("lookups_settled low while idle");

    frames_seen.delete();
    commands_seen.delete();
    sweeps_seen.delete();
    op_is_command.delete();
    op_index.delete();
    enqueues_seen.delete();
    releases_seen.delete();
    bursts_checked++;
  endfunction

  // Stimulus building blocks
  function automatic void plan_frame(int unsigned at, int unsigned stream, int unsigned length,
                                     longint unsigned arrival, int unsigned key = 0,
                                     bit copy = 1'b0);
    frame_item_t item;
    item.at = at;
    if (copy && plan_frames.size() != 0) item.buffer = plan_frames[$].buffer;
    else begin
      item.buffer = next_buffer;
      next_buffer++;
    end
    item.length = length;
    item.stream = stream;
    item.class_bit = key[0];
    item.ingress = (key >> 1) & ((1 << PORT_W) - 1);
    item.egress = key >> (PORT_W + 1);
    item.arrival = arrival & (TIME_RANGE - 1);
    plan_frames.push_back(item);
  endfunction

  function automatic void plan_command(int unsigned at, stream_op_e op, int unsigned stream,
                                       longint unsigned rate = 0, longint unsigned burst = 0,
                                       int unsigned group = 0, bit enable = 1'b1);
    command_item_t item;
    item = '{default: 0};
    item.at = at;
    item.op = op;
    item.stream = stream;
    item.rate = rate;
    item.burst = burst;
    item.group = group;
    item.enable = enable;
    plan_commands.push_back(item);
  endfunction

  function automatic void plan_sweep(int unsigned at, int unsigned stream, bit urgent = 1'b0);
    sweep_item_t item;
    item.at = at;
    item.stream = stream;
    item.urgent = urgent;
    item.accept_cycle = 0;
    plan_sweeps.push_back(item);
  endfunction

  function automatic longint unsigned ago(longint unsigned lsb);
    return (now_ext - lsb) & (TIME_RANGE - 1);
  endfunction

  function automatic int unsigned random_mapped_key();
    int unsigned keys[$];
    for (int k = 0; k < NUM_KEYS; k++) if (qmap_valid[k]) keys.push_back(k);
    if (keys.size() == 0) return $urandom_range(0, NUM_KEYS - 1);
    return keys[$urandom_range(0, keys.size()-1)];
  endfunction

  // A valid queue map: one key per queue, each queue on its key's egress port
  task automatic random_qmap(int unsigned unmapped_percent);
    bit owned[NUM_QUEUES];
    for (int k = 0; k < NUM_KEYS; k++) begin
      int unsigned egress = k >> (PORT_W + 1);
      int unsigned ingress = (k >> 1) & ((1 << PORT_W) - 1);
      qmap_valid[k] = 1'b0;
      if (egress < NUM_PORTS && ingress < NUM_PORTS && $urandom_range(
              0, 99
          ) >= unmapped_percent) begin
        for (int n = 0; n < QUEUES_PER_PORT; n++) begin
          int unsigned q = egress * QUEUES_PER_PORT + n;
          if (!qmap_valid[k] && !owned[q]) begin
            owned[q] = 1'b1;
            qmap_valid[k] = 1'b1;
            qmap_queue[k] = q;
          end
        end
      end
    end
    // The map changes only while the pipeline is idle, so every lookup settles at once
    qmap_changed = 1'b1;
    step();
    qmap_changed = 1'b0;
    settled_low_cycles = 0;
    repeat (64) step();
    if (!status_bus.lookups_settled)
      fail("lookups_settled still low 64 cycles after a qmap change");
  endtask

  task automatic return_credits(int unsigned count);
    repeat (count) begin
      if (credits_returned_total < kept_total) begin
        credit_return = 1'b1;
        step();
        credit_return = 1'b0;
        credits_returned_total++;
        model.credits++;
      end
    end
    repeat (4) step();
  endtask

  // Advance local time between bursts, sweeping every stream often enough
  longint unsigned advanced_since_sweep = 0;

  task automatic advance_time(longint unsigned lsb);
    if (advanced_since_sweep + lsb > (64'd1 << 44)) begin
      for (int s = 0; s < NUM_STREAMS; s++) plan_sweep(2 * s, s, s % 2);
      run_burst();
      advanced_since_sweep = 0;
    end
    now_ext += lsb;
    advanced_since_sweep += lsb;
    step();
  endtask

  function automatic longint unsigned random_rate();
    case ($urandom_range(
        0, 3
    ))
      0: return RATE_ONE_NS / 10 + $urandom_range(0, 1000);
      1: return RATE_ONE_NS * $urandom_range(1, 8) + $urandom_range(0, 1 << 20);
      2: return RATE_ONE_NS * $urandom_range(10, 500);
      default: return uword_t'($urandom_range(1, 32'hFFFF_FFFF)) + 1;
    endcase
  endfunction

  function automatic longint unsigned random_burst(longint unsigned rate);
    longint unsigned burst = 8 * $urandom_range(64, 4000);
    while (sched_ref::empty_to_full(burst, rate) > (64'd1 << 45)) burst = burst / 2;
    return burst;
  endfunction

  function automatic void plan_write(int unsigned at, int unsigned stream);
    longint unsigned rate = random_rate();
    plan_command(at, STREAM_OP_WRITE, stream, rate, random_burst(rate), $urandom_range(
                 0, NUM_GROUPS - 1), $urandom_range(0, 9) != 0);
  endfunction

  task automatic configure_all();
    for (int s = 0; s < NUM_STREAMS; s++) plan_write(0, s);
    run_burst();
  endtask

  task automatic random_mrt();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      case ($urandom_range(
          0, 5
      ))
        0: group_mrt[g] = 0;
        1: group_mrt[g] = (64'd1 << 28) - 1;
        default: group_mrt[g] = $urandom_range(200, 200000);
      endcase
    end
  endtask

  // A random frame length for a stream, now and then exactly one burst long
  function automatic int unsigned random_length(int unsigned stream);
    longint unsigned burst = model.rows[stream].burst;
    case ($urandom_range(
        0, 9
    ))
      0: return (burst / 8 <= 16383) ? burst / 8 : 16383;
      1: return $urandom_range(0, 16383);
      2: return (burst / 8 + 1 <= 16383) ? burst / 8 + 1 : 16383;
      default: return $urandom_range(40, 600);
    endcase
  endfunction

  // A random burst of frames, commands and sweeps at the closest spacing
  task automatic traffic_burst(int unsigned frames, bit with_commands, bit with_sweeps,
                               int unsigned hot_stream, int unsigned gap_percent,
                               int idle_stream = -1);
    int unsigned at = 0;
    for (int n = 0; n < frames; n++) begin
      int unsigned stream = ($urandom_range(
          0, 1
      )) ? hot_stream : $urandom_range(
          0, NUM_STREAMS - 1
      );
      int unsigned length;
      longint unsigned age;
      int unsigned key = ($urandom_range(
          0, 9
      ) == 0) ? $urandom_range(
          0, NUM_KEYS - 1
      ) : random_mapped_key();
      if (stream == idle_stream) stream = hot_stream;
      length = random_length(stream);
      case ($urandom_range(
          0, 19
      ))
        0: age = WINDOW + $urandom_range(1, 3);
        1: age = 0;
        2: age = 64'hFFFF_FFFF_FFFF_FFFF - $urandom_range(0, 2);
        default: age = uword_t'($urandom_range(0, 1 << 20)) << $urandom_range(0, 16);
      endcase
      // The sweep corner of burst-long frames is kept out of random bursts
      if (with_sweeps && age > WINDOW - 4 && age <= WINDOW) age = WINDOW - 4;
      if ($urandom_range(0, 99) < gap_percent) at += $urandom_range(1, 8);
      if (n != 0 && $urandom_range(0, 5) == 0) begin
        frame_item_t previous = plan_frames[$];
        plan_frame(at, previous.stream, previous.length, previous.arrival, key, 1'b1);
      end else begin
        plan_frame(at, stream, length, ago(age), key);
      end
    end
    if (with_commands) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        int unsigned stream = ($urandom_range(
            0, 1
        )) ? hot_stream : $urandom_range(
            0, NUM_STREAMS - 1
        );
        int unsigned command_at = $urandom_range(0, at + 4);
        case ($urandom_range(
            0, 5
        ))
          0, 1: plan_command(command_at, STREAM_OP_READ, stream);
          2: plan_write(command_at, stream);
          3: plan_command(command_at, STREAM_OP_DISABLE, stream);
          default: plan_command(command_at, STREAM_OP_ENABLE, stream);
        endcase
      end
    end
    if (with_sweeps) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        int unsigned stream = $urandom_range(0, NUM_STREAMS - 1);
        // A sweep and a command of one stream in one burst have no defined order
        bit clash = 1'b0;
        foreach (plan_commands[i]) if (plan_commands[i].stream == stream) clash = 1'b1;
        if (!clash) plan_sweep($urandom_range(0, at + 4), stream, $urandom_range(0, 1));
      end
    end
    run_burst();
  endtask

  // Tests
  task automatic test_random();
    random_qmap(20);
    random_mrt();
    configure_all();
    for (int round = 0; round < 150; round++) begin
      bit with_commands = $urandom_range(0, 1);
      release_pressure = !with_commands && $urandom_range(0, 3) == 0;
      gate_force = $urandom_range(0, 1);
      traffic_burst($urandom_range(1, 24), with_commands, $urandom_range(0, 1), $urandom_range(
                    0, NUM_STREAMS - 1), $urandom_range(0, 60));
      release_pressure = 1'b0;
      if ($urandom_range(0, 2) == 0) return_credits($urandom_range(0, NUM_DESCRIPTORS));
      if ($urandom_range(0, 19) == 0) random_qmap(20);
      if ($urandom_range(0, 9) == 0) random_mrt();
      advance_time(uword_t'($urandom_range(0, 1 << 30)) << $urandom_range(0, 12));
    end
    return_credits(NUM_DESCRIPTORS);
  endtask

  task automatic release_pressure_burst(int unsigned frames);
    release_pressure = 1'b1;
    for (int n = 0; n < frames; n++)
      plan_frame(0, $urandom_range(0, NUM_STREAMS - 1), 64, ago($urandom_range(0, 1 << 20)),
                 random_mapped_key());
    run_burst();
    release_pressure = 1'b0;
  endtask

  // Release backpressure: the pipeline waits at its entry and loses nothing
  task automatic test_backpressure();
    random_qmap(50);
    random_mrt();
    for (int s = 0; s < NUM_STREAMS - 1; s++) plan_write(0, s);
    run_burst();
    repeat (6) begin
      release_pressure_burst(60);
      return_credits(NUM_DESCRIPTORS);
    end
    if (in_ready_low_cycles == 0) fail("release backpressure never stalled ingress");
  endtask

  function automatic void same_group_setup_plan(int unsigned first, int unsigned second);
    // Rates off the whole nanosecond, so every product rounds
    longint unsigned rate = RATE_ONE_NS + $urandom_range(1, 1 << 20);
    plan_command(0, STREAM_OP_WRITE, first, rate, 8 * 1000 + 1, 1, 1'b1);
    plan_command(0, STREAM_OP_WRITE, second, 3 * rate + 7, 8 * 700 + 3, 1, 1'b1);
  endfunction

  // Two streams of one group back to back at 2, 4 and 6 cycles
  task automatic test_same_group();
    int unsigned first = 1;
    int unsigned second = 2;
    int unsigned orders[3][3] = '{'{1, 2, 0}, '{1, 2, 1}, '{1, 1, 2}};
    int unsigned lengths[3] = '{2, 3, 3};
    random_qmap(0);
    group_mrt[0] = 100000;
    group_mrt[1] = 100000;
    same_group_setup_plan(first, second);
    run_burst();
    for (int spacing = 2; spacing <= 6; spacing += 2) begin
      for (int order = 0; order < 3; order++) begin
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          for (int n = 0; n < lengths[order]; n++) begin
            int unsigned stream = orders[order][n];
            plan_frame(n * spacing, stream, $urandom_range(60, 900), ago(
                       uword_t'($urandom_range(0, 3000)) * NS), random_mapped_key());
          end
          run_burst();
          return_credits(NUM_DESCRIPTORS);
          advance_time(uword_t'($urandom_range(0, 2000)) * NS);
        end
      end
    end
    if (outcome_count[OUTCOME_KEPT] == 0) fail("same-group stimulus kept no frame");
  endtask

  // Copies of one frame, resolved and unresolved chains, copies split by another frame
  task automatic test_copies();
    random_qmap(30);
    group_mrt[0] = 50000;
    group_mrt[1] = 5000;
    configure_all();
    for (int round = 0; round < 60; round++) begin
      int unsigned at = 0;
      repeat ($urandom_range(
          2, 6
      )) begin
        int unsigned stream = $urandom_range(0, NUM_STREAMS - 1);
        int unsigned length = random_length(stream);
        longint unsigned arrival = ago(uword_t'($urandom_range(0, 4000)) * NS);
        int unsigned copies = $urandom_range(1, 4);
        plan_frame(at, stream, length, arrival, $urandom_range(0, NUM_KEYS - 1));
        for (int c = 1; c < copies; c++) begin
          at += $urandom_range(0, 1) * 2;
          plan_frame(at, stream, length, arrival, $urandom_range(0, NUM_KEYS - 1), 1'b1);
        end
        // A copy split from its frame is scheduled as a frame of its own
        if ($urandom_range(0, 4) == 0) begin
          frame_item_t original = plan_frames[$];
          plan_frame(at, $urandom_range(0, NUM_STREAMS - 1), 100, ago(0), random_mapped_key());
          plan_frame(at, original.stream, original.length, original.arrival, random_mapped_key());
          plan_frames[$].buffer = original.buffer;
        end
        if ($urandom_range(0, 3) == 0) plan_command(at, STREAM_OP_READ, stream);
      end
      run_burst();
      if ($urandom_range(0, 1)) return_credits(NUM_DESCRIPTORS);
      advance_time(uword_t'($urandom_range(0, 3000)) * NS);
    end
  endtask

  // Burst-long frames, with the example of the requirements at the formal size
  task automatic test_burst_long();
    longint unsigned rate = 64'd500 << 24;
    longint unsigned spacing = 64'd808_452_096;
    longint unsigned first;
    int unsigned example_key;
    random_qmap(0);
    example_key = random_mapped_key();
    group_mrt[1] = 10_000_000;
    now_ext = 64'h0000_3B9A_CA00_0000 + 2 * spacing;
    step();
    plan_command(0, STREAM_OP_WRITE, 1, rate, 12176, 1, 1'b1);
    run_burst();
    first = 64'h0000_3B9A_CA00_0000;
    for (int n = 0; n < 3; n++) plan_frame(2 * n, 1, 1522, first + n * spacing, example_key);
    plan_command(10, STREAM_OP_READ, 1);
    run_burst();
    if (outcome_count[OUTCOME_KEPT] != 2 || outcome_count[OUTCOME_RESIDENCE] != 1)
      fail("worked example: reference did not give two keeps and one residence discard");
    if (model.rows[1].bucket != xtime_t'(64'h0000_3BF7_AF40_0000))
      fail($sformatf("worked example: reference B %h", model.rows[1].bucket));

    // Each frame copied to a second port
    return_credits(NUM_DESCRIPTORS);
    advance_time(64'd20_000_000 * NS);
    first = now_ext - 2 * spacing;
    for (int n = 0; n < 3; n++) begin
      plan_frame(4 * n, 1, 1522, first + n * spacing, example_key);
      plan_frame(4 * n + 2, 1, 1522, first + n * spacing, random_mapped_key(), 1'b1);
    end
    run_burst();

    // Burst-long frames at random rates, back to back
    for (int round = 0; round < 30; round++) begin
      int unsigned length = $urandom_range(64, 2000);
      longint unsigned round_rate = random_rate();
      return_credits(NUM_DESCRIPTORS);
      plan_command(0, STREAM_OP_WRITE, round % NUM_STREAMS, round_rate, 8 * length, 1, 1'b1);
      run_burst();
      for (int n = 0; n < 6; n++)
      plan_frame(2 * n, round % NUM_STREAMS, length, ago(uword_t'($urandom_range(0, 100)) * NS),
                 example_key);
      plan_command(14, STREAM_OP_READ, round % NUM_STREAMS);
      run_burst();
      advance_time(uword_t'($urandom_range(0, 100000)) * NS);
    end
  endtask

  // Eligibility one LSB either side of arrival plus the residence time
  task automatic test_residence();
    longint unsigned recovery;
    longint unsigned limit;
    random_qmap(0);
    group_mrt[0] = 500;
    group_mrt[1] = 500;
    for (int round = 0; round < 12; round++) begin
      int unsigned stream = round % NUM_STREAMS;
      int unsigned other = (stream + 1) % NUM_STREAMS;
      int unsigned third = (stream + 2) % NUM_STREAMS;
      int unsigned spacing = 2 + 2 * (round % 3);
      longint unsigned a1;
      longint unsigned start;
      return_credits(NUM_DESCRIPTORS);
      // Both streams in group 0, one 100-byte burst at 1 ns per bit
      plan_command(0, STREAM_OP_WRITE, stream, RATE_ONE_NS, 800, 0, 1'b1);
      plan_command(0, STREAM_OP_WRITE, other, RATE_ONE_NS, 800, 0, 1'b1);
      plan_command(0, STREAM_OP_WRITE, third, RATE_ONE_NS, 800, 0, 1'b1);
      run_burst();
      advance_time(64'd1 << 36);
      // First frame sets B = G = a1; the bucket then holds back the stream by L
      recovery = sched_ref::recovery(100, RATE_ONE_NS);
      limit = group_mrt[0] * NS;
      a1 = ago(recovery);
      start = a1 + recovery;
      plan_frame(0, stream, 100, a1, random_mapped_key());
      // Same stream: one LSB past the limit, then exactly at it
      plan_frame(spacing, stream, 100, start - limit - 1, random_mapped_key());
      plan_frame(2 * spacing, stream, 100, start - limit, random_mapped_key());
      run_burst();
      // Other stream of the group, held back by G only
      return_credits(NUM_DESCRIPTORS);
      a1 = ago(0);
      plan_frame(0, third, 100, a1, random_mapped_key());
      plan_frame(spacing, other, 100, a1 - limit - 1, random_mapped_key());
      plan_frame(2 * spacing, other, 100, a1 - limit, random_mapped_key());
      run_burst();
      advance_time(64'd1 << 36);
    end
    if (outcome_count[OUTCOME_RESIDENCE] < 24)
      fail($sformatf(
           "residence stimulus gave %0d discards, expected at least 24",
           outcome_count[OUTCOME_RESIDENCE]
           ));
  endtask

  // Arrival window edges with local time held still
  task automatic test_window();
    random_qmap(0);
    group_mrt[0] = (64'd1 << 28) - 1;
    group_mrt[1] = (64'd1 << 28) - 1;
    for (int s = 0; s < NUM_STREAMS; s++)
      plan_command(0, STREAM_OP_WRITE, s, RATE_ONE_NS / 100, 8 * 16383, s % NUM_GROUPS, 1'b1);
    run_burst();
    for (int round = 0; round < 20; round++) begin
      longint unsigned ages[6] = '{WINDOW, WINDOW + 1, 0, 64'hFFFF_FFFF_FFFF_FFFF, WINDOW - 1, 1};
      foreach (ages[i])
      plan_frame(2 * i, $urandom_range(0, NUM_STREAMS - 1), $urandom_range(0, 100), ago(ages[i]),
                 random_mapped_key());
      run_burst();
      return_credits(NUM_DESCRIPTORS);
      advance_time(uword_t'($urandom_range(1, 1 << 30)) << 10);
    end
    if (outcome_count[OUTCOME_ARRIVAL] != 40)
      fail($sformatf(
           "window stimulus gave %0d arrival discards, expected 40", outcome_count[OUTCOME_ARRIVAL]
           ));
  endtask

  // More kept frames than credits, then the credits back
  task automatic test_pool();
    random_qmap(0);
    group_mrt[0] = (64'd1 << 28) - 1;
    group_mrt[1] = (64'd1 << 28) - 1;
    for (int s = 0; s < NUM_STREAMS; s++)
      plan_command(0, STREAM_OP_WRITE, s, RATE_ONE_NS / 100, 8 * 16383, s % NUM_GROUPS, 1'b1);
    run_burst();
    for (int round = 0; round < 6; round++) begin
      for (int n = 0; n < NUM_DESCRIPTORS + 6; n++) begin
        if (n > 0 && $urandom_range(0, 3) == 0) begin
          frame_item_t previous = plan_frames[$];
          plan_frame(n, previous.stream, previous.length, previous.arrival, random_mapped_key(),
                     1'b1);
        end else plan_frame(n, $urandom_range(0, NUM_STREAMS - 1), 64, ago(0), random_mapped_key());
      end
      for (int s = 0; s < NUM_STREAMS; s++) plan_command(NUM_DESCRIPTORS + 10, STREAM_OP_READ, s);
      run_burst();
      return_credits($urandom_range(1, NUM_DESCRIPTORS));
      advance_time(64'd1 << 30);
    end
    return_credits(NUM_DESCRIPTORS);
    if (outcome_count[OUTCOME_POOL] == 0) fail("pool stimulus never ran out of credits");
  endtask

  // Commands on a hot stream between its frames
  task automatic test_commands();
    random_qmap(10);
    random_mrt();
    configure_all();
    for (int round = 0; round < 120; round++) begin
      command_gap = (round % 2) * 12;
      traffic_burst($urandom_range(4, 16), 1'b1, round % 3 == 2, 0, $urandom_range(0, 30));
      if ($urandom_range(0, 1)) return_credits(NUM_DESCRIPTORS);
      advance_time(uword_t'($urandom_range(0, 1 << 30)) << $urandom_range(0, 8));
    end
  endtask

  // One response per command, for every operation on configured and unconfigured streams
  task automatic test_command_ops();
    stream_op_e ops[6] = '{
        STREAM_OP_READ,
        STREAM_OP_ENABLE,
        STREAM_OP_DISABLE,
        STREAM_OP_WRITE,
        STREAM_OP_READ,
        STREAM_OP_ENABLE
    };
    random_qmap(0);
    for (int round = 0; round < 6; round++) begin
      foreach (ops[i]) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          int unsigned responses_before = responses_seen;
          if (ops[i] == STREAM_OP_WRITE) plan_write(0, s);
          else plan_command(0, ops[i], s);
          run_burst();
          // Nothing more may follow once the command has completed
          repeat (64) step();
          if (responses_seen != responses_before + 1)
            fail($sformatf(
                 "command op %0d on stream %0d gave %0d responses",
                 ops[i],
                 s,
                 responses_seen - responses_before
                 ));
        end
      end
      // Two commands back to back, with and without frames in flight
      foreach (ops[i]) begin
        foreach (ops[j]) begin
          int unsigned responses_before = responses_seen;
          int unsigned first = $urandom_range(0, NUM_STREAMS - 1);
          int unsigned second = $urandom_range(0, NUM_STREAMS - 1);
          if (ops[i] == STREAM_OP_WRITE) plan_write(0, first);
          else plan_command(0, ops[i], first);
          if (ops[j] == STREAM_OP_WRITE) plan_write(0, second);
          else plan_command(0, ops[j], second);
          if (round != 0)
            for (int n = 0; n < 8; n++)
            plan_frame(2 * n + 2 * (round / 3), (round % 3 == 1) ? $urandom_range(0, NUM_STREAMS - 1
                       ) : ((n % 2) ? first : second), 64, ago(0), random_mapped_key());
          run_burst();
          repeat (64) step();
          if (responses_seen != responses_before + 2)
            fail($sformatf(
                 "commands op %0d stream %0d then op %0d stream %0d gave %0d responses",
                 ops[i],
                 first,
                 ops[j],
                 second,
                 responses_seen - responses_before
                 ));
          return_credits(NUM_DESCRIPTORS);
        end
      end

      // A command at every offset around frames of its own and other streams
      for (int offset = 0; offset <= 14; offset++) begin
        foreach (ops[i]) begin
          int unsigned responses_before = responses_seen;
          int unsigned target = $urandom_range(0, NUM_STREAMS - 1);
          for (int n = 0; n < 4; n++)
          plan_frame(2 * n, (n % 2 == 0) ? target : $urandom_range(0, NUM_STREAMS - 1), 64, ago(0),
                     random_mapped_key());
          if (ops[i] == STREAM_OP_WRITE) plan_write(offset, target);
          else plan_command(offset, ops[i], target);
          run_burst();
          repeat (32) step();
          if (responses_seen != responses_before + 1)
            fail($sformatf(
                 "command op %0d on stream %0d at offset %0d behind its frames gave %0d responses",
                 ops[i],
                 target,
                 offset,
                 responses_seen - responses_before
                 ));
          return_credits(NUM_DESCRIPTORS);
        end
      end

      // Commands while discards back up the release path
      for (int offset = 0; offset <= 24; offset += 3) begin
        foreach (ops[i]) begin
          int unsigned responses_before = responses_seen;
          int unsigned target = $urandom_range(0, NUM_STREAMS - 1);
          release_pressure = (round % 2 == 1);
          // The commanded stream has no frames here, because with the release path blocked
          // the outputs no longer show on which side of the command a frame fell
          for (int n = 0; n < 20; n++)
          plan_frame(n, (target + $urandom_range(1, NUM_STREAMS - 1)) % NUM_STREAMS, 16383, ago(0),
                     random_mapped_key());
          if (ops[i] == STREAM_OP_WRITE) plan_write(offset, target);
          else plan_command(offset, ops[i], target);
          run_burst();
          release_pressure = 1'b0;
          repeat (32) step();
          if (responses_seen != responses_before + 1)
            fail($sformatf(
                 "command op %0d on stream %0d at offset %0d behind discards gave %0d responses",
                 ops[i],
                 target,
                 offset,
                 responses_seen - responses_before
                 ));
          return_credits(NUM_DESCRIPTORS);
        end
      end

      // Frames of every stream between the rounds
      for (int s = 0; s < NUM_STREAMS; s++) plan_frame(2 * s, s, 64, ago(0), random_mapped_key());
      run_burst();
      return_credits(NUM_DESCRIPTORS);
    end
  endtask

  // Wrap of local time with a stream idle for three seconds
  task automatic test_wrap();
    longint unsigned idle_target;
    random_qmap(0);
    group_mrt[0] = 1_000_000;
    group_mrt[1] = 1_000_000;
    now_ext = TIME_RANGE - (64'd1 << 45) + $urandom_range(0, 1 << 30);
    step();
    configure_all();
    idle_target = now_ext + 64'd3_000_000_000 * NS;
    while (now_ext < idle_target) begin
      // Streams 1 and up keep traffic, stream 0 idles
      traffic_burst($urandom_range(1, 8), 1'b0, 1'b1, 1 + $urandom_range(0, NUM_STREAMS - 2), 30,
                    0);
      return_credits(NUM_DESCRIPTORS);
      advance_time((64'd1 << 43) - $urandom_range(0, 1 << 20));
    end
    for (int round = 0; round < 10; round++) begin
      traffic_burst($urandom_range(1, 12), 1'b1, 1'b1, 0, 30);
      return_credits(NUM_DESCRIPTORS);
      advance_time(uword_t'($urandom_range(0, 1 << 30)) << 8);
    end
    if (now_ext[TIME_W+:EPOCH_W] == 0) fail("wrap stimulus never wrapped local time");
  endtask

  // Reset alone in mid-traffic, then a frame in the first cycle after it
  task automatic test_reset();
    random_qmap(0);
    random_mrt();
    configure_all();
    for (int round = 0; round < 4; round++) begin
      // Traffic that the reset cuts off
      for (int n = 0; n < 12; n++)
      plan_frame(n, $urandom_range(0, NUM_STREAMS - 1), 64, ago(0), random_mapped_key());
      fork
        begin
          burst_start = cycle;
          drive_frames();
        end
        begin
          repeat ($urandom_range(3, 14)) step();
        end
      join_any
      disable fork;
      rst_n = 1'b0;
      in_valid = 1'b0;
      request_valid = 1'b0;
      sweep_valid = 1'b0;
      repeat ($urandom_range(1, 4)) step();
      frames_seen.delete();
      commands_seen.delete();
      sweeps_seen.delete();
      op_is_command.delete();
      op_index.delete();
      enqueues_seen.delete();
      releases_seen.delete();
      plan_frames.delete();
      model.reset();
      frames_accepted = 0;
      outputs_seen = 0;
      commands_accepted = 0;
      responses_seen = 0;
      sweeps_accepted = 0;
      pulses_unconfigured = 0;
      pulses_unmapped = 0;
      pulses_arrival = 0;
      pulses_pool = 0;
      kept_total = 0;
      credits_returned_total = 0;
      rst_n = 1'b1;
      // First cycle after reset: an unconfigured frame, taken at once
      reset_release_cycle = cycle;
      plan_frame(0, 0, 64, ago(0), random_mapped_key());
      run_burst();
      if (last_accept_cycle != reset_release_cycle)
        fail($sformatf(
             "frame offered in the first cycle after reset taken %0d cycles late",
             last_accept_cycle - reset_release_cycle
             ));
      if (frames_seen.size() != 0) fail("records left after the burst");
      configure_all();
      traffic_burst(12, 1'b1, 1'b1, $urandom_range(0, NUM_STREAMS - 1), 20);
      return_credits(NUM_DESCRIPTORS);
    end
  endtask

  // Release port readiness
  initial begin
    int unsigned ready_seed;
    if (!$value$plusargs("SEED=%d", ready_seed)) ready_seed = 1;
    process::self().srandom(ready_seed + 7);
    forever begin
      step();
      release_ready = release_pressure ? ($urandom_range(0, 3) == 0) : 1'b1;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > cycle_budget) begin
      $display("TEST FAILED %s: watchdog", test_name);
      $error("watchdog");
      $finish;
    end
  end

  initial begin
    longint unsigned start_time;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sched_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    process::self().srandom(seed);
    model = new(NUM_STREAMS, NUM_GROUPS, NUM_DESCRIPTORS);
    foreach (outcome_count[i]) outcome_count[i] = 0;
    for (int g = 0; g < NUM_GROUPS; g++) group_mrt[g] = 0;
    for (int k = 0; k < NUM_KEYS; k++) begin
      qmap_valid[k] = 1'b0;
      qmap_queue[k] = 0;
    end
    request_item = '{default: 0};
    sweep_item = '{default: 0};
    frame_current = '{default: 0};
    // Random start below the first wrap, now and then just short of it
    start_time = {$urandom, $urandom} & (TIME_RANGE - 1);
    if ($urandom_range(0, 2) == 0) start_time = TIME_RANGE - (64'd1 << 34);
    now_ext = start_time;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // One process, and so one coroutine of the coverage build, for each test
    // verilog_format: off
    case (test_name)
      "sched_random": fork test_random(); join
      "sched_backpressure": fork test_backpressure(); join
      "sched_same_group": fork test_same_group(); join
      "sched_copies": fork test_copies(); join
      "sched_burst_long": fork test_burst_long(); join
      "sched_residence": fork test_residence(); join
      "sched_window": fork test_window(); join
      "sched_pool": fork test_pool(); join
      "sched_commands": fork test_commands(); join
      "sched_wrap": fork test_wrap(); join
      "sched_command_ops": fork test_command_ops(); join
      "sched_reset": fork test_reset(); join
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    // verilog_format: on
    $display(
        "bursts %0d, frames kept %0d unconfigured %0d unmapped %0d arrival %0d burst %0d residence %0d pool %0d chain %0d",
        bursts_checked, outcome_count[OUTCOME_KEPT], outcome_count[OUTCOME_UNCONFIGURED],
        outcome_count[OUTCOME_UNMAPPED], outcome_count[OUTCOME_ARRIVAL],
        outcome_count[OUTCOME_BURST], outcome_count[OUTCOME_RESIDENCE],
        outcome_count[OUTCOME_POOL], outcome_count[OUTCOME_CHAIN_DISCARD]);
    if (bursts_checked == 0) fail("no burst was checked");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
