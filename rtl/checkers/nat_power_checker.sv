// Assertions on the power unit: time, gating policy and sweep tokens
module nat_power_checker #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam int unsigned PENDING_W = 2
) (
    input logic clk,
    input logic rst_n,
    input nat_pkg::timestamp_t local_time,
    input nat_pkg::timestamp_t now,
    input nat_pkg::epoch_t now_epoch,
    input logic gate_force,
    input logic gate_enable,
    input logic gate_test,
    input logic [nat_pkg::SWEEP_INTERVAL_W-1:0] sweep_interval,
    input logic sweep_valid,
    input logic sweep_ready,
    input logic sweep_urgent,
    input logic [STREAM_W-1:0] sweep_stream,
    input logic [GROUP_W-1:0] sweep_group,
    input logic due,
    input logic [PENDING_W-1:0] pending
);

  import nat_pkg::*;

  // Histories loaded every cycle, reset included, so the first cycle after
  // reset already has a known past
  timestamp_t local_time_past;
  timestamp_t now_past;
  epoch_t epoch_past;
  logic rst_n_past;
  logic [SWEEP_INTERVAL_W-1:0] interval_past;

  always_ff @(posedge clk) begin
    interval_past <= sweep_interval;
    local_time_past <= local_time;
    now_past <= now;
    epoch_past <= now_epoch;
    rst_n_past <= rst_n;
  end

  // Time and epoch
  assert property (@(posedge clk) disable iff (!rst_n) now == local_time_past)
  else $error("nat_power: now is not local_time delayed by one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_past |-> now_epoch == epoch_past + epoch_t'(now_past[TIME_W-1] && !now[TIME_W-1]))
  else $error("nat_power: epoch does not count the wraps of now");

  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_past |-> now_epoch == '0)
  else $error("nat_power: epoch not zero after reset");

  // Gating policy
  assert property (@(posedge clk) gate_force == (!gate_enable || gate_test || !rst_n))
  else $error("nat_power: gate_force does not follow CONTROL");

  // Sweep handshake and cursor
  assert property (@(posedge clk) !rst_n |-> !sweep_valid)
  else $error("nat_power: sweep token in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && !sweep_ready |=> sweep_valid && $stable(
      sweep_stream
  ) && $stable(
      sweep_group
  ))
  else $error("nat_power: sweep token dropped or changed before acceptance");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sweep_stream) < NUM_STREAMS && 32'(sweep_group) == 32'(sweep_stream) % NUM_GROUPS)
  else $error("nat_power: sweep group is not the stream modulo the group count");

  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && sweep_ready |=>
      32'(sweep_stream) == (32'($past(
      sweep_stream
  )) + 1) % NUM_STREAMS)
  else $error("nat_power: sweep cursor skipped a stream");

  // A token waiting a whole interval is urgent
  logic [SWEEP_INTERVAL_W:0] waited;
  logic interval_changed;

  always_ff @(posedge clk) begin
    if (!rst_n || !sweep_valid || sweep_ready) begin
      waited <= '0;
      interval_changed <= 1'b0;
    end else begin
      waited <= waited + 1'b1;
      if (sweep_interval != interval_past) interval_changed <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && sweep_interval != '0 && !interval_changed &&
      sweep_interval == interval_past && waited >= (SWEEP_INTERVAL_W + 1)'(sweep_interval) |->
      sweep_urgent)
  else $error("nat_power: sweep token waited a whole interval without turning urgent");

  // Visits taken
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  logic accept;
  logic interval_checked;

  assign accept = sweep_valid && sweep_ready;
  assign interval_checked = sweep_interval >= SWEEP_INTERVAL_MIN;

  // Due cycles of the pending visits
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned VISIT_DEPTH = 4;
  localparam int unsigned VISIT_INDEX_W = $clog2(VISIT_DEPTH);
  localparam int unsigned VISIT_COUNT_W = VISIT_INDEX_W + 1;
  // A visit turns urgent one cycle after the next falls due, then waits at
  // most nine cycles for its stream's last token to leave the pipeline and
  // for an even cycle
  localparam int unsigned VISIT_LATE_MAX = 10;

  logic [CYCLE_W-1:0] cycle;
  logic [VISIT_DEPTH-1:0][CYCLE_W-1:0] visit_due;
  logic [VISIT_DEPTH-1:0] visit_stable;
  logic [VISIT_INDEX_W-1:0] visit_head;
  logic [VISIT_INDEX_W-1:0] visit_tail;
  logic [VISIT_COUNT_W-1:0] visit_count;
  logic visit_push;
  logic visit_pop;
  logic interval_steady;
  logic [CYCLE_W-1:0] visit_delay;
  logic [CYCLE_W-1:0] visit_delay_max;

  // The power unit keeps at most three visits and drops a fourth, so the
  // list does the same to stay in step after a loss has been reported.
  assign visit_pop = accept && (visit_count != '0);
  assign visit_push = due && !(visit_count == VISIT_COUNT_W'(PENDING_MAX) && !visit_pop);
  assign visit_tail = visit_head + visit_count[VISIT_INDEX_W-1:0];
  assign interval_steady = (sweep_interval == interval_past);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      visit_head <= '0;
      visit_count <= '0;
      visit_stable <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      visit_head <= visit_head + VISIT_INDEX_W'(visit_pop);
      visit_count <= visit_count + VISIT_COUNT_W'(visit_push) - VISIT_COUNT_W'(visit_pop);
      if (!interval_steady) visit_stable <= '0;
      if (visit_push) visit_stable[visit_tail] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (visit_push) visit_due[visit_tail] <= cycle;
  end

  // The design's count against our own, and no visit lost
  assert property (@(posedge clk) disable iff (!rst_n)
      pending == visit_count[PENDING_W-1:0] && sweep_valid == (visit_count != '0))
  else $error("nat_power: pending visits differ from the visits fallen due and not taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      interval_checked |-> !(due && visit_count == VISIT_COUNT_W'(PENDING_MAX) && !accept))
  else $error("nat_power: sweep visit lost, three were pending");

  // Visit delay bound
  assign visit_delay = cycle - visit_due[visit_head];
  assign visit_delay_max = CYCLE_W'(sweep_interval) + CYCLE_W'(VISIT_LATE_MAX);

  assert property (@(posedge clk) disable iff (!rst_n)
      visit_pop && interval_checked && interval_steady && visit_stable[visit_head] |->
      visit_delay <= visit_delay_max)
  else $error("nat_power: sweep visit taken %0d cycles after falling due", $sampled(visit_delay));

endmodule

bind nat_power nat_power_checker #(
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_GROUPS (NUM_GROUPS)
) u_nat_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .local_time(local_time),
    .now(power.now),
    .now_epoch(power.now_epoch),
    .gate_force(power.gate_force),
    .gate_enable(power.gate_enable),
    .gate_test(power.gate_test),
    .sweep_interval(power.sweep_interval),
    .sweep_valid(sweep.valid),
    .sweep_ready(sweep.ready),
    .sweep_urgent(sweep.urgent),
    .sweep_stream(sweep.stream),
    .sweep_group(sweep.group),
    .due(due),
    .pending(pending)
);
