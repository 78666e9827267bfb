// Formal harness of one FRER recovery pipeline
//
// Tokens come from free inputs under the rules of the slot arbiter and the sweeper:
// at most one every second cycle, ticks that never decrease in token order, an
// initialization token for every row before anything else, and one command at a
// time with its configuration held until it completes. The properties are those of
// the bound recovery checker.
module nat_formal_frer_recover #(
    parameter bit INDIVIDUAL = 1'b1,
    parameter int unsigned NUM_FUNCTIONS = 2,
    parameter int unsigned SEQUENCE_W = 4,
    parameter int unsigned HISTORY_LENGTH = 4,
    localparam int unsigned INDEX_W = nat_frer_pkg::width_of(NUM_FUNCTIONS)
) (
    input logic clk,
    input logic rst_n,
    input logic token_valid,
    input nat_frer_pkg::op_e token_op,
    input logic [INDEX_W-1:0] token_index,
    input nat_frer_pkg::tick_t token_tick,
    input logic [SEQUENCE_W-1:0] token_number,
    input logic token_numbered,
    input nat_frer_pkg::result_t token_result,
    input nat_frer_pkg::config_t settings
);

  import nat_frer_pkg::*;

  nat_frer_token_if upstream ();
  nat_frer_token_if downstream ();
  nat_frer_table_if functions ();
  nat_frer_event_if events ();

  token_t token;

  always_comb begin
    token = '0;
    token.frame = token_op == OP_FRAME;
    token.tick = token_tick;
    token.sequence_number = sequence_t'(token_number);
    token.sequence_valid = token_numbered;
    if (INDIVIDUAL) begin
      token.member_op = token_op;
      token.member = member_t'(token_index);
    end else begin
      token.compound_op = token_op;
      token.compound = compound_t'(token_index);
    end
  end

  assign upstream.valid = token_valid;
  assign upstream.token = token;
  assign upstream.result = token_result;
  assign functions.settings = settings;

  nat_frer_recover #(
      .INDIVIDUAL(INDIVIDUAL),
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .SEQUENCE_W(SEQUENCE_W)
  ) u_recover (
      .clk(clk),
      .rst_n(rst_n),
      .upstream(upstream),
      .downstream(downstream),
      .functions(functions),
      .events(events)
  );

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Input history: the last token, the next row to initialize, the command in flight
  logic valid_last;
  logic ticked;
  tick_t tick_last;
  logic [INDEX_W:0] initialized;
  logic command_open;
  config_t settings_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_last <= 1'b0;
      ticked <= 1'b0;
      initialized <= '0;
      command_open <= 1'b0;
    end else begin
      valid_last <= token_valid;
      if (token_valid) begin
        ticked <= 1'b1;
        tick_last <= token_tick;
      end
      if (token_valid && token_op == OP_INIT) initialized <= initialized + 1'b1;
      if (functions.done) command_open <= 1'b0;
      if (token_valid && token_op inside {OP_CONFIG, OP_RESET, OP_CLEAR, OP_READ}) begin
        command_open <= 1'b1;
      end
    end
    settings_last <= settings;
  end

  // Input rules
  always_comb begin
    if (initial_cycle)
      assume (!rst_n);
      else assume (rst_n);

    // Slots
    if (token_valid) assume (!valid_last);

    // Initialization of every row in order, and never again
    if (token_valid && initialized < (INDEX_W + 1)'(NUM_FUNCTIONS)) begin
      assume (token_op == OP_INIT && {1'b0, token_index} == initialized);
    end
    if (token_valid && initialized == (INDEX_W + 1)'(NUM_FUNCTIONS)) assume (token_op != OP_INIT);

    // Ticks never decrease, modulo 2^22
    if (token_valid && ticked) assume (tick_reached(token_tick, tick_last));

    // One command at a time, its configuration held until done
    if (token_valid && token_op inside {OP_CONFIG, OP_RESET, OP_CLEAR, OP_READ}) begin
      assume (!command_open);
    end
    if (command_open) assume (settings == settings_last);

    // Configurations the registers accept
    assume (settings.history_length == history_length_t'(HISTORY_LENGTH));
    assume (settings.reset_period != '0);
    if (settings.latent_enable) begin
      assume (settings.paths >= PATHS_MIN && settings.paths <= PATHS_MAX);
      assume (settings.latent_test_period != '0 && settings.latent_reset_period != '0);
    end

    // Results: the ingress sends none, and the member table sets a discard of its own
    if (INDIVIDUAL || token_op != OP_FRAME)
      assume (token_result == '0);
      else if (token_result.discard)
        assume (token_result.touched && token_result.reason == REASON_MEMBER);
        else assume (token_result.reason == REASON_DUPLICATE);
  end

endmodule
