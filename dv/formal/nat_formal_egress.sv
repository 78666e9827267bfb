// Formal harness of egress selection with the eligibility watch and the power unit
//
// Heads are installed from free inputs under the rules the descriptor manager keeps:
// one head per queue, the two lanes on different queues, and an eligibility time no
// further ahead of local time than the scheduler can assign. The low bits of each
// buffer pointer name the queue, so an offer identifies its head. Queue classes are
// fixed from reset. The properties are those of the bound egress checker, and the
// covers below show the states of the watch that the proofs must reach.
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

  // Extended order, modulo 2^64
  function automatic logic reached(extended_t head_time, extended_t time_now);
    return (time_now - head_time) < (extended_t'(1) << 63);
  endfunction

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Extended local time of the input, now and in the cycle before
  timestamp_t time_last;
  epoch_t epoch_count;
  logic wrap;
  extended_t extended_now;
  extended_t extended_last;

  assign wrap = rst_n && time_last[TIME_W-1] && !local_time[TIME_W-1];
  assign extended_now = {rst_n ? epoch_t'(epoch_count + epoch_t'(wrap)) : epoch_t'(0), local_time};

  logic [NUM_QUEUES-1:0] class_last;

  always_ff @(posedge clk) begin
    class_last <= queue_class;
    time_last <= local_time;
    extended_last <= extended_now;
    if (!rst_n) epoch_count <= '0;
    else epoch_count <= epoch_count + epoch_t'(wrap);
  end

  // Installed heads
  logic [NUM_QUEUES-1:0][LANES-1:0] install_lane;
  logic [NUM_QUEUES-1:0] install_hit;
  extended_t [NUM_QUEUES-1:0] install_extended;
  logic [NUM_QUEUES-1:0] copy_valid;
  logic [NUM_QUEUES-1:0] copy_accepted;
  extended_t [NUM_QUEUES-1:0] copy_time;
  logic [NUM_QUEUES-1:0][2:0] copy_age;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        install_lane[queue][lane] = install_valid[lane] && install_queue[lane] == QUEUE_W'(queue);
      end
      install_hit[queue] = |install_lane[queue];
      install_extended[queue] = {
        install_epoch[install_lane[queue][1]], install_time[install_lane[queue][1]]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid <= '0;
      copy_accepted <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (head_bus.accept[queue]) begin
          copy_valid[queue] <= 1'b0;
          copy_accepted[queue] <= 1'b1;
        end
        if (copy_age[queue] != 3'd7) copy_age[queue] <= copy_age[queue] + 3'd1;
        if (install_hit[queue]) begin
          copy_valid[queue] <= 1'b1;
          copy_time[queue]  <= install_extended[queue];
          copy_age[queue]   <= 3'd1;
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

  // A head is at most 2^44 LSB ahead of local time, the most the scheduler assigns,
  // and lies within 2^47 LSB of local time when it was scheduled, which is after
  // reset. So it is less than 2^48 LSB behind the latest time it may have, in any proof
  // shorter than 100 cycles, and its epoch may be one below that of local time.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_install_rule
    extended_t latest;
    extended_t behind_latest;

    assign latest = {power_bus.now_epoch, power_bus.now} + AHEAD_LIMIT;
    assign behind_latest = latest - {install_epoch[lane], install_time[lane]};

    always_comb begin
      if (install_valid[lane]) begin
        assume ({1'b0, install_queue[lane]} < (QUEUE_W + 1)'(NUM_QUEUES));
        assume (!copy_valid[install_queue[lane]]);
        assume (install_buffer[lane][QUEUE_W-1:0] == install_queue[lane]);
        assume (behind_latest < (extended_t'(1) << TIME_W));
      end
    end
  end

`ifdef NAT_FORMAL_COVER
  // Heads as the covers see them. A head is pending while the input of the cycle
  // before has not reached its time, and it is offered when an offer names its queue.
  logic [NUM_QUEUES-1:0] pending;
  logic [NUM_QUEUES-1:0] offered;
  logic [NUM_QUEUES-1:0] install_pending;
  logic [NUM_QUEUES-1:0] falls_due;

  always_comb begin
    offered = '0;
    for (int offer = 0; offer < NUM_OFFERS; offer++) begin
      if (offer_valid[offer]) offered[offer_buffer[offer*BUFFER_W+:QUEUE_W]] = 1'b1;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      pending[queue] = copy_valid[queue] && !reached(copy_time[queue], extended_last);
      install_pending[queue] = install_hit[queue] &&
          !reached(install_extended[queue], extended_now);
      falls_due[queue] = pending[queue] && reached(copy_time[queue], extended_now);
    end
  end

  // Sibling heads: another queue of the same port and class
  function automatic logic sibling(int queue, int other);
    return (other != queue) && (other / QUEUES_PER_PORT == queue / QUEUES_PER_PORT)
        && (queue_class[other] == queue_class[queue]);
  endfunction

  logic [NUM_QUEUES-1:0] successor;
  logic [NUM_QUEUES-1:0] displaces_armed;
  logic [NUM_QUEUES-1:0] rearmed_offer;
  logic [NUM_QUEUES-1:0] waited_behind;
  logic [NUM_QUEUES-1:0] sibling_due;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic sibling_pending;
      logic sibling_armed;
      logic ahead_of_all;
      sibling_pending = 1'b0;
      sibling_armed = 1'b0;
      ahead_of_all = 1'b1;
      sibling_due[queue] = 1'b0;
      for (int other = 0; other < NUM_QUEUES; other++) begin
        if (sibling(queue, other) && falls_due[other]) sibling_due[queue] = 1'b1;
        if (sibling(queue, other) && pending[other]) begin
          sibling_pending = 1'b1;
          if (copy_age[other] >= 3'd4) sibling_armed = 1'b1;
          if (reached(copy_time[other], install_extended[queue])) ahead_of_all = 1'b0;
        end
      end

      // A successor installed pending while a sibling is pending
      successor[queue] = install_pending[queue] && copy_accepted[queue] && sibling_pending;

      // A new pending head ahead of a sibling that has been pending long enough to be armed
      displaces_armed[queue] = install_pending[queue] && sibling_armed && ahead_of_all;

      // A head offered after a sibling fell due while it was still pending, so the
      // watch fired, took this head as the new earliest and fired again
      rearmed_offer[queue] = offered[queue] && waited_behind[queue];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_behind <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (sibling_due[queue] && pending[queue] && !falls_due[queue]) begin
          waited_behind[queue] <= 1'b1;
        end
        if (install_hit[queue]) waited_behind[queue] <= 1'b0;
      end
    end
  end

  // Every head of a port falls due in one cycle, and the port then takes one
  logic all_due;

  always_ff @(posedge clk) begin
    if (!rst_n) all_due <= 1'b0;
    else if (falls_due == '1) all_due <= 1'b1;
  end

  // The fire and re-arm case runs on its own from step 8, because the solver spends
  // minutes showing that it cannot happen earlier
  always_comb begin
    if (rst_n) begin
`ifdef NAT_FORMAL_REARM
      cover (rearmed_offer != '0);
`else
      cover (successor != '0);
      cover (displaces_armed != '0);
      if (NUM_PORTS == 1) cover (all_due && ((offer_valid & offer_ready) != '0));
`endif
    end
  end
`endif

endmodule
