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
  set_sweep_interval(4);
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
  set_sweep_interval(4);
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
    default: found = 1'b0;
  endcase
endtask

// Cycle budget of a test in this file, 0 for the default
function automatic longint unsigned egress_budget(string name);
  case (name)
    "precision": return 1_500_000;
    "port_stall_3s": return 600_000;
    "stall_4s_requeue": return 900_000;
    "priority_every_cycle": return 900_000;
    "shared_queues_hol": return 700_000;
    "power_10pct": return 700_000;
    default: return 0;
  endcase
endfunction
