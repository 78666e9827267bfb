// Assertions on the scheduler pipeline: handshakes, FIFOs, credit and forwarding
module nat_sched_checker #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    parameter int unsigned PORT_W = 3,
    parameter int unsigned INGRESS_DEPTH = 8,
    parameter int unsigned RELEASE_DEPTH = 16,
    parameter int unsigned LOOKUP_LATENCY = 9,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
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
    input logic [STREAM_W-1:0] stage_a_stream,
    input nat_pkg::timestamp_t stage_a_bucket,
    input nat_pkg::counter_t stage_a_pass,
    input nat_pkg::counter_t stage_a_discard,
    input nat_pkg::timestamp_t write_bucket,
    input nat_pkg::counter_t write_pass,
    input nat_pkg::counter_t write_discard
);

  import nat_pkg::*;

  // Last row written per stream, the reference for the forwarded values
  logic [NUM_STREAMS-1:0] written;
  timestamp_t written_bucket[NUM_STREAMS];
  counter_t written_pass[NUM_STREAMS];
  counter_t written_discard[NUM_STREAMS];
  logic shadow_hit;
  logic [3:0] commands_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (ram_write) begin
      written[ram_write_stream] <= 1'b1;
      written_bucket[ram_write_stream] <= write_bucket;
      written_pass[ram_write_stream] <= write_pass;
      written_discard[ram_write_stream] <= write_discard;
    end
  end

  assign shadow_hit = ram_write && ram_write_stream == stage_a_stream;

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

  // Forwarding: stage A sees the last row written for its stream
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_a_valid && stage_a_update && written[stage_a_stream] |->
      (shadow_hit ? (stage_a_bucket == write_bucket && stage_a_pass == write_pass
                     && stage_a_discard == write_discard)
                  : (stage_a_bucket == written_bucket[stage_a_stream]
                     && stage_a_pass == written_pass[stage_a_stream]
                     && stage_a_discard == written_discard[stage_a_stream])))
  else $error("nat_sched: stage A bucket or counters differ from the last write of the stream");

endmodule

bind nat_sched nat_sched_checker #(
    .NUM_STREAMS(NUM_STREAMS),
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
    .stage_a_stream(sa_token.meta.stream),
    .stage_a_bucket(u_update.sa_bucket_now),
    .stage_a_pass(u_update.sa_pass_now),
    .stage_a_discard(u_update.sa_discard_now),
    .write_bucket(sw_token.row.bucket),
    .write_pass(sw_token.row.pass),
    .write_discard(sw_token.row.discard)
);
