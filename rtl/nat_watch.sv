// Eligibility watch: armed times of the earliest pending heads, one comparator per port
//
// Each port keeps one armed head per class. A head that enters ahead of the armed one
// replaces it at once, and a clear valid bit reloads from the earliest pending head.
// The port's single comparator checks class 1 and class 0 in alternate cycles, and a
// reached head is registered as the port's fire, which marks it in the next cycle.
module nat_watch
  import nat_pkg::NUM_CLASSES;
  import nat_pkg::TIME_W;
  import nat_pkg::timestamp_t;
  import nat_pkg::width_of;
#(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT),
    localparam int unsigned ARMED_FLOPS = TIME_W + LOCAL_W
) (
    input logic clk,
    input logic rst_n,
    nat_watch_if.watch watch,
    nat_power_if.unit power
);

  // Class checked this cycle, shared by all ports
  logic check_class;

  always_ff @(posedge clk) begin
    if (!rst_n) check_class <= 1'b1;
    else check_class <= !check_class;
  end

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] armed_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LOCAL_W-1:0] armed_queue;
  timestamp_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] armed_time;
  logic [NUM_PORTS-1:0] reached;
  logic [NUM_PORTS-1:0] fire;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic mark_held;
    logic [LOCAL_W-1:0] mark_queue_held;
    logic idle_held;

    // Comparator. A head displacing the checked class in this cycle passed its pending
    // test against an older local time, so it may be ahead of the armed head and already
    // due. The fire is dropped and the new head is checked in the next turn.
    assign reached[port] = nat_pkg::time_at_or_before(armed_time[port][check_class], power.now);
    assign fire[port] = armed_valid[port][check_class] && reached[port]
        && !watch.earliest_displaced[port][check_class];

    always_ff @(posedge clk) begin
      if (!rst_n) mark_held <= 1'b0;
      else mark_held <= fire[port];
    end

    always_ff @(posedge clk) begin
      if (fire[port]) mark_queue_held <= armed_queue[port][check_class];
    end

    assign watch.mark_valid[port] = mark_held;
    assign watch.mark_queue[port] = mark_queue_held;

    // Class 1 idle flag. A cancelled fire still clears it, because the head that
    // displaced a reached armed head is reached as well.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle_held <= 1'b1;
      end else if (watch.class1_late[port]) begin
        idle_held <= 1'b0;
      end else if (check_class) begin
        idle_held <= (armed_valid[port][1] && !reached[port]) || !watch.earliest_valid[port][1];
      end
    end

    assign watch.class1_idle[port] = idle_held;

    // Armed heads
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      logic armed_clk;
      logic valid_held;
      logic fired;
      logic displaced;
      logic load;
      logic [LOCAL_W-1:0] queue_held;
      timestamp_t time_held;

      assign fired = fire[port] && (check_class == 1'(class_index));
      assign displaced = watch.earliest_displaced[port][class_index];
      assign load = displaced || (!valid_held && watch.earliest_valid[port][class_index]);

      // While the valid bit is set the armed head is the earliest pending head, so only
      // a fire or a displacement changes it
      always_ff @(posedge clk) begin
        if (!rst_n) valid_held <= 1'b0;
        else if (displaced) valid_held <= 1'b1;
        else if (valid_held) valid_held <= !fired;
        else valid_held <= watch.earliest_valid[port][class_index];
      end

      nat_clock_gate #(
          .FLOPS(ARMED_FLOPS)
      ) u_armed_gate (
          .clk(clk),
          .enable(load),
          .force_on(power.gate_force),
          .gated_clk(armed_clk)
      );

      always_ff @(posedge armed_clk) begin
        if (load) begin
          queue_held <= watch.earliest_queue[port][class_index];
          time_held  <= watch.earliest_time[port][class_index];
        end
      end

      assign armed_valid[port][class_index] = valid_held;
      assign armed_queue[port][class_index] = queue_held;
      assign armed_time[port][class_index]  = time_held;
    end
  end

endmodule
