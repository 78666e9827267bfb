// Group state: one eligibility time per group and the group residence check
//
// Times live in a single-port RAM and their valid flags in flops, so reset
// leaves every group invalid without touching the RAM. A read from stage S3
// travels with its own copy of the pipeline to stage A, and every write-back
// on the way replaces the time of a token of the same group. Write-backs fall
// only in the cycles of stages S4 and A, so those are the two bypass points.
module nat_group #(
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS)
) (
    input logic clk,
    input logic rst_n,
    nat_group_if.group group,
    nat_power_if.unit power
);

  import nat_pkg::*;

  localparam int unsigned RAM_W = 64;

  logic [NUM_GROUPS-1:0] valid_flags;
  logic flags_clk;
  logic flags_load;

  logic ram_select;
  logic [GROUP_W-1:0] ram_address;
  logic [RAM_W-1:0] ram_write_data;
  // Bits above the time are spare
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-1:0] ram_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  logic fetch_valid;
  logic [GROUP_W-1:0] fetch_group;
  logic fetch_flag;

  logic middle_valid;
  logic [GROUP_W-1:0] middle_group;
  logic middle_flag;
  timestamp_t middle_time;
  logic middle_clk;

  logic answer_valid;
  logic [GROUP_W-1:0] answer_group;
  logic answer_flag;
  timestamp_t answer_time;
  logic answer_clk;
  logic [GROUP_W-1:0] answer_group_next;
  logic answer_match;

  logic fetch_hit;
  logic answer_hit;
  timestamp_t fetch_time;

  // Valid flags
  assign flags_load = group.write_valid | !rst_n;

  nat_clock_gate #(
      .FLOPS(NUM_GROUPS)
  ) u_flags_gate (
      .clk(clk),
      .enable(flags_load),
      .force_on(power.gate_force),
      .gated_clk(flags_clk)
  );

  always_ff @(posedge flags_clk) begin
    if (!rst_n) begin
      valid_flags <= '0;
    end else if (group.write_valid) begin
      valid_flags[group.write_group] <= 1'b1;
    end
  end

  // Time RAM
  assign ram_select = group.read_valid | group.write_valid;
  assign ram_address = group.write_valid ? group.write_group : group.read_group;
  assign ram_write_data = RAM_W'(group.write_time);

  nat_ram_sp #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(RAM_W)
  ) u_time_ram (
      .clk(clk),
      .select(ram_select),
      .write(group.write_valid),
      .address(ram_address),
      .write_data(ram_write_data),
      .read_data(ram_read_data)
  );

  // Stage S4: RAM data arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= group.read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group.read_valid) begin
      fetch_group <= group.read_group;
      fetch_flag  <= valid_flags[group.read_group];
    end
  end

  assign fetch_time = ram_read_data[TIME_W-1:0];
  assign fetch_hit  = group.write_valid && group.write_group == fetch_group;

  // Stage S5
  nat_clock_gate #(
      .FLOPS(TIME_W + GROUP_W + 1)
  ) u_middle_gate (
      .clk(clk),
      .enable(fetch_valid),
      .force_on(power.gate_force),
      .gated_clk(middle_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      middle_valid <= 1'b0;
    end else begin
      middle_valid <= fetch_valid;
    end
  end

  always_ff @(posedge middle_clk) begin
    if (fetch_valid) begin
      middle_group <= fetch_group;
      middle_flag  <= fetch_flag | fetch_hit;
      middle_time  <= fetch_hit ? group.write_time : fetch_time;
    end
  end

  // Stage A
  nat_clock_gate #(
      .FLOPS(TIME_W + GROUP_W + 1)
  ) u_answer_gate (
      .clk(clk),
      .enable(middle_valid),
      .force_on(power.gate_force),
      .gated_clk(answer_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else begin
      answer_valid <= middle_valid;
    end
  end

  always_ff @(posedge answer_clk) begin
    if (middle_valid) begin
      answer_group <= middle_group;
      answer_flag  <= middle_flag;
      answer_time  <= middle_time;
    end
  end

  // The group compare of the bypass is done a cycle early on the next values of
  // both registers, so the late time mux waits on two flops only.
  assign answer_group_next = middle_valid ? middle_group : answer_group;

  always_ff @(posedge clk) begin
    answer_match <= group.write_group_next == answer_group_next;
  end

  // Answer with a bypass from the write-back two cycles ahead
  assign answer_hit = group.write_valid && answer_match;
  assign group.time_value = answer_hit ? group.write_time : answer_time;
  assign group.time_valid = answer_valid & (answer_flag | answer_hit);
  assign group.in_time = !group.time_valid || time_at_or_before(group.time_value, group.deadline);

endmodule
