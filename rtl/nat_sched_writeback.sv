// Scheduler stage W and the enqueue and response registers behind it
//
// Stage W writes the stream and group rows, pushes discarded buffers, pulses
// the global counters and updates the stream flags. The eligibility epoch
// needs a full 48-bit subtract and compare against local time, so the enqueue
// leaves one cycle after W from registers of its own.
module nat_sched_writeback #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned QUEUE_W = 7,
    parameter int unsigned LOOKUP_LATENCY = 9,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                gate_force,
    input nat_pkg::timestamp_t now,
    input nat_pkg::epoch_t     now_epoch,

    // Stage W registers
    input logic                               sw_valid,
    input logic                               sw_command,
    input logic                [STREAM_W-1:0] sw_stream,
    input nat_pkg::buffer_t                   sw_buffer,
    input nat_pkg::length_t                   sw_length,
    input logic                [ QUEUE_W-1:0] sw_queue,
    input nat_pkg::timestamp_t                sw_time,
    input logic                               sw_enqueue,
    input logic                               sw_release,
    input logic                               sw_count_unconfigured,
    input logic                               sw_count_unmapped,
    input logic                               sw_count_arrival,
    input logic                               sw_count_pool,
    input logic                               sw_row_write,
    input logic                               sw_enable,
    input logic                [ GROUP_W-1:0] sw_group,
    input nat_pkg::rate_t                     sw_rate,
    input nat_pkg::burst_t                    sw_burst,
    input nat_pkg::e2f_t                      sw_e2f,
    input nat_pkg::timestamp_t                sw_bucket,
    input nat_pkg::counter_t                  sw_pass,
    input nat_pkg::counter_t                  sw_discard,
    input logic                               sw_group_write,
    input logic                [ GROUP_W-1:0] sw_group_index,
    input nat_pkg::timestamp_t                sw_group_time,
    input logic                               sw_flag_write,
    input logic                               sw_response,
    input logic                               sw_configured,

    // Row of a READ command, stage S2
    input logic                              read_response_load,
    input logic                              read_configured,
    input logic                              row_enable,
    input logic                [GROUP_W-1:0] row_group,
    input nat_pkg::rate_t                    row_rate,
    input nat_pkg::burst_t                   row_burst,
    input nat_pkg::e2f_t                     row_e2f,
    input nat_pkg::timestamp_t               row_bucket,
    input nat_pkg::counter_t                 row_pass,
    input nat_pkg::counter_t                 row_discard,

    // Writes of stage W
    output logic                               ram_write,
    output logic                               group_write,
    output logic                [ GROUP_W-1:0] group_write_index,
    output nat_pkg::timestamp_t                group_write_time,
    output logic                               release_push,
    output nat_pkg::buffer_t                   release_buffer,
    output logic                               slot_return,
    output logic                               flag_write,
    output logic                [STREAM_W-1:0] flag_stream,
    output logic                               flag_configured,
    output logic                               flag_enable,
    output logic                               count_unconfigured,
    output logic                               count_unmapped,
    output logic                               count_arrival,
    output logic                               count_pool,

    // Enqueue
    output logic                               enqueue_valid,
    output logic                [ QUEUE_W-1:0] enqueue_queue,
    output nat_pkg::buffer_t                   enqueue_buffer,
    output nat_pkg::length_t                   enqueue_length,
    output logic                [STREAM_W-1:0] enqueue_stream,
    output nat_pkg::timestamp_t                enqueue_time,
    output nat_pkg::epoch_t                    enqueue_epoch,

    // Command response
    output logic                              response_valid,
    output logic                              response_configured,
    output logic                              response_enable,
    output logic                [GROUP_W-1:0] response_group,
    output nat_pkg::rate_t                    response_rate,
    output nat_pkg::burst_t                   response_burst,
    output nat_pkg::e2f_t                     response_e2f,
    output nat_pkg::timestamp_t               response_bucket,
    output nat_pkg::counter_t                 response_pass,
    output nat_pkg::counter_t                 response_discard,

    // Queue map settling
    input  logic qmap_changed,
    output logic lookups_settled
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
  assign ram_write = written & sw_row_write;
  assign group_write = written & sw_group_write;
  assign group_write_index = sw_group_index;
  assign group_write_time = sw_group_time;

  assign flag_write = written & sw_flag_write;
  assign flag_stream = sw_stream;
  assign flag_configured = 1'b1;
  assign flag_enable = sw_enable;

  // Discards and counters
  assign release_push = written & sw_release;
  assign release_buffer = sw_buffer;
  assign slot_return = written & sw_enqueue;

  assign count_unconfigured = written & sw_count_unconfigured;
  assign count_unmapped = written & sw_count_unmapped;
  assign count_arrival = written & sw_count_arrival;
  assign count_pool = written & sw_count_pool;

  // Eligibility epoch: E after now with E < now wrapped forward, E before
  // now with E > now wrapped back
  assign ahead_distance = sw_time - now;
  assign ahead = ahead_distance < HALF_RANGE;
  assign wrapped_low = sw_time < now;

  always_comb begin
    if (ahead && wrapped_low) epoch = now_epoch + 1'b1;
    else if (!ahead && !wrapped_low) epoch = now_epoch - 1'b1;
    else epoch = now_epoch;
  end

  assign enqueue_load = written & sw_enqueue;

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
      enqueue_queue  <= sw_queue;
      enqueue_buffer <= sw_buffer;
      enqueue_length <= sw_length;
      enqueue_stream <= sw_stream;
      enqueue_time   <= sw_time;
      enqueue_epoch  <= epoch;
    end
  end

  assign enqueue_valid  = rst_n & enqueue_pending;

  // Command response: READ from the row in S2, the others after write-back
  assign write_response = written & sw_command & sw_response;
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
      response_configured <= sw_configured;
      response_enable <= sw_configured & sw_enable;
      response_group <= sw_configured ? sw_group : '0;
      response_rate <= sw_configured ? sw_rate : '0;
      response_burst <= sw_configured ? sw_burst : '0;
      response_e2f <= sw_configured ? sw_e2f : '0;
      response_bucket <= sw_configured ? sw_bucket : '0;
      response_pass <= sw_configured ? sw_pass : '0;
      response_discard <= sw_configured ? sw_discard : '0;
    end else if (response_load) begin
      response_configured <= read_configured;
      response_enable <= read_configured & row_enable;
      response_group <= row_group;
      response_rate <= row_rate;
      response_burst <= row_burst;
      response_e2f <= row_e2f;
      response_bucket <= row_bucket;
      response_pass <= row_pass;
      response_discard <= row_discard;
    end
  end

  assign response_valid = rst_n & response_pending;

  // Lookups settle once every frame that saw the old entry has left W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (qmap_changed) begin
      settle_count <= SETTLE_W'(LOOKUP_LATENCY);
    end else if (settle_count != '0) begin
      settle_count <= settle_count - 1'b1;
    end
  end

  assign lookups_settled = settle_count == '0;

endmodule
