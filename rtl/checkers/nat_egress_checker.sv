// Assertions on egress selection: offers, accepts, marks, strict priority and the offer bound
//
// The checker keeps its own copy of every installed head, taken from the head bus and
// dropped on its accept, and its own extended local time. Registered local time is the
// local_time input of the cycle before, so the release bound is evaluated one cycle
// late, on that cycle's installs, offers and readies. Every property is a single
// clocked expression, so the egress proofs take these assertions as they stand.
module nat_egress_checker
  import nat_pkg::BUFFER_W;
  import nat_pkg::LENGTH_W;
  import nat_pkg::NUM_CLASSES;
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
    input logic [NUM_PORTS-1:0] mark_valid,
    input logic [NUM_PORTS-1:0][LOCAL_W-1:0] mark_queue,
    input logic [NUM_OFFERS-1:0] offer_valid,
    input logic [NUM_OFFERS-1:0] offer_ready,
    input logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer,
    input logic [NUM_OFFERS*LENGTH_W-1:0] offer_length,
    input logic [NUM_OFFERS*STREAM_W-1:0] offer_stream,
    input logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time
);

  localparam int unsigned BOUND = 6;
  localparam int unsigned PRIORITY_LAG = 4;

  typedef logic [63:0] extended_t;

  // Extended order of the interface specification, taken modulo 2^64. A head scheduled
  // just after reset may carry epoch 0xFFFF behind an epoch-0 local time, which the
  // plain unsigned order would put 3.26 days ahead.
  localparam extended_t HALF_EXTENDED = extended_t'(1) << 63;

  function automatic logic reached(extended_t head_time, extended_t time_now);
    return (time_now - head_time) < HALF_EXTENDED;
  endfunction

  // Installs by queue
  logic [NUM_QUEUES-1:0][LANES-1:0] install_lane;
  logic [NUM_QUEUES-1:0] install_hit;
  logic [NUM_QUEUES-1:0] install_second;

  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        install_lane[queue][lane] = install_valid[lane] && (install_queue[lane] == QUEUE_W'(queue));
      end
      install_hit[queue] = rst_n && (|install_lane[queue]);
      install_second[queue] = install_lane[queue][1];
    end
  end

  // Copy of the installed heads
  logic [NUM_QUEUES-1:0] copy_valid;
  logic [NUM_QUEUES-1:0] copy_class;
  logic [NUM_QUEUES-1:0] copy_marked;
  buffer_t [NUM_QUEUES-1:0] copy_buffer;
  length_t [NUM_QUEUES-1:0] copy_length;
  logic [NUM_QUEUES-1:0][STREAM_W-1:0] copy_stream;
  extended_t [NUM_QUEUES-1:0] copy_time;
  logic [NUM_QUEUES-1:0][2:0] copy_age;
  logic [NUM_QUEUES-1:0] mark_hit;

  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      mark_hit[queue] = mark_valid[queue/QUEUES_PER_PORT]
          && (mark_queue[queue/QUEUES_PER_PORT] == LOCAL_W'(queue % QUEUES_PER_PORT));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (accept[queue]) copy_valid[queue] <= 1'b0;
        if (mark_hit[queue]) copy_marked[queue] <= 1'b1;
        if (copy_age[queue] != 3'd7) copy_age[queue] <= copy_age[queue] + 3'd1;
        if (install_hit[queue]) begin
          copy_valid[queue] <= 1'b1;
          copy_class[queue] <= queue_class[queue];
          copy_marked[queue] <= 1'b0;
          copy_buffer[queue] <= install_buffer[install_second[queue]];
          copy_length[queue] <= install_length[install_second[queue]];
          copy_stream[queue] <= install_stream[install_second[queue]];
          copy_time[queue] <= {
            install_epoch[install_second[queue]], install_time[install_second[queue]]
          };
          copy_age[queue] <= 3'd0;
        end
      end
    end
  end

  // Extended local time. The epoch starts at 0 in the first cycle after reset and
  // counts falls of bit 47 from then on, as the interface specification counts them.
  timestamp_t now_last;
  logic reset_last;
  logic wrap;
  epoch_t epoch_count;
  extended_t now_extended;
  extended_t [PRIORITY_LAG-2:0] now_history;

  assign wrap = !reset_last && now_last[TIME_W-1] && !now[TIME_W-1];
  assign now_extended = {epoch_t'(epoch_count + epoch_t'(wrap)), now};

  always_ff @(posedge clk) begin
    now_last <= now;
    reset_last <= !rst_n;
    now_history <= {now_history[PRIORITY_LAG-3:0], now_extended};
    if (!rst_n) epoch_count <= '0;
    else epoch_count <= epoch_count + epoch_t'(wrap);
  end

  epoch_matches :
  assert property (@(posedge clk) disable iff (!rst_n) now_epoch == now_extended[63:TIME_W])
  else $error("epoch %0d differs from the count of local time wraps", now_epoch);

  // Offers against the copies
  logic [NUM_OFFERS-1:0][QUEUES_PER_PORT-1:0] offer_match;
  logic [NUM_OFFERS-1:0][QUEUES_PER_PORT-1:0] offer_early;
  logic [NUM_OFFERS-1:0] transfer;
  logic [NUM_OFFERS-1:0] transfer_last;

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
            !reached(copy_time[queue], now_extended);
      end
    end
  end

  assign transfer = offer_valid & offer_ready;

  always_ff @(posedge clk) transfer_last <= rst_n ? transfer : '0;

  for (genvar offer = 0; offer < NUM_OFFERS; offer++) begin : g_offer
    offer_matches_head :
    assert property (@(posedge clk) disable iff (!rst_n) !offer_valid[offer] || (|offer_match[offer]))
    else $error("offer %0d matches no installed head of its port and class", offer);

    // Property 3, no offer before the previous local_time input reached the head
    offer_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        !offer_valid[offer] || !(|offer_early[offer]))
    else $error("offer %0d before local time reached its eligibility time", offer);

    idle_after_transfer :
    assert property (@(posedge clk) disable iff (!rst_n) !transfer_last[offer] || !offer_valid[offer])
    else $error("offer %0d still valid in the cycle after its transfer", offer);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam int unsigned BASE = port * QUEUES_PER_PORT;
    localparam int unsigned LOW = NUM_CLASSES * port;
    localparam int unsigned HIGH = LOW + 1;
    logic [QUEUES_PER_PORT-1:0] accepted;
    logic [QUEUES_PER_PORT-1:0] class1_waiting;
    logic port_ready;

    assign accepted   = accept[BASE+:QUEUES_PER_PORT];
    assign port_ready = offer_ready[LOW] && offer_ready[HIGH];

    mark_of_unmarked_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        !mark_valid[port] || (copy_valid[BASE+int'(mark_queue[port])]
            && !copy_marked[BASE+int'(mark_queue[port])]))
    else $error("port %0d marked a head that is not installed or already marked", port);

    classes_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(offer_valid[LOW] && offer_valid[HIGH]))
    else $error("port %0d offers class 0 and class 1 together", port);

    accept_matches_transfer :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        accepted
    ) == $countones(
        transfer[LOW+:NUM_CLASSES]
    ))
    else $error("port %0d accepts do not match its transfers", port);

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      localparam int unsigned OFFER = LOW + class_index;
      accept_of_offered_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          !transfer[OFFER] || (|(accepted & offer_match[OFFER])))
      else $error("offer %0d transferred but its head was not accepted", OFFER);
    end

    // Property 4. Class 1 heads installed before t - 4, not yet transferred, whose
    // time the local_time input of t - 4 had reached.
    always_comb begin
      for (int unsigned slot = 0; slot < QUEUES_PER_PORT; slot++) begin
        class1_waiting[slot] = copy_valid[BASE+slot] && copy_class[BASE+slot]
            && (copy_age[BASE+slot] >= 3'(PRIORITY_LAG))
            && reached(copy_time[BASE+slot], now_history[PRIORITY_LAG-2]);
      end
    end

    class0_behind_class1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        !transfer[LOW] || (!offer_valid[HIGH] && !(|class1_waiting)))
    else $error("port %0d took class 0 while a due class 1 head waited", port);

    // Property 6, for the cycle before. A head that became due at t0, the later of its
    // install and the first local_time input at or after its time, is offered by
    // t0 + 6 unless its port dropped a ready or took another head from t0 on.
    for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_bound
      localparam int unsigned QUEUE = BASE + slot;
      logic offered;
      logic other_taken;
      logic condition;
      logic live_last;
      logic install_last;
      logic offered_last;
      logic condition_last;
      logic started;
      logic held;
      logic served;
      logic [2:0] elapsed;
      logic counting;
      logic start;
      logic [2:0] wait_cycles;
      logic due;

      assign offered = (offer_valid[LOW] && offer_match[LOW][slot])
          || (offer_valid[HIGH] && offer_match[HIGH][slot]);
      assign other_taken = (transfer[LOW] && !offer_match[LOW][slot])
          || (transfer[HIGH] && !offer_match[HIGH][slot]);
      assign condition = port_ready && !other_taken;

      always_ff @(posedge clk) begin
        live_last <= rst_n && (copy_valid[QUEUE] || install_hit[QUEUE]);
        install_last <= install_hit[QUEUE];
        offered_last <= offered;
        condition_last <= condition;
      end

      // The copy now holds the head of the cycle before, installed then or earlier
      assign counting = started && !install_last;
      assign start = live_last && !counting && reached(copy_time[QUEUE], now_extended);
      assign wait_cycles = start ? 3'd0 : elapsed;
      assign due = live_last && (counting || start) && (wait_cycles == 3'(BOUND))
          && (start || held) && condition_last;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          started <= 1'b0;
        end else if (start) begin
          started <= 1'b1;
          elapsed <= 3'd1;
          held <= condition_last;
          served <= offered_last;
        end else if (install_last) begin
          started <= 1'b0;
        end else if (counting) begin
          if (elapsed != 3'd7) elapsed <= elapsed + 3'd1;
          held   <= held && condition_last;
          served <= served || offered_last;
        end
      end

      offer_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          !due || (counting && served) || offered_last)
      else $error("queue %0d not offered within %0d cycles of falling due", QUEUE, BOUND);
    end
  end

  accept_of_copied_head :
  assert property (@(posedge clk) disable iff (!rst_n) (accept & ~copy_valid) == '0)
  else $error("accept of a queue without a head");

  install_into_empty_queue :
  assert property (@(posedge clk) disable iff (!rst_n) (install_hit & copy_valid) == '0)
  else $error("install into a queue that still has a head");

  lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(install_valid[0] && install_valid[1]) || (install_queue[0] != install_queue[1]))
  else $error("both install lanes name one queue");

  silent_in_reset :
  assert property (@(posedge clk) rst_n || ((offer_valid == '0) && (accept == '0)))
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
    .mark_valid(watch.mark_valid),
    .mark_queue(watch.mark_queue),
    .offer_valid(offer_valid),
    .offer_ready(offer_ready),
    .offer_buffer(offer_buffer),
    .offer_length(offer_length),
    .offer_stream(offer_stream),
    .offer_eligibility_time(offer_eligibility_time)
);
