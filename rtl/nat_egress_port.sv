// Egress port: head registers, age matrix and the two class offers of one port
//
// Every queue of the port has a head register with a pending and an eligible flag.
// One age matrix ranks the heads: pending heads by eligibility time, as the install
// lanes compared them, and eligible heads by the cycle they were marked, lower queue
// first within a cycle. Flags and matrix are written from registered compare results
// only. The matrix gives the watch the earliest pending head of each class and the
// offer registers the oldest eligible head of each class.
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
    input logic class1_idle,
    output logic [NUM_CLASSES-1:0] earliest_valid,
    output logic [NUM_CLASSES-1:0][LOCAL_W-1:0] earliest_queue,
    output timestamp_t [NUM_CLASSES-1:0] earliest_time,
    output logic [NUM_CLASSES-1:0] earliest_displaced,
    output logic class1_late,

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

  logic [QUEUES_PER_PORT-1:0] head_pending;
  logic [QUEUES_PER_PORT-1:0] head_eligible;
  logic [QUEUES_PER_PORT-1:0] head_class;
  timestamp_t [QUEUES_PER_PORT-1:0] head_time;
  buffer_t [QUEUES_PER_PORT-1:0] head_buffer;
  length_t [QUEUES_PER_PORT-1:0] head_length;
  logic [QUEUES_PER_PORT-1:0][STREAM_W-1:0] head_stream;
  logic [QUEUES_PER_PORT-1:0] mark;

  // Install lanes
  logic [LANES-1:0] stage_valid;
  logic [LANES-1:0][LOCAL_W-1:0] stage_local;
  logic [LANES-1:0] stage_class;
  timestamp_t [LANES-1:0] stage_time;
  logic [LANES-1:0] stage_pending;
  logic [LANES-1:0] result_valid;
  logic [LANES-1:0][LOCAL_W-1:0] result_local;
  logic [LANES-1:0] result_class;
  logic [LANES-1:0] result_pending;
  logic [LANES-1:0][QUEUES_PER_PORT-1:0] result_ahead;
  timestamp_t [LANES-1:0] result_time;
  logic [LANES-1:0] result_first;
  logic [LANES-1:0] late;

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
        .mark(mark),
        .stage_valid(stage_valid[lane]),
        .stage_local(stage_local[lane]),
        .stage_class(stage_class[lane]),
        .stage_time(stage_time[lane]),
        .stage_pending(stage_pending[lane]),
        .result_valid(result_valid[lane]),
        .result_local(result_local[lane]),
        .result_class(result_class[lane]),
        .result_pending(result_pending[lane]),
        .result_ahead(result_ahead[lane]),
        .result_time(result_time[lane]),
        .result_first(result_first[lane]),
        .late(late[lane])
    );
  end

  assign class1_late = |late;

  // Order of two heads installed into this port in the same cycle, compared in C
  logic pair_borrow;
  logic pair_before;
  logic pair_first_ahead;

  assign pair_borrow = time_below(stage_time[1][TIME_W-2:0], stage_time[0][TIME_W-2:0]);
  assign pair_before = (stage_time[0] != stage_time[1])
      && !(stage_time[1][TIME_W-1] ^ stage_time[0][TIME_W-1] ^ pair_borrow);

  always_ff @(posedge clk) begin
    pair_first_ahead <= pair_before || ((stage_time[0] == stage_time[1])
        && ((stage_class[0] && !stage_class[1])
            || ((stage_class[0] == stage_class[1]) && (stage_local[0] < stage_local[1]))));
  end

  // Displacement. When both lanes displace the same class, the pair bit picks one.
  logic [LANES-1:0] lane_entering;
  logic [LANES-1:0] lane_displaces;
  logic both_same_class;

  assign lane_entering = result_valid & result_pending;
  assign both_same_class = (&lane_entering) && (result_class[0] == result_class[1]);
  assign lane_displaces[0] = lane_entering[0] && result_first[0]
      && !(both_same_class && !pair_first_ahead);
  assign lane_displaces[1] = lane_entering[1] && result_first[1]
      && !(both_same_class && pair_first_ahead);

  // Head registers. The payload loads at the end of C and the flags at the end of U.
  logic [QUEUES_PER_PORT-1:0][LANES-1:0] load_lane;
  logic [QUEUES_PER_PORT-1:0] load;
  logic [QUEUES_PER_PORT-1:0][LANES-1:0] update_lane;
  logic [QUEUES_PER_PORT-1:0] update_pending;
  logic [QUEUES_PER_PORT-1:0] install_due;
  logic [QUEUES_PER_PORT-1:0] become_eligible;

  for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_head
    logic head_clk;
    logic from_second;
    logic class_held;
    buffer_t buffer_held;
    length_t length_held;
    logic [STREAM_W-1:0] stream_held;
    timestamp_t time_held;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign load_lane[slot][lane] = stage_valid[lane] && (stage_local[lane] == LOCAL_W'(slot));
      assign update_lane[slot][lane] = result_valid[lane] && (result_local[lane] == LOCAL_W'(slot));
    end

    assign load[slot] = |load_lane[slot];
    assign from_second = load_lane[slot][1];
    assign mark[slot] = mark_valid && (mark_queue == LOCAL_W'(slot));
    assign update_pending[slot] = |(update_lane[slot] & result_pending);
    assign become_eligible[slot] = install_due[slot] || mark[slot];

    // A due install is decoded in C and registered for U, so the offer selection
    // starts from one flop per queue instead of the lanes' shared result registers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        install_due[slot]   <= 1'b0;
        head_pending[slot]  <= 1'b0;
        head_eligible[slot] <= 1'b0;
      end else begin
        install_due[slot]   <= |(load_lane[slot] & ~stage_pending);
        head_pending[slot]  <= update_pending[slot] || (head_pending[slot] && !mark[slot]);
        head_eligible[slot] <= become_eligible[slot] || (head_eligible[slot] && !accept[slot]);
      end
    end

    nat_clock_gate #(
        .FLOPS(HEAD_FLOPS)
    ) u_head_gate (
        .clk(clk),
        .enable(load[slot]),
        .force_on(gate_force),
        .gated_clk(head_clk)
    );

    always_ff @(posedge head_clk) begin
      if (load[slot]) begin
        class_held  <= stage_class[from_second];
        buffer_held <= lane_buffer[from_second];
        length_held <= lane_length[from_second];
        stream_held <= lane_stream[from_second];
        time_held   <= stage_time[from_second];
      end
    end

    assign head_class[slot]  = class_held;
    assign head_buffer[slot] = buffer_held;
    assign head_length[slot] = length_held;
    assign head_stream[slot] = stream_held;
    assign head_time[slot]   = time_held;
  end

  // Age matrix. A head that changes state in U rewrites its pairs, and a pair of
  // heads that change together is settled by the pair bit or by queue index.
  logic [PAIRS-1:0] order;
  logic [PAIRS-1:0] order_next;
  logic order_load;
  logic order_clk;
  logic [QUEUES_PER_PORT-1:0][QUEUES_PER_PORT-1:0] behind;

  for (genvar first = 0; first < QUEUES_PER_PORT; first++) begin : g_next_row
    for (genvar second = first + 1; second < QUEUES_PER_PORT; second++) begin : g_pair
      localparam int unsigned PAIR = pair_index(first, second);
      logic first_by_lane;
      logic second_by_lane;

      assign first_by_lane = update_lane[first][1] ? result_ahead[1][second]
          : result_ahead[0][second];
      assign second_by_lane = update_lane[second][1] ? result_ahead[1][first]
          : result_ahead[0][first];

      always_comb begin
        if (update_pending[first] && update_pending[second]) begin
          order_next[PAIR] = update_lane[first][0] ? pair_first_ahead : !pair_first_ahead;
        end else if (update_pending[first]) begin
          order_next[PAIR] = first_by_lane;
        end else if (update_pending[second]) begin
          order_next[PAIR] = !second_by_lane;
        end else if (become_eligible[first] && become_eligible[second]) begin
          order_next[PAIR] = 1'b1;
        end else if (become_eligible[first]) begin
          order_next[PAIR] = !head_eligible[second];
        end else if (become_eligible[second]) begin
          order_next[PAIR] = head_eligible[first];
        end else begin
          order_next[PAIR] = order[PAIR];
        end
      end
    end
  end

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

  // Every classified install or mark changes the state of a head
  assign order_load = (|result_valid) || mark_valid;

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

  // Earliest pending head of each class for the watch, and the offers
  logic [NUM_CLASSES-1:0] select_valid;
  logic [NUM_CLASSES-1:0][LOCAL_W-1:0] select_queue;
  logic [NUM_CLASSES-1:0] transfer;
  logic [NUM_CLASSES-1:0][LOCAL_W-1:0] offer_queue;
  logic [NUM_CLASSES-1:0] any_ready;
  logic [NUM_CLASSES-1:0] any_becoming;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic [QUEUES_PER_PORT-1:0] waiting;
    logic [QUEUES_PER_PORT-1:0] first_waiting;
    logic [QUEUES_PER_PORT-1:0] ready;
    logic [QUEUES_PER_PORT-1:0] oldest_ready;
    logic [QUEUES_PER_PORT-1:0] becoming;
    logic [QUEUES_PER_PORT-1:0] lowest_becoming;
    logic [QUEUES_PER_PORT-1:0] chosen;
    logic [LANES-1:0] displacing;
    logic from_second;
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

    // A head marked this cycle is left out, so the watch can rearm the class at once
    for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_slot
      assign waiting[slot] = head_pending[slot] && !mark[slot]
          && (head_class[slot] == 1'(class_index));
      assign ready[slot] = head_eligible[slot] && (head_class[slot] == 1'(class_index));
      assign becoming[slot] = become_eligible[slot] && (head_class[slot] == 1'(class_index));
      assign first_waiting[slot] = waiting[slot] && !(|(waiting & behind[slot]));
      assign oldest_ready[slot] = ready[slot] && !(|(ready & behind[slot]));
      if (slot == 0) begin : g_lowest
        assign lowest_becoming[slot] = becoming[slot];
      end else begin : g_above
        assign lowest_becoming[slot] = becoming[slot] && !(|becoming[slot-1:0]);
      end
    end

    // Heads becoming eligible are younger than every eligible head of the class, so
    // they are taken only when the class has none
    assign any_ready[class_index] = |ready;
    assign any_becoming[class_index] = |becoming;
    assign chosen = any_ready[class_index] ? oldest_ready : lowest_becoming;

    always_comb begin
      waiting_time  = '0;
      select_buffer = '0;
      select_length = '0;
      select_stream = '0;
      select_time   = '0;
      for (int unsigned slot = 0; slot < QUEUES_PER_PORT; slot++) begin
        if (first_waiting[slot]) waiting_time |= head_time[slot];
        if (chosen[slot]) begin
          select_buffer |= head_buffer[slot];
          select_length |= head_length[slot];
          select_stream |= head_stream[slot];
          select_time |= head_time[slot];
        end
      end
    end

    // Head to arm: a displacing lane, else the earliest pending head
    assign displacing = lane_displaces & (class_index == 1 ? result_class : ~result_class);
    assign from_second = displacing[1];
    assign earliest_displaced[class_index] = |displacing;
    assign earliest_valid[class_index] = (|displacing) || (|waiting);
    assign earliest_queue[class_index] = (|displacing) ? result_local[from_second] : encode(
        first_waiting
    );
    assign earliest_time[class_index] = (|displacing) ? result_time[from_second] : waiting_time;

    assign select_valid[class_index] = any_ready[class_index] || any_becoming[class_index];
    assign select_queue[class_index] = encode(chosen);

    // Class 0 needs an idle class 1 and no late class 1 install. Every term is a flop
    // or decoded from one.
    if (class_index == 0) begin : g_low
      assign allowed = class1_idle && !class1_late && !any_ready[1] && !any_becoming[1];
    end else begin : g_high
      assign allowed = 1'b1;
    end

    // Offer register. An accepted offer is idle in the next cycle.
    assign offer_valid[class_index] = offer_held && rst_n;
    assign transfer[class_index] = offer_valid[class_index] && offer_ready[class_index];
    assign offer_next = select_valid[class_index] && allowed && !transfer[class_index];
    // A held offer is still the oldest eligible head of its class, since heads become
    // eligible behind it and it leaves only by its transfer, so it is never reloaded
    assign offer_load = offer_next && !offer_held;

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
