// Assertions on the scheduler pipeline: handshakes, FIFOs, credit and forwarding
module nat_sched_checker #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    parameter int unsigned PORT_W = 3,
    parameter int unsigned INGRESS_DEPTH = 8,
    parameter int unsigned RELEASE_DEPTH = 16,
    parameter int unsigned LOOKUP_LATENCY = 9,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1),
    localparam int unsigned INGRESS_COUNT_W = $clog2(INGRESS_DEPTH + 1),
    localparam int unsigned RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ingress
    input logic in_valid,
    input logic in_ready,
    input nat_pkg::buffer_t in_buffer,
    input nat_pkg::length_t in_length,
    input logic [STREAM_W-1:0] in_stream,
    input logic [PORT_W-1:0] in_ingress_port,
    input logic [PORT_W-1:0] in_egress_port,
    input logic in_class,
    input nat_pkg::timestamp_t in_arrival_time,
    input logic [INGRESS_COUNT_W-1:0] ingress_count,
    input logic ingress_pop,

    // Release
    input logic release_valid,
    input logic release_ready,
    input nat_pkg::buffer_t release_buffer,
    input logic [RELEASE_COUNT_W-1:0] release_count,
    input logic [RELEASE_COUNT_W-1:0] release_free_slots,
    input logic release_push,
    input logic slot_reserve,
    input logic slot_return,

    // Issue and stream RAM
    input logic advance,
    input logic issue_phase,
    input logic ram_read,
    input logic ram_write,
    input logic [STREAM_W-1:0] ram_write_stream,

    // Requests and responses
    input logic request_valid,
    input logic request_ready,
    input logic response_valid,
    input logic sweep_valid,
    input logic sweep_ready,

    // Credit and enqueue
    input logic [COUNT_W-1:0] credit_count,
    input logic credit_return,
    input logic kept,
    input logic enqueue_valid,
    input logic qmap_changed,
    input logic lookups_settled,

    // Forwarding at stage A
    input logic stage_a_valid,
    input logic stage_a_update,
    input logic stage_a_sweep,
    input logic stage_a_active,
    input logic [STREAM_W-1:0] stage_a_stream,
    input nat_pkg::timestamp_t stage_a_bucket,
    input nat_pkg::counter_t stage_a_pass,
    input nat_pkg::counter_t stage_a_discard,
    input logic stage_a_enable,
    input logic [GROUP_W-1:0] stage_a_group,
    input logic [GROUP_W-1:0] stage_a_access_group,
    input nat_pkg::rate_t stage_a_rate,
    input nat_pkg::burst_t stage_a_burst,
    input nat_pkg::e2f_t stage_a_e2f,
    input nat_pkg::timestamp_t stage_a_recovery,
    input nat_pkg::timestamp_t stage_a_double_difference,
    input nat_pkg::timestamp_t stage_a_start,
    input nat_pkg::timestamp_t stage_a_full,
    input nat_pkg::timestamp_t stage_a_start_double,
    input logic group_time_valid,
    input nat_pkg::timestamp_t group_time_value,
    input logic write_enqueue,
    input logic write_enable,
    input logic [GROUP_W-1:0] write_group,
    input nat_pkg::rate_t write_rate,
    input nat_pkg::burst_t write_burst,
    input nat_pkg::e2f_t write_e2f,
    input nat_pkg::timestamp_t write_bucket,
    input nat_pkg::counter_t write_pass,
    input nat_pkg::counter_t write_discard,
    input logic group_write,
    input logic [GROUP_W-1:0] group_write_index,
    input nat_pkg::timestamp_t group_write_time
);

  import nat_pkg::*;

  // Last row and group time written back, the reference for stage A
  logic [NUM_STREAMS-1:0] written;
  logic [NUM_STREAMS-1:0] row_enable;
  logic [GROUP_W-1:0] row_group[NUM_STREAMS];
  rate_t row_rate[NUM_STREAMS];
  burst_t row_burst[NUM_STREAMS];
  e2f_t row_e2f[NUM_STREAMS];
  timestamp_t row_bucket[NUM_STREAMS];
  counter_t row_pass[NUM_STREAMS];
  counter_t row_discard[NUM_STREAMS];
  logic [NUM_GROUPS-1:0] group_written;
  timestamp_t group_time[NUM_GROUPS];
  logic [3:0] commands_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      group_written <= '0;
    end else begin
      if (ram_write) begin
        written[ram_write_stream] <= 1'b1;
        row_enable[ram_write_stream] <= write_enable;
        row_group[ram_write_stream] <= write_group;
        row_rate[ram_write_stream] <= write_rate;
        row_burst[ram_write_stream] <= write_burst;
        row_e2f[ram_write_stream] <= write_e2f;
        row_bucket[ram_write_stream] <= write_bucket;
        row_pass[ram_write_stream] <= write_pass;
        row_discard[ram_write_stream] <= write_discard;
      end
      if (group_write) begin
        group_written[group_write_index] <= 1'b1;
        group_time[group_write_index] <= group_write_time;
      end
    end
  end

  // Values a token at stage A must see, with the write-back of this cycle first
  logic stream_bypass;
  logic group_bypass;
  logic expect_written;
  logic expect_enable;
  logic [GROUP_W-1:0] expect_group;
  rate_t expect_rate;
  burst_t expect_burst;
  e2f_t expect_e2f;
  timestamp_t expect_bucket;
  counter_t expect_pass;
  counter_t expect_discard;
  logic expect_group_valid;
  timestamp_t expect_group_time;
  logic uses_row;
  logic uses_group;
  timestamp_t expect_full_term;

  assign stream_bypass = ram_write && ram_write_stream == stage_a_stream;
  assign group_bypass = group_write && group_write_index == stage_a_access_group;
  assign expect_written = stream_bypass || written[stage_a_stream];
  assign expect_enable = stream_bypass ? write_enable : row_enable[stage_a_stream];
  assign expect_group = stream_bypass ? write_group : row_group[stage_a_stream];
  assign expect_rate = stream_bypass ? write_rate : row_rate[stage_a_stream];
  assign expect_burst = stream_bypass ? write_burst : row_burst[stage_a_stream];
  assign expect_e2f = stream_bypass ? write_e2f : row_e2f[stage_a_stream];
  assign expect_bucket = stream_bypass ? write_bucket : row_bucket[stage_a_stream];
  assign expect_pass = stream_bypass ? write_pass : row_pass[stage_a_stream];
  assign expect_discard = stream_bypass ? write_discard : row_discard[stage_a_stream];
  assign expect_group_valid = group_bypass || group_written[stage_a_access_group];
  assign expect_group_time = group_bypass ? group_write_time : group_time[stage_a_access_group];

  // Frames that run the update, and sweeps of configured streams, read B
  assign uses_row = stage_a_valid && (stage_a_update || (stage_a_sweep && stage_a_active));
  assign uses_group = stage_a_valid && (stage_a_update || stage_a_sweep);

  // Sweeps test a full bucket against the largest accepted e2f
  assign expect_full_term = stage_a_sweep ? TIME_W'(E2F_MAX) : TIME_W'(stage_a_e2f);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commands_open <= '0;
    end else begin
      commands_open <= commands_open + 4'(request_ready) - 4'(response_valid);
    end
  end

  // Silent ports in reset
  assert property (@(posedge clk) !rst_n |-> !in_ready && !release_valid && !enqueue_valid
                   && !request_ready && !response_valid && !sweep_ready)
  else $error("nat_sched: a port is not silent in reset");

  // Ingress handshake and FIFO
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid
                   && $stable(
      in_buffer
  ) && $stable(
      in_length
  ) && $stable(
      in_stream
  ) && $stable(
      in_ingress_port
  ) && $stable(
      in_egress_port
  ) && $stable(
      in_class
  ) && $stable(
      in_arrival_time
  ))
  else $error("nat_sched: relay changed a stalled descriptor");

  assert property (@(posedge clk) disable iff (!rst_n) ingress_count <= INGRESS_COUNT_W'(INGRESS_DEPTH))
  else $error("nat_sched: ingress FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) ingress_pop |-> ingress_count != '0)
  else $error("nat_sched: ingress FIFO underflow");

  // The sampled reset guards the edge where reset ends; disable iff sees its new value
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> in_ready == (ingress_count < INGRESS_COUNT_W'(INGRESS_DEPTH)))
  else $error("nat_sched: in_ready does not follow the FIFO room");

  // Release handshake and FIFO
  assert property (@(posedge clk) disable iff (!rst_n) release_valid && !release_ready |=> release_valid
                   && $stable(
      release_buffer
  ))
  else $error("nat_sched: stalled release withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n) release_count <= RELEASE_COUNT_W'(RELEASE_DEPTH))
  else $error("nat_sched: release FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> release_count
                   < RELEASE_COUNT_W'(RELEASE_DEPTH))
  else $error("nat_sched: push into a full release FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) slot_reserve |-> release_free_slots != '0)
  else $error("nat_sched: release slot reserved with none free");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(release_free_slots) + int'(release_count) <= int'(RELEASE_DEPTH))
  else $error("nat_sched: release slots and entries exceed the FIFO");

  // Stream RAM and token spacing
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("nat_sched: stream RAM read and written in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) advance |=> !advance)
  else $error("nat_sched: tokens closer than two cycles");

  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !issue_phase)
  else $error("nat_sched: token issued in a write-back cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> issue_phase)
  else $error("nat_sched: stream RAM read in a write-back cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> !issue_phase)
  else $error("nat_sched: stream RAM written in a read cycle");

  // Every token leaves W exactly LOOKUP_LATENCY - 1 cycles after S0
  assert property (@(posedge clk) disable iff (!rst_n) ingress_pop |-> ##(LOOKUP_LATENCY - 1)
                   (release_push || slot_return))
  else $error("nat_sched: frame neither enqueued nor released on time");

  assert property (@(posedge clk) disable iff (!rst_n) slot_return |=> enqueue_valid)
  else $error("nat_sched: kept frame not enqueued");

  assert property (@(posedge clk) disable iff (!rst_n) qmap_changed ##1 !qmap_changed [* LOOKUP_LATENCY]
                   |=> lookups_settled)
  else $error("nat_sched: lookups settled late");

  assert property (@(posedge clk) disable iff (!rst_n) qmap_changed |=> !lookups_settled [* LOOKUP_LATENCY])
  else $error("nat_sched: lookups settled early");

  // Commands and sweeps
  assert property (@(posedge clk) disable iff (!rst_n) request_ready |-> request_valid)
  else $error("nat_sched: command accepted without a request");

  assert property (@(posedge clk) disable iff (!rst_n) sweep_ready |-> sweep_valid)
  else $error("nat_sched: sweep accepted without a request");

  assert property (@(posedge clk) disable iff (!rst_n) commands_open <= 4'd1)
  else $error("nat_sched: more than one command in flight");

  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> commands_open == 4'd1)
  else $error("nat_sched: response without a command");

  // Descriptor credit
  assert property (@(posedge clk) disable iff (!rst_n) credit_count <= COUNT_W'(NUM_DESCRIPTORS))
  else $error("nat_sched: credit above the pool size");

  assert property (@(posedge clk) disable iff (!rst_n) kept |-> credit_count != '0)
  else $error("nat_sched: frame kept without credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_return && !kept |-> credit_count < COUNT_W'(NUM_DESCRIPTORS))
  else $error("nat_sched: credit returned to a full pool");

  // Descriptor credit across the link: every descriptor the scheduler took is a
  // kept frame in W, an enqueue on the link, or outstanding at the descriptor manager
  logic [COUNT_W+1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + (COUNT_W + 2)'(enqueue_valid) - (COUNT_W + 2)'(credit_return);
  end

  a_credit_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (COUNT_W + 2)'(credit_count) + (COUNT_W + 2)'(write_enqueue) + (COUNT_W + 2)'(enqueue_valid)
      + outstanding == (COUNT_W + 2)'(NUM_DESCRIPTORS))
  else
    $error("nat_sched: credits, frames in flight and outstanding descriptors differ from the pool");

  // Forwarding: stage A works on the state left by every older token
  a_stage_a_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      uses_row |-> expect_written && stage_a_bucket == expect_bucket
      && stage_a_pass == expect_pass && stage_a_discard == expect_discard)
  else $error("nat_sched: stage A bucket or counters differ from the last write of the stream");

  // The stage B sums are made from both candidate buckets and picked after the
  // adds, so each picked sum must equal the sum of the expected bucket
  a_stage_a_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      uses_row |-> stage_a_start == expect_bucket + stage_a_recovery
      && stage_a_full == expect_bucket + expect_full_term
      && stage_a_start_double == expect_bucket + stage_a_double_difference)
  else $error("nat_sched: a stage B sum differs from the sum of the expected bucket");

  a_stage_a_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      uses_row && stage_a_update |-> stage_a_enable == expect_enable
      && stage_a_group == expect_group && stage_a_access_group == expect_group
      && stage_a_rate == expect_rate && stage_a_burst == expect_burst && stage_a_e2f == expect_e2f)
  else $error("nat_sched: stage A settings differ from the last write of the stream");

  a_stage_a_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      uses_group |-> group_time_valid == expect_group_valid
      && (!expect_group_valid || group_time_value == expect_group_time))
  else $error("nat_sched: stage A group time differs from the last write of the group");

endmodule

bind nat_sched nat_sched_checker #(
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_GROUPS(NUM_GROUPS),
    .NUM_DESCRIPTORS(NUM_DESCRIPTORS),
    .PORT_W(PORT_W),
    .INGRESS_DEPTH(INGRESS_DEPTH),
    .RELEASE_DEPTH(RELEASE_DEPTH),
    .LOOKUP_LATENCY(LOOKUP_LATENCY)
) u_sched_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_buffer(in_descriptor.buffer),
    .in_length(in_descriptor.length),
    .in_stream(in_descriptor.stream),
    .in_ingress_port(in_descriptor.ingress_port),
    .in_egress_port(in_descriptor.egress_port),
    .in_class(in_descriptor.class_bit),
    .in_arrival_time(in_descriptor.arrival_time),
    .ingress_count(u_ingress.count),
    .ingress_pop(head_pop),
    .release_valid(release_valid),
    .release_ready(release_ready),
    .release_buffer(release_buffer),
    .release_count(u_release.count),
    .release_free_slots(u_release.free_slots),
    .release_push(release_push),
    .slot_reserve(slot_reserve),
    .slot_return(slot_return),
    .advance(u_issue.advance),
    .issue_phase(u_issue.issue_phase),
    .ram_read(ram_read),
    .ram_write(ram_write),
    .ram_write_stream(sw_token.stream),
    .request_valid(stream_cmd.request_valid),
    .request_ready(stream_cmd.request_ready),
    .response_valid(stream_cmd.response_valid),
    .sweep_valid(sweep.valid),
    .sweep_ready(sweep.ready),
    .credit_count(credit_count),
    .credit_return(enqueue.credit_return),
    .kept(u_update.kept),
    .enqueue_valid(enqueue.valid),
    .qmap_changed(status.qmap_changed),
    .lookups_settled(status.lookups_settled),
    .stage_a_valid(sa_valid),
    .stage_a_update(sa_token.meta.update),
    .stage_a_sweep(sa_token.meta.sweep),
    .stage_a_active(sa_token.meta.active),
    .stage_a_stream(sa_token.meta.stream),
    .stage_a_bucket(u_update.sa_bucket_now),
    .stage_a_pass(u_update.sa_pass_now),
    .stage_a_discard(u_update.sa_discard_now),
    .stage_a_enable(sa_token.row.enable),
    .stage_a_group(sa_token.row.group),
    .stage_a_access_group(sa_token.meta.access_group),
    .stage_a_rate(sa_token.row.rate),
    .stage_a_burst(sa_token.row.burst),
    .stage_a_e2f(sa_token.row.e2f),
    .stage_a_recovery(sa_token.recovery),
    .stage_a_double_difference(sa_token.double_difference),
    .stage_a_start(u_update.sa_hit ? u_update.sa_start_forward : u_update.sa_start_read),
    .stage_a_full(u_update.sa_hit ? u_update.sa_full_forward : u_update.sa_full_read),
    .stage_a_start_double(u_update.sa_hit ? u_update.sa_start_double_forward
                                          : u_update.sa_start_double_read),
    .group_time_valid(group.time_valid),
    .group_time_value(group.time_value),
    .write_enqueue(sw_valid && sw_token.enqueue),
    .write_enable(sw_token.row.enable),
    .write_group(sw_token.row.group),
    .write_rate(sw_token.row.rate),
    .write_burst(sw_token.row.burst),
    .write_e2f(sw_token.row.e2f),
    .write_bucket(sw_token.row.bucket),
    .write_pass(sw_token.row.pass),
    .write_discard(sw_token.row.discard),
    .group_write(group.write_valid),
    .group_write_index(group.write_group),
    .group_write_time(group.write_time)
);
