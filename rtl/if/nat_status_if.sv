// Counter events and occupancy read by the registers
interface nat_status_if #(
    parameter int unsigned NUM_QUEUES = nat_pkg::NUM_PORTS * nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS
);
  import nat_pkg::*;

  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1);

  // Global discard events, one pulse per frame
  logic count_unconfigured;
  logic count_unmapped;
  logic count_arrival;
  logic count_pool;

  // Free descriptors not yet credited to a frame
  logic [COUNT_W-1:0] pool_free;

  // A queue map entry changed; settled again once every frame that looked up
  // the old entry has been enqueued or discarded
  logic qmap_changed;
  logic lookups_settled;

  // Occupancy, combinational
  logic [QUEUE_W-1:0] occupancy_queue;
  logic [COUNT_W-1:0] occupancy_count;

  modport sched(
      output count_unconfigured,
      output count_unmapped,
      output count_arrival,
      output count_pool,
      output pool_free,
      input qmap_changed,
      output lookups_settled
  );

  modport desc(input occupancy_queue, output occupancy_count);

  modport regs(
      input count_unconfigured,
      input count_unmapped,
      input count_arrival,
      input count_pool,
      input pool_free,
      output qmap_changed,
      input lookups_settled,
      output occupancy_queue,
      input occupancy_count
  );

endinterface
