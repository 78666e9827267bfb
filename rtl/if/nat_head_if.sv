// Queue heads from the descriptor manager to egress selection, accepts back
interface nat_head_if #(
    parameter int unsigned NUM_QUEUES = nat_pkg::NUM_PORTS * nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS
);
  import nat_pkg::*;

  localparam int unsigned QUEUE_W = width_of(NUM_QUEUES);
  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam int unsigned LANES = 2;

  // Lane 0 installs a fetched successor, lane 1 an enqueue into an empty queue.
  // The two lanes never name the same queue in one cycle.
  logic [LANES-1:0] install_valid;
  logic [LANES-1:0][QUEUE_W-1:0] install_queue;
  buffer_t [LANES-1:0] install_buffer;
  length_t [LANES-1:0] install_length;
  logic [LANES-1:0][STREAM_W-1:0] install_stream;
  timestamp_t [LANES-1:0] install_time;
  epoch_t [LANES-1:0] install_epoch;

  // One pulse per accepted offer, by queue
  logic [NUM_QUEUES-1:0] accept;

  modport desc(
      output install_valid,
      output install_queue,
      output install_buffer,
      output install_length,
      output install_stream,
      output install_time,
      output install_epoch,
      input accept
  );

  modport egress(
      input install_valid,
      input install_queue,
      input install_buffer,
      input install_length,
      input install_stream,
      input install_time,
      input install_epoch,
      output accept
  );

endinterface
