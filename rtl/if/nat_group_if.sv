// Group eligibility times between the scheduler pipeline and the group state
//
// The scheduler issues a read in its stage S3. The group state answers three
// cycles later, in stage A, with the group time already forwarded from any
// write-back that happened since the read, including one in the same cycle.
// The residence check against the deadline given in stage A is combinational.
// Writes come from stage W, which never shares a cycle with stage S3.
interface nat_group_if #(
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS
);
  import nat_pkg::*;

  localparam int unsigned GROUP_W = width_of(NUM_GROUPS);

  // Read, stage S3
  logic read_valid;
  logic [GROUP_W-1:0] read_group;

  // Answer and residence check, stage A
  timestamp_t time_value;
  logic time_valid;
  timestamp_t deadline;
  logic in_time;

  // Write-back, stage W; a written group becomes valid
  logic write_valid;
  logic [GROUP_W-1:0] write_group;
  timestamp_t write_time;

  // Group index the write-back registers hold in the next cycle
  logic [GROUP_W-1:0] write_group_next;

  modport sched(
      output read_valid,
      output read_group,
      input time_value,
      input time_valid,
      output deadline,
      input in_time,
      output write_valid,
      output write_group,
      output write_time,
      output write_group_next
  );

  modport group(
      input read_valid,
      input read_group,
      output time_value,
      output time_valid,
      input deadline,
      output in_time,
      input write_valid,
      input write_group,
      input write_time,
      input write_group_next
  );

endinterface
