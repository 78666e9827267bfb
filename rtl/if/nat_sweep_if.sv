// Sweep tokens from the power unit to the scheduler
interface nat_sweep_if #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS
);
  import nat_pkg::*;

  localparam int unsigned STREAM_W = width_of(NUM_STREAMS);
  localparam int unsigned GROUP_W = width_of(NUM_GROUPS);

  // Held until accepted; urgent once it has waited a whole interval
  logic valid;
  logic ready;
  logic urgent;
  logic [STREAM_W-1:0] stream;
  logic [GROUP_W-1:0] group;

  modport power(output valid, input ready, output urgent, output stream, output group);
  modport sched(input valid, output ready, input urgent, input stream, input group);

endinterface
