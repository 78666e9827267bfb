// Assertions on the eligibility watch: armed heads, fires and the class 1 check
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
    input logic [NUM_PORTS-1:0] mark_valid,
    input logic [NUM_PORTS-1:0][LOCAL_W-1:0] mark_queue,
    input logic [NUM_PORTS-1:0] class1_check_failed
);

  checks_alternate :
  // The sampled reset guards the edge where reset ends; disable iff sees its new value
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> (check_class != $past(
      check_class
  )))
  else $error("the comparator did not alternate between the classes");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      logic fired;  // in the previous cycle

      always_ff @(posedge clk) fired <= mark_valid[port] && (check_class == 1'(class_index));

      // A valid armed head is the earliest pending head, so a fired time marks nothing else
      armed_is_earliest :
      assert property (@(posedge clk) disable iff (!rst_n)
          armed_valid[port][class_index] |-> (earliest_valid[port][class_index]
              && (earliest_queue[port][class_index] == armed_queue[port][class_index])
              && (earliest_time[port][class_index] == armed_time[port][class_index])))
      else
        $error("port %0d class %0d armed head is not the earliest pending one", port, class_index);

      fires_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          fired |-> !armed_valid[port][class_index])
      else $error("port %0d class %0d armed time still valid after its fire", port, class_index);
    end

    mark_of_reached_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        mark_valid[port] |-> (armed_valid[port][check_class]
            && (armed_queue[port][check_class] == mark_queue[port])
            && time_at_or_before(
        armed_time[port][check_class], now
    )))
    else $error("port %0d marked a head that is not armed or not reached", port);

    class1_check_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_class |-> (class1_check_failed[port] == !mark_valid[port]))
    else $error("port %0d class 1 check outcome wrong", port);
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
    .mark_valid(watch.mark_valid),
    .mark_queue(watch.mark_queue),
    .class1_check_failed(watch.class1_check_failed)
);
