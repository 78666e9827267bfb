// Egress port: head registers, age matrix and the two class offers of one port
//
// Every queue of the port has a head register with a pending and an eligible flag.
// One age matrix ranks the heads: pending heads by eligibility time, as the install
// lanes compared them, and eligible heads by the cycle they were marked, lower queue
// first within a cycle. The matrix gives the watch the earliest pending head of each
// class and the offer registers the oldest eligible head of each class.
module nat_egress_port
  import nat_pkg::BUFFER_W;
  import nat_pkg::LENGTH_W;
  import nat_pkg::NUM_CLASSES;
  import nat_pkg::TIME_W;
  import nat_pkg::buffer_t;
  import nat_pkg::epoch_t;
  import nat_pkg::length_t;
  import nat_pkg::timestamp_t;
  import nat_pkg::time_below;
  import nat_pkg::width_of;
#(
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT),
    localparam int unsigned STREAM_W = width_of(NUM_STREAMS),
    localparam int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Installs from the head bus aimed at this port, and the staged payload
    input logic [LANES-1:0] install_valid,
    input logic [LANES-1:0][LOCAL_W-1:0] install_local,
    input logic [QUEUES_PER_PORT-1:0] queue_class,
    input timestamp_t [LANES-1:0] install_time,
    input epoch_t [LANES-1:0] install_epoch,
    input buffer_t [LANES-1:0] lane_buffer,
    input length_t [LANES-1:0] lane_length,
    input logic [LANES-1:0][STREAM_W-1:0] lane_stream,

    // Local time
    input timestamp_t now,
    input epoch_t now_epoch,

    // Watch
    input logic mark_valid,
    input logic [LOCAL_W-1:0] mark_queue,
    input logic class1_check_failed,
    output logic [NUM_CLASSES-1:0] earliest_valid,
    output logic [NUM_CLASSES-1:0][LOCAL_W-1:0] earliest_queue,
    output timestamp_t [NUM_CLASSES-1:0] earliest_time,
    output logic [NUM_CLASSES-1:0] earliest_displaced,

    // Pending flags of the heads
    output logic [QUEUES_PER_PORT-1:0] head_pending,

    // Offers by class, and accepts by queue
    output logic [NUM_CLASSES-1:0] offer_valid,
    input logic [NUM_CLASSES-1:0] offer_ready,
    output buffer_t [NUM_CLASSES-1:0] offer_buffer,
    output length_t [NUM_CLASSES-1:0] offer_length,
    output logic [NUM_CLASSES-1:0][STREAM_W-1:0] offer_stream,
    output timestamp_t [NUM_CLASSES-1:0] offer_time,
    output logic [QUEUES_PER_PORT-1:0] accept
);

  localparam int unsigned PAIRS = QUEUES_PER_PORT * (QUEUES_PER_PORT - 1) >> 1;
  localparam int unsigned HEAD_FLOPS = 1 + BUFFER_W + LENGTH_W + STREAM_W + TIME_W;
  localparam int unsigned OFFER_FLOPS = LOCAL_W + BUFFER_W + LENGTH_W + STREAM_W + TIME_W;



  // Bit of the pair (first, second) in the triangular matrix, first < second
  function automatic int unsigned pair_index(int unsigned first, int unsigned second);
    int unsigned index;
    index = 0;
    for (int unsigned row = 0; row < first; row++) index += QUEUES_PER_PORT - 1 - row;
    return index + second - first - 1;
  endfunction

  function automatic logic [LOCAL_W-1:0] encode(logic [QUEUES_PER_PORT-1:0] one_hot);
    logic [LOCAL_W-1:0] index;
    index = '0;
    for (int unsigned slot = 0; slot < QUEUES_PER_PORT; slot++) begin
      if (one_hot[slot]) index |= LOCAL_W'(slot);
    end
    return index;
  endfunction

  logic [QUEUES_PER_PORT-1:0] head_eligible;
  logic [QUEUES_PER_PORT-1:0] head_class;
  timestamp_t [QUEUES_PER_PORT-1:0] head_time;
  buffer_t [QUEUES_PER_PORT-1:0] head_buffer;
  length_t [QUEUES_PER_PORT-1:0] head_length;
  logic [QUEUES_PER_PORT-1:0][STREAM_W-1:0] head_stream;

  // Install lanes
  logic [LANES-1:0] lane_hit;
  logic [LANES-1:0][LOCAL_W-1:0] lane_local;
  logic [LANES-1:0] lane_class;
  logic [LANES-1:0] lane_pending;
  timestamp_t [LANES-1:0] lane_time;
  logic [LANES-1:0][QUEUES_PER_PORT-1:0] lane_ahead;
  logic [LANES-1:0] lane_earliest;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nat_egress_lane #(
        .QUEUES_PER_PORT(QUEUES_PER_PORT)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .gate_force(gate_force),
        .now(now),
        .now_epoch(now_epoch),
        .install_valid(install_valid[lane]),
        .install_local(install_local[lane]),
        .install_class(queue_class[install_local[lane]]),
        .install_time(install_time[lane]),
        .install_epoch(install_epoch[lane]),
        .head_time(head_time),
        .head_pending(head_pending),
        .head_class(head_class),
        .lane_valid(lane_hit[lane]),
        .lane_local(lane_local[lane]),
        .lane_class(lane_class[lane]),
        .lane_pending(lane_pending[lane]),
        .lane_time(lane_time[lane]),
        .lane_ahead(lane_ahead[lane]),
        .lane_earliest(lane_earliest[lane])
    );
  end

  // Order of two heads installed into this port in the same cycle
  logic lane_first_borrow;
  logic lane_first_before;
  logic lane_first_ahead;

  assign lane_first_borrow = time_below(lane_time[1][TIME_W-2:0], lane_time[0][TIME_W-2:0]);
  assign lane_first_before = (lane_time[0] != lane_time[1])
      && !(lane_time[1][TIME_W-1] ^ lane_time[0][TIME_W-1] ^ lane_first_borrow);
  assign lane_first_ahead = lane_first_before || ((lane_time[0] == lane_time[1])
      && ((lane_class[0] && !lane_class[1])
          || ((lane_class[0] == lane_class[1]) && (lane_local[0] < lane_local[1]))));

  // A head becomes pending ahead of the earliest one of its class
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_displace
    assign earliest_displaced[class_index] = |(lane_hit & lane_pending & lane_earliest
        & (class_index == 1 ? lane_class : ~lane_class));
  end

  logic [QUEUES_PER_PORT-1:0][LANES-1:0] install_lane;
  logic [QUEUES_PER_PORT-1:0] install;
  logic [QUEUES_PER_PORT-1:0] install_pending;
  logic [QUEUES_PER_PORT-1:0] mark;
  logic [QUEUES_PER_PORT-1:0] become_eligible;

  // Head registers
  for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_head
    logic head_clk;
    logic from_second;
    logic class_held;
    buffer_t buffer_held;
    length_t length_held;
    logic [STREAM_W-1:0] stream_held;
    timestamp_t time_held;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign install_lane[slot][lane] = lane_hit[lane] && (lane_local[lane] == LOCAL_W'(slot));
    end

    assign install[slot] = |install_lane[slot];
    assign install_pending[slot] = |(install_lane[slot] & lane_pending);
    assign mark[slot] = mark_valid && (mark_queue == LOCAL_W'(slot));
    assign become_eligible[slot] = (install[slot] && !install_pending[slot]) || mark[slot];
    assign from_second = install_lane[slot][1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_pending[slot]  <= 1'b0;
        head_eligible[slot] <= 1'b0;
      end else begin
        head_pending[slot]  <= install_pending[slot] || (head_pending[slot] && !mark[slot]);
        head_eligible[slot] <= become_eligible[slot] || (head_eligible[slot] && !accept[slot]);
      end
    end

    nat_clock_gate #(
        .FLOPS(HEAD_FLOPS)
    ) u_head_gate (
        .clk(clk),
        .enable(install[slot]),
        .force_on(gate_force),
        .gated_clk(head_clk)
    );

    always_ff @(posedge head_clk) begin
      if (install[slot]) begin
        class_held  <= lane_class[from_second];
        buffer_held <= lane_buffer[from_second];
        length_held <= lane_length[from_second];
        stream_held <= lane_stream[from_second];
        time_held   <= lane_time[from_second];
      end
    end

    assign head_class[slot]  = class_held;
    assign head_buffer[slot] = buffer_held;
    assign head_length[slot] = length_held;
    assign head_stream[slot] = stream_held;
    assign head_time[slot]   = time_held;
  end

  // Age matrix. A head that changes state rewrites its pairs, and a pair of heads
  // that change together is settled by the lane compare or by queue index. The
  // pending flags of the lanes come last out of the install compare, so the update
  // is formed for each of their four values and picked by them at the end.
  localparam int unsigned CASES = 1 << LANES;

  logic [PAIRS-1:0] order;
  logic [PAIRS-1:0] order_next;
  logic [CASES-1:0][PAIRS-1:0] order_case;
  logic [LANES-1:0] order_pick;
  logic order_load;
  logic order_clk;
  logic [QUEUES_PER_PORT-1:0][QUEUES_PER_PORT-1:0] behind;

  for (genvar pending_case = 0; pending_case < CASES; pending_case++) begin : g_case
    logic [QUEUES_PER_PORT-1:0] case_pending;
    logic [QUEUES_PER_PORT-1:0] case_eligible;

    for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_slot
      assign case_pending[slot]  = |(install_lane[slot] & LANES'(pending_case));
      assign case_eligible[slot] = (install[slot] && !case_pending[slot]) || mark[slot];
    end

    for (genvar first = 0; first < QUEUES_PER_PORT; first++) begin : g_row
      for (genvar second = first + 1; second < QUEUES_PER_PORT; second++) begin : g_pair
        localparam int unsigned PAIR = pair_index(first, second);
        logic first_by_lane;
        logic second_by_lane;

        assign first_by_lane = install_lane[first][1] ? lane_ahead[1][second]
            : lane_ahead[0][second];
        assign second_by_lane = install_lane[second][1] ? lane_ahead[1][first]
            : lane_ahead[0][first];

        always_comb begin
          if (case_pending[first] && case_pending[second]) begin
            order_case[pending_case][PAIR] = install_lane[first][0] ? lane_first_ahead
                : !lane_first_ahead;
          end else if (case_pending[first]) begin
            order_case[pending_case][PAIR] = first_by_lane;
          end else if (case_pending[second]) begin
            order_case[pending_case][PAIR] = !second_by_lane;
          end else if (case_eligible[first] && case_eligible[second]) begin
            order_case[pending_case][PAIR] = 1'b1;
          end else if (case_eligible[first]) begin
            order_case[pending_case][PAIR] = !head_eligible[second];
          end else if (case_eligible[second]) begin
            order_case[pending_case][PAIR] = head_eligible[first];
          end else begin
            order_case[pending_case][PAIR] = order[PAIR];
          end
        end
      end
    end
  end

  // Lanes without an install give no pending flag, which also keeps an unloaded
  // lane register out of the pick
  assign order_pick = lane_hit & lane_pending;
  assign order_next = order_case[order_pick];

  for (genvar first = 0; first < QUEUES_PER_PORT; first++) begin : g_row
    for (genvar second = 0; second < QUEUES_PER_PORT; second++) begin : g_column
      if (first < second) begin : g_pair
        localparam int unsigned PAIR = pair_index(first, second);
        assign behind[second][first] = order[PAIR];
        assign behind[first][second] = !order[PAIR];
      end else if (first == second) begin : g_self
        assign behind[first][second] = 1'b0;
      end
    end
  end

  // Every install or mark changes the state of a head
  assign order_load = (|lane_hit) || mark_valid;

  nat_clock_gate #(
      .FLOPS(PAIRS)
  ) u_order_gate (
      .clk(clk),
      .enable(order_load),
      .force_on(gate_force),
      .gated_clk(order_clk)
  );

  always_ff @(posedge order_clk) begin
    if (order_load) order <= order_next;
  end

  // Earliest pending and oldest eligible head of each class
  logic [NUM_CLASSES-1:0] select_valid;
  logic [NUM_CLASSES-1:0][LOCAL_W-1:0] select_queue;
  logic [NUM_CLASSES-1:0] transfer;
  logic [NUM_CLASSES-1:0][LOCAL_W-1:0] offer_queue;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic [QUEUES_PER_PORT-1:0] waiting;
    logic [QUEUES_PER_PORT-1:0] first_waiting;
    logic [QUEUES_PER_PORT-1:0] ready;
    logic [QUEUES_PER_PORT-1:0] oldest_ready;
    logic allowed;
    logic offer_held;
    logic offer_next;
    logic offer_load;
    logic offer_clk;
    logic [LOCAL_W-1:0] queue_held;
    buffer_t buffer_held;
    length_t length_held;
    logic [STREAM_W-1:0] stream_held;
    timestamp_t time_held;
    buffer_t select_buffer;
    length_t select_length;
    logic [STREAM_W-1:0] select_stream;
    timestamp_t select_time;
    timestamp_t waiting_time;

    for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_slot
      assign waiting[slot] = head_pending[slot] && (head_class[slot] == 1'(class_index));
      assign ready[slot] = head_eligible[slot] && (head_class[slot] == 1'(class_index));
      assign first_waiting[slot] = waiting[slot] && !(|(waiting & behind[slot]));
      assign oldest_ready[slot] = ready[slot] && !(|(ready & behind[slot]));
    end

    always_comb begin
      waiting_time  = '0;
      select_buffer = '0;
      select_length = '0;
      select_stream = '0;
      select_time   = '0;
      for (int unsigned slot = 0; slot < QUEUES_PER_PORT; slot++) begin
        if (first_waiting[slot]) waiting_time |= head_time[slot];
        if (oldest_ready[slot]) begin
          select_buffer |= head_buffer[slot];
          select_length |= head_length[slot];
          select_stream |= head_stream[slot];
          select_time |= head_time[slot];
        end
      end
    end

    assign earliest_valid[class_index] = |waiting;
    assign earliest_queue[class_index] = encode(first_waiting);
    assign earliest_time[class_index]  = waiting_time;
    assign select_valid[class_index]   = |ready;
    assign select_queue[class_index]   = encode(oldest_ready);

    // Class 0 waits for an idle class 1 and a failed class 1 check
    if (class_index == 0) begin : g_low
      assign allowed = !select_valid[1] && class1_check_failed;
    end else begin : g_high
      assign allowed = 1'b1;
    end

    // Offer register. An accepted offer is idle in the next cycle.
    assign offer_valid[class_index] = offer_held && rst_n;
    assign transfer[class_index] = offer_valid[class_index] && offer_ready[class_index];
    assign offer_next = select_valid[class_index] && allowed && !transfer[class_index];
    assign offer_load = offer_next
        && (!offer_held || (select_queue[class_index] != offer_queue[class_index]));

    always_ff @(posedge clk) begin
      if (!rst_n) offer_held <= 1'b0;
      else offer_held <= offer_next;
    end

    nat_clock_gate #(
        .FLOPS(OFFER_FLOPS)
    ) u_offer_gate (
        .clk(clk),
        .enable(offer_load),
        .force_on(gate_force),
        .gated_clk(offer_clk)
    );

    always_ff @(posedge offer_clk) begin
      if (offer_load) begin
        queue_held  <= select_queue[class_index];
        buffer_held <= select_buffer;
        length_held <= select_length;
        stream_held <= select_stream;
        time_held   <= select_time;
      end
    end

    assign offer_queue[class_index]  = queue_held;
    assign offer_buffer[class_index] = buffer_held;
    assign offer_length[class_index] = length_held;
    assign offer_stream[class_index] = stream_held;
    assign offer_time[class_index]   = time_held;
  end

  // Accepts by queue
  for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_accept
    logic [NUM_CLASSES-1:0] hit;
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      assign hit[class_index] = transfer[class_index]
          && (offer_queue[class_index] == LOCAL_W'(slot));
    end
    assign accept[slot] = |hit;
  end

endmodule
