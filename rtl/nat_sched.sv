// Scheduler pipeline: stream bucket update, group time and descriptor credit
//
// Frames from the ingress FIFO, stream commands and sweeps share one token
// slot every second cycle. Each token reads its stream row in S1 and writes
// it back in W, and the row RAM is single-ported, so the two always fall in
// cycles of opposite parity. Results of older tokens are forwarded into the
// younger ones by stream and by group, so back-to-back frames never stall.
module nat_sched #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned PORT_W = nat_pkg::width_of(NUM_PORTS),
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Relay descriptors
    input  logic                               in_valid,
    output logic                               in_ready,
    input  nat_pkg::buffer_t                   in_buffer,
    input  nat_pkg::length_t                   in_length,
    input  logic                [STREAM_W-1:0] in_stream,
    input  logic                [  PORT_W-1:0] in_ingress_port,
    input  logic                [  PORT_W-1:0] in_egress_port,
    input  logic                               in_class,
    input  nat_pkg::timestamp_t                in_arrival_time,

    // Buffer pointers of discarded frames
    output logic    release_valid,
    input  logic    release_ready,
    output nat_pkg::buffer_t release_buffer,

    nat_stream_cmd_if.sched stream_cmd,
    nat_tables_if.sched tables,
    nat_status_if.sched status,
    nat_sweep_if.sched sweep,
    nat_group_if.sched group,
    nat_enqueue_if.sched enqueue,
    nat_power_if.unit power
);

  import nat_pkg::*;

  localparam int unsigned INGRESS_DEPTH = 8;
  localparam int unsigned RELEASE_DEPTH = 16;
  localparam int unsigned ROW_W = 256;

  // S0 lookup to enqueue valid, in cycles
  localparam int unsigned LOOKUP_LATENCY = 9;

  typedef struct packed {
    logic [ROW_W-(2+GROUP_W+RATE_W+BURST_W+E2F_W+TIME_W+2*COUNTER_W)-1:0] spare;
    counter_t discard;
    counter_t pass;
    timestamp_t bucket;
    e2f_t e2f;
    burst_t burst;
    rate_t rate;
    logic [GROUP_W-1:0] group;
    logic enable;
    logic configured;
  } row_t;

  // Ingress FIFO head
  logic head_valid;
  logic head_pop;
  buffer_t head_buffer;
  length_t head_length;
  logic [STREAM_W-1:0] head_stream;
  logic [PORT_W-1:0] head_ingress_port;
  logic [PORT_W-1:0] head_egress_port;
  logic head_class;
  timestamp_t head_arrival_time;

  // Command held in flight
  stream_op_e command_op;
  rate_t command_rate;
  burst_t command_burst;
  e2f_t command_e2f;
  logic [GROUP_W-1:0] command_group;
  logic command_enable;

  // Release slots
  logic slot_available;
  logic slot_reserve;
  logic slot_return;
  logic release_push;
  buffer_t release_push_buffer;

  // Flags and stream RAM
  logic flag_write;
  logic [STREAM_W-1:0] flag_stream;
  logic flag_configured;
  logic flag_enable;
  logic ram_read;
  logic [STREAM_W-1:0] ram_read_address;
  logic ram_write;
  logic ram_select;
  logic [STREAM_W-1:0] ram_address;
  // The spare bits and the configured bit are never read back, because
  // the configured flags in flops decide whether a row is valid.
  /* verilator lint_off UNUSEDSIGNAL */
  row_t ram_read_row;
  /* verilator lint_on UNUSEDSIGNAL */
  row_t ram_write_row;

  // Stage S2
  logic s2_valid;
  logic s2_sweep;
  logic s2_command;
  logic s2_copy;
  logic s2_active;
  logic s2_mapped;
  logic s2_in_window;
  logic s2_row_read;
  logic [STREAM_W-1:0] s2_stream;
  logic [GROUP_W-1:0] s2_sweep_group;
  buffer_t s2_buffer;
  length_t s2_length;
  timestamp_t s2_arrival;
  logic [QUEUE_W-1:0] s2_queue;

  logic read_response_load;
  logic row_enable;
  logic [GROUP_W-1:0] row_group;
  rate_t row_rate;
  burst_t row_burst;
  e2f_t row_e2f;
  timestamp_t row_bucket;
  counter_t row_pass;
  counter_t row_discard;

  // Stage A
  logic sa_valid;
  logic sa_sweep;
  logic sa_command;
  logic sa_copy;
  logic sa_active;
  logic sa_mapped;
  logic sa_in_window;
  logic sa_update;
  logic [STREAM_W-1:0] sa_stream;
  logic [STREAM_W-1:0] sa_stream_next;
  logic [GROUP_W-1:0] sa_access_group;
  buffer_t sa_buffer;
  length_t sa_length;
  timestamp_t sa_arrival;
  logic [QUEUE_W-1:0] sa_queue;
  logic sa_enable;
  logic [GROUP_W-1:0] sa_group;
  rate_t sa_rate;
  burst_t sa_burst;
  e2f_t sa_e2f;
  timestamp_t sa_bucket;
  counter_t sa_pass;
  counter_t sa_discard;
  logic sa_burst_ok;
  timestamp_t sa_recovery;
  timestamp_t sa_deadline;
  timestamp_t sa_arrival_less_e2f;
  timestamp_t sa_difference;
  timestamp_t sa_double_difference;
  timestamp_t sa_arrival_difference;
  logic sa_recovery_short;

  // Stage W
  logic sw_valid;
  logic sw_command;
  logic [STREAM_W-1:0] sw_stream;
  buffer_t sw_buffer;
  length_t sw_length;
  logic [QUEUE_W-1:0] sw_queue;
  timestamp_t sw_time;
  logic sw_enqueue;
  logic sw_release;
  logic sw_count_unconfigured;
  logic sw_count_unmapped;
  logic sw_count_arrival;
  logic sw_count_pool;
  logic sw_row_write;
  logic sw_enable;
  logic [GROUP_W-1:0] sw_group;
  rate_t sw_rate;
  burst_t sw_burst;
  e2f_t sw_e2f;
  timestamp_t sw_bucket;
  counter_t sw_pass;
  counter_t sw_discard;
  logic sw_group_write;
  logic [GROUP_W-1:0] sw_group_index;
  timestamp_t sw_group_time;
  logic sw_flag_write;
  logic sw_response;
  logic sw_configured;
  logic snoop_write;

  logic [COUNT_W-1:0] credit_count;
  logic command_done;

  // Ingress FIFO
  nat_sched_ingress #(
      .DEPTH(INGRESS_DEPTH),
      .PORT_W(PORT_W),
      .STREAM_W(STREAM_W)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_buffer(in_buffer),
      .in_length(in_length),
      .in_stream(in_stream),
      .in_ingress_port(in_ingress_port),
      .in_egress_port(in_egress_port),
      .in_class(in_class),
      .in_arrival_time(in_arrival_time),
      .head_valid(head_valid),
      .head_pop(head_pop),
      .head_buffer(head_buffer),
      .head_length(head_length),
      .head_stream(head_stream),
      .head_ingress_port(head_ingress_port),
      .head_egress_port(head_egress_port),
      .head_class(head_class),
      .head_arrival_time(head_arrival_time)
  );

  // Stages S0 and S1
  nat_sched_issue #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .PORT_W(PORT_W),
      .QUEUE_W(QUEUE_W)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .now(power.now),
      .head_valid(head_valid),
      .head_pop(head_pop),
      .head_buffer(head_buffer),
      .head_length(head_length),
      .head_stream(head_stream),
      .head_ingress_port(head_ingress_port),
      .head_egress_port(head_egress_port),
      .head_class(head_class),
      .head_arrival_time(head_arrival_time),
      .qmap_egress(tables.qmap_egress),
      .qmap_ingress(tables.qmap_ingress),
      .qmap_class(tables.qmap_class),
      .qmap_hit(tables.qmap_hit),
      .qmap_queue(tables.qmap_queue),
      .request_valid(stream_cmd.request_valid),
      .request_ready(stream_cmd.request_ready),
      .request_op(stream_cmd.request_op),
      .request_stream(stream_cmd.request_stream),
      .request_rate(stream_cmd.request_rate),
      .request_burst(stream_cmd.request_burst),
      .request_e2f(stream_cmd.request_e2f),
      .request_group(stream_cmd.request_group),
      .request_enable(stream_cmd.request_enable),
      .command_done(command_done),
      .command_op(command_op),
      .command_rate(command_rate),
      .command_burst(command_burst),
      .command_e2f(command_e2f),
      .command_group(command_group),
      .command_enable(command_enable),
      .sweep_valid(sweep.valid),
      .sweep_ready(sweep.ready),
      .sweep_urgent(sweep.urgent),
      .sweep_stream(sweep.stream),
      .sweep_group(sweep.group),
      .slot_available(slot_available),
      .slot_reserve(slot_reserve),
      .flag_write(flag_write),
      .flag_stream(flag_stream),
      .flag_configured(flag_configured),
      .flag_enable(flag_enable),
      .ram_read(ram_read),
      .ram_read_address(ram_read_address),
      .s2_valid(s2_valid),
      .s2_sweep(s2_sweep),
      .s2_command(s2_command),
      .s2_copy(s2_copy),
      .s2_active(s2_active),
      .s2_mapped(s2_mapped),
      .s2_in_window(s2_in_window),
      .s2_row_read(s2_row_read),
      .s2_stream(s2_stream),
      .s2_sweep_group(s2_sweep_group),
      .s2_buffer(s2_buffer),
      .s2_length(s2_length),
      .s2_arrival(s2_arrival),
      .s2_queue(s2_queue)
  );

  // Stream RAM, read in S1 and written in W
  assign ram_select  = ram_read | ram_write;
  assign ram_address = ram_write ? sw_stream : ram_read_address;

  always_comb begin
    ram_write_row = '{
        spare: '0,
        discard: sw_discard,
        pass: sw_pass,
        bucket: sw_bucket,
        e2f: sw_e2f,
        burst: sw_burst,
        rate: sw_rate,
        group: sw_group,
        enable: sw_enable,
        configured: 1'b1
    };
  end

  nat_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(ROW_W)
  ) u_stream_ram (
      .clk(clk),
      .select(ram_select),
      .write(ram_write),
      .address(ram_address),
      .write_data(ram_write_row),
      .read_data(ram_read_row)
  );

  // Stages S2 to S5
  assign snoop_write = sw_valid & sw_row_write;

  nat_sched_prepare #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .QUEUE_W(QUEUE_W)
  ) u_prepare (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .s2_valid(s2_valid),
      .s2_sweep(s2_sweep),
      .s2_command(s2_command),
      .s2_copy(s2_copy),
      .s2_active(s2_active),
      .s2_mapped(s2_mapped),
      .s2_in_window(s2_in_window),
      .s2_row_read(s2_row_read),
      .s2_stream(s2_stream),
      .s2_sweep_group(s2_sweep_group),
      .s2_buffer(s2_buffer),
      .s2_length(s2_length),
      .s2_arrival(s2_arrival),
      .s2_queue(s2_queue),
      .ram_enable(ram_read_row.enable),
      .ram_group(ram_read_row.group),
      .ram_rate(ram_read_row.rate),
      .ram_burst(ram_read_row.burst),
      .ram_e2f(ram_read_row.e2f),
      .ram_bucket(ram_read_row.bucket),
      .ram_pass(ram_read_row.pass),
      .ram_discard(ram_read_row.discard),
      .command_op(command_op),
      .command_rate(command_rate),
      .command_burst(command_burst),
      .command_e2f(command_e2f),
      .command_group(command_group),
      .command_enable(command_enable),
      .snoop_write(snoop_write),
      .snoop_stream(sw_stream),
      .snoop_bucket(sw_bucket),
      .snoop_pass(sw_pass),
      .snoop_discard(sw_discard),
      .mrt_group(tables.mrt_group),
      .mrt_value(tables.mrt_value),
      .group_read(group.read_valid),
      .group_read_index(group.read_group),
      .read_response_load(read_response_load),
      .row_enable(row_enable),
      .row_group(row_group),
      .row_rate(row_rate),
      .row_burst(row_burst),
      .row_e2f(row_e2f),
      .row_bucket(row_bucket),
      .row_pass(row_pass),
      .row_discard(row_discard),
      .sa_valid(sa_valid),
      .sa_sweep(sa_sweep),
      .sa_command(sa_command),
      .sa_copy(sa_copy),
      .sa_active(sa_active),
      .sa_mapped(sa_mapped),
      .sa_in_window(sa_in_window),
      .sa_update(sa_update),
      .sa_stream(sa_stream),
      .sa_stream_next(sa_stream_next),
      .sa_access_group(sa_access_group),
      .sa_buffer(sa_buffer),
      .sa_length(sa_length),
      .sa_arrival(sa_arrival),
      .sa_queue(sa_queue),
      .sa_enable(sa_enable),
      .sa_group(sa_group),
      .sa_rate(sa_rate),
      .sa_burst(sa_burst),
      .sa_e2f(sa_e2f),
      .sa_bucket(sa_bucket),
      .sa_pass(sa_pass),
      .sa_discard(sa_discard),
      .sa_burst_ok(sa_burst_ok),
      .sa_recovery(sa_recovery),
      .sa_deadline(sa_deadline),
      .sa_arrival_less_e2f(sa_arrival_less_e2f),
      .sa_difference(sa_difference),
      .sa_double_difference(sa_double_difference),
      .sa_arrival_difference(sa_arrival_difference),
      .sa_recovery_short(sa_recovery_short)
  );

  // Stages A and B
  nat_sched_update #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS),
      .QUEUE_W(QUEUE_W)
  ) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .sa_valid(sa_valid),
      .sa_sweep(sa_sweep),
      .sa_command(sa_command),
      .sa_copy(sa_copy),
      .sa_active(sa_active),
      .sa_mapped(sa_mapped),
      .sa_in_window(sa_in_window),
      .sa_update(sa_update),
      .sa_stream(sa_stream),
      .sa_stream_next(sa_stream_next),
      .sa_access_group(sa_access_group),
      .sa_buffer(sa_buffer),
      .sa_length(sa_length),
      .sa_arrival(sa_arrival),
      .sa_queue(sa_queue),
      .sa_enable(sa_enable),
      .sa_group(sa_group),
      .sa_rate(sa_rate),
      .sa_burst(sa_burst),
      .sa_e2f(sa_e2f),
      .sa_bucket(sa_bucket),
      .sa_pass(sa_pass),
      .sa_discard(sa_discard),
      .sa_burst_ok(sa_burst_ok),
      .sa_recovery(sa_recovery),
      .sa_deadline(sa_deadline),
      .sa_arrival_less_e2f(sa_arrival_less_e2f),
      .sa_difference(sa_difference),
      .sa_double_difference(sa_double_difference),
      .sa_arrival_difference(sa_arrival_difference),
      .sa_recovery_short(sa_recovery_short),
      .group_time(group.time_value),
      .group_valid(group.time_valid),
      .group_deadline(group.deadline),
      .group_in_time(group.in_time),
      .command_op(command_op),
      .credit_return(enqueue.credit_return),
      .credit_count(credit_count),
      .sw_valid(sw_valid),
      .sw_command(sw_command),
      .sw_stream(sw_stream),
      .sw_buffer(sw_buffer),
      .sw_length(sw_length),
      .sw_queue(sw_queue),
      .sw_time(sw_time),
      .sw_enqueue(sw_enqueue),
      .sw_release(sw_release),
      .sw_count_unconfigured(sw_count_unconfigured),
      .sw_count_unmapped(sw_count_unmapped),
      .sw_count_arrival(sw_count_arrival),
      .sw_count_pool(sw_count_pool),
      .sw_row_write(sw_row_write),
      .sw_enable(sw_enable),
      .sw_group(sw_group),
      .sw_rate(sw_rate),
      .sw_burst(sw_burst),
      .sw_e2f(sw_e2f),
      .sw_bucket(sw_bucket),
      .sw_pass(sw_pass),
      .sw_discard(sw_discard),
      .sw_group_write(sw_group_write),
      .sw_group_index(sw_group_index),
      .sw_group_index_next(group.write_group_next),
      .sw_group_time(sw_group_time),
      .sw_flag_write(sw_flag_write),
      .sw_response(sw_response),
      .sw_configured(sw_configured)
  );

  assign status.pool_free = credit_count;

  // A READ answers from S2, but its token still reads the held command until
  // B, so the next command waits until the token has left W
  assign command_done = sw_valid & sw_command;

  // Stage W and the registers behind it
  nat_sched_writeback #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .QUEUE_W(QUEUE_W),
      .LOOKUP_LATENCY(LOOKUP_LATENCY)
  ) u_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .now(power.now),
      .now_epoch(power.now_epoch),
      .sw_valid(sw_valid),
      .sw_command(sw_command),
      .sw_stream(sw_stream),
      .sw_buffer(sw_buffer),
      .sw_length(sw_length),
      .sw_queue(sw_queue),
      .sw_time(sw_time),
      .sw_enqueue(sw_enqueue),
      .sw_release(sw_release),
      .sw_count_unconfigured(sw_count_unconfigured),
      .sw_count_unmapped(sw_count_unmapped),
      .sw_count_arrival(sw_count_arrival),
      .sw_count_pool(sw_count_pool),
      .sw_row_write(sw_row_write),
      .sw_enable(sw_enable),
      .sw_group(sw_group),
      .sw_rate(sw_rate),
      .sw_burst(sw_burst),
      .sw_e2f(sw_e2f),
      .sw_bucket(sw_bucket),
      .sw_pass(sw_pass),
      .sw_discard(sw_discard),
      .sw_group_write(sw_group_write),
      .sw_group_index(sw_group_index),
      .sw_group_time(sw_group_time),
      .sw_flag_write(sw_flag_write),
      .sw_response(sw_response),
      .sw_configured(sw_configured),
      .read_response_load(read_response_load),
      .read_configured(s2_active),
      .row_enable(row_enable),
      .row_group(row_group),
      .row_rate(row_rate),
      .row_burst(row_burst),
      .row_e2f(row_e2f),
      .row_bucket(row_bucket),
      .row_pass(row_pass),
      .row_discard(row_discard),
      .ram_write(ram_write),
      .group_write(group.write_valid),
      .group_write_index(group.write_group),
      .group_write_time(group.write_time),
      .release_push(release_push),
      .release_buffer(release_push_buffer),
      .slot_return(slot_return),
      .flag_write(flag_write),
      .flag_stream(flag_stream),
      .flag_configured(flag_configured),
      .flag_enable(flag_enable),
      .count_unconfigured(status.count_unconfigured),
      .count_unmapped(status.count_unmapped),
      .count_arrival(status.count_arrival),
      .count_pool(status.count_pool),
      .enqueue_valid(enqueue.valid),
      .enqueue_queue(enqueue.queue),
      .enqueue_buffer(enqueue.buffer),
      .enqueue_length(enqueue.length),
      .enqueue_stream(enqueue.stream),
      .enqueue_time(enqueue.eligibility_time),
      .enqueue_epoch(enqueue.eligibility_epoch),
      .response_valid(stream_cmd.response_valid),
      .response_configured(stream_cmd.response_configured),
      .response_enable(stream_cmd.response_enable),
      .response_group(stream_cmd.response_group),
      .response_rate(stream_cmd.response_rate),
      .response_burst(stream_cmd.response_burst),
      .response_e2f(stream_cmd.response_e2f),
      .response_bucket(stream_cmd.response_bucket),
      .response_pass(stream_cmd.response_pass),
      .response_discard(stream_cmd.response_discard),
      .qmap_changed(status.qmap_changed),
      .lookups_settled(status.lookups_settled)
  );

  // Release FIFO
  nat_sched_release #(
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .slot_available(slot_available),
      .slot_reserve(slot_reserve),
      .slot_return(slot_return),
      .push(release_push),
      .push_buffer(release_push_buffer),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer)
  );

endmodule
