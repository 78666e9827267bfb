// Scheduler stage W and the enqueue and response registers behind it
//
// Stage W writes the stream and group rows, pushes discarded buffers, pulses
// the global counters and updates the stream flags. The eligibility epoch
// needs a full 48-bit subtract and compare against local time, so the enqueue
// leaves one cycle after W from registers of its own.
module nat_sched_writeback
  import nat_pkg::sched_types;
#(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned QUEUE_W = 7,
    parameter int unsigned LOOKUP_LATENCY = 9,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam type stream_row_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::stream_row_t,
    localparam type sw_token_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sw_token_t
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,
    input nat_pkg::timestamp_t now,
    input nat_pkg::epoch_t now_epoch,

    // Stage W token
    input logic sw_valid,
    input sw_token_t sw_token,

    // Row of a READ command, stage S2
    input logic read_response_load,
    input logic read_configured,
    input stream_row_t read_row,

    // Writes of stage W
    output logic ram_write,
    output logic release_push,
    output nat_pkg::buffer_t release_buffer,
    output logic slot_return,
    output logic flag_write,
    output logic [STREAM_W-1:0] flag_stream,
    output logic flag_configured,
    output logic flag_enable,
    nat_group_if.sched group,

    // Counters and queue map settling
    nat_status_if.sched status,

    // Enqueue and command response
    nat_enqueue_if.sched enqueue,
    nat_stream_cmd_if.sched stream_cmd
);

  import nat_pkg::*;

  localparam int unsigned SETTLE_W = $clog2(LOOKUP_LATENCY + 1);

  logic written;
  logic enqueue_load;
  logic enqueue_clk;
  logic enqueue_pending;
  timestamp_t ahead_distance;
  logic ahead;
  logic wrapped_low;
  epoch_t epoch;

  logic write_response;
  logic response_load;
  logic response_clk;
  logic response_pending;

  logic [SETTLE_W-1:0] settle_count;

  assign written = rst_n & sw_valid;

  // Row, group and flag writes
  assign ram_write = written & sw_token.row_write;
  assign group.write_valid = written & sw_token.group_write;
  assign group.write_group = sw_token.group_index;
  assign group.write_time = sw_token.group_time;

  assign flag_write = written & sw_token.flag_write;
  assign flag_stream = sw_token.stream;
  assign flag_configured = 1'b1;
  assign flag_enable = sw_token.row.enable;

  // Discards and counters
  assign release_push = written & sw_token.released;
  assign release_buffer = sw_token.buffer;
  assign slot_return = written & sw_token.enqueue;

  assign status.count_unconfigured = written & sw_token.count_unconfigured;
  assign status.count_unmapped = written & sw_token.count_unmapped;
  assign status.count_arrival = written & sw_token.count_arrival;
  assign status.count_pool = written & sw_token.count_pool;

  // Eligibility epoch: E after now with E < now wrapped forward, E before
  // now with E > now wrapped back
  assign ahead_distance = sw_token.eligibility_time - now;
  assign ahead = ahead_distance < HALF_RANGE;
  assign wrapped_low = sw_token.eligibility_time < now;

  always_comb begin
    if (ahead && wrapped_low) epoch = now_epoch + 1'b1;
    else if (!ahead && !wrapped_low) epoch = now_epoch - 1'b1;
    else epoch = now_epoch;
  end

  assign enqueue_load = written & sw_token.enqueue;

  nat_clock_gate #(
      .FLOPS(QUEUE_W + BUFFER_W + LENGTH_W + STREAM_W + TIME_W + EPOCH_W)
  ) u_enqueue_gate (
      .clk(clk),
      .enable(enqueue_load),
      .force_on(gate_force),
      .gated_clk(enqueue_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_pending <= 1'b0;
    end else begin
      enqueue_pending <= enqueue_load;
    end
  end

  always_ff @(posedge enqueue_clk) begin
    if (enqueue_load) begin
      enqueue.queue <= sw_token.queue_index;
      enqueue.buffer <= sw_token.buffer;
      enqueue.length <= sw_token.length;
      enqueue.stream <= sw_token.stream;
      enqueue.eligibility_time <= sw_token.eligibility_time;
      enqueue.eligibility_epoch <= epoch;
    end
  end

  assign enqueue.valid  = rst_n & enqueue_pending;

  // Command response: READ from the row in S2, the others after write-back
  assign write_response = written & sw_token.command & sw_token.response;
  assign response_load  = write_response | (rst_n & read_response_load);

  nat_clock_gate #(
      .FLOPS(2 + GROUP_W + RATE_W + BURST_W + E2F_W + TIME_W + 2 * COUNTER_W)
  ) u_response_gate (
      .clk(clk),
      .enable(response_load),
      .force_on(gate_force),
      .gated_clk(response_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_pending <= 1'b0;
    end else begin
      response_pending <= response_load;
    end
  end

  // An unconfigured row answers with zeros
  always_ff @(posedge response_clk) begin
    if (write_response) begin
      stream_cmd.response_configured <= sw_token.configured;
      stream_cmd.response_enable <= sw_token.configured & sw_token.row.enable;
      stream_cmd.response_group <= sw_token.configured ? sw_token.row.group : '0;
      stream_cmd.response_rate <= sw_token.configured ? sw_token.row.rate : '0;
      stream_cmd.response_burst <= sw_token.configured ? sw_token.row.burst : '0;
      stream_cmd.response_e2f <= sw_token.configured ? sw_token.row.e2f : '0;
      stream_cmd.response_bucket <= sw_token.configured ? sw_token.row.bucket : '0;
      stream_cmd.response_pass <= sw_token.configured ? sw_token.row.pass : '0;
      stream_cmd.response_discard <= sw_token.configured ? sw_token.row.discard : '0;
    end else if (response_load) begin
      stream_cmd.response_configured <= read_configured;
      stream_cmd.response_enable <= read_configured & read_row.enable;
      stream_cmd.response_group <= read_row.group;
      stream_cmd.response_rate <= read_row.rate;
      stream_cmd.response_burst <= read_row.burst;
      stream_cmd.response_e2f <= read_row.e2f;
      stream_cmd.response_bucket <= read_row.bucket;
      stream_cmd.response_pass <= read_row.pass;
      stream_cmd.response_discard <= read_row.discard;
    end
  end

  assign stream_cmd.response_valid = rst_n & response_pending;

  // Lookups settle once every frame that saw the old entry has left W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (status.qmap_changed) begin
      settle_count <= SETTLE_W'(LOOKUP_LATENCY);
    end else if (settle_count != '0) begin
      settle_count <= settle_count - 1'b1;
    end
  end

  assign status.lookups_settled = settle_count == '0;

endmodule
