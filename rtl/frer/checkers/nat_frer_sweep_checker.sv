// Assertions on the FRER timer and sweeper: tick timing, initialization, sweep order
module nat_frer_sweep_checker #(
    parameter int unsigned NUM_MEMBERS = nat_frer_pkg::NUM_MEMBERS,
    // The ingress's share, which a bind cannot pass here. Only a proof with a
    // smaller share sets it.
    parameter int unsigned MAINTENANCE_SHARE = nat_frer_pkg::MAINTENANCE_SHARE
) (
    input logic clk,
    input logic rst_n,
    input nat_frer_pkg::timestamp_t local_time,
    input nat_frer_pkg::tick_period_t tick_period,
    input nat_frer_pkg::tick_t tick,
    input logic init_busy,
    input logic sweep_valid,
    input logic sweep_ready,
    input logic sweep_init,
    input nat_frer_pkg::member_t sweep_index
);

  import nat_frer_pkg::*;

  // Reference timer in plain 48-bit arithmetic. It judges the sample of cycle
  // c in cycle c + 2 with the tick period of cycle c - 1, so its tick is one
  // higher from cycle c + 3 on, and a period written in cycle c counts from the
  // next sample. The first sample takes the period's reset value.
  timestamp_t sample_late;
  timestamp_t sample_later;
  tick_period_t period_late;
  tick_period_t period_later;
  tick_period_t period_latest;
  timestamp_t model_next;
  logic [1:0] age;
  logic model_fire;
  logic model_fired;
  logic rst_n_past;
  tick_t tick_past;

  always_ff @(posedge clk) begin
    sample_late  <= local_time;
    sample_later <= sample_late;
    period_late  <= tick_period;
    period_later <= period_late;
    period_latest <= period_later;
    rst_n_past   <= rst_n;
    tick_past    <= tick;
  end

  always_comb begin
    timestamp_t lead;
    lead = sample_later - model_next;
    model_fire = age == 2'd3 && !lead[TIME_W-1] && !model_fired;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
      model_fired <= 1'b0;
    end else begin
      if (age != 2'd3) age <= age + 1'b1;
      model_fired <= model_fire;
      if (age == 2'd2) begin
        model_next <= sample_later + (timestamp_t'(TICK_PERIOD_RESET) << TIME_FRAC_W);
      end else if (model_fire) begin
        model_next <= model_next + (timestamp_t'(period_latest) << TIME_FRAC_W);
      end
    end
  end

  // Expected request order
  logic expect_init;
  member_t expect_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_init  <= 1'b1;
      expect_index <= '0;
    end else if (sweep_valid && sweep_ready) begin
      if (32'(expect_index) == NUM_MEMBERS - 1) begin
        expect_init  <= 1'b0;
        expect_index <= '0;
      end else begin
        expect_index <= expect_index + 1'b1;
      end
    end
  end

  // Last cycle's request
  logic sweep_stalled;
  logic init_past;
  member_t index_past;

  always_ff @(posedge clk) begin
    sweep_stalled <= rst_n && sweep_valid && !sweep_ready;
    init_past <= sweep_init;
    index_past <= sweep_index;
  end

  // Cycle of each function's last visit, initialization or sweep, kept modulo
  // 2^VISIT_W. Requests go in index order, so the function the sweeper owes the
  // next visit has waited longest, and we check its age in every cycle.
  localparam int unsigned VISIT_BOUND = NUM_MEMBERS * 4 * MAINTENANCE_SHARE;
  localparam int unsigned VISIT_W = $clog2(VISIT_BOUND + 2);

  logic [VISIT_W-1:0] cycle;
  logic [VISIT_W-1:0] visited  [NUM_MEMBERS];
  logic [VISIT_W-1:0] owed_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      for (int index = 0; index < NUM_MEMBERS; index++) visited[index] <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (sweep_valid && sweep_ready) visited[sweep_index] <= cycle;
    end
  end

  assign owed_age = cycle - visited[expect_index];

  // Reset
  assert property (@(posedge clk)
      !(rst_n && !rst_n_past) || (tick == '0 && init_busy && !sweep_valid))
  else $error("nat_frer_sweep: timer or sweeper not reset");

  assert property (@(posedge clk) !(rst_n && rst_n_past) || sweep_valid)
  else $error("nat_frer_sweep: no request pending");

  // Tick
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n_past || (tick == tick_past || tick == tick_past + 1'b1))
  else $error("nat_frer_sweep: tick moved by more than one");

  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n_past || (tick == tick_past + tick_t'(model_fired)))
  else $error("nat_frer_sweep: tick differs from the reference timer");

  // Requests
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_stalled || (sweep_valid && sweep_init == init_past && sweep_index == index_past))
  else $error("nat_frer_sweep: stalled request withdrawn or changed");

  initialization_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy == expect_init && (!sweep_valid || sweep_init == expect_init))
  else $error("nat_frer_sweep: initialization flag differs from the requests accepted");

  request_order :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_valid || sweep_index == expect_index)
  else $error("nat_frer_sweep: request index out of order");

  index_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sweep_index) < NUM_MEMBERS)
  else $error("nat_frer_sweep: request index beyond the table");

  visit_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_valid || owed_age <= VISIT_W'(VISIT_BOUND))
  else $error("nat_frer_sweep: function %0d waited past the visit bound", expect_index);

endmodule

bind nat_frer_sweep nat_frer_sweep_checker #(
    .NUM_MEMBERS(NUM_MEMBERS)
) u_sweep_checker (
    .clk(clk),
    .rst_n(rst_n),
    .local_time(local_time),
    .tick_period(timer.tick_period),
    .tick(timer.tick),
    .init_busy(timer.init_busy),
    .sweep_valid(sweeps.valid),
    .sweep_ready(sweeps.ready),
    .sweep_init(sweeps.init),
    .sweep_index(sweeps.index)
);
