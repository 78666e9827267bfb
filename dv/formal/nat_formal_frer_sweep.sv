// Formal harness of the FRER ingress and sweeper under saturated ingress
//
// The relay offers a descriptor in every cycle. The two recovery pipelines are a
// ten-cycle delay with a free verdict, and the result output returns credits and
// pops payloads from free output readies. Commands arrive freely and are held
// until taken. The properties are those of the bound ingress and sweep checkers.
module nat_formal_frer_sweep #(
    parameter int unsigned NUM_MEMBERS = 2,
    parameter int unsigned NUM_COMPOUNDS = 2,
    parameter int unsigned MAINTENANCE_SHARE = 4,
    // Member and compound pipelines, five cycles each from token to verdict
    localparam int unsigned VERDICT_DELAY = 10
) (
    input logic clk,
    input logic rst_n,
    input nat_frer_pkg::timestamp_t local_time,
    input nat_frer_pkg::tick_period_t tick_period,
    input nat_frer_pkg::payload_t in_payload,
    input logic command_valid,
    input nat_frer_pkg::op_e command_op,
    input nat_frer_pkg::table_e command_table,
    input nat_frer_pkg::member_t command_index,
    input nat_frer_pkg::result_t verdict_result,
    input logic pass_ready,
    input logic release_ready
);

  import nat_frer_pkg::*;

  // Longest wait for a sweep: a slot every second cycle, one slot in
  // MAINTENANCE_SHARE for maintenance and every second one of those for a sweep.
  // A function waits one lap of NUM_MEMBERS sweeps.
  localparam int unsigned SWEEP_GAP = 4 * MAINTENANCE_SHARE;
  localparam int unsigned VISIT_BOUND = NUM_MEMBERS * SWEEP_GAP;
  localparam int unsigned AGE_W = $clog2(VISIT_BOUND + 2);

  logic in_ready;
  logic pass_valid;
  logic release_valid;
  payload_t pass_payload;
  buffer_t release_buffer;
  reason_e release_reason;

  nat_frer_token_if tokens ();
  nat_frer_token_if verdicts ();
  nat_frer_sweep_if sweeps ();
  nat_frer_command_if commands ();
  nat_frer_timer_if timer ();
  nat_frer_payload_if payloads ();
  nat_frer_count_if counts ();

  assign timer.tick_period = tick_period;
  assign commands.valid = command_valid;
  assign commands.op = command_op;
  assign commands.table_select = command_table;
  assign commands.index = command_index;

  nat_frer_ingress #(
      .NUM_COMPOUNDS(NUM_COMPOUNDS),
      .MAINTENANCE_SHARE(MAINTENANCE_SHARE)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_ready(in_ready),
      .in_payload(in_payload),
      .sweeps(sweeps.ingress),
      .commands(commands.ingress),
      .timer(timer.user),
      .tokens(tokens.source),
      .payloads(payloads.ingress),
      .counts(counts.ingress)
  );

  nat_frer_sweep #(
      .NUM_MEMBERS(NUM_MEMBERS)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
      .timer(timer.sweep),
      .sweeps(sweeps.sweep)
  );

  // The sweep checker's bound takes the share of the ingress above
  defparam u_sweep.u_sweep_checker.MAINTENANCE_SHARE = MAINTENANCE_SHARE;

  // Recovery pipelines
  logic   [VERDICT_DELAY-1:0] delay_valid;
  token_t [VERDICT_DELAY-1:0] delay_token;

  always_ff @(posedge clk) begin
    if (!rst_n) delay_valid <= '0;
    else delay_valid <= {delay_valid[VERDICT_DELAY-2:0], tokens.valid};
    delay_token <= {delay_token[VERDICT_DELAY-2:0], tokens.token};
  end

  assign verdicts.valid  = delay_valid[VERDICT_DELAY-1];
  assign verdicts.token  = delay_token[VERDICT_DELAY-1];
  assign verdicts.result = verdict_result;

  nat_frer_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .verdicts(verdicts.sink),
      .payloads(payloads.output_side),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_payload(pass_payload),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer),
      .release_reason(release_reason),
      .counts(counts.output_side)
  );

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Last cycles of the inputs
  timestamp_t time_last;
  timestamp_t time_earlier;
  timestamp_t time_earliest;
  logic command_stalled;
  op_e command_op_last;
  table_e command_table_last;
  member_t command_index_last;

  always_ff @(posedge clk) begin
    time_last <= local_time;
    time_earlier <= time_last;
    time_earliest <= time_earlier;
    command_stalled <= rst_n && command_valid && !commands.ready;
    command_op_last <= command_op;
    command_table_last <= command_table;
    command_index_last <= command_index;
  end

  // Input rules. Local time never moves back and advances by less than one tick
  // period in three cycles. A command is one of the four, names a function of its
  // table and is held until taken.
  timestamp_t period_time;

  assign period_time = timestamp_t'(tick_period) << TIME_FRAC_W;

  always_comb begin
    if (initial_cycle)
      assume (!rst_n);
      else assume (rst_n);
    assume (tick_period >= TICK_PERIOD_MIN && tick_period <= TICK_PERIOD_MAX);
    if (!initial_cycle) begin
      assume (local_time - time_last < period_time);
      assume (local_time - time_earliest < period_time);
    end
    if (command_valid) begin
      assume (command_op inside {OP_CONFIG, OP_RESET, OP_CLEAR, OP_READ});
      assume (32'(command_index) < (command_table == TABLE_MEMBER ? NUM_MEMBERS : NUM_COMPOUNDS));
    end
    if (command_stalled) begin
      assume (command_valid);
      assume (command_op == command_op_last);
      assume (command_table == command_table_last);
      assume (command_index == command_index_last);
    end
  end

`ifdef NAT_FORMAL_COVER
  // Frames accepted and not yet issued as frame tokens. A token in this cycle was
  // chosen in the cycle before, when the frames accepted up to then waited.
  logic [4:0] backlog;
  logic accepted_last;
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog <= '0;
      accepted_last <= 1'b0;
    end else begin
      backlog <= backlog + 5'(counts.accepted) - 5'(tokens.valid && tokens.token.frame);
      accepted_last <= counts.accepted;
    end
  end

  assign held = backlog - 5'(accepted_last) != '0;

  // Maintenance tokens after initialization, and whether a command waited
  logic sweep_token;
  logic command_token;
  logic command_waited;
  logic command_before;

  assign sweep_token = tokens.valid && tokens.token.member_op == OP_SWEEP;
  assign command_token = tokens.valid && !tokens.token.frame && !sweep_token
      && tokens.token.member_op != OP_INIT;

  always_ff @(posedge clk) begin
    command_waited <= command_valid;
    if (!rst_n) command_before <= 1'b0;
    else if (sweep_token || command_token) command_before <= command_token && held;
  end

  // Last visit of each function and of any function, from the request handshakes
  logic [AGE_W-1:0] cycle;
  logic [AGE_W-1:0] last_sweep;
  logic [AGE_W-1:0] last_visit[NUM_MEMBERS];
  logic swept_before[NUM_MEMBERS];
  logic visit;

  assign visit = sweeps.valid && sweeps.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      last_sweep <= '0;
      for (int index = 0; index < NUM_MEMBERS; index++) begin
        last_visit[index]   <= '0;
        swept_before[index] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1'b1;
      if (visit) begin
        last_sweep <= cycle;
        last_visit[sweeps.index] <= cycle;
        swept_before[sweeps.index] <= !sweeps.init;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // A maintenance slot taken while frames wait, which only the run limit gives
      cover (sweep_token && held);
      cover (command_token && held);

      // A command, then a sweep while the next command and frames wait
      cover (sweep_token && held && command_before && command_waited);

      // A sweep request taken four shares after the one before
      cover (visit && !sweeps.init && cycle - last_sweep == AGE_W'(SWEEP_GAP));

      // A function swept exactly at the bound, after its initialization and after
      // its last sweep
      cover (visit && !sweeps.init && !swept_before[sweeps.index]
          && cycle - last_visit[sweeps.index] == AGE_W'(VISIT_BOUND));
      cover (visit && swept_before[sweeps.index]
          && cycle - last_visit[sweeps.index] == AGE_W'(VISIT_BOUND));
    end
  end
`endif

endmodule
