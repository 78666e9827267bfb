// Reset from X and the worked example of the FRER engine on a gate-level netlist
module nat_frer_netlist_tb;
  timeunit 1ns / 1ps;

  import nat_frer_pkg::*;

  // Size of the netlist, given again when it is simulated
  parameter int unsigned NUM_MEMBERS = nat_frer_pkg::NUM_MEMBERS;
  parameter int unsigned NUM_COMPOUNDS = nat_frer_pkg::NUM_COMPOUNDS;
  parameter int unsigned RESET_CYCLES = 4;

  // Every function is swept within 256 cycles per member function, so a hold of
  // this length with local time standing still lets the sweeper do all due work
  localparam int unsigned SWEEP_CYCLES = 256 * NUM_MEMBERS + 256;
  parameter int unsigned TIMEOUT_CYCLES = 6 * SWEEP_CYCLES + 100_000;

  localparam realtime HALF_PERIOD = 1042ps;
  localparam realtime DRIVE_DELAY = 200ps;

  // Local time
  localparam logic [63:0] NS = 64'd1 << TIME_FRAC_W;
  localparam logic [63:0] TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam logic [63:0] TIME_HALF = 64'd1 << (TIME_W - 1);
  localparam logic [63:0] TIME_STEP = 64'd136_533;
  localparam logic [63:0] START_TIME = TIME_MASK - 64'd2_000_000 * NS;

  // Worked example: 100 us ticks, compound function 7 with latent detection on
  // two paths, each path with its own member function
  localparam int unsigned TICK_NS = 100_000;
  localparam int unsigned COMPOUND = 7;
  localparam int unsigned MEMBER_A = 14;
  localparam int unsigned MEMBER_B = 15;
  localparam int unsigned SLOT_A = 0;
  localparam int unsigned SLOT_B = 1;
  localparam int unsigned SLOT_C = 2;
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SILENCE_TICKS = 30;
  localparam int unsigned QUEUE_SLOTS = 128;
  localparam int unsigned EVENT_SLOTS = 32;
  localparam int unsigned COMMAND_WAIT_MAX = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timestamp_t local_time = START_TIME[TIME_W-1:0];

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
  port_t in_ingress_port = '0;
  port_t in_egress_port = '0;
  logic in_class = 1'b0;
  timestamp_t in_arrival_time = '0;
  sequence_t in_sequence = '0;
  logic in_sequence_valid = 1'b0;
  member_t in_member = '0;
  logic in_member_valid = 1'b0;
  compound_t in_compound = '0;
  logic in_compound_valid = 1'b0;

  logic pass_valid;
  logic pass_ready = 1'b0;
  buffer_t pass_buffer;
  length_t pass_length;
  port_t pass_ingress_port;
  port_t pass_egress_port;
  logic pass_class;
  timestamp_t pass_arrival_time;
  sequence_t pass_sequence;
  logic pass_sequence_valid;
  member_t pass_member;
  logic pass_member_valid;
  compound_t pass_compound;
  logic pass_compound_valid;

  logic release_valid;
  logic release_ready = 1'b0;
  buffer_t release_buffer;
  logic [1:0] release_reason;

  logic irq;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned sweep_holds = 0;

  nat_frer dut (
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
      .in_ingress_port(in_ingress_port),
      .in_egress_port(in_egress_port),
      .in_class(in_class),
      .in_arrival_time(in_arrival_time),
      .in_sequence(in_sequence),
      .in_sequence_valid(in_sequence_valid),
      .in_member(in_member),
      .in_member_valid(in_member_valid),
      .in_compound(in_compound),
      .in_compound_valid(in_compound_valid),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_buffer(pass_buffer),
      .pass_length(pass_length),
      .pass_ingress_port(pass_ingress_port),
      .pass_egress_port(pass_egress_port),
      .pass_class(pass_class),
      .pass_arrival_time(pass_arrival_time),
      .pass_sequence(pass_sequence),
      .pass_sequence_valid(pass_sequence_valid),
      .pass_member(pass_member),
      .pass_member_valid(pass_member_valid),
      .pass_compound(pass_compound),
      .pass_compound_valid(pass_compound_valid),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer),
      .release_reason(release_reason),
      .irq(irq)
  );

  // The netlist has no parameters, so the size goes to the RTL only
`ifdef NAT_NETLIST_RTL
  defparam dut.NUM_MEMBERS = NUM_MEMBERS, dut.NUM_COMPOUNDS = NUM_COMPOUNDS;
`endif

  always #(HALF_PERIOD) clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Local time and sinks. Inputs change well after the rising edge, because
  // the netlist runs without delays and its clock tree must settle first.
  logic [63:0] time_left = '0;
  logic [63:0] fast_step = 64'd250 * NS;
  bit time_frozen = 1'b0;

  always @(posedge clk) begin
    logic [63:0] step;
    #(DRIVE_DELAY);
    if (time_left != 0) begin
      step = (time_left < fast_step) ? time_left : fast_step;
      time_left = time_left - step;
    end else begin
      step = time_frozen ? 64'd0 : TIME_STEP;
    end
    local_time = timestamp_t'((64'(local_time) + step) & TIME_MASK);
    pass_ready = (cycle % 5) != 3;
    release_ready = (cycle % 3) != 1;
  end

  // Timer of the specification, from the samples of local time
  logic [63:0] next_tick = '0;
  tick_period_t period_ns = TICK_PERIOD_RESET;
  bit timer_running = 1'b0;
  bit fired_last = 1'b0;
  logic [2:0] fire_pipe = '0;
  tick_t tick_now = '0;

  task automatic timer_sample();
    bit fire;
    if (!timer_running) begin
      timer_running = 1'b1;
      next_tick = (64'(local_time) + 64'(period_ns) * NS) & TIME_MASK;
      fired_last = 1'b0;
      fire_pipe = '0;
      tick_now = '0;
    end else begin
      tick_now = tick_now + tick_t'(fire_pipe[2]);
      fire = (((64'(local_time) - next_tick) & TIME_MASK) < TIME_HALF) && !fired_last;
      if (fire) next_tick = (next_tick + 64'(period_ns) * NS) & TIME_MASK;
      fired_last = fire;
      fire_pipe  = {fire_pipe[1:0], fire};
    end
    if (psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0
        && paddr == REG_TICK_PERIOD) begin
      period_ns = pwdata[TICK_PERIOD_W-1:0];
      fast_step = 64'(period_ns) * NS / 4;
    end
  endtask

  // Reference model of the functions the example uses, after the interface
  // specification
  row_t model_rows[SLOTS];
  payload_t expected_pass[QUEUE_SLOTS];
  buffer_t expected_release_buffer[QUEUE_SLOTS];
  reason_e expected_release_reason[QUEUE_SLOTS];
  int unsigned pass_head = 0;
  int unsigned pass_tail = 0;
  int unsigned release_head = 0;
  int unsigned release_tail = 0;
  event_t model_events[EVENT_SLOTS];
  int unsigned model_event_count = 0;
  counter_t model_in = '0;
  counter_t model_pass = '0;
  counter_t model_release = '0;
  counter_t model_bypass = '0;

  function automatic bit at_or_past(input tick_t tick, input tick_t deadline);
    tick_t difference;
    difference = tick - deadline;
    return difference < (tick_t'(1) << (TICK_W - 1));
  endfunction

  function automatic int slot_of(input bit compound_table, input int unsigned index);
    if (compound_table) return (index % NUM_COMPOUNDS == COMPOUND) ? SLOT_C : -1;
    if (index % NUM_MEMBERS == MEMBER_A) return SLOT_A;
    if (index % NUM_MEMBERS == MEMBER_B) return SLOT_B;
    return -1;
  endfunction

  function automatic counter_t latent_value(input row_t row);
    return row.counters.passed * counter_t'(row.settings.paths - 1) - row.counters.discarded;
  endfunction

  function automatic bit timeout_due(input row_t row, input tick_t tick);
    tick_t age;
    age = tick - row.state.restart_tick;
    return row.settings.enable && !row.state.take_any && age >= tick_t'(row.settings.reset_period);
  endfunction

  function automatic bit latent_due(input row_t row, input tick_t tick);
    return row.settings.enable && row.settings.latent_enable &&
        (at_or_past(tick, row.state.test_deadline) || at_or_past(tick, row.state.reset_deadline));
  endfunction

  function automatic void model_timeout(input int slot, input tick_t tick);
    if (timeout_due(model_rows[slot], tick)) begin
      model_rows[slot].state.recovery_sequence = SEQUENCE_RESET;
      model_rows[slot].state.history = '0;
      model_rows[slot].state.take_any = 1'b1;
      model_rows[slot].counters.resets++;
    end
  endfunction

  // Due tests and rebases, earlier deadline first and the test first on a tie
  function automatic void model_latent(input int slot, input int unsigned index, input tick_t tick);
    row_t row;
    counter_t value;
    counter_t difference;
    counter_t magnitude;
    bit test_due;
    bit reset_due;
    bit test_first;
    row = model_rows[slot];
    while (row.settings.enable && row.settings.latent_enable) begin
      test_due  = at_or_past(tick, row.state.test_deadline);
      reset_due = at_or_past(tick, row.state.reset_deadline);
      if (!test_due && !reset_due) break;
      test_first = !reset_due || at_or_past(row.state.reset_deadline, row.state.test_deadline);
      value = latent_value(row);
      if (test_due && test_first) begin
        difference = row.state.latent_base - value;
        magnitude  = difference[COUNTER_W-1] ? -difference : difference;
        if (magnitude > row.settings.latent_difference) begin
          row.state.latent_error = 1'b1;
          if (model_event_count < EVENT_SLOTS) begin
            model_events[model_event_count].index = compound_t'(index);
            model_events[model_event_count].deadline = row.state.test_deadline;
          end
          model_event_count++;
        end
        row.state.test_deadline += tick_t'(row.settings.latent_test_period);
      end else begin
        row.state.latent_base = value;
        row.counters.latent_resets++;
        row.state.reset_deadline += tick_t'(row.settings.latent_reset_period);
      end
    end
    model_rows[slot] = row;
  endfunction

  // Own update of a frame, IEEE 802.1CB-2017, 7.4.3
  function automatic void model_update(input int slot, input bit member_table, input tick_t tick,
                                       input bit sequence_valid, input sequence_t sequence_number,
                                       output bit discard, output reason_e reason);
    row_t row;
    int delta;
    int length;
    history_t mask;
    row = model_rows[slot];
    length = int'(row.settings.history_length);
    mask = (length >= HISTORY_W) ? '1 : (history_t'(1) << length) - 1;
    discard = 1'b0;
    reason = REASON_DUPLICATE;
    delta = int'($signed(sequence_t'(sequence_number - row.state.recovery_sequence)));
    if (!sequence_valid) begin
      row.counters.tagless++;
      if (!row.settings.take_no_sequence) begin
        discard = 1'b1;
        reason  = REASON_TAGLESS;
      end
    end else if (row.state.take_any) begin
      row.state.recovery_sequence = sequence_number;
      if (!row.settings.algorithm) row.state.history = history_t'(1);
      row.state.take_any = 1'b0;
    end else if (!row.settings.algorithm) begin
      if (delta >= length || delta <= -length) begin
        row.counters.rogue++;
        discard = 1'b1;
        reason  = REASON_ROGUE;
      end else if (delta <= 0) begin
        if (row.state.history[-delta]) begin
          discard = 1'b1;
        end else begin
          row.state.history[-delta] = 1'b1;
          row.counters.out_of_order++;
        end
      end else begin
        for (int k = length - delta; k < length; k++) begin
          if (!row.state.history[k]) row.counters.lost++;
        end
        row.state.history = ((row.state.history << delta) | history_t'(1)) & mask;
        if (delta != 1) row.counters.out_of_order++;
        row.state.recovery_sequence = sequence_number;
      end
    end else begin
      if (delta == 0) begin
        discard = 1'b1;
      end else begin
        if (delta != 1) row.counters.out_of_order++;
        row.state.recovery_sequence = sequence_number;
      end
    end
    if (discard) row.counters.discarded++;
    else row.counters.passed++;
    if (!discard || member_table) row.state.restart_tick = tick;
    model_rows[slot] = row;
  endfunction

  // A descriptor accepted at its acceptance tick, in ingress order
  function automatic void model_accept(input payload_t descriptor, input tick_t tick);
    int slot;
    bit touched;
    bit discard;
    reason_e reason;
    touched = 1'b0;
    discard = 1'b0;
    reason  = REASON_DUPLICATE;
    model_in++;
    if (descriptor.member_valid) begin
      slot = slot_of(1'b0, descriptor.member);
      if (slot >= 0 && model_rows[slot].settings.enable) begin
        model_timeout(slot, tick);
        model_update(slot, 1'b1, tick, descriptor.sequence_valid, descriptor.sequence_number,
                     discard, reason);
        if (discard) reason = REASON_MEMBER;
        touched = 1'b1;
      end
    end
    if (!discard && descriptor.compound_valid) begin
      slot = slot_of(1'b1, descriptor.compound);
      if (slot >= 0 && model_rows[slot].settings.enable) begin
        model_timeout(slot, tick);
        model_latent(slot, descriptor.compound % NUM_COMPOUNDS, tick);
        model_update(slot, 1'b0, tick, descriptor.sequence_valid, descriptor.sequence_number,
                     discard, reason);
        touched = 1'b1;
      end
    end
    if (!touched) model_bypass++;
    if (discard) begin
      expected_release_buffer[release_tail%QUEUE_SLOTS] = descriptor.buffer;
      expected_release_reason[release_tail%QUEUE_SLOTS] = reason;
      release_tail++;
      model_release++;
    end else begin
      expected_pass[pass_tail%QUEUE_SLOTS] = descriptor;
      pass_tail++;
      model_pass++;
    end
  endfunction

  // Work that a sweep at this tick finds, and the sweep itself
  function automatic bit model_work_due(input tick_t tick);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (timeout_due(model_rows[slot], tick) || latent_due(model_rows[slot], tick)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_sweep(input tick_t tick);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (model_rows[slot].settings.enable) begin
        model_timeout(slot, tick);
        if (slot == SLOT_C) model_latent(slot, COMPOUND, tick);
      end
    end
  endfunction

  // Port monitor, sampled in mid-cycle: the timer, the known control outputs,
  // the three handshakes and the outputs held while stalled
  int unsigned reset_edges = 0;
  bit pass_stalled = 1'b0;
  bit release_stalled = 1'b0;
  payload_t pass_held;
  logic [BUFFER_W+1:0] release_held;
  int unsigned pass_seen = 0;
  int unsigned release_seen = 0;
  int unsigned accepted = 0;

  function automatic payload_t pass_payload();
    payload_t payload;
    payload.buffer = pass_buffer;
    payload.length = pass_length;
    payload.ingress_port = pass_ingress_port;
    payload.egress_port = pass_egress_port;
    payload.class_bit = pass_class;
    payload.arrival_time = pass_arrival_time;
    payload.sequence_number = pass_sequence;
    payload.sequence_valid = pass_sequence_valid;
    payload.member = pass_member;
    payload.member_valid = pass_member_valid;
    payload.compound = pass_compound;
    payload.compound_valid = pass_compound_valid;
    return payload;
  endfunction

  function automatic payload_t in_payload();
    payload_t payload;
    payload.buffer = in_buffer;
    payload.length = in_length;
    payload.ingress_port = in_ingress_port;
    payload.egress_port = in_egress_port;
    payload.class_bit = in_class;
    payload.arrival_time = in_arrival_time;
    payload.sequence_number = in_sequence;
    payload.sequence_valid = in_sequence_valid;
    payload.member = in_member;
    payload.member_valid = in_member_valid;
    payload.compound = in_compound;
    payload.compound_valid = in_compound_valid;
    return payload;
  endfunction

  task automatic check_control(input bit in_reset);
    logic [5:0] control;
    control = {in_ready, pass_valid, release_valid, irq, pready, pslverr};
    if ($isunknown(control)) begin
      fail($sformatf(
           "cycle %0d: control output unknown: in_ready %b pass_valid %b release_valid %b irq %b pready %b pslverr %b",
           cycle,
           in_ready,
           pass_valid,
           release_valid,
           irq,
           pready,
           pslverr
           ));
    end else if (in_reset && control != '0) begin
      fail($sformatf("cycle %0d: control output high in reset: %b", cycle, control));
    end else if (!in_reset && pslverr && !(psel && penable && pready)) begin
      fail($sformatf("cycle %0d: pslverr outside the end of an access", cycle));
    end
    if (!in_reset && psel && penable && !pwrite && pready === 1'b1 && $isunknown(prdata)) begin
      fail($sformatf("cycle %0d: prdata %h unknown as a read completes", cycle, prdata));
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (rst_n !== 1'b1) begin
      timer_running = 1'b0;
      period_ns = TICK_PERIOD_RESET;
      fast_step = 64'(TICK_PERIOD_RESET) * NS / 4;
      if (reset_edges > 0) check_control(1'b1);
      reset_edges++;
    end else begin
      timer_sample();
      check_control(1'b0);

      // Ingress
      if (in_valid && in_ready === 1'b1) begin
        model_accept(in_payload(), tick_now);
        accepted++;
      end

      // Pass output
      if (pass_stalled && (pass_valid !== 1'b1 || pass_payload() !== pass_held)) begin
        fail($sformatf("cycle %0d: pass output changed while stalled", cycle));
      end
      pass_stalled = (pass_valid === 1'b1) && !pass_ready;
      pass_held = pass_payload();
      if (pass_valid === 1'b1 && pass_ready) begin
        if (pass_head == pass_tail) begin
          fail($sformatf("cycle %0d: unexpected pass of buffer %h", cycle, pass_buffer));
        end else begin
          if (pass_payload() !== expected_pass[pass_head%QUEUE_SLOTS]) begin
            fail($sformatf(
                 "cycle %0d: pass %0d is buffer %h sequence %0d (%h), expected buffer %h sequence %0d (%h)",
                 cycle,
                 pass_head,
                 pass_buffer,
                 pass_sequence,
                 pass_payload(),
                 expected_pass[pass_head%QUEUE_SLOTS].buffer,
                 expected_pass[pass_head%QUEUE_SLOTS].sequence_number,
                 expected_pass[pass_head%QUEUE_SLOTS]
                 ));
          end
          pass_head++;
        end
        pass_seen++;
      end

      // Release output
      if (release_stalled
          && (release_valid !== 1'b1 || {release_buffer, release_reason} !== release_held)) begin
        fail($sformatf("cycle %0d: release output changed while stalled", cycle));
      end
      release_stalled = (release_valid === 1'b1) && !release_ready;
      release_held = {release_buffer, release_reason};
      if (release_valid === 1'b1 && release_ready) begin
        if (release_head == release_tail) begin
          fail($sformatf("cycle %0d: unexpected release of buffer %h", cycle, release_buffer));
        end else begin
          if (release_buffer !== expected_release_buffer[release_head%QUEUE_SLOTS]
              || release_reason !== expected_release_reason[release_head%QUEUE_SLOTS]) begin
            fail($sformatf(
                 "cycle %0d: release %0d is buffer %h reason %0d, expected %h reason %0d",
                 cycle,
                 release_head,
                 release_buffer,
                 release_reason,
                 expected_release_buffer[release_head%QUEUE_SLOTS],
                 expected_release_reason[release_head%QUEUE_SLOTS]
                 ));
          end
          release_head++;
        end
        release_seen++;
      end
    end
  end

  // Time control
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic advance_time(input logic [63:0] amount);
    @(posedge clk);
    time_left = amount;
    while (time_left != 0) @(posedge clk);
    @(negedge clk);
  endtask

  // Runs local time just past the next tick edge, and waits until TICK shows it
  task automatic next_tick_edge();
    tick_t tick_before;
    tick_before = tick_now;
    advance_time(((next_tick - 64'(local_time)) & TIME_MASK) + NS);
    wait_cycles(4);
    if (tick_now != tick_before + 1'b1) begin
      fail($sformatf("tick %0d after the edge, expected %0d", tick_now, tick_before + 1'b1));
    end
  endtask

  // Stops local time, so that TICK holds until thaw_time
  task automatic freeze_time();
    time_frozen = 1'b1;
    wait_cycles(4);
  endtask

  task automatic thaw_time();
    time_frozen = 1'b0;
  endtask

  // With local time standing still, every due timeout and latent deadline is
  // done by a sweep within SWEEP_CYCLES, and the model does the same
  task automatic sweep_hold();
    tick_t tick_before;
    bit was_frozen;
    tick_before = tick_now;
    was_frozen  = time_frozen;
    freeze_time();
    if (tick_now != tick_before) fail("tick moved at the start of a sweep hold");
    wait_cycles(SWEEP_CYCLES);
    if (tick_now != tick_before) fail("tick moved during a sweep hold");
    model_sweep(tick_now);
    sweep_holds++;
    time_frozen = was_frozen;
  endtask

  // APB master. Only an accepted command may wait, every other access
  // completes in its first access cycle.
  function automatic int unsigned wait_limit(input bit write, input logic [APB_ADDR_W-1:0] address);
    return (write && address == REG_FN_COMMAND) ? COMMAND_WAIT_MAX : 0;
  endfunction

  `include "nat_netlist_apb.svh"

  // Firmware calls
  function automatic logic [APB_DATA_W-1:0] config_word(input config_t settings);
    return APB_DATA_W'(settings.enable) << CONFIG_ENABLE_BIT
        | APB_DATA_W'(settings.algorithm) << CONFIG_ALGORITHM_BIT
        | APB_DATA_W'(settings.take_no_sequence) << CONFIG_TAKE_NO_SEQUENCE_BIT
        | APB_DATA_W'(settings.latent_enable) << CONFIG_LATENT_ENABLE_BIT
        | APB_DATA_W'(settings.history_length) << CONFIG_HISTORY_LENGTH_LSB
        | APB_DATA_W'(settings.paths) << CONFIG_PATHS_LSB;
  endfunction

  function automatic logic [APB_DATA_W-1:0] command_word(
      input command_e operation, input bit compound_table, input int unsigned index);
    return APB_DATA_W'(operation) << COMMAND_OP_LSB
        | APB_DATA_W'(compound_table) << COMMAND_TABLE_BIT
        | APB_DATA_W'(index) << COMMAND_INDEX_LSB;
  endfunction

  // A command's token takes the current tick, because the relay is idle and
  // local time stands still through the command
  task automatic function_command(input command_e operation, input bit compound_table,
                                  input int unsigned index, output tick_t tick);
    bit was_frozen;
    was_frozen = time_frozen;
    freeze_time();
    tick = tick_now;
    apb_write(REG_FN_COMMAND, command_word(operation, compound_table, index));
    if (tick_now != tick) fail("tick moved during a command");
    time_frozen = was_frozen;
  endtask

  task automatic function_set(input bit compound_table, input int unsigned index,
                              input config_t settings);
    tick_t tick;
    int slot;
    row_t row;
    bit enabling;
    apb_write(REG_FN_CONFIG, config_word(settings));
    apb_write(REG_FN_RESET_PERIOD, APB_DATA_W'(settings.reset_period));
    apb_write(REG_FN_LATENT_DIFFERENCE, settings.latent_difference);
    apb_write(REG_FN_LATENT_TEST_PERIOD, APB_DATA_W'(settings.latent_test_period));
    apb_write(REG_FN_LATENT_RESET_PERIOD, APB_DATA_W'(settings.latent_reset_period));
    function_command(COMMAND_CONFIG, compound_table, index, tick);

    // Model of the config command
    slot = slot_of(compound_table, index);
    row  = model_rows[slot];
    if (!compound_table) begin
      settings.latent_enable = 1'b0;
      settings.paths = '0;
      settings.latent_difference = '0;
      settings.latent_test_period = '0;
      settings.latent_reset_period = '0;
    end
    enabling = !row.settings.enable && settings.enable;
    if (enabling) begin
      row.state.recovery_sequence = SEQUENCE_RESET;
      row.state.history = '0;
      row.state.take_any = 1'b1;
      row.state.restart_tick = tick;
    end
    if (settings.enable && settings.latent_enable
        && (enabling || !row.settings.latent_enable)) begin
      row.state.latent_base = latent_value(row);
      row.state.test_deadline = tick + tick_t'(settings.latent_test_period);
      row.state.reset_deadline = tick + tick_t'(settings.latent_reset_period);
      row.state.latent_error = 1'b0;
    end
    row.settings = settings;
    model_rows[slot] = row;
  endtask

  // Read command and every read-back register against the model's row. Due
  // work is left to a sweep first, so the row read is exact.
  task automatic function_check(input bit compound_table, input int unsigned index,
                                input string name);
    tick_t tick;
    row_t  row;
    freeze_time();
    if (model_work_due(tick_now)) sweep_hold();
    function_command(COMMAND_READ, compound_table, index, tick);
    row = model_rows[slot_of(compound_table, index)];
    expect_register(REG_RB_CONFIG, {name, " RB_CONFIG"}, config_word(row.settings));
    expect_register(REG_RB_RESET_PERIOD, {name, " RB_RESET_PERIOD"},
                    APB_DATA_W'(row.settings.reset_period));
    expect_register(REG_RB_LATENT_DIFFERENCE, {name, " RB_LATENT_DIFFERENCE"},
                    row.settings.latent_difference);
    expect_register(REG_RB_LATENT_TEST_PERIOD, {name, " RB_LATENT_TEST_PERIOD"},
                    APB_DATA_W'(row.settings.latent_test_period));
    expect_register(REG_RB_LATENT_RESET_PERIOD, {name, " RB_LATENT_RESET_PERIOD"},
                    APB_DATA_W'(row.settings.latent_reset_period));
    expect_register(REG_RB_STATE, {name, " RB_STATE"},
                    APB_DATA_W'(row.state.recovery_sequence)
                    | APB_DATA_W'(row.state.take_any) << STATE_TAKE_ANY_BIT
                    | APB_DATA_W'(row.state.latent_error) << STATE_LATENT_ERROR_BIT);
    expect_register(REG_RB_HISTORY, {name, " RB_HISTORY"}, row.state.history);
    expect_register(REG_RB_RESTART_TICK, {name, " RB_RESTART_TICK"},
                    APB_DATA_W'(row.state.restart_tick));
    expect_register(REG_RB_LATENT_BASE, {name, " RB_LATENT_BASE"}, row.state.latent_base);
    expect_register(REG_RB_TEST_DEADLINE, {name, " RB_TEST_DEADLINE"},
                    APB_DATA_W'(row.state.test_deadline));
    expect_register(REG_RB_RESET_DEADLINE, {name, " RB_RESET_DEADLINE"},
                    APB_DATA_W'(row.state.reset_deadline));
    expect_register(REG_RB_PASSED, {name, " RB_PASSED"}, row.counters.passed);
    expect_register(REG_RB_DISCARDED, {name, " RB_DISCARDED"}, row.counters.discarded);
    expect_register(REG_RB_OUT_OF_ORDER, {name, " RB_OUT_OF_ORDER"}, row.counters.out_of_order);
    expect_register(REG_RB_ROGUE, {name, " RB_ROGUE"}, row.counters.rogue);
    expect_register(REG_RB_LOST, {name, " RB_LOST"}, row.counters.lost);
    expect_register(REG_RB_TAGLESS, {name, " RB_TAGLESS"}, row.counters.tagless);
    expect_register(REG_RB_RESETS, {name, " RB_RESETS"}, row.counters.resets);
    expect_register(REG_RB_LATENT_RESETS, {name, " RB_LATENT_RESETS"}, row.counters.latent_resets);
    thaw_time();
  endtask

  task automatic check_tick();
    freeze_time();
    expect_register(REG_TICK, "TICK", APB_DATA_W'(tick_now));
    thaw_time();
  endtask

  task automatic check_globals();
    expect_register(REG_COUNT_IN, "COUNT_IN", model_in);
    expect_register(REG_COUNT_PASS, "COUNT_PASS", model_pass);
    expect_register(REG_COUNT_RELEASE, "COUNT_RELEASE", model_release);
    expect_register(REG_COUNT_BYPASS, "COUNT_BYPASS", model_bypass);
    expect_register(REG_COUNT_EVENT_OVERFLOW, "COUNT_EVENT_OVERFLOW", '0);
    expect_register(REG_ERROR, "ERROR", '0);
  endtask

  // Relay: one descriptor after four idle cycles, held until it is taken
  int unsigned sent = 0;

  task automatic send(input int unsigned number, input bit path_b);
    int unsigned waited;
    repeat (4) @(posedge clk);
    #(DRIVE_DELAY);
    in_valid = 1'b1;
    in_buffer = buffer_t'(16'h4000 + sent);
    in_length = length_t'(64 + (number * 97) % 1459);
    in_ingress_port = port_t'(path_b);
    in_egress_port = port_t'(6);
    in_class = number[0];
    in_arrival_time = local_time;
    in_sequence = sequence_t'(number);
    in_sequence_valid = 1'b1;
    in_member = member_t'(path_b ? MEMBER_B : MEMBER_A);
    in_member_valid = 1'b1;
    in_compound = compound_t'(COMPOUND);
    in_compound_valid = 1'b1;
    sent++;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (in_ready !== 1'b1 && waited < 200);
    if (in_ready !== 1'b1) fail($sformatf("frame %0d: in_ready stays low", number));
    @(posedge clk);
    #(DRIVE_DELAY);
    in_valid = 1'b0;
  endtask

  // Waits until every accepted descriptor has left
  task automatic settle();
    int unsigned waited;
    waited = 0;
    while ((pass_head != pass_tail || release_head != release_tail) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (pass_head != pass_tail || release_head != release_tail) begin
      fail($sformatf(
           "%0d passes and %0d releases still due",
           pass_tail - pass_head,
           release_tail - release_head
           ));
    end
    wait_cycles(64);
  endtask

  // Outcome of the example as worked by hand from the specification, so that
  // a wrong reference model cannot pass the run. Counts are passed, discarded,
  // out-of-order, lost, resets and rogue.
  task automatic expect_model(input string phase, input int slot, input int unsigned passed,
                              input int unsigned discarded, input int unsigned out_of_order,
                              input int unsigned lost, input int unsigned resets);
    row_t row;
    row = model_rows[slot];
    if (row.counters.passed != passed || row.counters.discarded != discarded
        || row.counters.out_of_order != out_of_order || row.counters.lost != lost
        || row.counters.resets != resets || row.counters.rogue != 0) begin
      fail($sformatf(
           "%s: slot %0d counts %0d %0d %0d %0d %0d %0d, by hand %0d %0d %0d %0d %0d 0",
           phase,
           slot,
           row.counters.passed,
           row.counters.discarded,
           row.counters.out_of_order,
           row.counters.lost,
           row.counters.resets,
           row.counters.rogue,
           passed,
           discarded,
           out_of_order,
           lost,
           resets
           ));
    end
  endtask

  // Reset from X
  task automatic run_reset();
    logic [APB_DATA_W-1:0] data;

    // Before the first edge the data outputs must still be unknown. Known
    // values here mean the flops did not start from X, and the test proves
    // nothing.
    #1ps;
    if (!$isunknown({pass_buffer, pass_arrival_time, release_buffer, prdata})) begin
      fail("start: data outputs are known before the first clock edge");
    end

    // Global registers answer from the first cycle after reset, during
    // initialization, so the first access starts with it
    repeat (RESET_CYCLES - 1) @(posedge clk);
    fork
      begin
        @(posedge clk);
        #(DRIVE_DELAY);
        rst_n = 1'b1;
      end
      apb_read(REG_STATUS, data);
    join
    if (!data[STATUS_INIT_BUSY_BIT])
      fail($sformatf("first access: STATUS %h without INIT_BUSY", data));
    if (in_ready !== 1'b0) fail("in_ready high during initialization");
    expect_register(REG_ID, "ID", ID_VALUE);
    expect_register(REG_VERSION, "VERSION", VERSION_VALUE);
    do begin
      wait_cycles(64);
      apb_read(REG_STATUS, data);
    end while (data[STATUS_INIT_BUSY_BIT] && cycle < 16 * NUM_MEMBERS + 1000);
    if (data !== '0) fail($sformatf("STATUS %h after initialization", data));
    $display("initialization done in cycle %0d", cycle);
  endtask

  task automatic run_example();
    config_t compound_settings;
    config_t member_settings;
    logic [APB_DATA_W-1:0] data;
    int unsigned number;

    for (int slot = 0; slot < SLOTS; slot++) model_rows[slot] = unconfigured_row();

    // Set-up: 100 us ticks; compound function 7 resets after 2 ms without a
    // frame and tests its two paths every 1 ms, rebasing every 10 ms
    apb_write(REG_TICK_PERIOD, APB_DATA_W'(TICK_NS));
    next_tick_edge();
    compound_settings = '0;
    compound_settings.enable = 1'b1;
    compound_settings.latent_enable = 1'b1;
    compound_settings.history_length = 6'd8;
    compound_settings.paths = 4'd2;
    compound_settings.reset_period = 20'd20;
    compound_settings.latent_difference = 32'd2;
    compound_settings.latent_test_period = 20'd10;
    compound_settings.latent_reset_period = 20'd100;
    function_set(1'b1, COMPOUND, compound_settings);
    member_settings = '0;
    member_settings.enable = 1'b1;
    member_settings.history_length = 6'd4;
    member_settings.reset_period = 20'd20;
    function_set(1'b0, MEMBER_A, member_settings);
    function_set(1'b0, MEMBER_B, member_settings);
    apb_write(REG_CONTROL, 32'd1 << CONTROL_IRQ_ENABLE_BIT);

    // Two paths, every frame twice
    for (number = 1; number <= 10; number++) begin
      send(number, 1'b0);
      send(number, 1'b1);
    end

    // Frame 11 lost on path A only, frame 12 on both, and path B repeats 13
    send(11, 1'b1);
    send(13, 1'b0);
    send(13, 1'b1);
    send(13, 1'b1);
    settle();
    expect_model("first frames", SLOT_C, 12, 11, 1, 7, 0);
    expect_model("first frames", SLOT_A, 11, 0, 1, 3, 0);
    expect_model("first frames", SLOT_B, 12, 1, 1, 3, 0);
    function_check(1'b1, COMPOUND, "compound 7");
    function_check(1'b0, MEMBER_A, "member 14");
    function_check(1'b0, MEMBER_B, "member 15");
    if (irq !== 1'b0) fail("irq high before any latent error");
    check_tick();

    // No frame for 3 ms: the next ones find every function reset. Latent tests
    // fall due on the way, and the sweeper must run each before the next.
    for (int unsigned tick = 1; tick <= SILENCE_TICKS; tick++) begin
      next_tick_edge();
      if (tick < SILENCE_TICKS && model_work_due(tick_now)) sweep_hold();
    end
    send(14, 1'b0);
    send(14, 1'b1);
    settle();
    expect_model("after the silence", SLOT_C, 13, 12, 1, 7, 1);
    expect_model("after the silence", SLOT_A, 12, 0, 1, 3, 1);
    expect_model("after the silence", SLOT_B, 13, 1, 1, 3, 1);
    function_check(1'b1, COMPOUND, "compound 7");
    if (irq !== 1'b0) fail("irq high before any latent error");

    // Path B fails for 3 ms: a latent error at each test
    for (number = 15; number < 45; number++) begin
      send(number, 1'b0);
      next_tick_edge();
    end
    send(45, 1'b0);
    send(45, 1'b1);
    settle();
    expect_model("after the failed path", SLOT_C, 44, 13, 1, 14, 1);
    expect_model("after the failed path", SLOT_A, 43, 0, 1, 6, 1);
    expect_model("after the failed path", SLOT_B, 14, 1, 1, 3, 2);
    if (model_event_count != 3 || !model_rows[SLOT_C].state.latent_error) begin
      fail($sformatf("model has %0d events, worked example 3", model_event_count));
    end
    if (irq !== 1'b1) fail("no irq after a latent error");
    expect_register(
        REG_STATUS, "STATUS",
        32'd1 << STATUS_EVENT_PENDING_BIT | model_event_count << STATUS_EVENT_COUNT_LSB);
    function_check(1'b1, COMPOUND, "compound 7");
    function_check(1'b0, MEMBER_A, "member 14");
    function_check(1'b0, MEMBER_B, "member 15");

    // Events in deadline order, then an empty FIFO and irq low
    for (int unsigned i = 0; i < model_event_count && i < EVENT_SLOTS; i++) begin
      expect_register(REG_EVENT, $sformatf("EVENT %0d", i),
                      32'd1 << EVENT_VALID_BIT
                      | APB_DATA_W'(model_events[i].index) << EVENT_INDEX_LSB
                      | APB_DATA_W'(model_events[i].deadline));
    end
    expect_register(REG_EVENT, "EVENT when empty", '0);
    expect_register(REG_STATUS, "STATUS", '0);
    wait_cycles(4);
    if (irq !== 1'b0) fail("irq high with no event left");
    check_tick();

    // Global counters, as worked by hand and as the model has them
    if (model_in != 58 || model_pass != 44 || model_release != 14 || model_bypass != 0) begin
      fail($sformatf(
           "model counts %0d in, %0d pass, %0d release, %0d bypass, worked example 58 44 14 0",
           model_in,
           model_pass,
           model_release,
           model_bypass
           ));
    end
    check_globals();
    if (accepted != sent || pass_seen + release_seen != sent) begin
      fail($sformatf(
           "%0d sent, %0d accepted, %0d passed and %0d released",
           sent,
           accepted,
           pass_seen,
           release_seen
           ));
    end
    $display("worked example: %0d descriptors, %0d passed, %0d released, %0d latent events", sent,
             pass_seen, release_seen, model_event_count);
    $display("worked example: %0d sweep holds, ended in cycle %0d at tick %0d", sweep_holds, cycle,
             tick_now);
  endtask

  initial begin
    if (NUM_MEMBERS <= MEMBER_B || NUM_COMPOUNDS <= COMPOUND) begin
      fail($sformatf(
           "the example needs 16 member and 8 compound functions, not %0d and %0d",
           NUM_MEMBERS,
           NUM_COMPOUNDS
           ));
    end
    run_reset();
    run_example();
    if (errors == 0) begin
      $display("TEST PASSED frer_netlist");
    end else begin
      $display("TEST FAILED frer_netlist: %0d checks failed", errors);
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    fail($sformatf("watchdog after %0d cycles", TIMEOUT_CYCLES));
    $display("TEST FAILED frer_netlist: watchdog after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

endmodule
