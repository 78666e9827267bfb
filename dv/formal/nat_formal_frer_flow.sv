// Formal harness of the FRER descriptor flow: ingress, sweeper, both recovery
// pipelines and the output, wired as the top wires them
//
// The register unit is replaced by free inputs under its interface rules, so a
// function is configured by one command instead of a chain of APB transfers.
// Each admitted descriptor carries its admission number as its buffer, so the
// flow checker sees every transfer by value as well as by position.
module nat_formal_frer_flow #(
    parameter int unsigned NUM_FUNCTIONS = 2,
    parameter int unsigned SEQUENCE_W = 4,
    parameter int unsigned MAINTENANCE_SHARE = 3,
    parameter int unsigned HISTORY_LENGTH = 4,
    // Output that the fill cover fills, 1 for release
    parameter bit FILL_RELEASE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input nat_frer_pkg::timestamp_t local_time,

    // Relay
    input logic in_valid,
    input logic [SEQUENCE_W-1:0] in_sequence,
    input logic in_sequence_valid,
    input logic in_member,
    input logic in_member_valid,
    input logic in_compound,
    input logic in_compound_valid,

    // Outputs
    input logic pass_ready,
    input logic release_ready,

    // Register side
    input logic command_valid,
    input nat_frer_pkg::op_e command_op,
    input nat_frer_pkg::table_e command_table,
    input logic command_index,
    input nat_frer_pkg::config_t stage,
    input nat_frer_pkg::tick_period_t tick_period
);

  import nat_frer_pkg::*;

  // Latent periods at or above this many ticks pass the register unit's check
  // at every tick period
  localparam period_t LATENT_PERIOD_MIN = period_t'((SWEEP_WORST_NS + TICK_PERIOD_MIN - 1)
      / TICK_PERIOD_MIN);

  // Local time moves by less than a third of the shortest tick period a cycle
  localparam timestamp_t TIME_STEP_LIMIT = (timestamp_t'(TICK_PERIOD_MIN) << TIME_FRAC_W) / 3;

  nat_frer_token_if member_tokens ();
  nat_frer_token_if compound_tokens ();
  nat_frer_token_if verdicts ();
  nat_frer_sweep_if sweeps ();
  nat_frer_command_if commands ();
  nat_frer_table_if member_table ();
  nat_frer_table_if compound_table ();
  nat_frer_event_if member_events ();
  nat_frer_event_if compound_events ();
  nat_frer_timer_if timer ();
  nat_frer_payload_if payloads ();
  nat_frer_count_if counts ();

  // Relay descriptor, numbered by admission
  logic in_ready;
  payload_t in_payload;
  buffer_t admitted;

  always_comb begin
    in_payload = '0;
    in_payload.buffer = admitted;
    in_payload.sequence_number = sequence_t'(in_sequence);
    in_payload.sequence_valid = in_sequence_valid;
    in_payload.member = member_t'(in_member);
    in_payload.member_valid = in_member_valid;
    in_payload.compound = compound_t'(in_compound);
    in_payload.compound_valid = in_compound_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) admitted <= '0;
    else if (in_valid && in_ready) admitted <= admitted + 1'b1;
  end

  // Register unit
  config_t member_settings;

  always_comb begin
    member_settings = '0;
    member_settings.enable = stage.enable;
    member_settings.algorithm = stage.algorithm;
    member_settings.take_no_sequence = stage.take_no_sequence;
    member_settings.history_length = stage.history_length;
    member_settings.reset_period = stage.reset_period;
  end

  assign commands.valid = command_valid;
  assign commands.op = command_op;
  assign commands.table_select = command_table;
  assign commands.index = member_t'(command_index);
  assign member_table.settings = member_settings;
  assign compound_table.settings = stage;
  assign timer.tick_period = tick_period;

  // The event and count sides only feed registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic events_seen;
  logic counts_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign events_seen = compound_events.valid || member_events.valid;
  assign counts_seen = counts.accepted || counts.passed || counts.released || counts.bypassed;

  // Units
  logic pass_valid;
  payload_t pass_payload;
  logic release_valid;
  buffer_t release_buffer;
  reason_e release_reason;

  nat_frer_ingress #(
      .NUM_COMPOUNDS(NUM_FUNCTIONS),
      .MAINTENANCE_SHARE(MAINTENANCE_SHARE)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_payload(in_payload),
      .sweeps(sweeps.ingress),
      .commands(commands.ingress),
      .timer(timer.user),
      .tokens(member_tokens.source),
      .payloads(payloads.ingress),
      .counts(counts.ingress)
  );

  nat_frer_recover #(
      .INDIVIDUAL(1'b1),
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .SEQUENCE_W(SEQUENCE_W)
  ) u_member (
      .clk(clk),
      .rst_n(rst_n),
      .upstream(member_tokens.sink),
      .downstream(compound_tokens.source),
      .functions(member_table.recover),
      .events(member_events.recover)
  );

  nat_frer_recover #(
      .INDIVIDUAL(1'b0),
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .SEQUENCE_W(SEQUENCE_W)
  ) u_compound (
      .clk(clk),
      .rst_n(rst_n),
      .upstream(compound_tokens.sink),
      .downstream(verdicts.source),
      .functions(compound_table.recover),
      .events(compound_events.recover)
  );

  nat_frer_sweep #(
      .NUM_MEMBERS(NUM_FUNCTIONS)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
      .timer(timer.sweep),
      .sweeps(sweeps.sweep)
  );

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

  // The flow checker, bound into the top in simulation
  nat_frer_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_buffer(in_payload.buffer),
      .token_valid(member_tokens.valid),
      .token_frame(member_tokens.token.frame),
      .verdict_valid(verdicts.valid),
      .verdict_frame(verdicts.token.frame),
      .verdict_discard(verdicts.result.discard),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_buffer(pass_payload.buffer),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer)
  );

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Last cycle's inputs, and the command between its transfer and its done
  logic in_stalled;
  payload_t in_payload_last;
  timestamp_t time_last;
  logic command_stalled;
  op_e command_op_last;
  table_e command_table_last;
  logic command_index_last;
  logic command_pending;
  logic stage_held;
  config_t stage_last;
  logic done;

  assign done = member_table.done || compound_table.done;

  always_ff @(posedge clk) begin
    in_stalled <= rst_n && in_valid && !in_ready;
    in_payload_last <= in_payload;
    time_last <= local_time;
    command_stalled <= rst_n && command_valid && !commands.ready;
    command_op_last <= command_op;
    command_table_last <= command_table;
    command_index_last <= command_index;
    stage_held <= rst_n && (command_valid || command_pending) && !done;
    stage_last <= stage;
    if (!rst_n) command_pending <= 1'b0;
    else if (command_valid && commands.ready) command_pending <= 1'b1;
    else if (done) command_pending <= 1'b0;
  end

  // Input rules
  always_comb begin
    if (initial_cycle)
      assume (!rst_n);
      else assume (rst_n);

    // Local time steps forward, well inside a tick period
    if (!initial_cycle) assume ((local_time - time_last) < TIME_STEP_LIMIT);

    // Relay: held until taken
    if (in_stalled) assume (in_valid && in_payload == in_payload_last);

    // Tick period in range
    assume (tick_period >= TICK_PERIOD_MIN && tick_period <= TICK_PERIOD_MAX);

    // Commands: one at a time, after initialization, held until taken
    if (command_valid) begin
      assume (!command_pending && !timer.init_busy);
      assume (command_op inside {OP_CONFIG, OP_RESET, OP_CLEAR, OP_READ});
    end
    if (command_stalled) begin
      assume (command_valid && command_op == command_op_last);
      assume (command_table == command_table_last && command_index == command_index_last);
    end

    // Staged configuration: the proof's history length, and the checks the
    // register unit makes before it issues a config command
    if (stage_held) assume (stage == stage_last);
    assume (stage.history_length == history_length_t'(HISTORY_LENGTH));
    if (command_valid && command_op == OP_CONFIG && stage.enable) begin
      assume (stage.reset_period != '0);
      if (command_table == TABLE_COMPOUND && stage.latent_enable) begin
        assume (stage.paths >= PATHS_MIN && stage.paths <= PATHS_MAX);
        assume (stage.latent_test_period >= LATENT_PERIOD_MIN);
        assume (stage.latent_reset_period >= LATENT_PERIOD_MIN);
      end
    end
  end

`ifdef NAT_FORMAL_COVER
  // The latency case behind a maintenance slot, the longest one
  logic pass_pop;
  logic release_pop;

  assign pass_pop = pass_valid && pass_ready;
  assign release_pop = release_valid && release_ready;

  always_comb begin
    if (rst_n) begin
      c_latency_longest :
      cover ((pass_pop && u_checker.pass_oldest.pass_timed && u_checker.pass_oldest.age >= 5'd15)
          || (release_pop && u_checker.release_oldest.release_timed
          && u_checker.release_oldest.age >= 5'd15));
    end
  end
`endif

`ifdef NAT_FORMAL_FILL
  // Filling an output takes 16 descriptors, the last ones one at a time as the
  // reservations run out, far beyond the proofs. So this cover runs with one
  // member function configured first, local time held, both outputs stalled,
  // and every frame either a tagless copy of that function, which it discards,
  // or a copy without a handle, which passes.
  logic configured;

  always_ff @(posedge clk) begin
    if (!rst_n) configured <= 1'b0;
    else if (member_table.done) configured <= 1'b1;
  end

  always_comb begin
    if (!initial_cycle) assume (local_time == time_last);
    assume (!pass_ready && !release_ready);
    assume (tick_period == TICK_PERIOD_MIN);
    assume (command_valid == (rst_n && !timer.init_busy && !configured && !command_pending));
    assume (command_op == OP_CONFIG && command_table == TABLE_MEMBER && !command_index);
    assume (stage.enable && !stage.take_no_sequence && stage.reset_period == '1);
    assume (in_valid == configured);
    assume (!in_sequence_valid && !in_compound_valid && !in_member);
    assume (in_member_valid == FILL_RELEASE);
  end
`endif

endmodule
