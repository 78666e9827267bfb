// Earliest pending heads from egress selection to the eligibility watch, marks back
interface nat_watch_if #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT
);
  import nat_pkg::*;

  localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT);

  // Head to arm for each port and class: a head displacing the armed one, else the
  // earliest pending head of the age matrix, leaving out a head marked this cycle
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][LOCAL_W-1:0] earliest_queue;
  timestamp_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_time;

  // A head enters ahead of every pending head of its class, so the armed copy is
  // replaced in this cycle
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] earliest_displaced;

  // A class 1 install was found pending and then reached by the local time of the
  // cycle after
  logic [NUM_PORTS-1:0] class1_late;

  // Registered fire: at most one mark per port and cycle, by queue index within the port
  logic [NUM_PORTS-1:0] mark_valid;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] mark_queue;

  // The latest class 1 check found the armed head valid and not reached, or no
  // pending class 1 head, and no late flag came since
  logic [NUM_PORTS-1:0] class1_idle;

  modport egress(
      output earliest_valid,
      output earliest_queue,
      output earliest_time,
      output earliest_displaced,
      output class1_late,
      input mark_valid,
      input mark_queue,
      input class1_idle
  );

  modport watch(
      input earliest_valid,
      input earliest_queue,
      input earliest_time,
      input earliest_displaced,
      input class1_late,
      output mark_valid,
      output mark_queue,
      output class1_idle
  );

endinterface
