// Head install lane: staging register, pending test and insertion compares
//
// An install from the head bus is registered first, because its fields may come
// straight from the data RAM. In the next cycle the head is classified as pending or
// due by the extended time difference, and in parallel its time is compared with every
// head of its port, which gives its row of the port's age matrix.
module nat_egress_lane
  import nat_pkg::BUFFER_W;
  import nat_pkg::EPOCH_W;
  import nat_pkg::LENGTH_W;
  import nat_pkg::PENDING_WINDOW;
  import nat_pkg::TIME_W;
  import nat_pkg::buffer_t;
  import nat_pkg::epoch_t;
  import nat_pkg::length_t;
  import nat_pkg::timestamp_t;
  import nat_pkg::width_of;
#(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned PORT_W = width_of(NUM_PORTS),
    localparam int unsigned QUEUE_W = width_of(NUM_QUEUES),
    localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT),
    localparam int unsigned STREAM_W = width_of(NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,
    input timestamp_t now,
    input epoch_t now_epoch,

    // Install from the head bus
    input logic install_valid,
    input logic [QUEUE_W-1:0] install_queue,
    input logic install_class,
    input buffer_t install_buffer,
    input length_t install_length,
    input logic [STREAM_W-1:0] install_stream,
    input timestamp_t install_time,
    input epoch_t install_epoch,

    // Heads held in the ports
    input timestamp_t [NUM_QUEUES-1:0] head_time,
    input logic [NUM_QUEUES-1:0] head_pending,
    input logic [NUM_QUEUES-1:0] head_class,

    // Staged and classified install
    output logic lane_valid,
    output logic [PORT_W-1:0] lane_port,
    output logic [LOCAL_W-1:0] lane_local,
    output logic lane_class,
    output logic lane_pending,
    output buffer_t lane_buffer,
    output length_t lane_length,
    output logic [STREAM_W-1:0] lane_stream,
    output timestamp_t lane_time,
    output logic [QUEUES_PER_PORT-1:0] lane_ahead,
    output logic lane_earliest
);

  localparam int unsigned STAGE_FLOPS = QUEUE_W + 1 + BUFFER_W + LENGTH_W + STREAM_W
      + TIME_W + EPOCH_W;
  localparam logic [QUEUE_W-1:0] LOCAL_MASK = QUEUE_W'(QUEUES_PER_PORT - 1);

  // Staging register
  logic [QUEUE_W-1:0] stage_queue;
  epoch_t stage_epoch;
  logic stage_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) lane_valid <= 1'b0;
    else lane_valid <= install_valid;
  end

  nat_clock_gate #(
      .FLOPS(STAGE_FLOPS)
  ) u_stage_gate (
      .clk(clk),
      .enable(install_valid),
      .force_on(gate_force),
      .gated_clk(stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    if (install_valid) begin
      stage_queue <= install_queue;
      lane_class  <= install_class;
      lane_buffer <= install_buffer;
      lane_length <= install_length;
      lane_stream <= install_stream;
      lane_time   <= install_time;
      stage_epoch <= install_epoch;
    end
  end

  assign lane_local = LOCAL_W'(stage_queue & LOCAL_MASK);

  // Pending test on {epoch, time}. The epoch difference is only checked for zero, so
  // the 64-bit subtract reduces to the 48-bit one and two epoch equalities.
  logic time_borrow;
  timestamp_t time_ahead;
  logic epoch_match;

  assign {time_borrow, time_ahead} = {1'b0, lane_time} - {1'b0, now};
  assign epoch_match = time_borrow ? (stage_epoch == epoch_t'(now_epoch + 1'b1))
      : (stage_epoch == now_epoch);
  assign lane_pending = epoch_match && (time_ahead != '0) && (time_ahead <= PENDING_WINDOW);

  // Insertion compares against the port's heads. Pending times all lie within 2^45 of
  // local time, so the modular order is exact among them.
  logic [QUEUE_W-1:0] port_base;
  logic [QUEUES_PER_PORT-1:0] blocked;

  if (NUM_PORTS > 1) begin : g_ports
    assign lane_port = stage_queue[QUEUE_W-1:LOCAL_W];
    assign port_base = {lane_port, LOCAL_W'(0)};
  end else begin : g_single
    assign lane_port = '0;
    assign port_base = '0;
  end

  for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_slot
    logic [QUEUE_W-1:0] other;
    timestamp_t other_time;
    timestamp_t gap;
    logic other_class;
    logic earlier;
    logic equal;
    logic tie_won;
    logic lower_queue;

    assign other = port_base | QUEUE_W'(slot);
    assign other_time = head_time[other];
    assign other_class = head_class[other];
    assign gap = other_time - lane_time;
    assign earlier = (gap != '0) && !gap[TIME_W-1];
    assign equal = other_time == lane_time;

    // Ties go to class 1, then to the lower queue
    if (slot == 0) begin : g_first
      assign lower_queue = 1'b0;
    end else begin : g_other
      assign lower_queue = lane_local < LOCAL_W'(slot);
    end

    assign tie_won = (lane_class && !other_class) || ((lane_class == other_class) && lower_queue);
    assign lane_ahead[slot] = earlier || (equal && tie_won);

    assign blocked[slot] = head_pending[other] && (other_class == lane_class)
        && !lane_ahead[slot] && (lane_local != LOCAL_W'(slot));
  end

  assign lane_earliest = !(|blocked);

endmodule
