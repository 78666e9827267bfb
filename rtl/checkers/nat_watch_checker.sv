// Assertions on the eligibility watch: armed heads, registered fires and the class 1 idle flag
module nat_watch_checker
  import nat_pkg::NUM_CLASSES;
  import nat_pkg::timestamp_t;
  import nat_pkg::time_at_or_before;
  import nat_pkg::width_of;
#(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT)
) (
    input logic clk,
    input logic rst_n,
    input timestamp_t now,
    input logic check_class,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] armed_valid,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LOCAL_W-1:0] armed_queue,
    input timestamp_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] armed_time,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_valid,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LOCAL_W-1:0] earliest_queue,
    input timestamp_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_time,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_displaced,
    input logic [NUM_PORTS-1:0] class1_late,
    input logic [NUM_PORTS-1:0] mark_valid,
    input logic [NUM_PORTS-1:0][LOCAL_W-1:0] mark_queue,
    input logic [NUM_PORTS-1:0] class1_idle
);

  // Out of reset for a whole cycle, so the values of the cycle before are defined
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  // Class of the fire registered in the cycle before
  logic mark_class;

  always_ff @(posedge clk) mark_class <= check_class;

  checks_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> (check_class != $past(
      check_class
  )))
  else $error("the comparator did not alternate between the classes");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic checked_valid;
    logic [LOCAL_W-1:0] checked_queue;
    logic checked_reached;
    logic checked_displaced;
    logic checked_class1;
    logic checked_idle;
    logic late_last;
    logic idle_last;

    // The check of the cycle before, as the armed copy and local time showed it
    always_ff @(posedge clk) begin
      checked_valid <= armed_valid[port][check_class];
      checked_queue <= armed_queue[port][check_class];
      checked_reached <= time_at_or_before(armed_time[port][check_class], now);
      checked_displaced <= earliest_displaced[port][check_class];
      checked_class1 <= check_class;
      checked_idle <= (armed_valid[port][1] && !time_at_or_before(
          armed_time[port][1], now
      )) || !earliest_valid[port][1];
      late_last <= class1_late[port];
      idle_last <= class1_idle[port];
    end

    // A valid armed head is the earliest pending head, so a fired time marks nothing
    // else. The displacement cycle is left out, because the armed copy changes at its end.
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      armed_is_earliest :
      assert property (@(posedge clk) disable iff (!rst_n)
          (armed_valid[port][class_index] && !earliest_displaced[port][class_index])
          |-> (earliest_valid[port][class_index]
              && (earliest_queue[port][class_index] == armed_queue[port][class_index])
              && (earliest_time[port][class_index] == armed_time[port][class_index])))
      else
        $error("port %0d class %0d armed head is not the earliest pending one", port, class_index);

      cleared_after_fire :
      assert property (@(posedge clk) disable iff (!rst_n)
          (mark_valid[port] && (mark_class == 1'(class_index))) |-> !armed_valid[port][class_index])
      else $error("port %0d class %0d armed time still valid after its fire", port, class_index);

      displacement_arms :
      assert property (@(posedge clk) disable iff (!rst_n)
          earliest_displaced[port][class_index] |=> armed_valid[port][class_index])
      else $error("port %0d class %0d displacing head not armed", port, class_index);
    end

    // A mark follows exactly a check that found its valid armed head reached and was not
    // cancelled by a displacement, and names that head
    mark_of_reached_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> (mark_valid[port] == (checked_valid && checked_reached && !checked_displaced)))
    else $error("port %0d mark does not follow the check of the cycle before", port);

    mark_names_armed_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled && mark_valid[port]) |-> (mark_queue[port] == checked_queue))
    else $error("port %0d marked a head other than the armed one", port);

    // Idle flag: a late flag clears it, a class 1 check writes it, and it holds otherwise
    idle_cleared_by_late :
    assert property (@(posedge clk) disable iff (!rst_n) (settled && late_last) |-> !class1_idle[port])
    else $error("port %0d class 1 idle flag set after a late flag", port);

    idle_from_check :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled && !late_last && checked_class1) |-> (class1_idle[port] == checked_idle))
    else $error("port %0d class 1 idle flag does not follow its check", port);

    idle_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled && !late_last && !checked_class1) |-> (class1_idle[port] == idle_last))
    else $error("port %0d class 1 idle flag changed without a class 1 check", port);
  end

endmodule

bind nat_watch nat_watch_checker #(
    .NUM_PORTS(NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT)
) u_watch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .now(power.now),
    .check_class(check_class),
    .armed_valid(armed_valid),
    .armed_queue(armed_queue),
    .armed_time(armed_time),
    .earliest_valid(watch.earliest_valid),
    .earliest_queue(watch.earliest_queue),
    .earliest_time(watch.earliest_time),
    .earliest_displaced(watch.earliest_displaced),
    .class1_late(watch.class1_late),
    .mark_valid(watch.mark_valid),
    .mark_queue(watch.mark_queue),
    .class1_idle(watch.class1_idle)
);
