// Tests of the egress area, included in nat_tb

// Recovery duration of a 64-byte frame at 8 ns per bit, and the matching burst
localparam longint unsigned EGRESS_SHORT_RECOVERY = 64'd512 * 8 * NS;
localparam int unsigned EGRESS_SHORT_BURST = 512;
localparam int unsigned EGRESS_CROSS_STREAMS = 256;
localparam longint unsigned EGRESS_PRIORITY_LAG = 4;
localparam longint unsigned EGRESS_RELEASE_BOUND = 6;

typedef struct {
  longint unsigned cycle;
  bit cls;
  bit [BUFFER_W-1:0] buffer;
  bit [TIME_W-1:0] eligibility;
  bit class1_valid;
} egress_transfer_t;

typedef struct {
  int unsigned key;
  int unsigned queue;
  bit cls;
  bit [BUFFER_W-1:0] buffer;
  longint unsigned eligibility;
} egress_head_t;

typedef struct {
  longint unsigned cycle;
  int unsigned port_index;
  bit cls;
  bit [BUFFER_W-1:0] buffer;
} egress_sample_t;

// Observer of one port: transfers, installs, readies and local time by cycle
int egress_port = -1;
egress_transfer_t egress_log[$];
longint unsigned egress_install_cycle[int unsigned];
longint unsigned egress_local_time[longint unsigned];
bit [NUM_CLASSES-1:0] egress_ready_seen[longint unsigned];

always @(posedge clk) begin
  if (rst_n && egress_port >= 0) begin
    int unsigned base;
    base = egress_port * NUM_CLASSES;
    egress_local_time[cycle] = now_ext;
    egress_ready_seen[cycle] = offer_ready[base+:NUM_CLASSES];
    for (int lane = 0; lane < HEAD_LANES; lane++) begin
      if (dut.head_bus.install_valid[lane] &&
          int'(dut.head_bus.install_queue[lane]) / QUEUES_PER_PORT == egress_port) begin
        egress_install_cycle[int'(dut.head_bus.install_queue[lane])] = cycle;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (offer_valid[base+c] && offer_ready[base+c]) begin
        egress_transfer_t entry;
        entry.cycle = cycle;
        entry.cls = c[0];
        entry.buffer = offer_buffer[(base+c)*BUFFER_W+:BUFFER_W];
        entry.eligibility = offer_eligibility_time[(base+c)*TIME_W+:TIME_W];
        entry.class1_valid = offer_valid[base+1];
        egress_log.push_back(entry);
      end
    end
  end
end

function automatic void egress_watch(int port_index);
  egress_port = port_index;
  egress_log.delete();
  egress_install_cycle.delete();
  egress_local_time.delete();
  egress_ready_seen.delete();
endfunction

// First cycle whose local time input is at or after an extended time, or 0
function automatic longint unsigned egress_crossing(longint unsigned at);
  longint unsigned found = 0;
  foreach (egress_local_time[c]) begin
    if (egress_local_time[c] >= at) begin
      found = c;
      break;
    end
  end
  return found;
endfunction

function automatic int egress_find_transfer(bit [BUFFER_W-1:0] buffer);
  foreach (egress_log[i]) if (egress_log[i].buffer == buffer) return i;
  return -1;
endfunction

// Strict priority per cycle, from the model's queues: a class 1 head installed before
// t - 4 whose time is at or before the local time of t - 4 and not yet transferred
bit egress_priority_on = 1'b0;
logic [NUM_PORTS-1:0] egress_class1_due = '0;
logic [NUM_PORTS-1:0] egress_class0_due = '0;
longint unsigned egress_contended_cycles = 0;
longint unsigned egress_class0_transfers = 0;

always @(negedge clk) begin
  logic [NUM_PORTS-1:0] class1_due;
  logic [NUM_PORTS-1:0] class0_due;
  class1_due = '0;
  class0_due = '0;
  if (rst_n && egress_priority_on && model != null && cycle > EGRESS_PRIORITY_LAG) begin
    longint lag_cycle;
    longint lag_time;
    lag_cycle = longint'(cycle) - EGRESS_PRIORITY_LAG;
    lag_time  = model.time_at(lag_cycle);
    foreach (model.active_heads[q]) begin
      nat_model_frame head;
      int unsigned p;
      head = model.queues[q][0];
      p = q / QUEUES_PER_PORT;
      if (model.priority_suspended(p)) continue;
      if (head.install_cycle < lag_cycle && head.eligibility <= lag_time) begin
        if (model.queue_class(q)) class1_due[p] = 1'b1;
        else class0_due[p] = 1'b1;
      end
    end
  end
  egress_class1_due = class1_due;
  egress_class0_due = class0_due;
end

always @(posedge clk) begin
  if (rst_n && egress_priority_on) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (egress_class1_due[p] && egress_class0_due[p] && offer_ready[p*NUM_CLASSES])
        egress_contended_cycles++;
      if (offer_valid[p*NUM_CLASSES] && offer_ready[p*NUM_CLASSES]) egress_class0_transfers++;
    end
  end
end

for (genvar p = 0; p < NUM_PORTS; p++) begin : egress_priority
  property class0_held_back;
    @(posedge clk) disable iff (!rst_n || !egress_priority_on)
    !(offer_valid[p*NUM_CLASSES] && offer_ready[p*NUM_CLASSES] &&
      (offer_valid[p*NUM_CLASSES+1] || egress_class1_due[p]));
  endproperty
  assert_class0_held_back :
  assert property (class0_held_back)
  else tb_error($sformatf("port %0d: class 0 transfer while a class 1 head is due or offered", p));
end

// Release delay distribution, read from the model's heads when they are transferred
bit egress_histogram_on = 1'b0;
egress_sample_t egress_samples[$];
nat_model_frame egress_shadow[int unsigned];
int unsigned egress_delay_count[int unsigned];
longint unsigned egress_covered = 0;
longint unsigned egress_uncovered = 0;
longint unsigned egress_uncovered_maximum = 0;
longint unsigned egress_unmatched = 0;

always @(posedge clk) begin
  if (rst_n && egress_histogram_on) begin
    for (int o = 0; o < NUM_OFFERS; o++) begin
      if (offer_valid[o] && offer_ready[o]) begin
        egress_sample_t sample;
        sample.cycle = cycle;
        sample.port_index = o / NUM_CLASSES;
        sample.cls = o[0];
        sample.buffer = offer_buffer[o*BUFFER_W+:BUFFER_W];
        egress_samples.push_back(sample);
      end
    end
  end
end

always @(negedge clk) begin
  if (rst_n && egress_histogram_on && model != null) begin
    foreach (egress_samples[i]) begin
      egress_sample_t sample;
      nat_model_frame head;
      bit shared_cycle;
      sample = egress_samples[i];
      head   = null;
      for (
          int q = sample.port_index * QUEUES_PER_PORT;
          q < (sample.port_index + 1) * QUEUES_PER_PORT;
          q++
      ) begin
        if (egress_shadow.exists(q) && egress_shadow[q].buffer == sample.buffer)
          head = egress_shadow[q];
      end

      // The model counts a class 1 transfer only when class 0 of its port was not taken too
      shared_cycle = 1'b0;
      foreach (egress_samples[j]) begin
        if (j != i && egress_samples[j].cycle == sample.cycle &&
            egress_samples[j].port_index == sample.port_index && !egress_samples[j].cls && sample.cls)
          shared_cycle = 1'b1;
      end
      if (head == null || !head.due) begin
        egress_unmatched++;
      end else if (head.covered && !shared_cycle) begin
        egress_covered++;
        if (egress_delay_count.exists(int'(sample.cycle - head.due_cycle)))
          egress_delay_count[int'(sample.cycle-head.due_cycle)]++;
        else egress_delay_count[int'(sample.cycle-head.due_cycle)] = 1;
      end else begin
        egress_uncovered++;
        if (sample.cycle - head.due_cycle > egress_uncovered_maximum)
          egress_uncovered_maximum = sample.cycle - head.due_cycle;
      end
    end
    egress_samples.delete();
    egress_shadow.delete();
    foreach (model.active_heads[q]) egress_shadow[q] = model.queues[q][0];
  end
end

// Stream of key j (ingress j / 2, class j % 2) of a port in the crossing tests
function automatic int unsigned egress_cross_stream(int unsigned port_index, int unsigned key);
  return EGRESS_CROSS_STREAMS + port_index * QUEUES_PER_PORT + key;
endfunction

// One 64-byte-burst stream and its own group per key of a port
task automatic egress_configure_port(int unsigned port_index);
  for (int unsigned key = 0; key < QUEUES_PER_PORT; key++) begin
    int unsigned stream;
    stream = egress_cross_stream(port_index, key);
    sched_set(stream, 8.0, EGRESS_SHORT_BURST, stream % NUM_GROUPS);
    group_set(stream % NUM_GROUPS, 1000000);
    qmap(port_index, key / NUM_CLASSES, key[0], queue_of(port_index, key / NUM_CLASSES, key[0]));
  end
endtask

// Heads of one port made pending while local time stands still, then crossed together.
// Each key sends a frame that is eligible on arrival and is taken, and a second frame
// eligible one recovery later, offset by its own number of LSB. With natural_step the
// crossing is one ordinary cycle of local time, otherwise one fast-forward step. With
// late_ready the port is not ready until well after the crossing, so no class 0 frame
// may go before the last class 1 head.
task automatic egress_cross_round(int unsigned port_index, int unsigned keys[$],
                                  longint unsigned offsets[$], bit natural_step, bit late_ready,
                                  string label);
  egress_head_t heads[$];
  bit [BUFFER_W-1:0] firsts[$];
  longint unsigned base;
  longint unsigned earliest;
  longint unsigned latest;
  longint unsigned crossing;
  longint unsigned first_transfer;
  longint unsigned last_first;
  longint unsigned just_before;
  int index;
  bit has_class1;
  bit ready;

  egress_watch(port_index);
  base = now_ext - 64;
  earliest = '1;
  latest = 0;
  has_class1 = 1'b0;
  foreach (keys[k]) begin
    egress_head_t head;
    int unsigned ingress;
    bit cls;
    ingress = keys[k] / NUM_CLASSES;
    cls = keys[k][0];
    firsts.push_back(new_buffer());
    send(firsts[k], 64, egress_cross_stream(port_index, keys[k]), ingress, port_index, cls,
         base + offsets[k]);
    head.key = keys[k];
    head.queue = queue_of(port_index, ingress, cls);
    head.cls = cls;
    head.buffer = new_buffer();
    head.eligibility = base + offsets[k] + EGRESS_SHORT_RECOVERY;
    send(head.buffer, 64, egress_cross_stream(port_index, keys[k]), ingress, port_index, cls,
         base + offsets[k]);
    heads.push_back(head);
    if (head.eligibility < earliest) earliest = head.eligibility;
    if (head.eligibility > latest) latest = head.eligibility;
    if (cls) has_class1 = 1'b1;
  end
  relay.wait_idle();

  // Frames eligible on arrival go first, then the port must be idle and ready
  last_first = 0;
  foreach (firsts[k]) begin
    wait_offer(firsts[k], port_index, 20000, index);
    if (index < 0) begin
      tb_error($sformatf("%s: first frame of key %0d not offered", label, keys[k]));
      return;
    end
    if (offers[index].cycle > last_first) last_first = offers[index].cycle;
  end
  ready = 1'b0;
  for (int waited = 0; waited < 20000 && !ready; waited++) begin
    @(posedge clk);
    ready = offer_ready[port_index*NUM_CLASSES] && offer_ready[port_index*NUM_CLASSES+1] &&
        cycle > last_first + 100;
  end
  if (!ready)
    tb_error($sformatf("%s: port %0d not ready after its first frames", label, port_index));
  egress_log.delete();

  // Local time to just before the earliest head
  if (natural_step) begin
    just_before = earliest - 1 - rng.below(int'(TIME_STEP - (latest - earliest) - 2));
  end else begin
    just_before = earliest - 1;
  end
  advance_time(just_before - now_ext);
  wait_cycles(16);
  if (egress_log.size() != 0) tb_error($sformatf("%s: transfer before the crossing", label));
  foreach (heads[k]) begin
    if (!egress_install_cycle.exists(heads[k].queue))
      tb_error($sformatf(
               "%s: head of queue %0d not installed before the crossing", label, heads[k].queue));
  end

  // The crossing
  if (late_ready) begin
    to_negedge();
    set_port_enable(port_index, 1'b0);
  end
  if (natural_step) begin
    freeze_time(1'b0);
    freeze_time(1'b1);
  end else begin
    advance_time(latest - now_ext + rng.below(3));
  end
  if (late_ready) begin
    wait_cycles(EGRESS_PRIORITY_LAG + 4 + rng.below(8));
    to_negedge();
    set_port_enable(port_index, 1'b1);
  end
  for (int waited = 0; waited < 20000 && egress_log.size() < heads.size(); waited++) begin
    @(posedge clk);
  end
  wait_cycles(20);

  // Every head crossed in one cycle, after it was installed
  crossing = egress_crossing(earliest);
  if (crossing == 0 || egress_crossing(latest) != crossing) begin
    tb_error(
        $sformatf(
        "%s: heads did not cross in one cycle (%0d, %0d)", label, crossing, egress_crossing(latest)
        ));
    return;
  end
  foreach (heads[k]) begin
    if (!egress_install_cycle.exists(heads[k].queue)) continue;
    if (egress_install_cycle[heads[k].queue] >= crossing)
      tb_error($sformatf(
               "%s: head of queue %0d installed in cycle %0d, crossing %0d",
               label,
               heads[k].queue,
               egress_install_cycle[heads[k].queue],
               crossing
               ));
  end

  // Each head transferred once on its own class with its own time
  foreach (heads[k]) begin
    index = egress_find_transfer(heads[k].buffer);
    if (index < 0) begin
      tb_error($sformatf("%s: head of queue %0d not transferred", label, heads[k].queue));
    end else if (egress_log[index].cls != heads[k].cls ||
                 egress_log[index].eligibility != heads[k].eligibility[TIME_W-1:0]) begin
      tb_error($sformatf(
               "%s: head of queue %0d transferred on class %0d with time %h, expected %0d and %h",
               label,
               heads[k].queue,
               egress_log[index].cls,
               egress_log[index].eligibility,
               heads[k].cls,
               heads[k].eligibility[TIME_W-1:0]
               ));
    end
  end
  if (egress_log.size() != heads.size()) begin
    tb_error($sformatf(
             "%s: %0d transfers on port %0d, %0d heads",
             label,
             egress_log.size(),
             port_index,
             heads.size()
             ));
    return;
  end

  // Release bound of the first offered head, with both readies high since the crossing
  first_transfer = egress_log[0].cycle;
  if (!late_ready) begin
    bit covered;
    covered = 1'b1;
    for (longint unsigned c = crossing; c <= first_transfer; c++) begin
      if (!egress_ready_seen.exists(c) || egress_ready_seen[c] != '1) covered = 1'b0;
    end
    if (!covered) tb_error($sformatf("%s: port not ready from the crossing on", label));
    else if (first_transfer > crossing + EGRESS_RELEASE_BOUND)
      tb_error(
          $sformatf(
          "%s: first head offered %0d cycles after the crossing", label, first_transfer - crossing
          ));
  end

  // Strict priority, by the rule of the specification
  foreach (egress_log[i]) begin
    if (egress_log[i].cls) continue;
    if (egress_log[i].class1_valid)
      tb_error($sformatf(
               "%s: class 0 transfer in cycle %0d while class 1 offered", label, egress_log[i].cycle
               ));
    foreach (heads[k]) begin
      int later;
      if (!heads[k].cls) continue;
      later = egress_find_transfer(heads[k].buffer);
      if (later >= 0 && egress_log[later].cycle <= egress_log[i].cycle) continue;
      if (egress_install_cycle[heads[k].queue] + EGRESS_PRIORITY_LAG < egress_log[i].cycle &&
          crossing + EGRESS_PRIORITY_LAG <= egress_log[i].cycle)
        tb_error($sformatf(
                 "%s: class 0 transfer in cycle %0d, class 1 head of queue %0d due since %0d",
                 label,
                 egress_log[i].cycle,
                 heads[k].queue,
                 crossing
                 ));
    end
  end
  if (late_ready && has_class1 && egress_log[0].cls != 1'b1)
    tb_error($sformatf("%s: first transfer after the late ready is class 0", label));

  // Within a class, pending heads go in time order, ties to the lower queue
  for (int c = 0; c < NUM_CLASSES; c++) begin
    egress_head_t expected[$];
    int position;
    foreach (heads[k]) if (heads[k].cls == c[0]) expected.push_back(heads[k]);
    for (int i = 1; i < expected.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        egress_head_t swap;
        if (expected[j-1].eligibility < expected[j].eligibility ||
            (expected[j-1].eligibility == expected[j].eligibility &&
             expected[j-1].queue < expected[j].queue))
          break;
        swap = expected[j];
        expected[j] = expected[j-1];
        expected[j-1] = swap;
      end
    end
    position = 0;
    foreach (egress_log[i]) begin
      if (egress_log[i].cls != c[0]) continue;
      if (position < expected.size() && egress_log[i].buffer != expected[position].buffer)
        tb_error($sformatf(
                 "%s: class %0d transfer %0d is buffer %0d, expected queue %0d first",
                 label,
                 c,
                 position,
                 egress_log[i].buffer,
                 expected[position].queue
                 ));
      position++;
    end
  end

  $display(
      "INFO %s: %0d heads on port %0d, first transfer %0d cycles after the crossing, class %0d",
      label, heads.size(), port_index, first_transfer - crossing, egress_log[0].cls);

  // Let the buckets refill before the next round
  advance_time(3 * EGRESS_SHORT_RECOVERY);
  egress_watch(-1);
endtask

// Keys of one port, at least one of each class when there are two or more
function automatic void egress_pick_keys(int unsigned count, ref int unsigned keys[$]);
  int unsigned all[$];
  bit both;
  keys.delete();
  for (int unsigned key = 0; key < QUEUES_PER_PORT; key++) all.push_back(key);
  do begin
    all.shuffle();
    keys = all[0:count-1];
    both = 1'b0;
    foreach (keys[k]) if (keys[k][0] != keys[0][0]) both = 1'b1;
  end while (count >= 2 && !both);
endfunction

task automatic test_heads_cross_together();
  int unsigned counts[5] = '{2, 3, 4, 8, 16};
  int unsigned keys[$];
  longint unsigned offsets[$];
  int unsigned port_index;
  egress_priority_on = 1'b1;
  set_ports_unlimited(1'b1);
  freeze_time(1'b1);
  foreach (counts[n]) begin
    port_index = (n * 3 + 1) % NUM_PORTS;
    egress_configure_port(port_index);
    for (int spacing = 0; spacing < 4; spacing++) begin
      for (int late = 0; late < 2; late++) begin
        egress_pick_keys(counts[n], keys);
        offsets.delete();
        foreach (keys[k]) begin
          case (spacing)
            0: offsets.push_back(0);
            1: offsets.push_back(k);
            2: offsets.push_back(counts[n] - 1 - k);
            default: offsets.push_back(rng.below(2));
          endcase
        end
        egress_cross_round(port_index, keys, offsets, 1'b0, late[0], $sformatf(
                           "%0d heads, spacing %0d, late ready %0d", counts[n], spacing, late));
      end
    end
  end
  freeze_time(1'b0);
  set_ports_unlimited(1'b0);
  drain(0);
endtask

// Three class 0 heads at T, T + 1 and T + 2 and a class 1 head at T + 3, crossed by one
// ordinary cycle of local time
task automatic test_class0_behind_class1();
  int unsigned keys[$];
  longint unsigned offsets[$];
  int unsigned ports[3] = '{5, 3, 0};
  egress_priority_on = 1'b1;
  freeze_time(1'b1);
  foreach (ports[n]) begin
    egress_configure_port(ports[n]);
    for (int round = 0; round < 4; round++) begin
      // Ingress ports 1, 2 and 3 on class 0, ingress port 4 on class 1
      keys = '{2, 4, 6, 9};
      offsets = (round % 2 == 0) ? '{0, 1, 2, 3} : '{2, 1, 0, 3};
      egress_cross_round(ports[n], keys, offsets, 1'b1, round >= 2, $sformatf(
                         "port %0d round %0d%s", ports[n], round, (round >= 2) ? ", late ready" : ""
                         ));
    end
  end
  freeze_time(1'b0);
  drain(0);
endtask

// A port stalled over 3 s of local time while heads on it fall due, then released
task automatic test_port_stall_3s();
  localparam int unsigned Port = 1;
  localparam int unsigned FastStreams = 6;
  longint unsigned points[5];
  longint unsigned start;
  longint unsigned release_cycle;
  longint unsigned last_transfer;
  bit [BUFFER_W-1:0] due_buffers[$];
  int index;

  egress_priority_on = 1'b1;
  set_sweep_interval(16);
  for (int i = 0; i < FastStreams; i++) begin
    sched_set(600 + i, 1.0, 2 * 8 * 200, 60 + i);
    group_set(60 + i, 100000000);
    qmap(Port, i, 1'(i % 2), queue_of(Port, i, 1'(i % 2)));
  end
  for (int c = 0; c < NUM_CLASSES; c++) begin
    sched_set(610 + c, 1000.0, 8 * 200, 70 + c);
    group_set(70 + c, 100000000);
    qmap(Port, 6 + c, c[0], queue_of(Port, 6 + c, c[0]));
  end

  to_negedge();
  set_port_enable(Port, 1'b0);
  start = now_ext;
  points = '{
      SECOND / 10,
      14 * SECOND / 10,
      22 * SECOND / 10,
      29 * SECOND / 10,
      3 * SECOND - 2 * MS
  };
  foreach (points[n]) begin
    advance_time(start + points[n] - now_ext);
    for (int i = 0; i < FastStreams; i++) begin
      for (int k = 0; k < 3; k++) begin
        bit [BUFFER_W-1:0] buffer;
        buffer = new_buffer();
        send(buffer, 200, 600 + i, i, Port, 1'(i % 2), now_ext);
        due_buffers.push_back(buffer);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int k = 0; k < 3; k++) begin
        bit [BUFFER_W-1:0] buffer;
        buffer = new_buffer();
        send(buffer, 200, 610 + c, 6 + c, Port, c[0], now_ext);
        if (k < 2 || n != $size(points) - 1) due_buffers.push_back(buffer);
      end
    end
    relay.wait_idle();
    wait_cycles(100);
  end
  advance_time(start + 3 * SECOND - now_ext);
  if (find_offer(due_buffers[0]) >= 0) tb_error("frame transferred while the port was stalled");

  // Released, local time at its normal pace: every frame due during the stall goes out
  to_negedge();
  set_port_enable(Port, 1'b1);
  release_cycle = cycle;
  wait_cycles(20000);
  last_transfer = release_cycle;
  foreach (due_buffers[k]) begin
    index = find_offer(due_buffers[k], Port);
    if (index < 0)
      tb_error($sformatf(
               "buffer %0d due during the stall not offered within 20000 cycles", due_buffers[k]));
    else if (offers[index].cycle > last_transfer) last_transfer = offers[index].cycle;
  end
  $display("INFO %0d frames due during the stall, the last offered %0d cycles after the release",
           due_buffers.size(), last_transfer - release_cycle);
  drain(20 * US);
  for (int i = 0; i < FastStreams; i++) check_stream_counters(600 + i);
  check_stream_counters(610);
  check_stream_counters(611);
endtask

// Two frames of one queue due at t0, the port stalled past t0 + 4.2 s: the second head
// is due when it is installed and goes within the bound
task automatic test_stall_4s_requeue();
  localparam int unsigned Port = 6;
  longint unsigned stalls[3] = '{42 * SECOND / 10, 22 * SECOND / 10, 85 * SECOND / 10};
  int unsigned queue;
  queue = queue_of(Port, 2, 1);
  set_sweep_interval(16);
  sched_set(700, 1.0, 2 * 8 * 100, 40);
  group_set(40, 1000000);
  qmap(Port, 2, 1, queue);
  set_ports_unlimited(1'b1);
  foreach (stalls[n]) begin
    bit [BUFFER_W-1:0] first;
    bit [BUFFER_W-1:0] second;
    longint unsigned arrival;
    int first_index;
    int second_index;
    longint unsigned install;

    to_negedge();
    set_port_enable(Port, 1'b0);
    egress_watch(Port);
    arrival = now_ext;
    first   = new_buffer();
    second  = new_buffer();
    send(first, 100, 700, 2, Port, 1'b1, arrival);
    send(second, 100, 700, 2, Port, 1'b1, arrival);
    relay.wait_idle();
    wait_cycles(100);
    advance_time(arrival + stalls[n] - now_ext);
    wait_cycles(10);
    to_negedge();
    set_port_enable(Port, 1'b1);
    wait_cycles(200);

    first_index  = egress_find_transfer(first);
    second_index = egress_find_transfer(second);
    if (first_index < 0 || second_index < 0) begin
      tb_error(
          $sformatf(
          "stall of %0d ms: frames not offered within 200 cycles of the release", stalls[n] / MS));
    end else begin
      install = egress_install_cycle.exists(queue) ? egress_install_cycle[queue] : 0;
      if (egress_log[first_index].eligibility != arrival[TIME_W-1:0] ||
          egress_log[second_index].eligibility != arrival[TIME_W-1:0])
        tb_error($sformatf(
                 "stall of %0d ms: eligibility times %h and %h, expected %h",
                 stalls[n] / MS,
                 egress_log[first_index].eligibility,
                 egress_log[second_index].eligibility,
                 arrival[TIME_W-1:0]
                 ));
      if (install <= egress_log[first_index].cycle)
        tb_error($sformatf("stall of %0d ms: no install of the second head seen", stalls[n] / MS));
      else if (egress_log[second_index].cycle > install + EGRESS_RELEASE_BOUND)
        tb_error($sformatf(
                 "stall of %0d ms: second head offered %0d cycles after its install",
                 stalls[n] / MS,
                 egress_log[second_index].cycle - install
                 ));
      $display("INFO stall of %0d ms: second head offered %0d cycles after the first",
               stalls[n] / MS, egress_log[second_index].cycle - egress_log[first_index].cycle);
    end
    egress_watch(-1);
    advance_time(MS);
  end
  set_ports_unlimited(1'b0);
  drain(0);
  check_stream_counters(700);
endtask

// Random frames over the keys of every port, in bursts of one to three per stream
task automatic egress_random_traffic(int unsigned cycles, int unsigned gap,
                                     int unsigned streams_per_key, int unsigned stream_base,
                                     int unsigned max_length);
  for (int unsigned c = 0; c < cycles; c++) begin
    @(posedge clk);
    if (rng.below(gap) == 0) begin
      int unsigned key;
      int unsigned stream;
      int unsigned length;
      int unsigned frames;
      key = rng.below(NUM_QUEUES);
      stream = stream_base + key * streams_per_key + rng.below(streams_per_key);
      frames = rng.range(1, 3);
      for (int k = 0; k < frames; k++) begin
        length = rng.range(64, max_length);
        send(new_buffer(), length, stream, (key % QUEUES_PER_PORT) / NUM_CLASSES,
             key / QUEUES_PER_PORT, key[0], now_ext - rng.below(200) * NS);
      end
    end
  end
endtask

// Key k is egress k / 16, ingress (k % 16) / 2, class k % 2; its queue is queue_of of it
task automatic egress_configure_keys(int unsigned streams_per_key, int unsigned stream_base,
                                     real slowest, int unsigned max_burst_bytes,
                                     int unsigned mrt_ns, int unsigned group_span);
  for (int unsigned key = 0; key < NUM_QUEUES; key++) begin
    int unsigned egress;
    int unsigned ingress;
    bit cls;
    egress  = key / QUEUES_PER_PORT;
    ingress = (key % QUEUES_PER_PORT) / NUM_CLASSES;
    cls     = key[0];
    for (int unsigned j = 0; j < streams_per_key; j++) begin
      int unsigned stream;
      real ns_per_bit;
      stream = stream_base + key * streams_per_key + j;
      ns_per_bit = 0.1 + slowest * real'(rng.below(1000)) / 1000.0;
      sched_set(stream, ns_per_bit, 8 * rng.range(64, max_burst_bytes), stream % group_span);
    end
    qmap(egress, ingress, cls, queue_of(egress, ingress, cls));
  end
  for (int unsigned g = 0; g < group_span; g++) group_set(g, mrt_ns);
endtask

// Random shaped traffic with the ports ready most of the time, and the release delay
// of every covered head by value
task automatic test_precision();
  int unsigned values[$];
  int unsigned worst;
  set_ports(1'b1, 5);
  egress_configure_keys(2, 0, 20.0, 600, 5000000, NUM_GROUPS);
  egress_histogram_on = 1'b1;
  egress_random_traffic(600000, 600, 2, 0, 200);
  drain(20 * US);
  wait_cycles(10);
  egress_histogram_on = 1'b0;

  foreach (egress_delay_count[d]) values.push_back(d);
  worst = 0;
  foreach (values[i]) begin
    if (values[i] > worst) worst = values[i];
    $display("INFO release delay %0d cycles: %0d heads", values[i], egress_delay_count[values[i]]);
  end
  $display(
      "INFO release delay: %0d covered heads, %0d not covered (port busy or not ready, worst %0d cycles), %0d unmatched",
      egress_covered, egress_uncovered, egress_uncovered_maximum, egress_unmatched);
  if (egress_covered != model.release_delay_samples() || worst != model.release_delay_maximum())
    tb_error($sformatf(
             "delay distribution (%0d heads) disagrees with the model (%0d heads, worst %0d)",
             egress_covered,
             model.release_delay_samples(),
             model.release_delay_maximum()
             ));
  if (egress_covered < 500) tb_error($sformatf("only %0d covered heads measured", egress_covered));
  if (egress_unmatched != 0)
    tb_error($sformatf("%0d transfers without a due head", egress_unmatched));
endtask

// Heavy mixed-class traffic, strict priority checked on every cycle
task automatic test_priority_every_cycle();
  set_ports(1'b1, 20);
  egress_configure_keys(1, 768, 6.0, 300, 50000, NUM_GROUPS);
  egress_priority_on = 1'b1;
  egress_random_traffic(250000, 80, 1, 768, 256);
  drain(20 * US);
  egress_priority_on = 1'b0;
  $display(
      "INFO priority: %0d port cycles with due heads of both classes and class 0 ready, %0d class 0 transfers",
      egress_contended_cycles, egress_class0_transfers);
  if (egress_contended_cycles < 200)
    tb_error($sformatf(
             "only %0d contended port cycles, too few to test the rule", egress_contended_cycles));
endtask

// Several streams per queue, so heads carry different streams' state and wait behind
// each other
task automatic test_shared_queues_hol();
  localparam int unsigned Port = 4;
  int unsigned queue;
  longint unsigned slow_rate;
  longint unsigned recovery;
  longint unsigned arrival;
  bit [BUFFER_W-1:0] slow_first;
  bit [BUFFER_W-1:0] slow_second;
  bit [BUFFER_W-1:0] fast;
  int slow_index;
  int fast_index;

  set_sweep_interval(64);

  // Directed: a pending head of a slow stream holds an eligible frame of a fast one
  queue = queue_of(Port, 3, 0);
  sched_set(900, 1000.0, 800, 90);
  sched_set(901, 0.1, 8000, 91);
  group_set(90, 10000000);
  group_set(91, 10000000);
  qmap(Port, 3, 0, queue);
  slow_rate = longint'(nat_fw_ns_per_bit(1000.0));
  recovery = (64'd800 * slow_rate + 255) >> 8;
  arrival = now_ext - US;
  slow_first = new_buffer();
  slow_second = new_buffer();
  fast = new_buffer();
  send(slow_first, 100, 900, 3, Port, 1'b0, arrival);
  send(slow_second, 100, 900, 3, Port, 1'b0, arrival);
  send(fast, 1000, 901, 3, Port, 1'b0, arrival + 5);
  relay.wait_idle();
  wait_cycles(2000);
  if (find_offer(fast) >= 0) tb_error("frame behind a pending head offered first");
  advance_time(recovery);
  wait_offer(fast, Port, 20000, fast_index);
  slow_index = find_offer(slow_second, Port);
  if (slow_index < 0 || fast_index < 0) begin
    tb_error("frames of the shared queue not offered");
  end else begin
    if (offers[slow_index].eligibility != TIME_W'(arrival + recovery))
      tb_error($sformatf(
               "pending head eligible at %h, expected %h",
               offers[slow_index].eligibility,
               TIME_W'(arrival + recovery)
               ));
    if (offers[fast_index].eligibility != TIME_W'(arrival + 5))
      tb_error($sformatf(
               "frame behind it eligible at %h, expected its own %h",
               offers[fast_index].eligibility,
               TIME_W'(arrival + 5)
               ));
    if (offers[fast_index].cycle <= offers[slow_index].cycle)
      tb_error("frame behind a pending head offered before it");
  end
  drain(0);
  qmap_clear(Port, 3, 0);

  // Random: four streams per key with groups shared across keys
  set_ports(1'b1, 10);
  egress_configure_keys(4, 0, 8.0, 1600, 2000000, 40);
  egress_random_traffic(300000, 300, 4, 0, 300);
  drain(20 * US);
  for (int s = 0; s < 4 * NUM_QUEUES; s += 37) check_stream_counters(s);
  check_global_counters();
endtask

// 10% load on 200 streams with CONTROL at its reset value, and the power figures
task automatic test_power_10pct();
  localparam int unsigned Streams = 200;
  localparam int unsigned Gap = 124;
  localparam int unsigned Warmup = 20000;
  localparam int unsigned Window = 240000;
  bit [31:0] data;
  bit error;
  longint unsigned frames;
  int unsigned problems;

  for (int unsigned n = 0; n < Streams; n++) begin
    int unsigned key;
    key = n % NUM_QUEUES;
    sched_set(400 + n, 50.0, 4 * 512, n % NUM_GROUPS);
    group_set(n % NUM_GROUPS, 1000000);
    if (n < NUM_QUEUES)
      qmap(key / QUEUES_PER_PORT, (key % QUEUES_PER_PORT) / NUM_CLASSES, key[0], queue_of(
           key / QUEUES_PER_PORT, (key % QUEUES_PER_PORT) / NUM_CLASSES, key[0]));
  end
  apb_read(REG_CONTROL, data, error);
  if (data != 32'h1) tb_error($sformatf("CONTROL reads %h, not its reset value", data));

  frames = 0;
  for (int unsigned c = 0; c < Warmup + Window; c++) begin
    @(posedge clk);
    if (c == Warmup) begin
      to_negedge();
      nat_power_monitor_pkg::start();
      frames = 0;
    end
    if (rng.below(Gap) == 0) begin
      int unsigned n;
      int unsigned key;
      n   = rng.below(Streams);
      key = n % NUM_QUEUES;
      send(new_buffer(), 64, 400 + n, (key % QUEUES_PER_PORT) / NUM_CLASSES, key / QUEUES_PER_PORT,
           key[0], now_ext);
      frames++;
    end
  end
  to_negedge();
  nat_power_monitor_pkg::stop();
  $display("INFO power load: %0d frames in %0d cycles, one every %0.1f cycles", frames,
           nat_power_monitor_pkg::window_cycles,
           real'(nat_power_monitor_pkg::window_cycles) / real'(frames));
  problems = nat_power_monitor_pkg::report();
  if (problems != 0) tb_error($sformatf("power figures: %0d problems", problems));
  drain(0);
endtask

// Both class readies of one port
function automatic void egress_set_class_enable(int unsigned p, bit [NUM_CLASSES-1:0] enable);
  case (p)
    0: port[0].bfm.class_enable = enable;
    1: port[1].bfm.class_enable = enable;
    2: port[2].bfm.class_enable = enable;
    3: port[3].bfm.class_enable = enable;
    4: port[4].bfm.class_enable = enable;
    5: port[5].bfm.class_enable = enable;
    6: port[6].bfm.class_enable = enable;
    default: port[7].bfm.class_enable = enable;
  endcase
endfunction

// Waits on falling edges for the install of a queue on the head bus and returns in the
// install cycle, or with lane -1
task automatic egress_wait_install(int unsigned queue, int unsigned limit, output int lane);
  lane = -1;
  for (int unsigned waited = 0; waited < limit && lane < 0; waited++) begin
    to_negedge();
    for (int l = 0; l < HEAD_LANES; l++) begin
      if (dut.head_bus.install_valid[l] && int'(dut.head_bus.install_queue[l]) == queue) lane = l;
    end
  end
endtask

// Called on a falling edge with local time held: the input of the next cycle is target
task automatic egress_jump_time(longint unsigned target);
  if (target < now_ext || target - now_ext >= 64'd1 << 40) begin
    tb_error($sformatf("time jump from 0x%0h to 0x%0h out of range", now_ext, target));
    return;
  end
  time_boost <= target - now_ext;
  @(posedge clk);
  time_boost <= 0;
endtask

// Transfers of the observed port before a cycle, on one class
function automatic int egress_transfers_between(bit cls, longint unsigned first,
                                                longint unsigned last);
  int count = 0;
  foreach (egress_log[i]) begin
    if (egress_log[i].cls == cls && egress_log[i].cycle >= first && egress_log[i].cycle <= last)
      count++;
  end
  return count;
endfunction

// Strict priority by the rule of the specification, for one class 1 head of the
// observed port that is transferred at index later
function automatic void egress_check_lag(string label, longint unsigned install,
                                         longint unsigned eligibility, int later);
  foreach (egress_log[i]) begin
    longint unsigned t;
    t = egress_log[i].cycle;
    if (egress_log[i].cls || (later >= 0 && t >= egress_log[later].cycle)) continue;
    if (t < EGRESS_PRIORITY_LAG + 1 || !egress_local_time.exists(t - EGRESS_PRIORITY_LAG)) continue;
    if (install < t - EGRESS_PRIORITY_LAG &&
        eligibility <= egress_local_time[t-EGRESS_PRIORITY_LAG])
      tb_error($sformatf(
               "%s: class 0 transfer in cycle %0d, class 1 head installed in %0d due by %0d",
               label,
               t,
               install,
               egress_crossing(
                   eligibility
               )
               ));
  end
endfunction

// Distinct keys of one class
function automatic void egress_pick_class(int unsigned count, bit cls, ref int unsigned keys[$]);
  int unsigned all[$];
  for (int unsigned key = cls; key < QUEUES_PER_PORT; key += NUM_CLASSES) all.push_back(key);
  all.shuffle();
  keys = all[0:count-1];
endfunction

// Wait until a port has both readies high and has been quiet for a while
task automatic egress_wait_quiet(int unsigned port_index, string label);
  bit quiet;
  longint unsigned since;
  quiet = 1'b0;
  since = cycle;
  for (int waited = 0; waited < 20000 && !quiet; waited++) begin
    @(posedge clk);
    quiet = offer_ready[port_index*NUM_CLASSES] && offer_ready[port_index*NUM_CLASSES+1] &&
        cycle > since + 100;
  end
  if (!quiet) tb_error($sformatf("%s: port %0d not ready", label, port_index));
endtask

// A pending head Y enters ahead of the armed head A of its class, and local time passes
// both between Y's install cycle i and i + 1. Y must go first, within the release bound
// counted from i + 1, and A after it. Y is installed into an empty queue on lane 1, or
// behind a frame that is taken, on lane 0. Rounds alternate the class and add a cycle
// now and then, so the watch meets Y in both of its check phases.
task automatic test_watch_displace_cancel();
  localparam int unsigned Port = 2;
  int unsigned lanes_seen[HEAD_LANES];
  egress_priority_on = 1'b1;
  set_ports_unlimited(1'b1);
  freeze_time(1'b1);
  egress_configure_port(Port);
  lanes_seen = '{default: 0};
  for (int round = 0; round < 16; round++) begin
    string label;
    bit cls;
    bit successor;
    int unsigned key_a;
    int unsigned key_y;
    int unsigned queue_a;
    int unsigned queue_y;
    longint unsigned base;
    longint unsigned offset_a;
    longint unsigned offset_y;
    longint unsigned time_a;
    longint unsigned time_y;
    longint unsigned install;
    longint unsigned start;
    bit [BUFFER_W-1:0] first_a;
    bit [BUFFER_W-1:0] first_y;
    bit [BUFFER_W-1:0] head_a;
    bit [BUFFER_W-1:0] head_y;
    int lane;
    int index_a;
    int index_y;
    int index;

    cls = round[0];
    successor = round[1];
    key_a = 2 * rng.below(QUEUES_PER_PORT / 2) + cls;
    do key_y = 2 * rng.below(QUEUES_PER_PORT / 2) + cls; while (key_y == key_a);
    queue_a = queue_of(Port, key_a / NUM_CLASSES, cls);
    queue_y = queue_of(Port, key_y / NUM_CLASSES, cls);
    label   = $sformatf("round %0d class %0d %s", round, cls, successor ? "lane 0" : "lane 1");
    egress_watch(Port);

    // Y ahead of A by time, or level with it on a lower queue
    base = now_ext - 64;
    offset_y = rng.below(4);
    if (queue_y < queue_a && rng.below(2) == 0) offset_a = offset_y;
    else offset_a = offset_y + 1 + rng.below(8);
    time_a  = base + offset_a + EGRESS_SHORT_RECOVERY;
    time_y  = base + offset_y + EGRESS_SHORT_RECOVERY;

    // A pending and armed, Y's first frame taken or waiting at a low ready
    first_a = new_buffer();
    head_a  = new_buffer();
    first_y = new_buffer();
    head_y  = new_buffer();
    send(first_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, cls,
         base + offset_a);
    send(head_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, cls,
         base + offset_a);
    relay.wait_idle();
    wait_offer(first_a, Port, 20000, index);
    if (index < 0) tb_error($sformatf("%s: first frame of A not offered", label));
    if (successor) egress_set_class_enable(Port, cls ? 2'b01 : 2'b10);
    send(first_y, 64, egress_cross_stream(Port, key_y), key_y / NUM_CLASSES, Port, cls,
         base + offset_y);
    if (successor) begin
      send(head_y, 64, egress_cross_stream(Port, key_y), key_y / NUM_CLASSES, Port, cls,
           base + offset_y);
      relay.wait_idle();
      wait_cycles(100);
    end else begin
      relay.wait_idle();
      wait_offer(first_y, Port, 20000, index);
      if (index < 0) tb_error($sformatf("%s: first frame of Y not offered", label));
      egress_wait_quiet(Port, label);
    end

    // Local time to just before Y, then Y's install with the crossing of both behind it
    advance_time(time_y - 1 - rng.below(40) - now_ext);
    wait_cycles(8 + rng.below(2));
    egress_log.delete();
    if (successor) begin
      to_negedge();
      egress_set_class_enable(Port, 2'b11);
    end else begin
      send(head_y, 64, egress_cross_stream(Port, key_y), key_y / NUM_CLASSES, Port, cls,
           base + offset_y);
    end
    egress_wait_install(queue_y, 20000, lane);
    if (lane < 0) begin
      tb_error($sformatf("%s: Y not installed", label));
      continue;
    end
    install = cycle;
    lanes_seen[lane]++;
    if (now_ext >= time_y) tb_error($sformatf("%s: Y due before its install", label));
    egress_jump_time(time_a + rng.below(3));
    wait_offer(head_a, Port, 20000, index);
    wait_cycles(20);

    // Y first, within the bound from the crossing, then A, each with its own time
    index_y = egress_find_transfer(head_y);
    index_a = egress_find_transfer(head_a);
    start   = egress_crossing(time_y);
    if (start < install) start = install;
    if (index_y < 0 || index_a < 0) begin
      tb_error($sformatf("%s: Y or A not transferred", label));
    end else begin
      if (egress_log[index_y].cycle >= egress_log[index_a].cycle)
        tb_error($sformatf("%s: A transferred before Y", label));
      if (egress_log[index_y].eligibility != time_y[TIME_W-1:0] ||
          egress_log[index_a].eligibility != time_a[TIME_W-1:0] ||
          egress_log[index_y].cls != cls || egress_log[index_a].cls != cls)
        tb_error($sformatf("%s: wrong class or time on a transfer", label));
      if (egress_log[index_y].cycle > start + EGRESS_RELEASE_BOUND)
        tb_error($sformatf(
                 "%s: Y installed in %0d, due from %0d, transferred in %0d",
                 label,
                 install,
                 start,
                 egress_log[index_y].cycle
                 ));
      $display("INFO %s: Y installed in %0d on lane %0d, due from %0d, Y taken at +%0d, A at +%0d",
               label, install, lane, start, egress_log[index_y].cycle - start,
               egress_log[index_a].cycle - start);
    end
    for (longint unsigned c = start; index_y >= 0 && c <= egress_log[index_y].cycle; c++) begin
      if (!egress_ready_seen.exists(c) || egress_ready_seen[c] != '1)
        tb_error($sformatf("%s: port not ready in cycle %0d", label, c));
    end
    if (egress_log.size() != (successor ? 3 : 2))
      tb_error($sformatf(
               "%s: %0d transfers, expected %0d", label, egress_log.size(), successor ? 3 : 2));

    advance_time(3 * EGRESS_SHORT_RECOVERY);
    egress_watch(-1);
  end
  foreach (lanes_seen[l]) begin
    if (lanes_seen[l] == 0) tb_error($sformatf("no install of Y on lane %0d", l));
  end
  freeze_time(1'b0);
  set_ports_unlimited(1'b0);
  drain(0);
endtask

// A class 1 head A reached exactly by the input of cycle x, with class 0 heads waiting
// at a low class 0 ready that rises in x + 2. The class 0 transfer the lag rule allows
// in x + 2 does not hold A back: A is offered within the release bound from x. Rounds
// add a cycle now and then, so x falls on both check phases of the port.
task automatic test_class0_behind_class1_lag();
  localparam int unsigned Port = 6;
  int unsigned early_class0;
  egress_priority_on = 1'b1;
  set_ports_unlimited(1'b1);
  freeze_time(1'b1);
  egress_configure_port(Port);
  early_class0 = 0;
  for (int round = 0; round < 12; round++) begin
    string label;
    int unsigned key_a;
    int unsigned queue_a;
    int unsigned keys_low[$];
    bit [BUFFER_W-1:0] first_a;
    bit [BUFFER_W-1:0] head_a;
    bit [BUFFER_W-1:0] lows[$];
    longint unsigned base;
    longint unsigned time_a;
    longint unsigned reached;
    longint unsigned install;
    int index;
    int index_a;

    label   = $sformatf("round %0d", round);
    key_a   = 2 * rng.below(QUEUES_PER_PORT / 2) + 1;
    queue_a = queue_of(Port, key_a / NUM_CLASSES, 1'b1);
    keys_low.delete();
    egress_pick_class(3, 1'b0, keys_low);
    egress_watch(Port);

    // A pending, its first frame taken
    base = now_ext - 64;
    time_a = base + EGRESS_SHORT_RECOVERY;
    first_a = new_buffer();
    head_a = new_buffer();
    send(first_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, 1'b1, base);
    send(head_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, 1'b1, base);
    relay.wait_idle();
    wait_offer(first_a, Port, 20000, index);
    if (index < 0) tb_error($sformatf("%s: first frame of A not offered", label));
    egress_wait_quiet(Port, label);
    if (!egress_install_cycle.exists(queue_a)) begin
      tb_error($sformatf("%s: A not installed", label));
      continue;
    end
    install = egress_install_cycle[queue_a];

    // Class 0 heads due at once, held at a low class 0 ready
    to_negedge();
    egress_set_class_enable(Port, 2'b10);
    lows.delete();
    foreach (keys_low[k]) begin
      lows.push_back(new_buffer());
      send(lows[k], 64, egress_cross_stream(Port, keys_low[k]), keys_low[k] / NUM_CLASSES, Port,
           1'b0, base);
    end
    relay.wait_idle();
    advance_time(time_a - 1 - rng.below(100) - now_ext);
    wait_cycles(40 + rng.below(2));
    egress_log.delete();

    // In x, the input reaches A exactly. Class 0 ready rises in x + 2.
    to_negedge();
    reached = cycle + 1;
    egress_jump_time(time_a);
    to_negedge();
    to_negedge();
    egress_set_class_enable(Port, 2'b11);
    wait_offer(head_a, Port, 200, index);
    foreach (lows[k]) wait_offer(lows[k], Port, 2000, index);
    wait_cycles(20);

    if (egress_crossing(time_a) != reached)
      tb_error($sformatf(
               "%s: A reached in %0d, expected %0d", label, egress_crossing(time_a), reached));
    index_a = egress_find_transfer(head_a);
    if (index_a < 0) begin
      tb_error($sformatf("%s: A not transferred", label));
    end else begin
      if (!egress_log[index_a].cls || egress_log[index_a].eligibility != time_a[TIME_W-1:0])
        tb_error($sformatf("%s: A transferred on the wrong class or time", label));
      if (egress_log[index_a].cycle > reached + EGRESS_RELEASE_BOUND)
        tb_error($sformatf(
                 "%s: A due from %0d, transferred in %0d", label, reached, egress_log[index_a].cycle
                 ));
      if (egress_transfers_between(1'b0, reached + 2, reached + 2) != 0) early_class0++;
      $display("INFO %s: A due from %0d, taken at +%0d, %0d class 0 transfers before it", label,
               reached, egress_log[index_a].cycle - reached, egress_transfers_between(
               1'b0, 0, egress_log[index_a].cycle));
    end
    egress_check_lag(label, install, time_a, index_a);
    if (egress_log.size() != 1 + lows.size())
      tb_error($sformatf(
               "%s: %0d transfers, expected %0d", label, egress_log.size(), 1 + lows.size()));

    advance_time(3 * EGRESS_SHORT_RECOVERY);
    egress_watch(-1);
  end
  $display("INFO class 0 taken in the cycle the lag rule still allows: %0d of 12 rounds",
           early_class0);
  freeze_time(1'b0);
  set_ports_unlimited(1'b0);
  drain(0);
endtask

// A class 1 head installed in cycle i and reached by the input of i + 1 (or of i + 2),
// ahead of a later class 1 head that is armed, with class 0 heads due and their ready
// rising in i + 5. No class 0 transfer may pass the class 1 head from i + 5 (or i + 6)
// on. The head is installed on lane 1 into an empty queue or on lane 0 behind a frame
// that is taken.
task automatic test_class1_late_install();
  localparam int unsigned Port = 1;
  int unsigned lanes_seen[HEAD_LANES];
  egress_priority_on = 1'b1;
  set_ports_unlimited(1'b1);
  freeze_time(1'b1);
  egress_configure_port(Port);
  lanes_seen = '{default: 0};
  for (int round = 0; round < 16; round++) begin
    string label;
    bit successor;
    longint unsigned slack;
    int unsigned key_a;
    int unsigned key_b;
    int unsigned queue_a;
    int unsigned keys_high[$];
    int unsigned keys_low[$];
    bit [BUFFER_W-1:0] first_a;
    bit [BUFFER_W-1:0] head_a;
    bit [BUFFER_W-1:0] first_b;
    bit [BUFFER_W-1:0] head_b;
    bit [BUFFER_W-1:0] lows[$];
    longint unsigned base;
    longint unsigned time_a;
    longint unsigned install;
    longint unsigned due;
    int lane;
    int index;
    int index_a;

    successor = round[0];
    slack = round[1];
    label = $sformatf(
        "round %0d %s, reached by the input of i + %0d",
        round,
        successor ? "lane 0" : "lane 1",
        1 + slack
    );
    keys_high.delete();
    egress_pick_class(2, 1'b1, keys_high);
    key_a   = keys_high[0];
    key_b   = keys_high[1];
    queue_a = queue_of(Port, key_a / NUM_CLASSES, 1'b1);
    keys_low.delete();
    egress_pick_class(3, 1'b0, keys_low);
    egress_watch(Port);

    // A later class 1 head B is pending and armed, so the head under test enters ahead of
    // it. The first class 1 frame is taken, or waits at a low class 1 ready with the second
    // behind it. Class 0 heads wait at a low class 0 ready.
    base = now_ext - 64 - 4096;
    time_a = base + EGRESS_SHORT_RECOVERY;
    first_a = new_buffer();
    head_a = new_buffer();
    first_b = new_buffer();
    head_b = new_buffer();
    to_negedge();
    egress_set_class_enable(Port, 2'b10);
    send(first_b, 64, egress_cross_stream(Port, key_b), key_b / NUM_CLASSES, Port, 1'b1,
         base + 4096);
    send(head_b, 64, egress_cross_stream(Port, key_b), key_b / NUM_CLASSES, Port, 1'b1,
         base + 4096);
    relay.wait_idle();
    wait_offer(first_b, Port, 20000, index);
    if (index < 0) tb_error($sformatf("%s: first frame of B not offered", label));
    wait_cycles(20);
    to_negedge();
    egress_set_class_enable(Port, successor ? 2'b00 : 2'b10);
    send(first_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, 1'b1, base);
    if (successor)
      send(head_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, 1'b1, base);
    lows.delete();
    foreach (keys_low[k]) begin
      lows.push_back(new_buffer());
      send(lows[k], 64, egress_cross_stream(Port, keys_low[k]), keys_low[k] / NUM_CLASSES, Port,
           1'b0, base);
    end
    relay.wait_idle();
    if (!successor) begin
      wait_offer(first_a, Port, 20000, index);
      if (index < 0) tb_error($sformatf("%s: first class 1 frame not offered", label));
    end
    wait_cycles(100);
    advance_time(time_a - 2 - rng.below(100) - now_ext);
    wait_cycles(8 + round[2]);
    egress_log.delete();

    // Install in i, the crossing right behind it
    if (successor) begin
      to_negedge();
      egress_set_class_enable(Port, 2'b10);
    end else begin
      send(head_a, 64, egress_cross_stream(Port, key_a), key_a / NUM_CLASSES, Port, 1'b1, base);
    end
    egress_wait_install(queue_a, 20000, lane);
    if (lane < 0) begin
      tb_error($sformatf("%s: class 1 head not installed", label));
      continue;
    end
    install = cycle;
    lanes_seen[lane]++;
    if (now_ext >= time_a) tb_error($sformatf("%s: head due before its install", label));
    egress_jump_time(time_a - slack);
    if (slack != 0) begin
      to_negedge();
      egress_jump_time(time_a + rng.below(3));
    end
    while (cycle < install + EGRESS_PRIORITY_LAG) to_negedge();
    egress_set_class_enable(Port, 2'b11);
    wait_offer(head_a, Port, 200, index);
    foreach (lows[k]) wait_offer(lows[k], Port, 2000, index);
    wait_cycles(20);

    due = egress_crossing(time_a);
    if (due != install + 1 + slack)
      tb_error($sformatf("%s: installed in %0d, reached in %0d", label, install, due));
    index_a = egress_find_transfer(head_a);
    if (index_a < 0) begin
      tb_error($sformatf("%s: class 1 head not transferred", label));
    end else begin
      if (!egress_log[index_a].cls || egress_log[index_a].eligibility != time_a[TIME_W-1:0])
        tb_error($sformatf("%s: class 1 head transferred on the wrong class or time", label));
      $display("INFO %s: installed in %0d, class 1 taken at +%0d, %0d class 0 transfers before it",
               label, install, egress_log[index_a].cycle - install, egress_transfers_between(
               1'b0, 0, egress_log[index_a].cycle));
    end
    egress_check_lag(label, install, time_a, index_a);
    if (egress_log.size() != 1 + lows.size() + (successor ? 1 : 0))
      tb_error($sformatf(
               "%s: %0d transfers, expected %0d",
               label,
               egress_log.size(),
               1 + lows.size() + (successor ? 1 : 0)
               ));

    // B goes once local time reaches it
    advance_time(3 * EGRESS_SHORT_RECOVERY);
    wait_offer(head_b, Port, 2000, index);
    if (index < 0) tb_error($sformatf("%s: B not offered", label));
    egress_watch(-1);
  end
  foreach (lanes_seen[l]) begin
    if (lanes_seen[l] == 0) tb_error($sformatf("no class 1 install on lane %0d", l));
  end
  freeze_time(1'b0);
  set_ports_unlimited(1'b0);
  drain(0);
endtask

always @(posedge clk) nat_power_monitor_pkg::tick();

task automatic run_egress_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "precision": fork test_precision(); join
    "heads_cross_together": fork test_heads_cross_together(); join
    "class0_behind_class1": fork test_class0_behind_class1(); join
    "port_stall_3s": fork test_port_stall_3s(); join
    "stall_4s_requeue": fork test_stall_4s_requeue(); join
    "priority_every_cycle": fork test_priority_every_cycle(); join
    "shared_queues_hol": fork test_shared_queues_hol(); join
    "power_10pct": fork test_power_10pct(); join
    "watch_displace_cancel": fork test_watch_displace_cancel(); join
    "class0_behind_class1_lag": fork test_class0_behind_class1_lag(); join
    "class1_late_install": fork test_class1_late_install(); join
    default: found = 1'b0;
  endcase
endtask

// Cycle budget of a test in this file, 0 for the default
function automatic longint unsigned egress_budget(string name);
  case (name)
    "precision": return 1_500_000;
    "port_stall_3s": return 600_000;
    "stall_4s_requeue": return 1_000_000;
    "priority_every_cycle": return 900_000;
    "shared_queues_hol": return 700_000;
    "power_10pct": return 700_000;
    default: return 0;
  endcase
endfunction
