// Credited enqueues from the scheduler to the descriptor manager
interface nat_enqueue_if #(
    parameter int unsigned NUM_QUEUES = nat_pkg::NUM_PORTS * nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS
);
  import nat_pkg::*;

  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);

  // No ready: the scheduler holds a descriptor credit for every enqueue
  logic valid;
  // The C++ word only matters to generated model code, which renames it
  /* verilator lint_off SYMRSVDWORD */
  logic [QUEUE_W-1:0] queue;
  /* verilator lint_on SYMRSVDWORD */
  buffer_t buffer;
  length_t length;
  logic [STREAM_W-1:0] stream;
  timestamp_t eligibility_time;
  epoch_t eligibility_epoch;

  // One descriptor returned to the pool
  logic credit_return;

  modport sched(
      output valid,
      output queue,
      output buffer,
      output length,
      output stream,
      output eligibility_time,
      output eligibility_epoch,
      input credit_return
  );

  modport desc(
      input valid,
      input queue,
      input buffer,
      input length,
      input stream,
      input eligibility_time,
      input eligibility_epoch,
      output credit_return
  );

endinterface
