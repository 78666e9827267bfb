// Eligibility watch: armed times of the earliest pending heads, one comparator per port
//
// Each port keeps one armed head per class, loaded from the age matrix when the
// earliest pending head of that class changes. The port's single comparator checks
// class 1 and class 0 in alternate cycles and marks the armed head once local time
// has reached it. A fire, or a head entering ahead of the armed one, clears the valid
// bit until the matrix shows the new earliest head, so a fired time marks nothing else.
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

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_CLASSES-1:0] changed;
    logic [NUM_CLASSES-1:0] load;
    timestamp_t compare_time;
    logic reached;
    logic fire;
    logic class1_failed_last;

    // Comparator
    assign compare_time = armed_time[port][check_class];
    assign reached = nat_pkg::time_at_or_before(compare_time, power.now);
    assign fire = armed_valid[port][check_class] && reached;

    assign watch.mark_valid[port] = fire;
    assign watch.mark_queue[port] = armed_queue[port][check_class];

    // Strict priority needs the outcome of the latest class 1 check
    always_ff @(posedge clk) begin
      if (!rst_n) class1_failed_last <= 1'b1;
      else if (check_class) class1_failed_last <= !fire;
    end

    assign watch.class1_check_failed[port] = check_class ? !fire : class1_failed_last;

    // Armed heads
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      logic armed_clk;
      logic valid_held;
      logic [LOCAL_W-1:0] queue_held;
      timestamp_t time_held;

      assign changed[class_index] = watch.earliest_displaced[port][class_index]
          || (fire && (check_class == 1'(class_index)));

      // The valid bit falls only when the earliest head changes, and while it is set
      // the armed head equals the earliest one, so a load is needed only while it is clear.
      assign load[class_index] = !valid_held && watch.earliest_valid[port][class_index];

      always_ff @(posedge clk) begin
        if (!rst_n) valid_held <= 1'b0;
        else valid_held <= watch.earliest_valid[port][class_index] && !changed[class_index];
      end

      nat_clock_gate #(
          .FLOPS(ARMED_FLOPS)
      ) u_armed_gate (
          .clk(clk),
          .enable(load[class_index]),
          .force_on(power.gate_force),
          .gated_clk(armed_clk)
      );

      always_ff @(posedge armed_clk) begin
        if (load[class_index]) begin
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
