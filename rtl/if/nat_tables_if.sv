// Table lookups that the registers serve to the datapath
interface nat_tables_if #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS
);
  import nat_pkg::*;

  localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int unsigned PORT_W = width_of(NUM_PORTS);
  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned GROUP_W = width_of(NUM_GROUPS);

  // Queue map, combinational
  logic [PORT_W-1:0] qmap_egress;
  logic [PORT_W-1:0] qmap_ingress;
  logic qmap_class;
  logic qmap_hit;
  logic [QUEUE_W-1:0] qmap_queue;

  // Maximum residence time, combinational
  logic [GROUP_W-1:0] mrt_group;
  mrt_t mrt_value;

  // Class of each queue's owner
  logic [NUM_QUEUES-1:0] queue_class;

  modport regs(
      input qmap_egress,
      input qmap_ingress,
      input qmap_class,
      output qmap_hit,
      output qmap_queue,
      input mrt_group,
      output mrt_value,
      output queue_class
  );

  modport sched(
      output qmap_egress,
      output qmap_ingress,
      output qmap_class,
      input qmap_hit,
      input qmap_queue,
      output mrt_group,
      input mrt_value
  );

  modport egress(input queue_class);

endinterface
