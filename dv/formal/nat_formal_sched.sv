// Formal harness of the scheduler pipeline with the group state and the power unit
//
// Frames, stream commands, table answers, credit returns and release backpressure come
// from free inputs under the interface rules. The harness keeps the last row and group
// time written back, and stage A of every token that reads them must see exactly
// those values, so the pipelined update equals the one-frame-at-a-time update.
module nat_formal_sched
  import nat_pkg::relay_types;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned QUEUES_PER_PORT = 2,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned NUM_GROUPS = 2,
    parameter int unsigned NUM_DESCRIPTORS = 16,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned PORT_W = nat_pkg::width_of(NUM_PORTS),
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam type descriptor_t = relay_types#(STREAM_W, PORT_W)::descriptor_t
) (
    input logic clk,
    input logic rst_n,
    input nat_pkg::timestamp_t local_time,

    // Relay
    input logic in_valid,
    input descriptor_t in_descriptor,
    input logic release_ready,

    // Registers
    input logic request_valid,
    input nat_pkg::stream_op_e request_op,
    input logic [STREAM_W-1:0] request_stream,
    input nat_pkg::rate_t request_rate,
    input nat_pkg::burst_t request_burst,
    input nat_pkg::e2f_t request_e2f,
    input logic [GROUP_W-1:0] request_group,
    input logic request_enable,
    input logic qmap_hit,
    input logic [QUEUE_W-1:0] qmap_queue,
    input nat_pkg::mrt_t mrt_value,
    input logic qmap_changed,
    input logic [nat_pkg::SWEEP_INTERVAL_W-1:0] sweep_interval,

    // Descriptor manager
    input logic credit_return
);

  import nat_pkg::*;

  localparam int unsigned CREDIT_W = $clog2(NUM_DESCRIPTORS + 1) + 1;

  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::stream_row_t stream_row_t;
  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sa_token_t sa_token_t;
  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sw_token_t sw_token_t;

  logic in_ready;
  logic release_valid;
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

  assign stream_cmd_bus.request_valid = request_valid;
  assign stream_cmd_bus.request_op = request_op;
  assign stream_cmd_bus.request_stream = request_stream;
  assign stream_cmd_bus.request_rate = request_rate;
  assign stream_cmd_bus.request_burst = request_burst;
  assign stream_cmd_bus.request_e2f = request_e2f;
  assign stream_cmd_bus.request_group = request_group;
  assign stream_cmd_bus.request_enable = request_enable;
  assign tables_bus.qmap_hit = qmap_hit;
  assign tables_bus.qmap_queue = qmap_queue;
  assign tables_bus.mrt_value = mrt_value;
  assign tables_bus.queue_class = '0;
  assign status_bus.qmap_changed = qmap_changed;
  assign status_bus.occupancy_queue = '0;
  assign enqueue_bus.credit_return = credit_return;
  assign power_bus.gate_enable = 1'b1;
  assign power_bus.gate_test = 1'b0;
  assign power_bus.sweep_interval = sweep_interval;

  nat_sched #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) u_sched (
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

  nat_power #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
      .power(power_bus),
      .sweep(sweep_bus)
  );

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Interface rules: held descriptors and commands, one command at a time, credits
  logic in_stalled;
  logic request_stalled;
  logic command_open;
  logic [CREDIT_W-1:0] credits_out;
  timestamp_t time_last;
  logic [SWEEP_INTERVAL_W-1:0] interval_last;
  descriptor_t in_last;
  logic [2+STREAM_W+RATE_W+BURST_W+E2F_W+GROUP_W:0] request_last;

  always_ff @(posedge clk) begin
    in_stalled <= rst_n && in_valid && !in_ready;
    request_stalled <= rst_n && request_valid && !stream_cmd_bus.request_ready;
    in_last <= in_descriptor;
    request_last <= {
      request_op,
      request_stream,
      request_rate,
      request_burst,
      request_e2f,
      request_group,
      request_enable
    };
    time_last <= local_time;
    interval_last <= sweep_interval;
    if (!rst_n) begin
      command_open <= 1'b0;
      credits_out  <= '0;
    end else begin
      if (stream_cmd_bus.request_ready) command_open <= 1'b1;
      else if (stream_cmd_bus.response_valid) command_open <= 1'b0;
      credits_out <= credits_out + CREDIT_W'(enqueue_bus.valid) - CREDIT_W'(credit_return);
    end
  end

  always_comb begin
    if (initial_cycle)
      assume (!rst_n);
      else assume (rst_n);
    if (!initial_cycle) begin
      assume ((local_time - time_last) < HALF_RANGE);
      assume (sweep_interval == interval_last);
    end
    if (in_stalled) begin
      assume (in_valid);
      assume (in_descriptor == in_last);
    end
    if (request_stalled) begin
      assume (request_valid);
      assume ({request_op, request_stream, request_rate, request_burst, request_e2f,
               request_group, request_enable} == request_last);
    end
    if (command_open) assume (!request_valid);
    if (request_valid && request_op == STREAM_OP_WRITE) begin
      assume (request_rate != '0);
      assume (64'(request_e2f) <= E2F_MAX);
    end
    assume (!credit_return || credits_out != '0);
  end

  // Stage A and write-back tokens of the scheduler
  sa_token_t stage_a;
  sw_token_t write_back;

  assign stage_a = u_sched.sa_token;
  assign write_back = u_sched.sw_token;

  // Last row and group time written back
  logic [NUM_STREAMS-1:0] written;
  stream_row_t [NUM_STREAMS-1:0] rows;
  logic [NUM_GROUPS-1:0] group_written;
  timestamp_t [NUM_GROUPS-1:0] group_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      group_written <= '0;
    end else begin
      if (u_sched.ram_write) begin
        written[write_back.stream] <= 1'b1;
        rows[write_back.stream] <= write_back.row;
      end
      if (group_bus.write_valid) begin
        group_written[group_bus.write_group] <= 1'b1;
        group_time[group_bus.write_group] <= group_bus.write_time;
      end
    end
  end

  // Values a token at stage A must see, with the write-back of this cycle first
  logic stream_bypass;
  logic group_bypass;
  logic expect_written;
  stream_row_t expect_row;
  logic expect_group_valid;
  timestamp_t expect_group_time;
  logic uses_row;
  logic uses_group;

  assign stream_bypass = u_sched.ram_write && write_back.stream == stage_a.meta.stream;
  assign group_bypass = group_bus.write_valid && group_bus.write_group == stage_a.meta.access_group;
  assign expect_written = stream_bypass || written[stage_a.meta.stream];
  assign expect_row = stream_bypass ? write_back.row : rows[stage_a.meta.stream];
  assign expect_group_valid = group_bypass || group_written[stage_a.meta.access_group];
  assign expect_group_time = group_bypass ? group_bus.write_time
      : group_time[stage_a.meta.access_group];

  // Frames that run the update, and sweeps of configured streams, read B
  assign uses_row = u_sched.sa_valid
      && (stage_a.meta.update || (stage_a.meta.sweep && stage_a.meta.active));
  assign uses_group = u_sched.sa_valid && (stage_a.meta.update || stage_a.meta.sweep);

  // A sweep tests the bucket against the largest accepted e2f
  timestamp_t full_span;

  assign full_span = stage_a.meta.sweep ? TIME_W'(E2F_MAX) : TIME_W'(stage_a.row.e2f);

  // Property 5: stage A works on the state left by every older token
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (uses_row) begin
        assert (expect_written);
        assert (u_sched.u_update.sa_bucket_now == expect_row.bucket);
        assert (u_sched.u_update.sa_pass_now == expect_row.pass);
        assert (u_sched.u_update.sa_discard_now == expect_row.discard);
        assert ((u_sched.u_update.sa_hit ? u_sched.u_update.sa_start_forward
                 : u_sched.u_update.sa_start_read)
                == time_sum(expect_row.bucket, stage_a.recovery, 1'b0));
        assert ((u_sched.u_update.sa_hit ? u_sched.u_update.sa_full_forward
                 : u_sched.u_update.sa_full_read)
                == time_sum(expect_row.bucket, full_span, 1'b0));
        assert ((u_sched.u_update.sa_hit ? u_sched.u_update.sa_start_double_forward
                 : u_sched.u_update.sa_start_double_read)
                == time_sum(expect_row.bucket, stage_a.double_difference, 1'b0));
        if (stage_a.meta.update) begin
          assert (stage_a.row.enable == expect_row.enable);
          assert (stage_a.row.group == expect_row.group);
          assert (stage_a.meta.access_group == expect_row.group);
          assert (stage_a.row.rate == expect_row.rate);
          assert (stage_a.row.burst == expect_row.burst);
          assert (stage_a.row.e2f == expect_row.e2f);
        end
      end
      if (uses_group) begin
        assert (group_bus.time_valid == expect_group_valid);
        if (expect_group_valid) assert (group_bus.time_value == expect_group_time);
      end
    end
  end

`ifdef NAT_FORMAL_COVER
  // Reachability of the forwarding case within the proof depth
  logic [1:0] update_seen;
  logic [1:0][STREAM_W-1:0] update_stream;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_seen <= '0;
    end else begin
      update_seen   <= {update_seen[0], u_sched.sa_valid && stage_a.meta.update};
      update_stream <= {update_stream[0], stage_a.meta.stream};
    end
  end

  always_comb begin
    if (rst_n) begin
      // Same stream two cycles apart, through the write-back bypass
      cover (u_sched.sa_valid && stage_a.meta.update && update_seen[1]
             && update_stream[1] == stage_a.meta.stream);
    end
  end
`endif

endmodule
