// Formal harness of egress selection with the eligibility watch and the power unit
//
// Heads are installed from free inputs under the rules the descriptor manager keeps:
// one head per queue, the two lanes on different queues, and an eligibility time no
// further ahead of local time than the scheduler can assign. The low bits of each
// buffer pointer name the queue, so an offer identifies its head. Queue classes are
// fixed from reset.
module nat_formal_egress #(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned QUEUES_PER_PORT = 2,
    parameter int unsigned NUM_STREAMS = 4,
    // Local time moves forward by less than 2^TIME_STEP_LOG2 LSB a cycle, the
    // interface specification's limit
    parameter int unsigned TIME_STEP_LOG2 = 40,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned NUM_OFFERS = NUM_PORTS * nat_pkg::NUM_CLASSES,
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input nat_pkg::timestamp_t local_time,
    input logic [NUM_OFFERS-1:0] offer_ready,
    input logic [LANES-1:0] install_valid,
    input logic [LANES-1:0][QUEUE_W-1:0] install_queue,
    input nat_pkg::buffer_t [LANES-1:0] install_buffer,
    input nat_pkg::length_t [LANES-1:0] install_length,
    input logic [LANES-1:0][STREAM_W-1:0] install_stream,
    input nat_pkg::timestamp_t [LANES-1:0] install_time,
    input nat_pkg::epoch_t [LANES-1:0] install_epoch,
    input logic [NUM_QUEUES-1:0] queue_class
);

  import nat_pkg::*;

  localparam int unsigned BOUND = 6;
  localparam int unsigned PRIORITY_LAG = 4;
  localparam logic [63:0] AHEAD_LIMIT = 64'd1 << 44;

  typedef logic [63:0] extended_t;

  logic [NUM_OFFERS-1:0] offer_valid;
  logic [NUM_OFFERS*BUFFER_W-1:0] offer_buffer;
  logic [NUM_OFFERS*LENGTH_W-1:0] offer_length;
  logic [NUM_OFFERS*STREAM_W-1:0] offer_stream;
  logic [NUM_OFFERS*TIME_W-1:0] offer_eligibility_time;

  nat_head_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) head_bus ();

  nat_tables_if #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_GROUPS(2)
  ) tables_bus ();

  nat_watch_if #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT)
  ) watch_bus ();

  nat_power_if power_bus ();

  nat_sweep_if #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (2)
  ) sweep_bus ();

  assign head_bus.install_valid = install_valid;
  assign head_bus.install_queue = install_queue;
  assign head_bus.install_buffer = install_buffer;
  assign head_bus.install_length = install_length;
  assign head_bus.install_stream = install_stream;
  assign head_bus.install_time = install_time;
  assign head_bus.install_epoch = install_epoch;
  assign tables_bus.queue_class = queue_class;
  assign power_bus.gate_enable = 1'b1;
  assign power_bus.gate_test = 1'b0;
  assign power_bus.sweep_interval = '0;
  assign sweep_bus.ready = 1'b0;

  nat_egress #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .offer_valid(offer_valid),
      .offer_ready(offer_ready),
      .offer_buffer(offer_buffer),
      .offer_length(offer_length),
      .offer_stream(offer_stream),
      .offer_eligibility_time(offer_eligibility_time),
      .head(head_bus),
      .tables(tables_bus),
      .watch(watch_bus),
      .power(power_bus)
  );

  nat_watch #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT)
  ) u_watch (
      .clk  (clk),
      .rst_n(rst_n),
      .watch(watch_bus),
      .power(power_bus)
  );

  nat_power #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (2)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
      .power(power_bus),
      .sweep(sweep_bus)
  );

  // Extended times count from reset and do not wrap within the proof
  function automatic logic reached(extended_t head_time, extended_t time_now);
    return head_time <= time_now;
  endfunction

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Extended local time of the input, now and in the last cycles
  timestamp_t time_last;
  epoch_t epoch_count;
  logic wrap;
  extended_t extended_now;
  extended_t [PRIORITY_LAG-1:0] extended_history;

  assign wrap = rst_n && time_last[TIME_W-1] && !local_time[TIME_W-1];
  assign extended_now = {rst_n ? epoch_t'(epoch_count + epoch_t'(wrap)) : epoch_t'(0), local_time};

  logic [NUM_QUEUES-1:0] class_last;

  always_ff @(posedge clk) begin
    class_last <= queue_class;
    time_last <= local_time;
    extended_history <= {extended_history[PRIORITY_LAG-2:0], extended_now};
    if (!rst_n) epoch_count <= '0;
    else epoch_count <= epoch_count + epoch_t'(wrap);
  end

  // Copy of every installed head
  logic [NUM_QUEUES-1:0] copy_valid;
  logic [NUM_QUEUES-1:0][LANES-1:0] install_lane;
  logic [NUM_QUEUES-1:0] install_hit;
  buffer_t [NUM_QUEUES-1:0] copy_buffer;
  length_t [NUM_QUEUES-1:0] copy_length;
  logic [NUM_QUEUES-1:0][STREAM_W-1:0] copy_stream;
  extended_t [NUM_QUEUES-1:0] copy_time;
  logic [NUM_QUEUES-1:0][2:0] copy_age;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        install_lane[queue][lane] = install_valid[lane] && install_queue[lane] == QUEUE_W'(queue);
      end
      install_hit[queue] = |install_lane[queue];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (head_bus.accept[queue]) copy_valid[queue] <= 1'b0;
        if (copy_age[queue] != 3'd7) copy_age[queue] <= copy_age[queue] + 3'd1;
        if (install_hit[queue]) begin
          copy_valid[queue] <= 1'b1;
          copy_buffer[queue] <= install_buffer[install_lane[queue][1]];
          copy_length[queue] <= install_length[install_lane[queue][1]];
          copy_stream[queue] <= install_stream[install_lane[queue][1]];
          copy_time[queue] <= {
            install_epoch[install_lane[queue][1]], install_time[install_lane[queue][1]]
          };
          copy_age[queue] <= 3'd1;
        end
      end
    end
  end

  // Input rules
  always_comb begin
    if (initial_cycle)
      assume (!rst_n);
      else assume (rst_n);
    if (!initial_cycle) assume ((local_time - time_last) < (timestamp_t'(1) << TIME_STEP_LOG2));
    if (!initial_cycle) assume (queue_class == class_last);
    if (install_valid[0] && install_valid[1]) assume (install_queue[0] != install_queue[1]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_install_rule
    logic [64:0] latest;

    assign latest = {1'b0, power_bus.now_epoch, power_bus.now} + 65'(AHEAD_LIMIT);

    always_comb begin
      if (install_valid[lane]) begin
        assume ({1'b0, install_queue[lane]} < (QUEUE_W + 1)'(NUM_QUEUES));
        assume (!copy_valid[install_queue[lane]]);
        assume (install_buffer[lane][QUEUE_W-1:0] == install_queue[lane]);
        assume ({1'b0, install_epoch[lane], install_time[lane]} <= latest);
      end
    end
  end

  // Offers decoded to their queue
  logic [NUM_OFFERS-1:0] transfer;
  logic [NUM_OFFERS-1:0][QUEUE_W-1:0] offer_queue;
  logic [NUM_OFFERS-1:0] offer_known;
  logic [NUM_QUEUES-1:0] offered;
  logic [NUM_QUEUES-1:0] transferred;

  for (genvar offer = 0; offer < NUM_OFFERS; offer++) begin : g_offer
    localparam int unsigned PORT = offer / NUM_CLASSES;
    localparam logic CLASS = 1'(offer % NUM_CLASSES);
    logic [QUEUE_W-1:0] queue;

    assign queue = offer_buffer[offer*BUFFER_W+:QUEUE_W];
    assign offer_queue[offer] = queue;
    assign transfer[offer] = offer_valid[offer] && offer_ready[offer];
    assign offer_known[offer] = ((int'(queue) / QUEUES_PER_PORT) == PORT)
        && copy_valid[queue] && (queue_class[queue] == CLASS)
        && (copy_buffer[queue] == offer_buffer[offer*BUFFER_W+:BUFFER_W])
        && (copy_length[queue] == offer_length[offer*LENGTH_W+:LENGTH_W])
        && (copy_stream[queue] == offer_stream[offer*STREAM_W+:STREAM_W])
        && (copy_time[queue][TIME_W-1:0] == offer_eligibility_time[offer*TIME_W+:TIME_W]);
  end

  always_comb begin
    offered = '0;
    transferred = '0;
    for (int offer = 0; offer < NUM_OFFERS; offer++) begin
      if (offer_valid[offer] && offer_known[offer]) offered[offer_queue[offer]] = 1'b1;
      if (transfer[offer]) transferred[offer_queue[offer]] = 1'b1;
    end
  end

  // Class 1 heads installed before t - 4 and due by the input of t - 4
  logic [NUM_QUEUES-1:0] class1_waiting;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_waiting
    assign class1_waiting[queue] = copy_valid[queue] && queue_class[queue]
        && (copy_age[queue] > 3'(PRIORITY_LAG))
        && reached(
        copy_time[queue], extended_history[PRIORITY_LAG-1]
    );
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Extended time as the units see it
      assert ({power_bus.now_epoch, power_bus.now} == extended_history[0]);

`ifdef NAT_FORMAL_ORDER
      // Property 2 at the egress: an offer is the current head of its queue, and a
      // transfer accepts exactly that head
      for (int offer = 0; offer < NUM_OFFERS; offer++) begin
        if (offer_valid[offer]) assert (offer_known[offer]);
      end
      assert (head_bus.accept == transferred);
`endif

`ifdef NAT_FORMAL_EARLY
      // Property 3: nothing is offered before the previous input reached its time
      for (int offer = 0; offer < NUM_OFFERS; offer++) begin
        if (offer_valid[offer]) begin
          assert (reached(copy_time[offer_queue[offer]], extended_history[0]));
        end
      end
`endif

`ifdef NAT_FORMAL_PRIORITY
      // Property 4: class 0 is never taken while class 1 is offered or has a head
      // installed before t - 4 and due by the input of t - 4
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (transfer[NUM_CLASSES*port]) begin
          assert (!offer_valid[NUM_CLASSES*port+1]);
          for (int slot = 0; slot < QUEUES_PER_PORT; slot++) begin
            assert (!class1_waiting[port*QUEUES_PER_PORT+slot]);
          end
        end
      end
`endif
    end
  end

`ifndef FORMAL
  // The same properties as concurrent assertions for simulation
  a_extended_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      {power_bus.now_epoch, power_bus.now} == extended_history[0]);

  a_accept_transferred :
  assert property (@(posedge clk) disable iff (!rst_n) head_bus.accept == transferred);

  for (genvar offer = 0; offer < NUM_OFFERS; offer++) begin : g_offer_check
    a_offer_known :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid[offer] |-> offer_known[offer]);

    a_offer_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) offer_valid[offer] |-> reached(
        copy_time[offer_queue[offer]], extended_history[0]
    ));
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_priority_check
    a_class0_behind_class1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        transfer[NUM_CLASSES*port] |-> !offer_valid[NUM_CLASSES*port+1]
        && !(|class1_waiting[port*QUEUES_PER_PORT+:QUEUES_PER_PORT]));
  end
`endif

  // Property 6: a head is offered within BOUND cycles of the later of its install and
  // the first input at or after its time, while its port is ready and takes nothing else
  logic [NUM_QUEUES-1:0] bound_start;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_bound
    localparam int unsigned PORT = queue / QUEUES_PER_PORT;
    logic started;
    logic held;
    logic served;
    logic [2:0] elapsed;
    logic live;
    logic counting;
    logic start_now;
    logic [2:0] wait_cycles;
    logic other_taken;
    logic condition;
    extended_t head_time;

    assign live = copy_valid[queue] || install_hit[queue];
    assign head_time = install_hit[queue] ? {install_epoch[install_lane[queue][1]],
                                             install_time[install_lane[queue][1]]}
        : copy_time[queue];
    assign counting = started && !install_hit[queue];
    assign start_now = live && !counting && reached(head_time, extended_now);
    assign wait_cycles = start_now ? 3'd0 : elapsed;
    assign other_taken = (transfer[NUM_CLASSES*PORT]
                          && offer_queue[NUM_CLASSES*PORT] != QUEUE_W'(queue))
        || (transfer[NUM_CLASSES*PORT+1] && offer_queue[NUM_CLASSES*PORT+1] != QUEUE_W'(queue));
    assign condition = (&offer_ready[NUM_CLASSES*PORT+:NUM_CLASSES]) && !other_taken;

    logic due_now;

    assign due_now = rst_n && live && (counting || start_now) && wait_cycles == 3'(BOUND)
        && (start_now || held) && condition;
    assign bound_start[queue] = start_now;

`ifdef NAT_FORMAL_BOUND
    always_ff @(posedge clk) begin
      if (due_now) assert ((counting && served) || offered[queue]);
    end
`endif

`ifndef FORMAL
    a_offer_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        due_now |-> (counting && served) || offered[queue]);
`endif

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        started <= 1'b0;
      end else if (start_now) begin
        started <= 1'b1;
        elapsed <= 3'd1;
        held <= condition;
        served <= offered[queue];
      end else if (install_hit[queue]) begin
        started <= 1'b0;
      end else if (counting) begin
        if (elapsed != 3'd7) elapsed <= elapsed + 3'd1;
        held   <= held && condition;
        served <= served || offered[queue];
      end
    end
  end

`ifdef NAT_FORMAL_COVER
  // Every head of the port falls due in one cycle, and the port then takes one. The
  // bound assertion itself only triggers on a head left waiting for six cycles.
  logic all_started;

  always_ff @(posedge clk) begin
    if (!rst_n) all_started <= 1'b0;
    else if (bound_start == '1) all_started <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (bound_start == '1);
      cover (all_started && transfer != '0);
    end
  end
`endif

endmodule
