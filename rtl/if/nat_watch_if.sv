// Earliest pending heads from egress selection to the eligibility watch, marks back
interface nat_watch_if #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT
);
  import nat_pkg::*;

  localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT);

  // Earliest pending head of each port and class, from the age matrix
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LOCAL_W-1:0] earliest_queue;
  timestamp_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_time;

  // A head becomes pending ahead of the earliest one this cycle
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_displaced;

  // At most one mark per port and cycle, by queue index within the port
  logic [NUM_PORTS-1:0] mark_valid;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] mark_queue;

  // The latest class 1 check of the port did not fire
  logic [NUM_PORTS-1:0] class1_check_failed;

  modport egress(
      output earliest_valid,
      output earliest_queue,
      output earliest_time,
      output earliest_displaced,
      input mark_valid,
      input mark_queue,
      input class1_check_failed
  );

  modport watch(
      input earliest_valid,
      input earliest_queue,
      input earliest_time,
      input earliest_displaced,
      output mark_valid,
      output mark_queue,
      output class1_check_failed
  );

endinterface
