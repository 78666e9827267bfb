// Egress selection: queue heads, strict-priority offers and accepts
//
// Heads arrive on the two install lanes of the head bus, are staged and classified by
// their own port, and land in its head registers, pending or eligible two cycles later.
// The watch marks pending heads as local time reaches them. Each port offers the oldest
// eligible head of each class, class 0 only while class 1 has nothing eligible or due.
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
  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned PAYLOAD_FLOPS = BUFFER_W + LENGTH_W + STREAM_W;

  if ((QUEUES_PER_PORT < 2) || ((QUEUES_PER_PORT & (QUEUES_PER_PORT - 1)) != 0)) begin : g_check
    $error("QUEUES_PER_PORT must be a power of two and at least 2");
  end

  // Payload staging of the install lanes. The fields may come straight from the data
  // RAM, so they are registered before they fan out to the head registers.
  buffer_t [LANES-1:0] lane_buffer;
  length_t [LANES-1:0] lane_length;
  logic [LANES-1:0][STREAM_W-1:0] lane_stream;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic payload_clk;
    buffer_t buffer_held;
    length_t length_held;
    logic [STREAM_W-1:0] stream_held;

    nat_clock_gate #(
        .FLOPS(PAYLOAD_FLOPS)
    ) u_payload_gate (
        .clk(clk),
        .enable(head.install_valid[lane]),
        .force_on(power.gate_force),
        .gated_clk(payload_clk)
    );

    always_ff @(posedge payload_clk) begin
      if (head.install_valid[lane]) begin
        buffer_held <= head.install_buffer[lane];
        length_held <= head.install_length[lane];
        stream_held <= head.install_stream[lane];
      end
    end

    assign lane_buffer[lane] = buffer_held;
    assign lane_length[lane] = length_held;
    assign lane_stream[lane] = stream_held;
  end

  // Ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam int unsigned BASE = port * QUEUES_PER_PORT;
    logic [LANES-1:0] install_hit;
    logic [LANES-1:0][LOCAL_W-1:0] install_local;
    logic [NUM_CLASSES-1:0] port_offer_valid;
    buffer_t [NUM_CLASSES-1:0] port_offer_buffer;
    length_t [NUM_CLASSES-1:0] port_offer_length;
    logic [NUM_CLASSES-1:0][STREAM_W-1:0] port_offer_stream;
    timestamp_t [NUM_CLASSES-1:0] port_offer_time;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (NUM_PORTS > 1) begin : g_ports
        assign install_hit[lane] = head.install_valid[lane]
            && (head.install_queue[lane][QUEUE_W-1:LOCAL_W] == PORT_W'(port));
      end else begin : g_single
        assign install_hit[lane] = head.install_valid[lane];
      end
      assign install_local[lane] = head.install_queue[lane][LOCAL_W-1:0];
    end

    nat_egress_port #(
        .QUEUES_PER_PORT(QUEUES_PER_PORT),
        .NUM_STREAMS(NUM_STREAMS)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .gate_force(power.gate_force),
        .install_valid(install_hit),
        .install_local(install_local),
        .queue_class(tables.queue_class[BASE+:QUEUES_PER_PORT]),
        .install_time(head.install_time),
        .install_epoch(head.install_epoch),
        .lane_buffer(lane_buffer),
        .lane_length(lane_length),
        .lane_stream(lane_stream),
        .now(power.now),
        .now_epoch(power.now_epoch),
        .mark_valid(watch.mark_valid[port]),
        .mark_queue(watch.mark_queue[port]),
        .class1_idle(watch.class1_idle[port]),
        .earliest_valid(watch.earliest_valid[port]),
        .earliest_queue(watch.earliest_queue[port]),
        .earliest_time(watch.earliest_time[port]),
        .earliest_displaced(watch.earliest_displaced[port]),
        .class1_late(watch.class1_late[port]),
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
