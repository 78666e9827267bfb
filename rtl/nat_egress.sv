// Egress selection: queue heads, strict-priority offers and accepts
//
// Heads arrive on the two install lanes of the head bus, are staged and classified,
// and land in the head registers of their port, pending or eligible at once. The watch
// marks pending heads as local time reaches them. Each port offers the oldest eligible
// head of each class, class 0 only while class 1 has nothing eligible or due.
module nat_egress
  import nat_pkg::BUFFER_W;
  import nat_pkg::LENGTH_W;
  import nat_pkg::NUM_CLASSES;
  import nat_pkg::TIME_W;
  import nat_pkg::buffer_t;
  import nat_pkg::length_t;
  import nat_pkg::timestamp_t;
  import nat_pkg::width_of;
#(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned NUM_OFFERS = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned STREAM_W = width_of(NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // Head offers, index 2 * port + class
    output logic [NUM_OFFERS-1:0] offer_valid,
    input logic [NUM_OFFERS-1:0] offer_ready,
    output logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer,
    output logic [NUM_OFFERS*LENGTH_W-1:0] offer_length,
    output logic [NUM_OFFERS*STREAM_W-1:0] offer_stream,
    output logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time,

    nat_head_if.egress head,
    nat_tables_if.egress tables,
    nat_watch_if.egress watch,
    nat_power_if.unit power
);

  localparam int unsigned LANES = 2;
  localparam int unsigned PORT_W = width_of(NUM_PORTS);
  localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT);

  if ((QUEUES_PER_PORT < 2) || ((QUEUES_PER_PORT & (QUEUES_PER_PORT - 1)) != 0)) begin : g_check
    $error("QUEUES_PER_PORT must be a power of two and at least 2");
  end

  // Heads of all ports, for the insertion compares
  timestamp_t [NUM_QUEUES-1:0] head_time;
  logic [NUM_QUEUES-1:0] head_pending;
  logic [NUM_QUEUES-1:0] head_class;

  // Install lanes
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][PORT_W-1:0] lane_port;
  logic [LANES-1:0][LOCAL_W-1:0] lane_local;
  logic [LANES-1:0] lane_class;
  logic [LANES-1:0] lane_pending;
  buffer_t [LANES-1:0] lane_buffer;
  length_t [LANES-1:0] lane_length;
  logic [LANES-1:0][STREAM_W-1:0] lane_stream;
  timestamp_t [LANES-1:0] lane_time;
  logic [LANES-1:0][QUEUES_PER_PORT-1:0] lane_ahead;
  logic [LANES-1:0] lane_earliest;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nat_egress_lane #(
        .NUM_PORTS(NUM_PORTS),
        .QUEUES_PER_PORT(QUEUES_PER_PORT),
        .NUM_STREAMS(NUM_STREAMS)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .gate_force(power.gate_force),
        .now(power.now),
        .now_epoch(power.now_epoch),
        .install_valid(head.install_valid[lane]),
        .install_queue(head.install_queue[lane]),
        .install_class(tables.queue_class[head.install_queue[lane]]),
        .install_buffer(head.install_buffer[lane]),
        .install_length(head.install_length[lane]),
        .install_stream(head.install_stream[lane]),
        .install_time(head.install_time[lane]),
        .install_epoch(head.install_epoch[lane]),
        .head_time(head_time),
        .head_pending(head_pending),
        .head_class(head_class),
        .lane_valid(lane_valid[lane]),
        .lane_port(lane_port[lane]),
        .lane_local(lane_local[lane]),
        .lane_class(lane_class[lane]),
        .lane_pending(lane_pending[lane]),
        .lane_buffer(lane_buffer[lane]),
        .lane_length(lane_length[lane]),
        .lane_stream(lane_stream[lane]),
        .lane_time(lane_time[lane]),
        .lane_ahead(lane_ahead[lane]),
        .lane_earliest(lane_earliest[lane])
    );
  end

  // Order of two heads installed into one port in the same cycle
  timestamp_t lane_gap;
  logic lane_first_before;
  logic lane_first_ahead;

  assign lane_gap = lane_time[1] - lane_time[0];
  assign lane_first_before = (lane_gap != '0) && !lane_gap[TIME_W-1];
  assign lane_first_ahead = lane_first_before || ((lane_time[0] == lane_time[1])
      && ((lane_class[0] && !lane_class[1])
          || ((lane_class[0] == lane_class[1]) && (lane_local[0] < lane_local[1]))));

  // Ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam int unsigned BASE = port * QUEUES_PER_PORT;
    logic [LANES-1:0] lane_hit;
    logic [NUM_CLASSES-1:0] port_offer_valid;
    buffer_t [NUM_CLASSES-1:0] port_offer_buffer;
    length_t [NUM_CLASSES-1:0] port_offer_length;
    logic [NUM_CLASSES-1:0][STREAM_W-1:0] port_offer_stream;
    timestamp_t [NUM_CLASSES-1:0] port_offer_time;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign lane_hit[lane] = lane_valid[lane] && (lane_port[lane] == PORT_W'(port));
    end

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      assign watch.earliest_displaced[port][class_index] = |(lane_hit & lane_pending
          & lane_earliest & (class_index == 1 ? lane_class : ~lane_class));
    end

    nat_egress_port #(
        .QUEUES_PER_PORT(QUEUES_PER_PORT),
        .NUM_STREAMS(NUM_STREAMS)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .gate_force(power.gate_force),
        .lane_hit(lane_hit),
        .lane_local(lane_local),
        .lane_pending(lane_pending),
        .lane_class(lane_class),
        .lane_buffer(lane_buffer),
        .lane_length(lane_length),
        .lane_stream(lane_stream),
        .lane_time(lane_time),
        .lane_ahead(lane_ahead),
        .lane_first_ahead(lane_first_ahead),
        .mark_valid(watch.mark_valid[port]),
        .mark_queue(watch.mark_queue[port]),
        .class1_check_failed(watch.class1_check_failed[port]),
        .earliest_valid(watch.earliest_valid[port]),
        .earliest_queue(watch.earliest_queue[port]),
        .earliest_time(watch.earliest_time[port]),
        .head_time(head_time[BASE+:QUEUES_PER_PORT]),
        .head_pending(head_pending[BASE+:QUEUES_PER_PORT]),
        .head_class(head_class[BASE+:QUEUES_PER_PORT]),
        .offer_valid(port_offer_valid),
        .offer_ready(offer_ready[NUM_CLASSES*port+:NUM_CLASSES]),
        .offer_buffer(port_offer_buffer),
        .offer_length(port_offer_length),
        .offer_stream(port_offer_stream),
        .offer_time(port_offer_time),
        .accept(head.accept[BASE+:QUEUES_PER_PORT])
    );

    // Flat offer ports
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_offer
      localparam int unsigned OFFER = NUM_CLASSES * port + class_index;
      assign offer_valid[OFFER] = port_offer_valid[class_index];
      assign offer_buffer[OFFER*BUFFER_W+:BUFFER_W] = port_offer_buffer[class_index];
      assign offer_length[OFFER*LENGTH_W+:LENGTH_W] = port_offer_length[class_index];
      assign offer_stream[OFFER*STREAM_W+:STREAM_W] = port_offer_stream[class_index];
      assign offer_eligibility_time[OFFER*TIME_W+:TIME_W] = port_offer_time[class_index];
    end
  end

endmodule
