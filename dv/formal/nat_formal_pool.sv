// Formal harness of the descriptor pool across the scheduler and the descriptor manager
//
// The scheduler, group state, power unit and descriptor manager are connected as in the
// top level. Frames, stream commands and table answers come from free inputs under the
// interface rules, and the egress side accepts only heads that were installed. Every
// descriptor must be a credit, a kept frame on its way to the descriptor manager, a
// queued frame or a free index.
module nat_formal_pool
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
    input logic [QUEUE_W-1:0] occupancy_queue,
    input logic [nat_pkg::SWEEP_INTERVAL_W-1:0] sweep_interval,

    // Egress
    input logic [NUM_QUEUES-1:0] accept
);

  import nat_pkg::*;

  localparam int unsigned LANES = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned TOTAL_W = $clog2(NUM_DESCRIPTORS + 1) + 2;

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

  nat_head_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) head_bus ();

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
  assign status_bus.occupancy_queue = occupancy_queue;
  assign head_bus.accept = accept;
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

  nat_desc #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .enqueue(enqueue_bus),
      .head(head_bus),
      .status(status_bus),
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

  // Interface rules: held descriptors and commands, one command at a time, accepts
  logic in_stalled;
  logic request_stalled;
  logic command_open;
  timestamp_t time_last;
  logic [SWEEP_INTERVAL_W-1:0] interval_last;
  descriptor_t in_last;
  logic [2+STREAM_W+RATE_W+BURST_W+E2F_W+GROUP_W:0] request_last;
  logic [NUM_QUEUES-1:0] installed;
  logic [NUM_QUEUES-1:0] install_hit;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      install_hit[queue] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (head_bus.install_valid[lane] && head_bus.install_queue[lane] == QUEUE_W'(queue)) begin
          install_hit[queue] = 1'b1;
        end
      end
    end
  end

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
      installed <= '0;
    end else begin
      if (stream_cmd_bus.request_ready) command_open <= 1'b1;
      else if (stream_cmd_bus.response_valid) command_open <= 1'b0;
      installed <= (installed & ~accept) | install_hit;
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
    assume ((accept & ~installed) == '0);
  end

  // Descriptors in each place
  logic [TOTAL_W-1:0] credited;
  logic [TOTAL_W-1:0] in_flight;
  logic [TOTAL_W-1:0] outstanding;
  logic [TOTAL_W-1:0] queued_total;
  logic [TOTAL_W-1:0] free_total;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else
      outstanding <= outstanding + TOTAL_W'(enqueue_bus.valid)
        - TOTAL_W'(enqueue_bus.credit_return);
  end

  assign credited = TOTAL_W'(u_sched.credit_count);
  assign in_flight = TOTAL_W'(u_sched.sw_valid && u_sched.sw_token.enqueue)
      + TOTAL_W'(enqueue_bus.valid);

  always_comb begin
    queued_total = '0;
    free_total   = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queued_total = queued_total + TOTAL_W'(u_desc.queue_count[queue]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_total = free_total + TOTAL_W'(u_desc.free_count[bank]);
    end
  end

`ifndef NAT_FORMAL_COVER
  // Property 1 across the units: the scheduler side, the link and the pool
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (credited + in_flight + outstanding == TOTAL_W'(NUM_DESCRIPTORS));
      assert (outstanding == queued_total + TOTAL_W'(u_desc.incoming_valid));
      assert (queued_total + free_total == TOTAL_W'(NUM_DESCRIPTORS));
    end
  end
`else
  // Descriptors in every place at once, and a credit taken as one comes back
  always_comb begin
    if (rst_n) begin
      c_every_place :
      cover (credited != '0 && u_sched.sw_valid && u_sched.sw_token.enqueue
                             && u_desc.incoming_valid && queued_total != '0);
      c_kept_with_return : cover (u_sched.u_update.kept && enqueue_bus.credit_return);
    end
  end
`endif

endmodule
