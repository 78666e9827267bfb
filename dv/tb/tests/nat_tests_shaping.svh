// Tests of the shaping area, included in nat_tb

// Backlogged runs for the rate measurement, one stream per queue and port
localparam int unsigned SHAPING_BACKLOG_LANES = 8;
localparam int unsigned SHAPING_BACKLOG_DEPTH = 12;
localparam int unsigned SHAPING_RATE_WINDOW = 100_000;

typedef struct {
  int unsigned stream;
  int unsigned ingress;
  int unsigned egress;
  int unsigned length;
  longint unsigned requested_numerator;
  longint unsigned requested_denominator;
  longint unsigned recovery;
  longint unsigned total;
  longint unsigned sent;
  longint unsigned offered;
  longint unsigned last_eligibility;
  longint unsigned first_held;
  longint unsigned first_held_index;
  longint unsigned window_end;
  bit held;
  bit measured;
  bit backlog_broken;
  string label;
} shaping_backlog_lane_t;

shaping_backlog_lane_t shaping_lanes[$];
longint unsigned shaping_lane_arrivals[SHAPING_BACKLOG_LANES][$];
bit [BUFFER_W-1:0] shaping_lane_buffers[SHAPING_BACKLOG_LANES][$];
longint unsigned shaping_lane_bad_spacing[SHAPING_BACKLOG_LANES];
int unsigned shaping_offers_seen = 0;

// Exact ceil(a * b / c) for the widths used here
function automatic longint unsigned shaping_ceil_product(longint unsigned a, longint unsigned b,
                                                         longint unsigned c);
  logic [127:0] product;
  product = 128'(a) * 128'(b);
  return 64'((product + 128'(c) - 1) / 128'(c));
endfunction

// Eligibility time of an offer on the extended time line, which is never after the offer
function automatic longint unsigned shaping_offer_time(offer_record_t record);
  return record.now - 64'(TIME_W'(record.now[TIME_W-1:0] - record.eligibility));
endfunction

// One lane: its own stream, group, queue and port, at numerator / denominator ns per bit
task automatic shaping_add_lane(string label, int unsigned stream, int unsigned ingress,
                                int unsigned egress, int unsigned length, int unsigned burst,
                                longint unsigned numerator, longint unsigned denominator,
                                longint unsigned window);
  shaping_backlog_lane_t lane;
  longint unsigned raw;
  int unsigned group;
  if (shaping_lanes.size() >= SHAPING_BACKLOG_LANES) begin
    tb_error("too many lanes");
    return;
  end
  lane.label = label;
  lane.stream = stream;
  lane.ingress = ingress;
  lane.egress = egress;
  lane.length = length;
  lane.requested_numerator = numerator;
  lane.requested_denominator = denominator;
  group = stream % NUM_GROUPS;
  sched_set(stream, real'(numerator) / real'(denominator), burst, group);
  group_set(group, 268435455);
  qmap(egress, ingress, 1'b1, queue_of(egress, ingress, 1'b1));

  // Firmware rounds up to 24 fractional bits
  raw = shaping_ceil_product(numerator, 64'd1 << 24, denominator);
  if (model.streams[stream].ns_per_bit != raw)
    tb_error($sformatf(
             "%s: ns_per_bit %0d set, %0d expected", label, model.streams[stream].ns_per_bit, raw));
  lane.recovery = shaping_ceil_product(64'(8 * length), raw, 256);

  // Burst frames go out on arrival, the next one is k0, then the window and a few more
  lane.total = 64'(burst / (8 * length)) + 1 + window + 4;
  lane.sent = 0;
  lane.offered = 0;
  lane.last_eligibility = now_ext;
  lane.held = 1'b0;
  lane.measured = 1'b0;
  lane.backlog_broken = 1'b0;
  lane.window_end = window;
  shaping_lane_arrivals[shaping_lanes.size()].delete();
  shaping_lane_buffers[shaping_lanes.size()].delete();
  shaping_lane_bad_spacing[shaping_lanes.size()] = 0;
  shaping_lanes.push_back(lane);

  if (model.log_file == 0) tb_error("no rate log, so the long-term rate cannot be checked");
  else
    $fdisplay(
        model.log_file,
        "measure %0d %0d %0d %0d/%0d",
        stream,
        model.streams[stream].generation,
        window,
        numerator,
        denominator
    );
endtask

// Lane offers in order, with the backlog, spacing and rate window checked on the way
function automatic void shaping_lane_offer(int lane_index, offer_record_t record);
  longint unsigned eligibility;
  longint unsigned arrival;
  bit [BUFFER_W-1:0] buffer;
  eligibility = shaping_offer_time(record);
  arrival = shaping_lane_arrivals[lane_index].pop_front();
  buffer = shaping_lane_buffers[lane_index].pop_front();
  if (buffer != record.buffer) begin
    tb_error($sformatf(
             "%s: buffer %0d offered, %0d expected",
             shaping_lanes[lane_index].label,
             record.buffer,
             buffer
             ));
  end

  // Backlogged frames follow each other by exactly L
  if (shaping_lanes[lane_index].held && eligibility - shaping_lanes[lane_index].last_eligibility !=
      shaping_lanes[lane_index].recovery) begin
    if (shaping_lane_bad_spacing[lane_index] == 0)
      tb_error($sformatf(
               "%s: frame %0d eligible %0d LSB after the one before, L is %0d",
               shaping_lanes[lane_index].label,
               shaping_lanes[lane_index].offered,
               eligibility - shaping_lanes[lane_index].last_eligibility,
               shaping_lanes[lane_index].recovery
               ));
    shaping_lane_bad_spacing[lane_index]++;
  end

  if (!shaping_lanes[lane_index].held) begin
    if (eligibility > arrival) begin
      shaping_lanes[lane_index].held = 1'b1;
      shaping_lanes[lane_index].first_held = eligibility;
      shaping_lanes[lane_index].first_held_index = shaping_lanes[lane_index].offered;
    end
  end else if (!shaping_lanes[lane_index].measured) begin
    if (eligibility <= arrival) shaping_lanes[lane_index].backlog_broken = 1'b1;
    if (shaping_lanes[lane_index].offered - shaping_lanes[lane_index].first_held_index ==
        shaping_lanes[lane_index].window_end) begin
      shaping_lanes[lane_index].measured = 1'b1;
      shaping_report_lane_rate(lane_index, eligibility - shaping_lanes[lane_index].first_held);
    end
  end
  shaping_lanes[lane_index].last_eligibility = eligibility;
  shaping_lanes[lane_index].offered++;
endfunction

// Long-term rate, never above the requested rate and at most 1 ppm below it
function automatic void shaping_report_lane_rate(int lane_index, longint unsigned span);
  logic [127:0] delivered;
  logic [127:0] allowed;
  logic signed [127:0] difference;
  real error_ppm;
  shaping_backlog_lane_t lane;
  lane = shaping_lanes[lane_index];

  // Error is bits * (numerator / denominator) / (span in ns) - 1
  delivered = 128'(lane.window_end) * 128'(8 * lane.length) * 128'(NS) *
      128'(lane.requested_numerator);
  allowed = 128'(span) * 128'(lane.requested_denominator);
  difference = $signed(delivered - allowed);
  error_ppm = 1.0e6 * real'(difference) / real'(allowed);
  $display("METRIC rate_error_ppm_%s %0.6f ppm target <= 0", lane.label, error_ppm);
  $display("METRIC rate_error_ppm_%s %0.6f ppm target >= -1", lane.label, error_ppm);
  if (lane.backlog_broken)
    tb_error($sformatf("%s: a frame in the window was eligible on arrival", lane.label));
  if (delivered > allowed)
    tb_error($sformatf("%s: released rate %0.6f ppm above the requested rate", lane.label, error_ppm
             ));
  if (128'(1_000_000) * delivered < 128'(999_999) * allowed)
    tb_error($sformatf(
             "%s: released rate %0.6f ppm below the requested rate", lane.label, -error_ppm));
endfunction

// Keep every lane fed to its depth and hold local time at most two frames past the last offer
// of the lane furthest behind, so every frame arrives while its stream is backlogged
task automatic shaping_run_lanes();
  bit busy;
  longint unsigned started;
  longint unsigned target;
  longint unsigned step;
  longint unsigned limit;
  set_ports_unlimited(1'b1);
  limit = boost_limit();
  started = cycle;
  shaping_offers_seen = offers.size();
  do begin
    @(negedge clk);
    busy = 1'b0;

    // New offers
    while (shaping_offers_seen < offers.size()) begin
      offer_record_t record;
      record = offers[shaping_offers_seen];
      shaping_offers_seen++;
      foreach (shaping_lanes[i]) begin
        if (record.stream == shaping_lanes[i].stream && record.port == shaping_lanes[i].egress)
          shaping_lane_offer(i, record);
      end
    end

    // Refill and pace
    target = 0;
    foreach (shaping_lanes[i]) begin
      if (shaping_lanes[i].offered < shaping_lanes[i].total) begin
        longint unsigned lane_target;
        busy = 1'b1;
        while (shaping_lanes[i].sent < shaping_lanes[i].total &&
               shaping_lanes[i].sent - shaping_lanes[i].offered < SHAPING_BACKLOG_DEPTH) begin
          bit [BUFFER_W-1:0] buffer;
          buffer = new_buffer();
          send(buffer, shaping_lanes[i].length, shaping_lanes[i].stream, shaping_lanes[i].ingress,
               shaping_lanes[i].egress, 1'b1, now_ext);
          shaping_lane_arrivals[i].push_back(now_ext);
          shaping_lane_buffers[i].push_back(buffer);
          shaping_lanes[i].sent++;
        end
        lane_target = shaping_lanes[i].last_eligibility + 2 * shaping_lanes[i].recovery;
        if (target == 0 || lane_target < target) target = lane_target;
      end
    end
    step = (busy && target > now_ext + TIME_STEP) ? target - now_ext - TIME_STEP : 0;
    time_boost <= (step < limit) ? step : limit;
  end while (busy);
  time_boost <= 0;
  @(posedge clk);
  set_ports_unlimited(1'b0);
  $display("INFO %0d backlogged lanes done in %0d cycles", shaping_lanes.size(), cycle - started);

  foreach (shaping_lanes[i]) begin
    if (!shaping_lanes[i].measured)
      tb_error($sformatf("%s: window not completed", shaping_lanes[i].label));
    check_stream_counters(shaping_lanes[i].stream);
  end
endtask

// Rate accuracy at 0.1 ns per bit and the burst-long case, lanes of about 55 ns per frame
task automatic test_rate_accuracy_fast();
  longint unsigned window;
  window = SHAPING_RATE_WINDOW;
  void'($value$plusargs("RATE_WINDOW=%d", window));
  set_sweep_interval(16);

  // At 0.1 ns per bit a 69-byte frame rounds L up by 0.94 LSB
  shaping_lanes.delete();
  shaping_add_lane("ns_per_bit_0p1", 300, 0, 0, 69, 2 * 8 * 69, 1, 10, window);
  shaping_add_lane("burst_long", 301, 1, 1, 65, 8 * 65, 1_677_728 * 2 + 1, 64'd1 << 25, window);
  shaping_run_lanes();
  drain(100 * US);
  check_global_counters();
endtask

// Rate accuracy at 1.0, 8.0 and 500/3 ns per bit, lanes of about 84 us per frame
task automatic test_rate_accuracy_slow();
  longint unsigned window;
  window = SHAPING_RATE_WINDOW;
  void'($value$plusargs("RATE_WINDOW=%d", window));
  set_sweep_interval(16);

  shaping_lanes.delete();
  shaping_add_lane("ns_per_bit_1", 302, 2, 2, 10500, 2 * 8 * 10500, 1, 1, window);
  shaping_add_lane("ns_per_bit_8", 303, 3, 3, 1313, 2 * 8 * 1313, 8, 1, window);
  shaping_add_lane("ns_per_bit_500_3", 304, 4, 4, 63, 2 * 8 * 63, 500, 3, window);
  shaping_run_lanes();
  drain(100 * US);
  check_global_counters();
endtask

// Burst-long frames: every backlogged frame exactly L after the one before. The request is
// 1/8 step above a whole ns_per_bit, so firmware rounding alone costs 0.52 ppm and one lost LSB
// per frame (0.29 ppm) would break the 1 ppm bound.
task automatic test_burst_long_rate();
  longint unsigned window;
  window = SHAPING_RATE_WINDOW;
  void'($value$plusargs("RATE_WINDOW=%d", window));
  set_sweep_interval(16);
  shaping_lanes.delete();
  shaping_add_lane("burst_long", 301, 5, 6, 65, 8 * 65, 1_677_728 * 8 + 1, 64'd1 << 27, window);
  shaping_run_lanes();
  if (shaping_lane_bad_spacing[0] != 0)
    tb_error($sformatf(
             "burst-long frames: %0d not L after the one before", shaping_lane_bad_spacing[0]));
  drain(10 * US);
  check_global_counters();
endtask

// Exact bucket update of the interface specification, written apart from the model so the
// directed tests below have their own expected times (extended time, no wrap in these tests)
longint unsigned shaping_spec_rate[int unsigned];
longint unsigned shaping_spec_burst[int unsigned];
longint unsigned shaping_spec_e2f[int unsigned];
longint unsigned shaping_spec_bucket[int unsigned];
int unsigned shaping_spec_group[int unsigned];
longint unsigned shaping_spec_group_time[int unsigned];
bit shaping_spec_group_valid[int unsigned];
longint unsigned shaping_spec_mrt[int unsigned];
bit shaping_spec_charged[int unsigned];

function automatic longint unsigned shaping_spec_later(longint unsigned x, longint unsigned y);
  return (x > y) ? x : y;
endfunction

// First WRITE: the bucket is full for every admissible arrival
function automatic void shaping_spec_configure(int unsigned stream, real ns_per_bit,
                                               int unsigned burst, int unsigned group);
  longint unsigned raw;
  raw = longint'($ceil(ns_per_bit * 16777216.0));
  shaping_spec_rate[stream] = raw;
  shaping_spec_burst[stream] = burst;
  shaping_spec_e2f[stream] = 64'((128'(burst) * 128'(raw)) >> 8);
  shaping_spec_group[stream] = group;
  if (!shaping_spec_bucket.exists(stream)) begin
    shaping_spec_bucket[stream]  = 0;
    shaping_spec_charged[stream] = 1'b0;
  end
  if (!shaping_spec_group_valid.exists(group)) shaping_spec_group_valid[group] = 1'b0;
endfunction

function automatic void shaping_spec_group_set(int unsigned group, int unsigned mrt_ns);
  shaping_spec_mrt[group] = mrt_ns;
  if (!shaping_spec_group_valid.exists(group)) shaping_spec_group_valid[group] = 1'b0;
endfunction

// One frame that passed checks 1 to 3 and found a credit, giving keep and E
function automatic bit shaping_spec_frame(int unsigned stream, int unsigned length,
                                          longint unsigned arrival,
                                          output longint unsigned eligibility);
  longint unsigned recovery;
  longint unsigned start;
  longint unsigned finish;
  int unsigned group;
  group = shaping_spec_group[stream];
  recovery = shaping_ceil_product(64'(8 * length), shaping_spec_rate[stream], 256);
  start = shaping_spec_bucket[stream] + recovery;
  finish = shaping_spec_bucket[stream] + shaping_spec_e2f[stream];
  eligibility = shaping_spec_later(arrival, start);
  if (shaping_spec_group_valid[group])
    eligibility = shaping_spec_later(eligibility, shaping_spec_group_time[group]);
  if (8 * length > shaping_spec_burst[stream]) return 1'b0;
  if (eligibility > arrival + (64'(shaping_spec_mrt[group]) << 16)) return 1'b0;
  shaping_spec_group_time[group] = eligibility;
  shaping_spec_group_valid[group] = 1'b1;
  shaping_spec_charged[stream] = 1'b1;
  if (eligibility < finish) shaping_spec_bucket[stream] = start;
  else if (8 * length == shaping_spec_burst[stream]) shaping_spec_bucket[stream] = eligibility;
  else shaping_spec_bucket[stream] = eligibility - shaping_spec_e2f[stream] + recovery;
  return 1'b1;
endfunction

// Result checks against the reference
task automatic shaping_expect_offer(string what, bit [BUFFER_W-1:0] buffer, int port,
                                    longint unsigned eligibility);
  int index;
  index = find_offer(buffer, port);
  if (index < 0) tb_error($sformatf("%s: buffer %0d not offered on port %0d", what, buffer, port));
  else if (offers[index].eligibility != TIME_W'(eligibility))
    tb_error(
        $sformatf(
        "%s: eligible at %h, expected %h", what, offers[index].eligibility, TIME_W'(eligibility)));
endtask

task automatic shaping_expect_released(string what, bit [BUFFER_W-1:0] buffer, int count);
  if (count_releases(buffer) != count)
    tb_error($sformatf(
             "%s: buffer %0d released %0d times, expected %0d",
             what,
             buffer,
             count_releases(
                 buffer
             ),
             count
             ));
endtask

task automatic shaping_expect_counts(int unsigned stream, int unsigned pass_expected,
                                     int unsigned discard_expected);
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;
  stream_read(stream, pass, discard, config_value, bucket);
  if (pass != pass_expected || discard != discard_expected)
    tb_error($sformatf(
             "stream %0d pass %0d discard %0d, expected %0d and %0d",
             stream,
             pass,
             discard,
             pass_expected,
             discard_expected
             ));
endtask

task automatic shaping_expect_bucket(int unsigned stream);
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;
  if (!shaping_spec_charged[stream]) return;
  stream_read(stream, pass, discard, config_value, bucket);
  if (bucket != TIME_W'(shaping_spec_bucket[stream]))
    tb_error(
        $sformatf(
        "stream %0d bucket %h, expected %h", stream, bucket, TIME_W'(shaping_spec_bucket[stream])));
endtask

task automatic shaping_expect_global(bit [APB_ADDR_W-1:0] address, int unsigned value, string what);
  bit [31:0] data;
  bit error;
  apb_read(address, data, error);
  if (data != value) tb_error($sformatf("%s count %0d, expected %0d", what, data, value));
endtask

// An idle group swept only through unconfigured stream indices
task automatic test_group_clamp_unconfigured();
  longint unsigned start;
  longint unsigned eligibility;
  bit [BUFFER_W-1:0] buffers[4];
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;

  set_sweep_interval(64);
  sched_set(17, 500.0, 12176, 57);
  group_set(57, 10000000);
  qmap(3, 5, 1, 57);
  shaping_spec_configure(17, 500.0, 12176, 57);
  shaping_spec_group_set(57, 10000000);

  // The second frame leaves G 6.088 ms after the first
  start = now_ext - 2 * US;
  for (int k = 0; k < 2; k++) begin
    buffers[k] = new_buffer();
    send(buffers[k], 1522, 17, 5, 3, 1'b1, start + k * US);
  end
  drain(200 * US);
  for (int k = 0; k < 2; k++) begin
    if (!shaping_spec_frame(17, 1522, start + k * US, eligibility)) tb_error("reference discards");
    shaping_expect_offer($sformatf("frame %0d before the idle time", k + 1), buffers[k], 3,
                         eligibility);
  end

  // Idle for 3 s. The sweeper reaches group 57 only with streams 57, 185 and so on, all unconfigured.
  set_sweep_interval(16);
  advance_time(3 * SECOND);
  set_sweep_interval(64);

  start = now_ext - US;
  for (int k = 2; k < 4; k++) begin
    buffers[k] = new_buffer();
    send(buffers[k], 1522, 17, 5, 3, 1'b1, start + (k - 2) * 100 * NS);
  end
  relay.wait_idle();
  wait_cycles(100);
  shaping_expect_offer("first frame after the idle time", buffers[2], 3, start);
  drain(200 * US);
  shaping_expect_offer("second frame after the idle time", buffers[3], 3,
                       start + 64'd12176 * 500 * NS);
  shaping_expect_released("frames after the idle time", buffers[2], 0);
  shaping_expect_released("frames after the idle time", buffers[3], 0);
  stream_read(17, pass, discard, config_value, bucket);
  if (pass != 4 || discard != 0)
    tb_error($sformatf("stream 17 pass %0d discard %0d, expected 4 and 0", pass, discard));
  check_global_counters();
endtask

// Copies whose first copy fails check 2 or check 6 leave the chain open for the next copy
task automatic test_copy_chain();
  int unsigned fill_queue;
  longint unsigned arrival;
  longint unsigned eligibility;
  longint unsigned recovery;
  bit [BUFFER_W-1:0] frame;
  bit [BUFFER_W-1:0] next;
  bit [31:0] data;
  bit error;
  longint unsigned target;

  set_sweep_interval(64);
  sched_set(70, 8.0, 8 * 1000, 70);
  group_set(70, 1000000);
  qmap(4, 5, 1, queue_of(4, 5, 1));
  qmap(6, 5, 1, queue_of(6, 5, 1));
  shaping_spec_configure(70, 8.0, 8 * 1000, 70);
  shaping_spec_group_set(70, 1000000);
  recovery = 64'd8000 * 8 * NS;

  // First copy unmapped (no entry for egress 3), then two mapped copies, then the next frame
  arrival = now_ext - US;
  frame = new_buffer();
  next = new_buffer();
  send(frame, 1000, 70, 5, 3, 1'b1, arrival);
  send(frame, 1000, 70, 5, 4, 1'b1, arrival);
  send(frame, 1000, 70, 5, 6, 1'b1, arrival);
  send(next, 1000, 70, 5, 4, 1'b1, arrival + 100 * NS);
  drain(20 * US);
  if (!shaping_spec_frame(70, 1000, arrival, eligibility)) tb_error("reference discards");
  shaping_expect_offer("second copy after an unmapped one", frame, 4, eligibility);
  shaping_expect_offer("third copy after an unmapped one", frame, 6, eligibility);
  shaping_expect_released("copies after an unmapped one", frame, 1);
  if (!shaping_spec_frame(70, 1000, arrival + 100 * NS, eligibility))
    tb_error("reference discards");
  if (eligibility != arrival + recovery) tb_error("reference disagrees with one charge");
  shaping_expect_offer("frame after the copies", next, 4, eligibility);
  shaping_expect_counts(70, 3, 0);
  shaping_expect_global(REG_COUNT_UNMAPPED, 1, "unmapped");

  // Pool emptied by frames held on a stalled port
  advance_time(2 * MS);
  sched_set(71, 0.05, 8 * 64 * 4200, 71);
  group_set(71, 1000000);
  fill_queue = queue_of(0, 1, 1);
  qmap(0, 1, 1, fill_queue);
  to_negedge();
  set_port_enable(0, 1'b0);
  for (int k = 0; k < NUM_DESCRIPTORS; k++) send(new_buffer(), 64, 71, 1, 0, 1'b1, now_ext);
  relay.wait_idle();
  wait_cycles(200);
  apb_read(REG_POOL_FREE, data, error);
  if (data != 0) tb_error($sformatf("POOL_FREE %0d with the pool filled", data));

  // First copy finds no credit
  arrival = now_ext - US;
  frame = new_buffer();
  next = new_buffer();
  send(frame, 1000, 70, 5, 4, 1'b1, arrival);
  relay.wait_idle();
  wait_cycles(200);
  shaping_expect_released("copy without a credit", frame, 1);

  // Two credits back, then the second copy and the next frame
  target = offer_count + 2;
  to_negedge();
  set_port_enable(0, 1'b1);
  while (offer_count < target) @(negedge clk);
  set_port_enable(0, 1'b0);
  wait_cycles(300);
  apb_read(REG_POOL_FREE, data, error);
  if (data != 2) tb_error($sformatf("POOL_FREE %0d after two transfers, expected 2", data));
  send(frame, 1000, 70, 5, 6, 1'b1, arrival);
  send(next, 1000, 70, 5, 6, 1'b1, arrival + 100 * NS);
  relay.wait_idle();
  wait_cycles(200);
  to_negedge();
  set_port_enable(0, 1'b1);
  set_ports_unlimited(1'b1);
  drain(0);
  set_ports_unlimited(1'b0);
  if (!shaping_spec_frame(70, 1000, arrival, eligibility)) tb_error("reference discards");
  shaping_expect_offer("second copy after a pool discard", frame, 6, eligibility);
  shaping_expect_released("copies after a pool discard", frame, 1);
  if (!shaping_spec_frame(70, 1000, arrival + 100 * NS, eligibility))
    tb_error("reference discards");
  if (eligibility != arrival + recovery) tb_error("reference disagrees with one charge");
  shaping_expect_offer("frame after the copies", next, 6, eligibility);
  shaping_expect_counts(70, 5, 1);
  shaping_expect_global(REG_COUNT_POOL, 1, "pool");
  check_stream_counters(71);
  check_global_counters();
endtask

// The worked example with every frame copied to ports 3 and 4, then copies split apart
task automatic test_example_multicast();
  bit [BUFFER_W-1:0] buffers[3];
  bit [BUFFER_W-1:0] other;
  longint unsigned arrival[3];
  longint unsigned eligibility;
  longint unsigned gap;
  int unsigned pass_expected;
  int unsigned discard_expected;
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;

  set_sweep_interval(64);
  sched_set(17, 500.0, 12176, 57);
  sched_set(18, 8.0, 8 * 1522, 58);
  group_set(57, 10000000);
  group_set(58, 10000000);
  qmap(3, 5, 1, 57);
  qmap(4, 5, 1, 65);
  qmap(4, 2, 1, 66);
  shaping_spec_configure(17, 500.0, 12176, 57);
  shaping_spec_group_set(57, 10000000);
  gap = port_frame_time(5, 1522);

  // Copies side by side, the port order swapped for frame 2
  for (int k = 0; k < 3; k++) begin
    arrival[k] = now_ext - 3 * gap + k * gap;
    buffers[k] = new_buffer();
    send(buffers[k], 1522, 17, 5, (k == 1) ? 4 : 3, 1'b1, arrival[k]);
    send(buffers[k], 1522, 17, 5, (k == 1) ? 3 : 4, 1'b1, arrival[k]);
  end
  drain(500 * US);
  for (int k = 0; k < 3; k++) begin
    if (shaping_spec_frame(17, 1522, arrival[k], eligibility)) begin
      shaping_expect_offer($sformatf("frame %0d on port 3", k + 1), buffers[k], 3, eligibility);
      shaping_expect_offer($sformatf("frame %0d on port 4", k + 1), buffers[k], 4, eligibility);
    end else begin
      shaping_expect_released($sformatf("frame %0d", k + 1), buffers[k], 2);
    end
  end
  if (shaping_spec_bucket[17] != arrival[0] + 64'd12176 * 500 * NS)
    tb_error("reference does not follow the worked example");
  stream_read(17, pass, discard, config_value, bucket);
  if (pass != 4 || discard != 2 || bucket != TIME_W'(shaping_spec_bucket[17]))
    tb_error($sformatf(
             "stream 17 pass %0d discard %0d bucket %h, expected 4, 2 and %h",
             pass,
             discard,
             bucket,
             TIME_W'(shaping_spec_bucket[17])
             ));
  pass_expected = 4;
  discard_expected = 2;

  // A frame of stream 18 between the two copies makes the second a frame of its own
  advance_time(20 * MS);
  for (int k = 0; k < 2; k++) begin
    arrival[k] = now_ext - 2 * gap + k * gap;
    buffers[k] = new_buffer();
  end
  other = new_buffer();
  send(buffers[0], 1522, 17, 5, 3, 1'b1, arrival[0]);
  send(other, 1522, 18, 2, 4, 1'b1, arrival[0]);
  send(buffers[0], 1522, 17, 5, 4, 1'b1, arrival[0]);
  send(buffers[1], 1522, 17, 5, 3, 1'b1, arrival[1]);
  send(buffers[1], 1522, 17, 5, 4, 1'b1, arrival[1]);
  drain(500 * US);
  for (int copy = 0; copy < 2; copy++) begin
    if (!shaping_spec_frame(17, 1522, arrival[0], eligibility))
      tb_error("reference discards a split copy");
    shaping_expect_offer($sformatf("split copy %0d", copy + 1), buffers[0], copy ? 4 : 3,
                         eligibility);
  end
  if (shaping_spec_frame(17, 1522, arrival[1], eligibility))
    tb_error("reference keeps the frame behind a split copy");
  shaping_expect_released("frame behind a split copy", buffers[1], 2);
  pass_expected += 2;
  discard_expected += 2;

  // A stream READ between two copies changes nothing
  advance_time(20 * MS);
  for (int k = 0; k < 2; k++) begin
    arrival[k] = now_ext - 2 * gap + k * gap;
    buffers[k] = new_buffer();
  end
  send(buffers[0], 1522, 17, 5, 3, 1'b1, arrival[0]);
  relay.wait_idle();
  wait_cycles(100);
  stream_read(17, pass, discard, config_value, bucket);
  send(buffers[0], 1522, 17, 5, 4, 1'b1, arrival[0]);
  send(buffers[1], 1522, 17, 5, 3, 1'b1, arrival[1]);
  drain(500 * US);
  if (!shaping_spec_frame(17, 1522, arrival[0], eligibility)) tb_error("reference discards");
  shaping_expect_offer("copy before a READ", buffers[0], 3, eligibility);
  shaping_expect_offer("copy after a READ", buffers[0], 4, eligibility);
  if (!shaping_spec_frame(17, 1522, arrival[1], eligibility)) tb_error("reference discards");
  shaping_expect_offer("frame after copies split by a READ", buffers[1], 3, eligibility);
  pass_expected += 3;
  shaping_expect_counts(17, pass_expected, discard_expected);
  check_stream_counters(18);
  check_global_counters();
endtask

// Frames of streams 17 and 18 of group 57 at 2, 4 and 6 cycles, stream 20 of group 58 beside
// them. Stream 17 is slow and held back, the others have a full bucket, so their E is the G
// that the frame just ahead left (or their own arrival for stream 20).
task automatic test_same_stream_group();
  int orders[6][4] = '{
      '{17, 18, -1, -1},
      '{17, 18, 17, -1},
      '{17, 17, 18, -1},
      '{17, 18, 18, 17},
      '{17, 20, 17, 18},
      '{18, 17, 20, 18}
  };
  int spacings[4] = '{2, 4, 6, 1};
  longint unsigned start;
  longint unsigned eligibility;
  bit [BUFFER_W-1:0] buffer;
  bit [BUFFER_W-1:0] buffers[4];
  longint unsigned expected[4];
  bit kept[4];
  int ports[int] = '{17: 5, 18: 4, 20: 2};
  int unsigned held_by_group = 0;

  set_sweep_interval(64);
  sched_set(17, 8.0, 8 * 512, 57);
  sched_set(18, 0.1, 8 * 1500 * 4, 57);
  sched_set(20, 0.1, 8 * 1500 * 4, 58);
  group_set(57, 1000000);
  group_set(58, 1000000);
  qmap(3, 5, 1, 57);
  qmap(3, 4, 1, 56);
  qmap(3, 2, 1, 55);
  shaping_spec_configure(17, 8.0, 8 * 512, 57);
  shaping_spec_configure(18, 0.1, 8 * 1500 * 4, 57);
  shaping_spec_configure(20, 0.1, 8 * 1500 * 4, 58);
  shaping_spec_group_set(57, 1000000);
  shaping_spec_group_set(58, 1000000);

  foreach (spacings[g]) begin
    foreach (orders[o]) begin
      // Stream 17 primed 20 us back, so its next frame is held 12.768 us
      advance_time(2 * MS);
      start  = now_ext - US;
      buffer = new_buffer();
      send(buffer, 512, 17, 5, 3, 1'b1, start - 20 * US);
      relay.wait_idle();
      wait_cycles(40);
      if (!shaping_spec_frame(17, 512, start - 20 * US, eligibility))
        tb_error("reference discards");
      for (int k = 0; k < 4; k++) begin
        int stream;
        int unsigned length;
        stream = orders[o][k];
        if (stream < 0) continue;
        length = (stream == 17) ? 512 : 64 + 64 * k;
        buffers[k] = new_buffer();
        send(buffers[k], length, stream, ports[stream], 3, 1'b1, start + k,
             (k == 0) ? 0 : spacings[g] - 1);
        kept[k] = shaping_spec_frame(stream, length, start + k, expected[k]);
        if (stream != 17 && kept[k] && expected[k] > start + k) held_by_group++;
      end
      drain(20 * US);
      for (int k = 0; k < 4; k++) begin
        string what;
        if (orders[o][k] < 0) continue;
        what = $sformatf("spacing %0d, order %0d, frame %0d (stream %0d)", spacings[g], o, k,
                         orders[o][k]);
        if (kept[k]) shaping_expect_offer(what, buffers[k], 3, expected[k]);
        else shaping_expect_released(what, buffers[k], 1);
      end
      shaping_expect_bucket(17);
      shaping_expect_bucket(18);
      shaping_expect_bucket(20);
    end
  end
  $display("INFO %0d frames of streams 18 and 20 held by the group time", held_by_group);
  if (held_by_group == 0) tb_error("no frame held by the group time");
  check_stream_counters(17);
  check_stream_counters(18);
  check_stream_counters(20);
endtask

// The worked example with frame 2 queued across a DISABLE and ENABLE, a WRITE with the same
// values and a WRITE with another rate. No command refills the bucket.
task automatic test_rate_disable_enable();
  longint unsigned gap;
  longint unsigned arrival;
  longint unsigned eligibility;
  longint unsigned previous;
  bit [BUFFER_W-1:0] buffers[6];
  longint unsigned expected[6];
  int index;

  set_sweep_interval(64);
  sched_set(17, 500.0, 12176, 57);
  group_set(57, 268435455);
  qmap(3, 5, 1, 57);
  shaping_spec_configure(17, 500.0, 12176, 57);
  shaping_spec_group_set(57, 268435455);
  gap = port_frame_time(5, 1522);

  // Frames 1 and 2; frame 2 waits 6.088 ms in queue 57
  arrival = now_ext - 2 * gap;
  for (int k = 0; k < 2; k++) begin
    buffers[k] = new_buffer();
    send(buffers[k], 1522, 17, 5, 3, 1'b1, arrival + k * gap);
    void'(shaping_spec_frame(17, 1522, arrival + k * gap, expected[k]));
  end
  relay.wait_idle();
  wait_cycles(100);
  if (find_offer(buffers[1]) >= 0) tb_error("frame 2 offered before the commands");

  // DISABLE and ENABLE with frame 2 queued, then frame 3
  stream_op(17, STREAM_OP_DISABLE);
  stream_op(17, STREAM_OP_ENABLE);
  buffers[2] = new_buffer();
  send(buffers[2], 1522, 17, 5, 3, 1'b1, now_ext);
  void'(shaping_spec_frame(17, 1522, now_ext, expected[2]));
  relay.wait_idle();
  wait_cycles(100);

  // Same values written again, then frame 4
  sched_set(17, 500.0, 12176, 57);
  buffers[3] = new_buffer();
  send(buffers[3], 1522, 17, 5, 3, 1'b1, now_ext);
  void'(shaping_spec_frame(17, 1522, now_ext, expected[3]));
  relay.wait_idle();
  wait_cycles(100);

  // Twice the rate, then frames 5 and 6
  sched_set(17, 250.0, 12176, 57);
  shaping_spec_configure(17, 250.0, 12176, 57);
  for (int k = 4; k < 6; k++) begin
    buffers[k] = new_buffer();
    send(buffers[k], 1522, 17, 5, 3, 1'b1, now_ext);
    void'(shaping_spec_frame(17, 1522, now_ext, expected[k]));
  end
  drain(500 * US);

  previous = 0;
  for (int k = 0; k < 6; k++) begin
    shaping_expect_offer($sformatf("frame %0d", k + 1), buffers[k], 3, expected[k]);
    if (k > 0 && expected[k] < previous + 64'd12176 * ((k >= 4) ? 250 : 500) * NS)
      tb_error($sformatf("reference refills the bucket before frame %0d", k + 1));
    previous = expected[k];
  end
  shaping_expect_bucket(17);
  check_stream_counters(17);
endtask

// READ of unconfigured rows right after reset, with the RAM first left holding old rows
bit [APB_ADDR_W-1:0] shaping_unconfigured_read_registers[5] = '{
    REG_STREAM_RATE_LO,
    REG_STREAM_RATE_HI,
    REG_STREAM_BURST,
    REG_STREAM_E2F_LO,
    REG_STREAM_E2F_HI
};

task automatic shaping_expect_unconfigured_read(int unsigned stream, string what);
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;
  bit [31:0] data;
  bit error;
  stream_read(stream, pass, discard, config_value, bucket);
  if (pass != 0 || discard != 0 || config_value != 0 || bucket != 0)
    tb_error($sformatf(
             "%s: stream %0d reads pass %h discard %h config %h bucket %h",
             what,
             stream,
             pass,
             discard,
             config_value,
             bucket
             ));
  foreach (shaping_unconfigured_read_registers[i]) begin
    apb_read(shaping_unconfigured_read_registers[i], data, error);
    if (data != 0 || error)
      tb_error($sformatf(
               "%s: stream %0d register %h reads %h",
               what,
               stream,
               shaping_unconfigured_read_registers[i],
               data
               ));
  end
endtask

task automatic test_unconfigured_read_random_ram();
  int unsigned samples[$];
  bit [BUFFER_W-1:0] buffer;
  longint unsigned arrival;

  // Whatever the RAM starts with after power-up
  shaping_expect_unconfigured_read(0, "first READ after power-up");
  shaping_expect_unconfigured_read(NUM_STREAMS - 1, "READ after power-up");
  for (int k = 0; k < 8; k++)
    shaping_expect_unconfigured_read(rng.below(NUM_STREAMS), "READ after power-up");

  // Every row written and used, then a reset, which leaves the RAM as it was
  set_sweep_interval(16);
  qmap(1, 1, 0, queue_of(1, 1, 0));
  for (int s = 0; s < NUM_STREAMS; s++) begin
    sched_set(s, 0.05 + real'(rng.below(4000)) / 1000.0, 8 * rng.range(1522, 9000), rng.below(
              NUM_GROUPS), rng.percent(80));
    group_set(s % NUM_GROUPS, rng.range(1000, 2000000));
    if (s % 8 == 0) send(new_buffer(), rng.range(64, 1522), s, 1, 1, 1'b0, now_ext);
  end
  drain(10 * US);
  reset_block(4 + rng.below(8));

  samples = '{0, 1, 17, NUM_STREAMS - 1};
  for (int k = 0; k < 12; k++) samples.push_back(rng.below(NUM_STREAMS));
  foreach (samples[i])
    shaping_expect_unconfigured_read(samples[i], "READ of an old row after reset");

  // Full sweeps over the old rows, then a first WRITE must start with a full bucket
  set_sweep_interval(16);
  advance_time(50 * MS);
  wait_cycles(3 * 16 * NUM_STREAMS);
  foreach (samples[i])
    shaping_expect_unconfigured_read(samples[i], "READ of an old row after sweeps");
  sched_set(samples[4], 8.0, 8 * 1000, 3);
  group_set(3, 1000000);
  qmap(1, 1, 0, queue_of(1, 1, 0));
  shaping_spec_configure(samples[4], 8.0, 8 * 1000, 3);
  shaping_spec_group_set(3, 1000000);
  buffer  = new_buffer();
  arrival = now_ext - US;
  send(buffer, 1000, samples[4], 1, 1, 1'b0, arrival);
  send(new_buffer(), 64, samples[5] == samples[4] ? (samples[4] + 1) % NUM_STREAMS : samples[5], 1,
       1, 1'b0, arrival);
  drain(20 * US);
  shaping_expect_offer("first frame of a stream written after reset", buffer, 1, arrival);
  check_stream_counters(samples[4]);
  check_global_counters();
  shaping_expect_unconfigured_read(
      samples[6] == samples[4] ? (samples[4] + 2) % NUM_STREAMS : samples[6], "READ at the end");
endtask

// A burst of four frames after the bucket has filled leaves on arrival, and only the
// fifth and sixth wait for the rate. The burst is four frames long, so every frame takes
// the general bucket rule with e2f, not the burst-long one.
task automatic test_burst_after_idle();
  localparam int unsigned Stream = 33;
  localparam int unsigned Group = 33;
  localparam int unsigned Length = 700;
  longint unsigned recovery;
  longint unsigned start;
  longint unsigned expected[6];
  bit [BUFFER_W-1:0] buffers[6];

  // 1 ns per bit: L is 5.6 us a frame and e2f is 22.4 us
  recovery = 64'(8 * Length) * NS;
  sched_set(Stream, 1.0, 4 * 8 * Length, Group);
  group_set(Group, 1000000);
  qmap(4, 2, 0, queue_of(4, 2, 0));
  advance_time(MS);
  start = now_ext - 5 * US;
  for (int k = 0; k < 6; k++) begin
    buffers[k] = new_buffer();
    send(buffers[k], Length, Stream, 2, 4, 1'b0, start + k * 10 * NS);
    expected[k] = (k < 4) ? start + k * 10 * NS : start + (k - 3) * recovery;
  end
  drain(20 * US);

  for (int k = 0; k < 6; k++)
    shaping_expect_offer($sformatf("frame %0d after idle", k), buffers[k], 4, expected[k]);
  shaping_expect_counts(Stream, 6, 0);
  check_stream_counters(Stream);
  check_global_counters();
endtask

// RAM activity of the sweeper alone, with every group valid and the block otherwise
// idle. At the reset interval a sweep is due every 1,024 cycles, far below the select
// target of every SRAM.
task automatic test_sweep_idle_ram();
  localparam int unsigned Window = 100_000;
  bit [31:0] data;
  bit error;
  real fraction;
  real worst;
  int unsigned srams;

  apb_read(REG_SWEEP_INTERVAL, data, error);
  if (data != 32'h400) tb_error($sformatf("SWEEP_INTERVAL reads %h, not its reset value", data));
  for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
    sched_set(group, 8.0, 8 * 1500, group);
    group_set(group, 1000000);
  end
  qmap(1, 0, 0, queue_of(1, 0, 0));
  for (int unsigned group = 0; group < NUM_GROUPS; group++)
    send(new_buffer(), 64, group, 0, 1, 1'b0, now_ext - US);
  drain(20 * US);

  to_negedge();
  nat_power_monitor_pkg::start();
  wait_cycles(Window);
  to_negedge();
  nat_power_monitor_pkg::stop();

  worst = 0.0;
  srams = 0;
  foreach (nat_power_monitor_pkg::names[i]) begin
    if (nat_power_monitor_pkg::kinds[i] == nat_power_monitor_pkg::KindGate) continue;
    if (nat_power_monitor_pkg::weights[i] < nat_power_monitor_pkg::SramMinBits) continue;
    srams++;
    fraction = 100.0 * real'(nat_power_monitor_pkg::active_cycles[i]) /
        real'(nat_power_monitor_pkg::window_cycles);
    if (fraction > worst) worst = fraction;
    if (fraction > nat_power_monitor_pkg::SramSelectTarget)
      tb_error(
          $sformatf(
          "idle SRAM %s selected on %0.3f %% of cycles", nat_power_monitor_pkg::names[i], fraction
          ));
  end
  if (srams == 0) tb_error("no SRAM seen by the power monitor");
  $display("METRIC sweep_idle_sram_select_max %0.3f %% target <= 5", worst);
  for (int unsigned group = 0; group < NUM_GROUPS; group++) check_stream_counters(group);
endtask

// One class 1 stream on a 10 Gb/s port, for the sweep interval tests below. A rate of 1 LSB
// of ns_per_bit and the largest burst make every frame of it eligible on arrival.
localparam int unsigned SWEEP_STREAM = 77;
localparam int unsigned SWEEP_GROUP = 12;
localparam int unsigned SWEEP_EGRESS = 0;
localparam int unsigned SWEEP_INGRESS = 1;
localparam int unsigned SWEEP_FRAMES = 12;
localparam int unsigned SWEEP_TAKE_LIMIT = 24;
localparam int unsigned SWEEP_OFFER_LIMIT = 40;
localparam int unsigned SWEEP_WARMUP = 400;
localparam int unsigned SWEEP_WINDOW = 4000;
localparam real SWEEP_SHARE_TARGET = 80.0;

task automatic sweep_expect_interval(bit [31:0] expected, string what);
  bit [31:0] data;
  bit error;
  apb_read(REG_SWEEP_INTERVAL, data, error);
  if (error || data != expected)
    tb_error($sformatf("%s: SWEEP_INTERVAL reads %h, expected %h", what, data, expected));
endtask

// Relay kept full with frames of the stream for the window, then every frame offered once.
// The pipeline takes one token every two cycles, and at interval n a sweep takes one slot
// in n / 2 of them.
task automatic sweep_saturate(int unsigned interval);
  int unsigned first_offer;
  int unsigned sent[bit [BUFFER_W-1:0]];
  int unsigned missing;
  int unsigned repeated;
  bit [BUFFER_W-1:0] buffer;
  real share;
  real expected;

  set_sweep_interval(interval);
  sweep_expect_interval(interval, $sformatf("interval %0d", interval));
  first_offer = offers.size();
  measure_cycles = 0;
  measure_ready_low = 0;
  measure_ingress = 0;
  measure_offers = 0;
  for (int unsigned c = 0; c < SWEEP_WARMUP + SWEEP_WINDOW; c++) begin
    @(negedge clk);
    if (c == SWEEP_WARMUP) measuring = 1'b1;
    while (relay.pending.size() < 4) begin
      buffer = new_buffer();
      sent[buffer] = 0;
      send(buffer, 64, SWEEP_STREAM, SWEEP_INGRESS, SWEEP_EGRESS, 1'b1, now_ext);
    end
  end
  @(negedge clk);
  measuring = 1'b0;
  drain(0);

  share = 100.0 * real'(measure_ingress) / (real'(measure_cycles) / 2.0);
  expected = 100.0 * (1.0 - 2.0 / real'(interval));
  $display("METRIC sweep_interval_%0d_frame_share %0.2f %% target >= %0.0f", interval, share,
           SWEEP_SHARE_TARGET);
  $display("INFO interval %0d: %0d frames taken in %0d cycles, %0.2f %% of one every two cycles",
           interval, measure_ingress, measure_cycles, share);
  $display("INFO interval %0d: sweeps alone would leave %0.2f %%, ingress ready low on %0d cycles",
           interval, expected, measure_ready_low);
  if (share < SWEEP_SHARE_TARGET)
    tb_error($sformatf(
             "interval %0d: frames took %0.2f %% of the pipeline slots, below %0.0f %%",
             interval,
             share,
             SWEEP_SHARE_TARGET
             ));

  for (int i = first_offer; i < offers.size(); i++)
    if (offers[i].stream == SWEEP_STREAM && offers[i].port == SWEEP_EGRESS && sent.exists(
            offers[i].buffer
        ))
      sent[offers[i].buffer]++;
  missing  = 0;
  repeated = 0;
  foreach (sent[b]) begin
    if (sent[b] == 0) missing++;
    if (sent[b] > 1) repeated++;
    if (count_releases(b) != 0)
      tb_error($sformatf("interval %0d: buffer %0d released", interval, b));
  end
  if (missing != 0 || repeated != 0)
    tb_error($sformatf(
             "interval %0d: of %0d frames %0d not offered and %0d offered twice",
             interval,
             sent.size(),
             missing,
             repeated
             ));
endtask

// Intervals below the minimum are refused, and frames flow at line rate at every accepted one
task automatic test_sweep_short_interval();
  bit [31:0] short_values[3] = '{1, 2, 15};
  bit [BUFFER_W-1:0] buffers[SWEEP_FRAMES];
  longint unsigned taken_cycle[SWEEP_FRAMES];
  longint unsigned latency;
  longint unsigned worst;
  longint unsigned start;
  longint unsigned previous_offer;
  bit taken;
  bit error;
  bit failed;
  int index;

  qmap(SWEEP_EGRESS, SWEEP_INGRESS, 1'b1, queue_of(SWEEP_EGRESS, SWEEP_INGRESS, 1'b1));
  apb_write(REG_GROUP_MRT_BASE + 12'(4 * SWEEP_GROUP), 32'h0FFF_FFFF, error);
  if (error) tb_error("largest mrt refused");
  apb_write(REG_STREAM_RATE_LO, 32'd1, error);
  apb_write(REG_STREAM_RATE_HI, 32'd0, error);
  apb_write(REG_STREAM_BURST, 32'h00FF_FFFF, error);
  apb_write(REG_STREAM_CONFIG, (32'd1 << CONFIG_ENABLE_BIT) | SWEEP_GROUP, error);
  apb_write(REG_STREAM_COMMAND, (32'(STREAM_OP_WRITE) << COMMAND_OP_LSB) | SWEEP_STREAM, error);
  if (error) tb_error("stream WRITE refused");

  // Refused below the minimum, whatever the register held
  foreach (short_values[i])
    expect_sweep_refused(short_values[i], $sformatf("interval %0d after reset", short_values[i]));
  sweep_expect_interval(32'(SWEEP_INTERVAL_RESET), "after the refused writes");
  set_sweep_interval(0);
  sweep_expect_interval(0, "sweeper stopped");
  expect_sweep_refused(1, "interval 1 with the sweeper stopped");
  set_sweep_interval(SWEEP_INTERVAL_MIN);
  sweep_expect_interval(SWEEP_INTERVAL_MIN, "lowest interval");
  expect_sweep_refused(1, "interval 1 at the lowest interval");

  // Each descriptor as soon as the one before is taken, stamped with the local time of the
  // cycle in which the relay presents it
  set_ports_unlimited(1'b1);
  failed = 1'b0;
  for (int k = 0; k < SWEEP_FRAMES && !failed; k++) begin
    to_negedge();
    buffers[k] = new_buffer();
    send(buffers[k], 64, SWEEP_STREAM, SWEEP_INGRESS, SWEEP_EGRESS, 1'b1, now_ext + TIME_STEP);
    taken = 1'b0;
    for (int unsigned waited = 0; waited < SWEEP_TAKE_LIMIT && !taken; waited++) begin
      @(posedge clk);
      if (in_valid && in_ready && in_buffer == buffers[k]) begin
        taken = 1'b1;
        taken_cycle[k] = cycle;
        if (in_arrival_time != local_time)
          tb_error($sformatf("frame %0d arrival %h, local time %h", k, in_arrival_time, local_time
                   ));
      end
    end
    if (!taken) begin
      tb_error(
          $sformatf(
          "frame %0d not taken within %0d cycles after the refused interval 1", k, SWEEP_TAKE_LIMIT
          ));
      failed = 1'b1;
    end
  end

  // Written again, so that an interval of 1 taken by mistake does not stall the rest
  if (failed) set_sweep_interval(SWEEP_INTERVAL_MIN);
  // One queue hands out a head only after the one ahead of it is taken, so each frame is
  // timed from its own transfer or the offer of the frame ahead, whichever is later
  if (!failed) begin
    wait_cycles(SWEEP_FRAMES * SWEEP_OFFER_LIMIT);
    worst = 0;
    previous_offer = 0;
    for (int k = 0; k < SWEEP_FRAMES; k++) begin
      index = find_offer(buffers[k], SWEEP_EGRESS);
      if (index < 0) begin
        tb_error($sformatf("frame %0d not offered", k));
        break;
      end
      start = (previous_offer > taken_cycle[k]) ? previous_offer : taken_cycle[k];
      latency = offers[index].cycle - start;
      previous_offer = offers[index].cycle;
      if (latency > worst) worst = latency;
      if (latency > SWEEP_OFFER_LIMIT)
        tb_error($sformatf(
                 "frame %0d offered %0d cycles after its transfer or the offer ahead", k, latency));
    end
    $display("INFO %0d frames at interval %0d: offered at most %0d cycles after the later of %s",
             SWEEP_FRAMES, SWEEP_INTERVAL_MIN, worst, "their transfer and the offer ahead");
    $display("INFO first frame taken in cycle %0d, last offered in cycle %0d", taken_cycle[0],
             previous_offer);
  end
  drain(0);

  // Saturated relay at the lowest interval, the reset interval and one odd interval
  sweep_saturate(SWEEP_INTERVAL_MIN);
  sweep_saturate(SWEEP_INTERVAL_RESET);
  sweep_saturate(SWEEP_INTERVAL_MIN + 1);
  set_ports_unlimited(1'b0);
  check_stream_counters(SWEEP_STREAM);
  check_global_counters();
endtask

// After a long idle time a rewrite raising e2f to 2^45 finds the bucket full, as it would be
// with no sweeper. The sweeper clamps B against the largest e2f, not the stream's own.
task automatic test_sweep_e2f_raise();
  localparam int unsigned Stream = 78;
  localparam int unsigned Group = 13;
  localparam int unsigned Egress = 1;
  localparam int unsigned Ingress = 2;
  localparam int unsigned Frames = 40;
  localparam int unsigned Length = 1500;
  bit [BUFFER_W-1:0] first;
  bit [BUFFER_W-1:0] buffers[Frames];
  longint unsigned arrival;
  longint unsigned held;
  longint unsigned expected;
  bit [31:0] pass;
  bit [31:0] discard;
  bit [31:0] config_value;
  bit [47:0] bucket;

  set_ports_unlimited(1'b1);
  qmap(Egress, Ingress, 1'b1, queue_of(Egress, Ingress, 1'b1));
  group_set(Group, 268435455);
  shaping_spec_group_set(Group, 268435455);

  // 1 ns per bit and a burst of one 64-byte frame, so e2f is 2^25 LSB
  sched_set(Stream, 1.0, 512, Group);
  shaping_spec_configure(Stream, 1.0, 512, Group);
  if (model.streams[Stream].ns_per_bit != 64'd1 << 24 || model.streams[Stream].e2f != 64'd1 << 25)
    tb_error($sformatf(
             "first WRITE gives ns_per_bit %0d and e2f %0d",
             model.streams[Stream].ns_per_bit,
             model.streams[Stream].e2f
             ));
  first   = new_buffer();
  arrival = now_ext - US;
  send(first, 64, Stream, Ingress, Egress, 1'b1, arrival);
  drain(0);
  if (!shaping_spec_frame(Stream, 64, arrival, expected)) tb_error("reference discards");
  shaping_expect_offer("frame before the idle time", first, Egress, expected);

  // One second idle at the lowest interval. Local time is then held for a whole sweep round,
  // so the stream's last visit sees the held time and not a time early in the fast-forward.
  set_sweep_interval(SWEEP_INTERVAL_MIN);
  advance_time(SECOND);
  freeze_time(1'b1);
  held = now_ext;
  wait_cycles(NUM_STREAMS * SWEEP_INTERVAL_MIN + 4 * SWEEP_INTERVAL_MIN + 64);

  // The bucket is full at held - 2^40, so that visit left B exactly 2^45 before it
  stream_read(Stream, pass, discard, config_value, bucket);
  if (bucket != TIME_W'(held - (64'd1 << 40) - (64'd1 << 45)))
    tb_error($sformatf(
             "bucket %h after the idle time, the sweep should leave %h",
             bucket,
             TIME_W'(held - (64'd1 << 40) - (64'd1 << 45))
             ));

  // 64 ns per bit and a burst of 2^23 bits
  sched_set(Stream, 64.0, 1 << 23, Group);
  shaping_spec_configure(Stream, 64.0, 1 << 23, Group);
  if (model.streams[Stream].e2f != 64'd1 << 45)
    tb_error($sformatf("rewrite gives e2f %0d, expected 2^45", model.streams[Stream].e2f));

  // Forty frames at the held local time, 768 us of recovery each against 537 ms of burst
  for (int k = 0; k < Frames; k++) begin
    buffers[k] = new_buffer();
    send(buffers[k], Length, Stream, Ingress, Egress, 1'b1, held);
    if (!shaping_spec_frame(Stream, Length, held, expected) || expected != held)
      tb_error($sformatf("reference: frame %0d not eligible on arrival", k));
  end
  relay.wait_idle();
  wait_cycles(100);
  stream_read(Stream, pass, discard, config_value, bucket);
  if (bucket != TIME_W'(model.streams[Stream].bucket))
    tb_error($sformatf(
             "bucket %h after the frames, model %h", bucket, TIME_W'(model.streams[Stream].bucket)
             ));
  if (bucket != TIME_W'(shaping_spec_bucket[Stream]))
    tb_error(
        $sformatf(
        "bucket %h after the frames, reference %h", bucket, TIME_W'(shaping_spec_bucket[Stream])));
  if (pass != 1 + Frames || discard != 0)
    tb_error($sformatf("pass %0d discard %0d, expected %0d and 0", pass, discard, 1 + Frames));
  freeze_time(1'b0);

  // Frames eligible after the held time only leave once local time runs on
  drain(10 * US);
  for (int k = 0; k < Frames; k++)
    shaping_expect_offer($sformatf("frame %0d after the rewrite", k), buffers[k], Egress, held);
  set_ports_unlimited(1'b0);
  check_stream_counters(Stream);
  check_global_counters();
endtask

task automatic run_shaping_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rate_accuracy_fast": fork test_rate_accuracy_fast(); join
    "rate_accuracy_slow": fork test_rate_accuracy_slow(); join
    "burst_long_rate": fork test_burst_long_rate(); join
    "group_clamp_unconfigured": fork test_group_clamp_unconfigured(); join
    "copy_chain": fork test_copy_chain(); join
    "example_multicast": fork test_example_multicast(); join
    "same_stream_group": fork test_same_stream_group(); join
    "rate_disable_enable": fork test_rate_disable_enable(); join
    "unconfigured_read_random_ram": fork test_unconfigured_read_random_ram(); join
    "burst_after_idle": fork test_burst_after_idle(); join
    "sweep_idle_ram": fork test_sweep_idle_ram(); join
    "sweep_short_interval": fork test_sweep_short_interval(); join
    "sweep_e2f_raise": fork test_sweep_e2f_raise(); join
    default: found = 1'b0;
  endcase
endtask

// Cycle budget of a test in this file, 0 for the default
function automatic longint unsigned shaping_budget(string name);
  case (name)
    "rate_accuracy_fast": return 4_000_000;
    "rate_accuracy_slow": return 4_000_000;
    "burst_long_rate": return 2_000_000;
    "group_clamp_unconfigured": return 600_000;
    "unconfigured_read_random_ram": return 1_500_000;
    "sweep_idle_ram": return 600_000;
    default: return 0;
  endcase
endfunction
