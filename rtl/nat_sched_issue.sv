// Scheduler stages S0 and S1: token choice, table lookups and stream RAM read
//
// Stage S0 picks one token among a stream command, a sweep and the ingress
// FIFO head, looks up the queue map and the per-stream flags and reserves a
// release slot. A token leaves S0 only in every second cycle, so stream RAM
// reads in S1 and write-backs in W always fall in cycles of opposite parity.
// Stage S1 reads the stream row and checks the arrival window.
module nat_sched_issue
  import nat_pkg::relay_types;
  import nat_pkg::sched_types;
#(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned PORT_W = 3,
    parameter int unsigned QUEUE_W = 7,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam type descriptor_t = relay_types#(STREAM_W, PORT_W)::descriptor_t,
    localparam type command_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::command_t,
    localparam type s2_token_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::s2_token_t
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,
    input nat_pkg::timestamp_t now,

    // Ingress FIFO head
    input logic head_valid,
    output logic head_pop,
    input descriptor_t head,

    // Queue map, stream command requests and sweeps
    nat_tables_if.sched tables,
    nat_stream_cmd_if.sched stream_cmd,
    nat_sweep_if.sched sweep,

    // Command held while it is in flight
    input logic command_done,
    output command_t command,

    // Release slots
    input  logic slot_available,
    output logic slot_reserve,

    // Flag update from write-back
    input logic                flag_write,
    input logic [STREAM_W-1:0] flag_stream,
    input logic                flag_configured,
    input logic                flag_enable,

    // Stream RAM read, stage S1
    output logic                ram_read,
    output logic [STREAM_W-1:0] ram_read_address,

    // Stage S2
    output logic s2_valid,
    output s2_token_t s2_token
);

  import nat_pkg::*;

  // Stages S1 to W, for the same-stream checks at S0
  localparam int unsigned FLIGHT_STAGES = 8;
  localparam int unsigned WINDOW_LOW_W = $clog2(ARRIVAL_WINDOW);

  logic [NUM_STREAMS-1:0] configured_flags;
  logic [NUM_STREAMS-1:0] enable_flags;
  logic flags_clk;
  logic flags_load;

  logic issue_phase;
  logic command_busy;
  logic [FLIGHT_STAGES-1:0] flight_valid;
  logic [FLIGHT_STAGES-1:0] flight_exclusive;
  logic [FLIGHT_STAGES-1:0][STREAM_W-1:0] flight_stream;

  logic last_valid;
  logic [STREAM_W-1:0] last_stream;
  buffer_t last_buffer;
  timestamp_t last_arrival;

  logic request_stream_busy;
  logic sweep_stream_busy;
  logic head_stream_exclusive;
  logic command_go;
  logic frame_go;
  logic sweep_go;
  logic pick_command;
  logic pick_sweep;
  logic pick_frame;
  logic advance;
  logic [STREAM_W-1:0] pick_stream;
  logic pick_configured;
  logic pick_enabled;
  logic pick_copy;
  logic hold_clk;

  logic s1_valid;
  logic s1_sweep;
  logic s1_command;
  logic s1_copy;
  logic s1_active;
  logic s1_mapped;
  logic [STREAM_W-1:0] s1_stream;
  logic [GROUP_W-1:0] s1_sweep_group;
  buffer_t s1_buffer;
  length_t s1_length;
  timestamp_t s1_arrival;
  logic [QUEUE_W-1:0] s1_queue;
  logic s1_clk;
  logic s2_clk;
  logic s1_row_read;
  timestamp_t window_start;
  logic window_borrow;
  logic [TIME_W-WINDOW_LOW_W-1:0] window_high;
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
  logic s2_window_exempt;
  logic [TIME_W-WINDOW_LOW_W-1:0] s2_window_high;
  logic s2_window_edge;

  // Same-stream checks against tokens in flight. Commands and sweeps run
  // alone on their stream, so their rows need no forwarding.
  always_comb begin
    request_stream_busy = 1'b0;
    sweep_stream_busy = 1'b0;
    head_stream_exclusive = 1'b0;
    for (int stage = 0; stage < FLIGHT_STAGES; stage++) begin
      request_stream_busy |= flight_valid[stage] && flight_stream[stage] == stream_cmd.request_stream;
      sweep_stream_busy |= flight_valid[stage] && flight_stream[stage] == sweep.stream;
      head_stream_exclusive |= flight_valid[stage] && flight_exclusive[stage]
          && flight_stream[stage] == head.stream;
    end
  end

  // Token choice
  assign command_go = stream_cmd.request_valid && !command_busy && !request_stream_busy;

  assign frame_go = head_valid && slot_available && !head_stream_exclusive
      && !(stream_cmd.request_valid && stream_cmd.request_stream == head.stream)
      && !(sweep.valid && sweep.urgent && sweep.stream == head.stream);

  assign sweep_go = sweep.valid && !sweep_stream_busy;

  // An urgent sweep first, then commands, then frames, then a waiting sweep
  always_comb begin
    pick_command = 1'b0;
    pick_sweep   = 1'b0;
    pick_frame   = 1'b0;
    if (sweep_go && sweep.urgent) pick_sweep = 1'b1;
    else if (command_go) pick_command = 1'b1;
    else if (frame_go) pick_frame = 1'b1;
    else if (sweep_go) pick_sweep = 1'b1;
  end

  assign advance = rst_n && !issue_phase && (pick_command || pick_sweep || pick_frame);

  assign stream_cmd.request_ready = advance & pick_command;
  assign sweep.ready = advance & pick_sweep;
  assign head_pop = advance & pick_frame;
  assign slot_reserve = advance & pick_frame;

  always_comb begin
    if (pick_command) pick_stream = stream_cmd.request_stream;
    else if (pick_sweep) pick_stream = sweep.stream;
    else pick_stream = head.stream;
  end

  assign pick_configured = configured_flags[pick_stream];
  assign pick_enabled = enable_flags[pick_stream];

  // Queue map of the FIFO head
  assign tables.qmap_egress = head.egress_port;
  assign tables.qmap_ingress = head.ingress_port;
  assign tables.qmap_class = head.class_bit;

  // Multicast copy: same stream, buffer and arrival as the last frame taken
  assign pick_copy = last_valid && last_stream == head.stream && last_buffer == head.buffer
      && last_arrival == head.arrival_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (head_pop) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge s1_clk) begin
    if (head_pop) begin
      last_stream  <= head.stream;
      last_buffer  <= head.buffer;
      last_arrival <= head.arrival_time;
    end
  end

  // Issue phase and command ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_phase  <= 1'b0;
      command_busy <= 1'b0;
    end else begin
      issue_phase <= !issue_phase;
      if (stream_cmd.request_ready) command_busy <= 1'b1;
      else if (command_done) command_busy <= 1'b0;
    end
  end

  nat_clock_gate #(
      .FLOPS(RATE_W + BURST_W + E2F_W + GROUP_W + 3)
  ) u_hold_gate (
      .clk(clk),
      .enable(stream_cmd.request_ready),
      .force_on(gate_force),
      .gated_clk(hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    if (stream_cmd.request_ready) begin
      command.op <= stream_cmd.request_op;
      command.rate <= stream_cmd.request_rate;
      command.burst <= stream_cmd.request_burst;
      command.e2f <= stream_cmd.request_e2f;
      command.group <= stream_cmd.request_group;
      command.enable <= stream_cmd.request_enable;
    end
  end

  // Configured and enable flags
  assign flags_load = flag_write | !rst_n;

  nat_clock_gate #(
      .FLOPS(2 * NUM_STREAMS)
  ) u_flags_gate (
      .clk(clk),
      .enable(flags_load),
      .force_on(gate_force),
      .gated_clk(flags_clk)
  );

  always_ff @(posedge flags_clk) begin
    if (!rst_n) begin
      configured_flags <= '0;
      enable_flags <= '0;
    end else if (flag_write) begin
      configured_flags[flag_stream] <= flag_configured;
      enable_flags[flag_stream] <= flag_enable;
    end
  end

  // Tokens in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[FLIGHT_STAGES-2:0], advance};
    end
  end

  always_ff @(posedge clk) begin
    flight_exclusive <= {flight_exclusive[FLIGHT_STAGES-2:0], pick_command | pick_sweep};
    flight_stream <= {flight_stream[FLIGHT_STAGES-2:0], pick_stream};
  end

  // Stage S1
  nat_clock_gate #(
      .FLOPS(2 * STREAM_W + GROUP_W + 2 * BUFFER_W + LENGTH_W + 2 * TIME_W + QUEUE_W + 5)
  ) u_s1_gate (
      .clk(clk),
      .enable(advance),
      .force_on(gate_force),
      .gated_clk(s1_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= advance;
    end
  end

  always_ff @(posedge s1_clk) begin
    if (advance) begin
      s1_sweep <= pick_sweep;
      s1_command <= pick_command;
      s1_copy <= pick_frame & pick_copy;
      s1_active <= pick_configured & (pick_enabled | !pick_frame);
      s1_mapped <= tables.qmap_hit | !pick_frame;
      s1_stream <= pick_stream;
      s1_sweep_group <= sweep.group;
      s1_buffer <= head.buffer;
      s1_length <= pick_frame ? head.length : '0;
      s1_arrival <= head.arrival_time;
      s1_queue <= tables.qmap_queue;
    end
  end

  // Row read and arrival window
  assign s1_row_read = s1_active & s1_mapped;
  assign ram_read = s1_valid & s1_row_read;
  assign ram_read_address = s1_stream;

  // The distance now - a is taken here, with now of the RAM read, and only its
  // compare with the window is left to S2.
  assign window_start = now - ARRIVAL_WINDOW;
  assign window_borrow = now[WINDOW_LOW_W-1:0] < s1_arrival[WINDOW_LOW_W-1:0];
  assign window_high = now[TIME_W-1:WINDOW_LOW_W] - s1_arrival[TIME_W-1:WINDOW_LOW_W]
      - (TIME_W - WINDOW_LOW_W)'(window_borrow);

  // Stage S2
  nat_clock_gate #(
      .FLOPS(STREAM_W + GROUP_W + BUFFER_W + LENGTH_W + 2 * TIME_W - WINDOW_LOW_W + QUEUE_W + 9)
  ) u_s2_gate (
      .clk(clk),
      .enable(s1_valid),
      .force_on(gate_force),
      .gated_clk(s2_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge s2_clk) begin
    if (s1_valid) begin
      s2_sweep <= s1_sweep;
      s2_command <= s1_command;
      s2_copy <= s1_copy;
      s2_active <= s1_active;
      s2_mapped <= s1_mapped;
      s2_window_exempt <= s1_sweep | s1_command;
      s2_window_high <= window_high;
      s2_window_edge <= now[WINDOW_LOW_W-1:0] == s1_arrival[WINDOW_LOW_W-1:0];
      s2_row_read <= s1_row_read;
      s2_stream <= s1_stream;
      s2_sweep_group <= s1_sweep_group;
      s2_buffer <= s1_buffer;
      s2_length <= s1_length;
      s2_arrival <= (s1_sweep | s1_command) ? window_start : s1_arrival;
      s2_queue <= s1_queue;
    end
  end

  // Distance at most 2^40
  assign s2_in_window = s2_window_exempt || (s2_window_high == '0)
      || ((s2_window_high == 1) && s2_window_edge);

  always_comb begin
    s2_token = '{
        sweep: s2_sweep,
        command: s2_command,
        copy: s2_copy,
        active: s2_active,
        mapped: s2_mapped,
        in_window: s2_in_window,
        row_read: s2_row_read,
        stream: s2_stream,
        sweep_group: s2_sweep_group,
        buffer: s2_buffer,
        length: s2_length,
        arrival: s2_arrival,
        queue_index: s2_queue
    };
  end

endmodule
