// Stream table commands from the registers to the scheduler
interface nat_stream_cmd_if #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS
);
  import nat_pkg::*;

  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam int unsigned GROUP_W = width_of(NUM_GROUPS);

  // Request, held until accepted
  logic request_valid;
  logic request_ready;
  stream_op_e request_op;
  logic [STREAM_W-1:0] request_stream;
  rate_t request_rate;
  burst_t request_burst;
  e2f_t request_e2f;
  logic [GROUP_W-1:0] request_group;
  logic request_enable;

  // Response, one cycle after the token's write-back or row read
  logic response_valid;
  logic response_configured;
  logic response_enable;
  logic [GROUP_W-1:0] response_group;
  rate_t response_rate;
  burst_t response_burst;
  e2f_t response_e2f;
  timestamp_t response_bucket;
  counter_t response_pass;
  counter_t response_discard;

  modport regs(
      output request_valid,
      input request_ready,
      output request_op,
      output request_stream,
      output request_rate,
      output request_burst,
      output request_e2f,
      output request_group,
      output request_enable,
      input response_valid,
      input response_configured,
      input response_enable,
      input response_group,
      input response_rate,
      input response_burst,
      input response_e2f,
      input response_bucket,
      input response_pass,
      input response_discard
  );

  modport sched(
      input request_valid,
      output request_ready,
      input request_op,
      input request_stream,
      input request_rate,
      input request_burst,
      input request_e2f,
      input request_group,
      input request_enable,
      output response_valid,
      output response_configured,
      output response_enable,
      output response_group,
      output response_rate,
      output response_burst,
      output response_e2f,
      output response_bucket,
      output response_pass,
      output response_discard
  );

endinterface
