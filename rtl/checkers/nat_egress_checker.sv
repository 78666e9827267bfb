// Assertions on egress selection: offers, accepts, marks, strict priority and the offer bound
//
// The checker keeps its own copy of every installed head, taken from the head bus and
// dropped on its accept, and checks each offer against it. The offer bound is counted
// per head from the first cycle in which it is installed and local time, registered
// once, has reached it; that cycle is one after the later of its crossing and install.
module nat_egress_checker
  import nat_pkg::BUFFER_W;
  import nat_pkg::LENGTH_W;
  import nat_pkg::NUM_CLASSES;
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
    localparam int unsigned NUM_OFFERS = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_W = width_of(NUM_QUEUES),
    localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT),
    localparam int unsigned STREAM_W = width_of(NUM_STREAMS),
    localparam int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input timestamp_t now,
    input epoch_t now_epoch,
    input logic [LANES-1:0] install_valid,
    input logic [LANES-1:0][QUEUE_W-1:0] install_queue,
    input buffer_t [LANES-1:0] install_buffer,
    input length_t [LANES-1:0] install_length,
    input logic [LANES-1:0][STREAM_W-1:0] install_stream,
    input timestamp_t [LANES-1:0] install_time,
    input epoch_t [LANES-1:0] install_epoch,
    input logic [NUM_QUEUES-1:0] accept,
    input logic [NUM_QUEUES-1:0] queue_class,
    input logic [NUM_QUEUES-1:0] head_pending,
    input logic [NUM_PORTS-1:0] mark_valid,
    input logic [NUM_PORTS-1:0][LOCAL_W-1:0] mark_queue,
    input logic [NUM_OFFERS-1:0] offer_valid,
    input logic [NUM_OFFERS-1:0] offer_ready,
    input logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer,
    input logic [NUM_OFFERS*LENGTH_W-1:0] offer_length,
    input logic [NUM_OFFERS*STREAM_W-1:0] offer_stream,
    input logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time
);

  localparam logic [63:0] HALF_EXTENDED = 64'd1 << 63;
  localparam int unsigned BOUND = 6;
  localparam int unsigned PRIORITY_LAG = 4;

  // Copy of the installed heads
  logic [NUM_QUEUES-1:0] copy_valid;
  logic [NUM_QUEUES-1:0] copy_class;
  buffer_t [NUM_QUEUES-1:0] copy_buffer;
  length_t [NUM_QUEUES-1:0] copy_length;
  logic [NUM_QUEUES-1:0][STREAM_W-1:0] copy_stream;
  logic [NUM_QUEUES-1:0][63:0] copy_time;
  logic [NUM_QUEUES-1:0][2:0] copy_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (accept[queue]) copy_valid[queue] <= 1'b0;
        if (copy_age[queue] != 3'd7) copy_age[queue] <= copy_age[queue] + 3'd1;
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (install_valid[lane]) begin
          copy_valid[install_queue[lane]] <= 1'b1;
          copy_class[install_queue[lane]] <= queue_class[install_queue[lane]];
          copy_buffer[install_queue[lane]] <= install_buffer[lane];
          copy_length[install_queue[lane]] <= install_length[lane];
          copy_stream[install_queue[lane]] <= install_stream[lane];
          copy_time[install_queue[lane]] <= {install_epoch[lane], install_time[lane]};
          copy_age[install_queue[lane]] <= 3'd0;
        end
      end
    end
  end

  // Extended local time, now and three cycles ago (the input four cycles ago)
  logic [63:0] now_extended;
  logic [PRIORITY_LAG-2:0][63:0] now_history;

  assign now_extended = {now_epoch, now};

  always_ff @(posedge clk) begin
    now_history <= {now_history[PRIORITY_LAG-3:0], now_extended};
  end

  function automatic logic reached(logic [63:0] head_time, logic [63:0] time_now);
    return (time_now - head_time) < HALF_EXTENDED;
  endfunction

  // Pending by the install rule: the head must not be offered yet
  function automatic logic early(logic [63:0] head_time, logic [63:0] time_now);
    logic [63:0] ahead;
    ahead = head_time - time_now;
    return (ahead != '0) && (ahead <= 64'(PENDING_WINDOW));
  endfunction

  // Offers against the copies
  logic [NUM_OFFERS-1:0][QUEUES_PER_PORT-1:0] offer_match;
  logic [NUM_OFFERS-1:0][QUEUES_PER_PORT-1:0] offer_early;
  logic [NUM_OFFERS-1:0] transfer;

  always_comb begin
    for (int unsigned offer = 0; offer < NUM_OFFERS; offer++) begin
      for (int unsigned slot = 0; slot < QUEUES_PER_PORT; slot++) begin
        int unsigned queue;
        queue = (offer / NUM_CLASSES) * QUEUES_PER_PORT + slot;
        offer_match[offer][slot] = copy_valid[queue]
            && (copy_class[queue] == 1'(offer % NUM_CLASSES))
            && (copy_buffer[queue] == offer_buffer[offer*BUFFER_W+:BUFFER_W])
            && (copy_length[queue] == offer_length[offer*LENGTH_W+:LENGTH_W])
            && (copy_stream[queue] == offer_stream[offer*STREAM_W+:STREAM_W])
            && (copy_time[queue][TIME_W-1:0] == offer_eligibility_time[offer*TIME_W+:TIME_W]);
        offer_early[offer][slot] = offer_match[offer][slot] &&
            early(copy_time[queue], now_extended);
      end
    end
  end

  assign transfer = offer_valid & offer_ready;

  for (genvar offer = 0; offer < NUM_OFFERS; offer++) begin : g_offer
    offer_matches_head :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid[offer] |-> |offer_match[offer])
    else $error("offer %0d matches no installed head of its port and class", offer);

    offer_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid[offer] |-> !(|offer_early[offer]))
    else $error("offer %0d before local time reached its eligibility time", offer);

    idle_after_transfer :
    assert property (@(posedge clk) disable iff (!rst_n) transfer[offer] |=> !offer_valid[offer])
    else $error("offer %0d still valid in the cycle after its transfer", offer);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam int unsigned BASE = port * QUEUES_PER_PORT;
    logic [QUEUES_PER_PORT-1:0] pending_last;
    logic [QUEUES_PER_PORT-1:0] accepted;
    logic [QUEUES_PER_PORT-1:0] class1_waiting;
    logic transfer_last;
    logic port_transfer;

    assign accepted = accept[BASE+:QUEUES_PER_PORT];
    assign port_transfer = |transfer[NUM_CLASSES*port+:NUM_CLASSES];

    always_ff @(posedge clk) begin
      pending_last  <= head_pending[BASE+:QUEUES_PER_PORT];
      transfer_last <= port_transfer;
    end

    one_mark_per_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        pending_last & ~head_pending[BASE+:QUEUES_PER_PORT]
    ) <= 1)
    else $error("port %0d marked more than one head in a cycle", port);

    mark_on_pending_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        mark_valid[port] |-> head_pending[BASE+int'(mark_queue[port])])
    else $error("port %0d marked a head that is not pending", port);

    classes_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(offer_valid[NUM_CLASSES*port] && offer_valid[NUM_CLASSES*port+1]))
    else $error("port %0d offers class 0 and class 1 together", port);

    accept_matches_transfer :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        accepted
    ) == $countones(
        transfer[NUM_CLASSES*port+:NUM_CLASSES]
    ))
    else $error("port %0d accepts do not match its transfers", port);

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      localparam int unsigned OFFER = NUM_CLASSES * port + class_index;
      accept_of_offered_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          transfer[OFFER] |-> |(accepted & offer_match[OFFER]))
      else $error("offer %0d transferred but its head was not accepted", OFFER);
    end

    // Class 1 heads installed before t - 4 and reached by the input of cycle t - 4
    always_comb begin
      for (int unsigned slot = 0; slot < QUEUES_PER_PORT; slot++) begin
        class1_waiting[slot] = copy_valid[BASE+slot] && copy_class[BASE+slot]
            && (copy_age[BASE+slot] >= 3'(PRIORITY_LAG))
            && reached(copy_time[BASE+slot], now_history[PRIORITY_LAG-2]);
      end
    end

    class0_behind_class1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        transfer[NUM_CLASSES*port] |-> !(|class1_waiting))
    else $error("port %0d took class 0 while a due class 1 head waited", port);

    // Offer bound, while the port is ready and takes nothing else
    for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_bound
      localparam int unsigned QUEUE = BASE + slot;
      logic started;
      logic offered;
      logic port_ready;
      logic served;
      logic counting;
      logic [2:0] wait_count;

      assign started = copy_valid[QUEUE] && reached(copy_time[QUEUE], now_extended);
      assign offered = (offer_valid[NUM_CLASSES*port] && offer_match[NUM_CLASSES*port][slot])
          || (offer_valid[NUM_CLASSES*port+1] && offer_match[NUM_CLASSES*port+1][slot]);
      assign port_ready = &offer_ready[NUM_CLASSES*port+:NUM_CLASSES];

      always_ff @(posedge clk) begin
        if (!rst_n || !copy_valid[QUEUE]) begin
          served <= 1'b0;
          counting <= 1'b0;
          wait_count <= '0;
        end else if (offered) begin
          served <= 1'b1;
        end else if (started && !served) begin
          if (wait_count == '0) begin
            counting <= port_ready && !transfer_last && !port_transfer;
          end else begin
            counting <= counting && port_ready && !port_transfer;
          end
          if (wait_count != 3'd7) wait_count <= wait_count + 3'd1;
        end
      end

      offer_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          (started && !served && counting && (wait_count == 3'(BOUND - 1))
           && port_ready && !port_transfer) |-> offered)
      else $error("queue %0d not offered within %0d cycles", QUEUE, BOUND);
    end
  end

  accept_of_copied_head :
  assert property (@(posedge clk) disable iff (!rst_n) (accept & ~copy_valid) == '0)
  else $error("accept of a queue without a head");

  install_into_empty_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (install_valid[0] |-> !copy_valid[install_queue[0]])
      and (install_valid[1] |-> !copy_valid[install_queue[1]]))
  else $error("install into a queue that still has a head");

  lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (install_valid[0] && install_valid[1]) |-> (install_queue[0] != install_queue[1]))
  else $error("both install lanes name one queue");

  silent_in_reset :
  assert property (@(posedge clk) !rst_n |-> ((offer_valid == '0) && (accept == '0)))
  else $error("offer or accept while in reset");

endmodule

bind nat_egress nat_egress_checker #(
    .NUM_PORTS(NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .NUM_STREAMS(NUM_STREAMS)
) u_egress_checker (
    .clk(clk),
    .rst_n(rst_n),
    .now(power.now),
    .now_epoch(power.now_epoch),
    .install_valid(head.install_valid),
    .install_queue(head.install_queue),
    .install_buffer(head.install_buffer),
    .install_length(head.install_length),
    .install_stream(head.install_stream),
    .install_time(head.install_time),
    .install_epoch(head.install_epoch),
    .accept(head.accept),
    .queue_class(tables.queue_class),
    .head_pending(head_pending),
    .mark_valid(watch.mark_valid),
    .mark_queue(watch.mark_queue),
    .offer_valid(offer_valid),
    .offer_ready(offer_ready),
    .offer_buffer(offer_buffer),
    .offer_length(offer_length),
    .offer_stream(offer_stream),
    .offer_eligibility_time(offer_eligibility_time)
);
