// Assertions on the group state: RAM port use, valid flags and forwarding
module nat_group_checker #(
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS)
) (
    input logic clk,
    input logic rst_n,
    input logic read_valid,
    input logic [GROUP_W-1:0] read_group,
    input logic write_valid,
    input logic [GROUP_W-1:0] write_group,
    input nat_pkg::timestamp_t write_time,
    input logic [NUM_GROUPS-1:0] valid_flags,
    input logic middle_valid,
    input logic answer_valid,
    input logic [GROUP_W-1:0] answer_group,
    input nat_pkg::timestamp_t time_value,
    input logic time_valid
);

  import nat_pkg::*;

  // Last time written per group
  timestamp_t written_time[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] written;
  logic [NUM_GROUPS-1:0] flags_past;
  logic rst_n_past;
  logic [GROUP_W-1:0] fetch_group;
  logic [GROUP_W-1:0] middle_group;
  logic [2:0] read_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (write_valid) begin
      written[write_group] <= 1'b1;
      written_time[write_group] <= write_time;
    end
  end

  always_ff @(posedge clk) begin
    rst_n_past <= rst_n;
    flags_past <= valid_flags;
    fetch_group <= read_group;
    middle_group <= fetch_group;
    read_pipe <= rst_n ? {read_pipe[1:0], read_valid} : '0;
  end

  // One access a cycle on the single-port RAM
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid && write_valid))
  else $error("nat_group: group RAM read and written in one cycle");

  // Forwarding covers stages S4 and A only
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid && middle_valid))
  else $error("nat_group: write-back in the cycle of stage S5");

  // Flags are cleared by reset only and set by writes only
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_past |-> valid_flags == '0)
  else $error("nat_group: valid flags not cleared by reset");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n_past |-> (valid_flags & flags_past) == flags_past)
  else $error("nat_group: a valid flag fell without reset");

  assert property (@(posedge clk) disable iff (!rst_n) valid_flags == written)
  else $error("nat_group: valid flags differ from the groups written since reset");

  // The answer three cycles after a read is the last time written for it
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> read_pipe[2]
                   && answer_group == middle_group)
  else $error("nat_group: answer not aligned with its read");

  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |->
      time_valid == (written[answer_group] || (write_valid && write_group == answer_group)))
  else $error("nat_group: answer validity differs from the writes since reset");

  assert property (@(posedge clk) disable iff (!rst_n) answer_valid && time_valid |->
      time_value == ((write_valid && write_group == answer_group) ? write_time : written_time[answer_group]))
  else $error("nat_group: answer differs from the last write of its group");

endmodule

bind nat_group nat_group_checker #(
    .NUM_GROUPS(NUM_GROUPS)
) u_group_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(group.read_valid),
    .read_group(group.read_group),
    .write_valid(group.write_valid),
    .write_group(group.write_group),
    .write_time(group.write_time),
    .valid_flags(valid_flags),
    .middle_valid(middle_valid),
    .answer_valid(answer_valid),
    .answer_group(answer_group),
    .time_value(group.time_value),
    .time_valid(group.time_valid)
);
