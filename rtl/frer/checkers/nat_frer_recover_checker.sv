// Assertions on a FRER recovery pipeline: RAM port, token timing, forwarding, row updates
// and the sequence-number window
//
// Every property is a single clocked expression, so the recovery proofs take these
// assertions as they stand. The checker keeps the row each token wrote back and, for
// every function, its own window of the sequence numbers passed since the last reset.
module nat_frer_recover_checker #(
    parameter bit INDIVIDUAL = 1'b1,
    parameter int unsigned NUM_FUNCTIONS = nat_frer_pkg::NUM_MEMBERS,
    parameter int unsigned SEQUENCE_W = nat_frer_pkg::SEQUENCE_W,
    localparam int unsigned INDEX_W = nat_frer_pkg::width_of(NUM_FUNCTIONS),
    localparam int unsigned RAM_W = INDIVIDUAL ? nat_frer_pkg::MEMBER_ROW_W : nat_frer_pkg::ROW_W
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic upstream_valid,
    input nat_frer_pkg::token_t upstream_token,
    input nat_frer_pkg::result_t upstream_result,
    input logic downstream_valid,
    input nat_frer_pkg::token_t downstream_token,
    input nat_frer_pkg::result_t downstream_result,
    input nat_frer_pkg::config_t settings,
    input logic done,
    input nat_frer_pkg::row_t done_row,
    input logic event_valid,
    input nat_frer_pkg::event_t latent_event,

    // RAM requests and the RAM's own port
    input logic ram_read,
    input logic ram_write,
    input logic defer,
    input logic ram_select,
    input logic ram_write_enable,
    input logic [INDEX_W-1:0] ram_address,
    input logic [RAM_W-1:0] ram_write_data,

    // Rows as each stage sees them
    input logic c1_valid,
    input logic c1_near,
    input logic c1_middle,
    input logic c1_far,
    input nat_frer_pkg::row_t read_row,
    input logic c2_valid,
    input nat_frer_pkg::row_t standing_row,
    input logic c3_valid,
    input nat_frer_pkg::row_t base_row,
    input nat_frer_pkg::counter_t c3_base,
    input logic c4_valid,
    input nat_frer_pkg::op_e c4_op,
    input logic [INDEX_W-1:0] c4_index,
    input logic w_valid,
    input nat_frer_pkg::op_e w_op,
    input logic [INDEX_W-1:0] w_index,
    input nat_frer_pkg::row_t w_row
);

  import nat_frer_pkg::*;
  import nat_frer_recover_pkg::*;

  localparam int unsigned LATENCY = 5;
  localparam int unsigned BEHIND = 4;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SEQUENCE_W-1:0] number_t;

  function automatic logic is_command(op_e op);
    return op == OP_CONFIG || op == OP_RESET || op == OP_CLEAR || op == OP_READ;
  endfunction

  function automatic logic reads(op_e op);
    return op != OP_NONE && op != OP_INIT;
  endfunction

  function automatic counters_t counted_reset(counters_t counters, logic reset);
    counters_t result;
    result = counters;
    result.resets = counters.resets + COUNTER_W'(reset);
    return result;
  endfunction

  // Configuration as the table keeps it
  function automatic config_t kept(config_t written);
    config_t result;
    result = written;
    if (INDIVIDUAL) begin
      result.latent_enable = 1'b0;
      result.paths = '0;
      result.latent_difference = '0;
      result.latent_test_period = '0;
      result.latent_reset_period = '0;
    end
    return result;
  endfunction

  function automatic row_t kept_row(row_t row);
    return INDIVIDUAL ? member_row_unpack(member_row_pack(row)) : row;
  endfunction

  function automatic logic [RAM_W-1:0] stored(row_t row);
    return INDIVIDUAL ? RAM_W'(member_row_pack(row)) : RAM_W'(row);
  endfunction

  // This table's operation and function for an upstream token
  op_e arriving_op;
  index_t arriving_index;

  always_comb begin
    arriving_op = INDIVIDUAL ? upstream_token.member_op : upstream_token.compound_op;
    if (arriving_op == OP_FRAME && upstream_result.discard) arriving_op = OP_NONE;
    arriving_index = INDIVIDUAL ? index_t'(32'(upstream_token.member) % NUM_FUNCTIONS) :
        index_t'(32'(upstream_token.compound) % NUM_FUNCTIONS);
  end

  // Tokens of the last five cycles
  logic [LATENCY-1:0] sent_valid;
  token_t sent_token[LATENCY];
  result_t sent_result[LATENCY];
  op_e sent_op[LATENCY];
  index_t sent_index[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) sent_valid <= '0;
    else sent_valid <= {sent_valid[LATENCY-2:0], upstream_valid};
  end

  always_ff @(posedge clk) begin
    sent_token[0] <= upstream_token;
    sent_result[0] <= upstream_result;
    sent_op[0] <= arriving_op;
    sent_index[0] <= arriving_index;
    for (int k = 1; k < LATENCY; k++) begin
      sent_token[k] <= sent_token[k-1];
      sent_result[k] <= sent_result[k-1];
      sent_op[k] <= sent_op[k-1];
      sent_index[k] <= sent_index[k-1];
    end
  end

  // The token now in W, as it entered
  token_t entered_token;
  result_t entered_result;
  op_e entered_op;
  index_t entered_index;

  assign entered_token = sent_token[LATENCY-1];
  assign entered_result = sent_result[LATENCY-1];
  assign entered_op = sent_op[LATENCY-1];
  assign entered_index = sent_index[LATENCY-1];

  // Rows last written back, by function
  row_t written[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] known;
  logic retire;

  assign retire = w_valid && w_op != OP_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n) known <= '0;
    else if (retire) known[w_index] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (retire) written[w_index] <= w_row;
  end

  row_t written_c4;
  row_t written_w;

  assign written_c4 = written[c4_index];
  assign written_w  = written[w_index];

  // Row each token starts from, as it leaves C1 (configuration and state), C2
  // (counters) and C3 (latent base and flag, and the base of the latent test)
  row_t start_c3;
  row_t start_c4;
  row_t start_w;
  counter_t start_base;

  always_ff @(posedge clk) begin
    if (c2_valid) start_c3 <= standing_row;
    if (c3_valid) start_c4 <= forward(start_c3, base_row, LATENT_FIELDS);
    if (c3_valid) start_base <= c3_base;
    if (c4_valid) start_w <= start_c4;
  end

  // The C2 view keeps the C1 configuration and state
  row_t read_row_past;

  always_ff @(posedge clk) begin
    if (c1_valid) read_row_past <= read_row;
  end

  // The same token on its own: the stage logic applied to the row its function
  // last wrote, with no pipeline in between
  row_t alone_start;
  finding_t alone_finding;
  row_t alone_updated;
  row_t alone_kept;
  result_t alone_result;
  increment_t alone_increment;
  latent_t alone_latent;
  paths_t alone_paths;
  counter_t alone_balance;
  counter_t alone_difference;
  logic alone_exceeded;
  counters_t alone_counted;
  logic alone_event;
  row_t alone_row;

  assign alone_start = (w_op == OP_INIT) ? unconfigured_row() : written_w;

  nat_frer_recover_classify #(
      .INDIVIDUAL(INDIVIDUAL),
      .SEQUENCE_W(SEQUENCE_W)
  ) u_alone_classify (
      .op(w_op),
      .tick(downstream_token.tick),
      .number(downstream_token.sequence_number[SEQUENCE_W-1:0]),
      .enable(alone_start.settings.enable),
      .latent_enable(alone_start.settings.latent_enable),
      .history_length(alone_start.settings.history_length),
      .reset_period(alone_start.settings.reset_period),
      .recovery(alone_start.state.recovery_sequence[SEQUENCE_W-1:0]),
      .take_any(alone_start.state.take_any),
      .restart_tick(alone_start.state.restart_tick),
      .test_deadline(alone_start.state.test_deadline),
      .reset_deadline(alone_start.state.reset_deadline),
      .finding(alone_finding)
  );

  nat_frer_recover_update #(
      .INDIVIDUAL(INDIVIDUAL)
  ) u_alone_update (
      .op(w_op),
      .tick(downstream_token.tick),
      .sequence_number(downstream_token.sequence_number),
      .sequence_valid(downstream_token.sequence_valid),
      .result(entered_result),
      .row(alone_start),
      .finding(alone_finding),
      .settings(settings),
      .next_row(alone_updated),
      .next_result(alone_result),
      .increment(alone_increment),
      .latent(alone_latent),
      .paths(alone_paths)
  );

  assign alone_kept = kept_row(alone_updated);

  nat_frer_recover_latent u_alone_latent (
      .passed(alone_start.counters.passed),
      .discarded(alone_start.counters.discarded),
      .paths(alone_paths),
      .balance(alone_balance),
      .base(alone_kept.state.latent_base),
      .held_balance(alone_balance),
      .difference(alone_difference),
      .held_difference(alone_difference),
      .limit(alone_kept.settings.latent_difference),
      .exceeded(alone_exceeded)
  );

  nat_frer_recover_count u_alone_count (
      .counters(alone_kept.counters),
      .increment(alone_increment),
      .next_counters(alone_counted)
  );

  assign alone_event = alone_latent.test && alone_exceeded;

  always_comb begin
    alone_row = alone_kept;
    alone_row.counters = alone_counted;
    if (alone_latent.rebase) alone_row.state.latent_base = alone_balance;
    if (alone_event) alone_row.state.latent_error = 1'b1;
    if (alone_latent.setup) alone_row.state.latent_error = 1'b0;
    if (alone_latent.clear) begin
      alone_row.state.latent_base  = '0;
      alone_row.state.latent_error = 1'b0;
    end
    alone_row = kept_row(alone_row);
  end

  // RAM port: the read a token needs in its R cycle, and the write of every row
  // retired in W, in its own cycle or, behind such a read, in the next
  logic   needs_read;
  logic   ram_writes;
  logic   written_now;
  logic   owed;
  index_t owed_index;
  row_t   written_owed;
  logic   defer_last;

  assign needs_read   = upstream_valid && reads(arriving_op);
  assign ram_writes   = ram_select && ram_write_enable;
  assign written_now  = ram_writes && ram_address == w_index;
  assign written_owed = written[owed_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 1'b0;
      defer_last <= 1'b0;
    end else begin
      owed <= retire && !written_now;
      defer_last <= defer;
    end
    owed_index <= w_index;
  end

  ram_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("nat_frer_recover: RAM read and write in one cycle");

  ram_read_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      needs_read == (ram_select && !ram_write_enable)
      && (!needs_read || ram_address == arriving_index))
  else $error("nat_frer_recover: RAM read missing, extra or of another row");

  ram_write_waits_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(retire && !written_now) || needs_read)
  else $error("nat_frer_recover: row write held back with no read in its cycle");

  ram_write_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !owed || (ram_writes && ram_address == owed_index))
  else $error("nat_frer_recover: held row not written in the next cycle");

  ram_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ram_writes || (retire && ram_address == w_index) || (owed && ram_address == owed_index))
  else $error("nat_frer_recover: RAM write of no retired row");

  ram_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_writes || ram_write_data == stored(
      owed ? written_owed : w_row
  ))
  else $error("nat_frer_recover: RAM write data differs from the retired row");

  defer_with_c4_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !defer || !c4_valid)
  else $error("nat_frer_recover: a token reached C4 while W held its row");

  // Token timing
  tokens_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(upstream_valid && sent_valid[0]))
  else $error("nat_frer_recover: tokens less than two cycles apart");

  downstream_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) downstream_valid == sent_valid[LATENCY-1])
  else $error("nat_frer_recover: downstream token not five cycles after its upstream one");

  token_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      !downstream_valid || (downstream_token == entered_token
      && w_op == entered_op && (w_op == OP_NONE || w_index == entered_index)))
  else $error("nat_frer_recover: token changed in the pipeline");

  // Results
  result_of_other_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(downstream_valid && w_op != OP_FRAME) || downstream_result == entered_result)
  else $error("nat_frer_recover: result of a token that is no frame here changed");

  result_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !downstream_valid || ((downstream_result.touched || !entered_result.touched)
      && (downstream_result.discard || !entered_result.discard)))
  else $error("nat_frer_recover: touched or discard cleared");

  result_touched :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(downstream_valid && w_op == OP_FRAME)
      || downstream_result.touched == (entered_result.touched || start_w.settings.enable))
  else $error("nat_frer_recover: touched differs from the function's enable");

  result_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(downstream_valid && w_op == OP_FRAME && downstream_result.discard)
      || (downstream_result.reason == REASON_MEMBER) == INDIVIDUAL)
  else $error("nat_frer_recover: discard reason of the other table");

  // Completion and events
  done_of_command :
  assert property (@(posedge clk) disable iff (!rst_n) done == (downstream_valid && is_command(
      w_op
  )))
  else $error("nat_frer_recover: done without a command, or a command without done");

  done_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) !done || done_row == w_row)
  else $error("nat_frer_recover: done row differs from the row written");

  if (INDIVIDUAL) begin : g_member_events
    event_of_member :
    assert property (@(posedge clk) disable iff (!rst_n) !event_valid)
    else $error("nat_frer_recover: event from the member table");
  end else begin : g_compound_events
    event_of_command :
    assert property (@(posedge clk) disable iff (!rst_n)
        !event_valid || (downstream_valid && (w_op == OP_FRAME || w_op == OP_SWEEP)))
    else $error("nat_frer_recover: event from a command");
  end

  event_names :
  assert property (@(posedge clk) disable iff (!rst_n)
      !event_valid || (latent_event.index == compound_t'(w_index)
      && latent_event.deadline == start_w.state.test_deadline))
  else $error("nat_frer_recover: event names another function or deadline");

  // Forwarding: every token starts from the row the last token of its function
  // wrote, in every field each stage takes, and no token reads a row that no
  // token has written since reset
  start_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(c4_valid && reads(
      c4_op
  )) || (known[c4_index] && start_c4 == written_c4 && start_base == written_c4.state.latent_base))
  else $error("nat_frer_recover: row differs from the one the older token wrote");

  state_held_c1_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !c3_valid || (start_c3 & STATE_FIELDS) == (read_row_past & STATE_FIELDS))
  else $error("nat_frer_recover: configuration or state changed between C1 and C2");

  // The pipeline equals one token at a time: row, verdict and event
  row_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !retire || ((w_op == OP_INIT || known[w_index]) && w_row == alone_row))
  else $error("nat_frer_recover: row differs from the update of the token on its own");

  result_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !retire || downstream_result == alone_result)
  else $error("nat_frer_recover: verdict differs from the one of the token on its own");

  event_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !retire || (event_valid == (!INDIVIDUAL && alone_event)
      && (!event_valid || latent_event.deadline == alone_latent.deadline)))
  else $error("nat_frer_recover: latent event differs from the one of the token on its own");

  // Row updates, one token at a time, against the specification
  init_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_valid && w_op == OP_INIT) || w_row == unconfigured_row())
  else $error("nat_frer_recover: initialization wrote another row");

  unchanged_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_valid && (w_op == OP_READ || (w_op == OP_FRAME && !start_w.settings.enable)))
      || w_row == start_w)
  else $error("nat_frer_recover: read or frame of a disabled function changed the row");

  settings_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_valid && reads(
      w_op
  )) || w_row.settings == (w_op == OP_CONFIG ? kept(
      settings
  ) : start_w.settings))
  else $error("nat_frer_recover: configuration differs from the written or the old one");

  command_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_valid && (w_op == OP_CONFIG || w_op == OP_RESET))
      || w_row.counters == counted_reset(
      start_w.counters, w_op == OP_RESET
  ))
  else $error("nat_frer_recover: config or reset changed the counters");

  clear_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_valid && w_op == OP_CLEAR) || (w_row.counters == '0 && w_row.state.latent_base == '0
      && !w_row.state.latent_error && w_row.state == forward(
      start_w, '0, LATENT_FIELDS
  ).state))
  else $error("nat_frer_recover: clear differs");

  reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_valid && w_op == OP_RESET) || (w_row.state.recovery_sequence == SEQUENCE_RESET
      && w_row.state.history == '0 && w_row.state.take_any))
  else $error("nat_frer_recover: reset left the function out of its reset state");

  frame_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_valid && w_op == OP_FRAME && start_w.settings.enable)
      || ((w_row.counters.passed - start_w.counters.passed)
      + (w_row.counters.discarded - start_w.counters.discarded) == 32'd1
      && (w_row.counters.discarded != start_w.counters.discarded) == downstream_result.discard))
  else $error("nat_frer_recover: frame not counted once, as passed or as discarded");

  lost_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_valid && reads(
      w_op
  ) && w_op != OP_CLEAR) || w_row.counters.lost - start_w.counters.lost < COUNTER_W'(HISTORY_W))
  else $error("nat_frer_recover: lost count moved by a whole window or more");

  if (INDIVIDUAL) begin : g_member_row
    member_row_lean :
    assert property (@(posedge clk) disable iff (!rst_n) !w_valid || w_row == member_row_unpack(
        member_row_pack(w_row)
    ))
    else $error("nat_frer_recover: member row holds latent fields");
  end

  // Window of each function, kept from the tokens alone. A reset, a timeout, an
  // enable and every configuration write start a new window, because a rewrite
  // may pass one more copy of an older frame. The window holds the numbers passed
  // since then: up to the history length back from the highest for the vector
  // algorithm, and the last one for the match algorithm. The timeout follows the
  // specification's rule on the window's own restart tick; a sweep's refresh of
  // the stamp never changes a decision, so it is left out.
  logic [NUM_FUNCTIONS-1:0] window_enable;
  logic [NUM_FUNCTIONS-1:0] window_match;
  logic [NUM_FUNCTIONS-1:0] window_take_any;
  logic [NUM_FUNCTIONS-1:0] window_open;
  history_length_t window_length[NUM_FUNCTIONS];
  period_t window_period[NUM_FUNCTIONS];
  tick_t window_restart[NUM_FUNCTIONS];
  number_t window_top[NUM_FUNCTIONS];
  history_t window_seen[NUM_FUNCTIONS];

  // The token in W, as it entered, against its function's window
  op_e window_op;
  index_t window_index;
  tick_t window_tick;
  number_t window_number;
  number_t window_offset;
  number_t window_ahead;
  tick_t window_age;
  logic window_timeout;
  logic window_pass;
  logic window_numbered;
  logic window_inside;
  logic window_copy;
  logic [SHIFT_W-1:0] window_bit;
  logic window_enabled;
  logic window_matching;
  logic window_held;
  history_t window_shifted;

  assign window_op = entered_op;
  assign window_index = entered_index;
  assign window_tick = downstream_token.tick;
  assign window_number = downstream_token.sequence_number[SEQUENCE_W-1:0];
  assign window_enabled = window_enable[window_index];
  assign window_matching = window_match[window_index];
  assign window_held = window_open[window_index];
  assign window_offset = window_top[window_index] - window_number;
  assign window_ahead = window_number - window_top[window_index];
  assign window_age = window_tick - window_restart[window_index];

  assign window_timeout = (window_op == OP_FRAME || window_op == OP_SWEEP) && window_enabled
      && !window_take_any[window_index] && window_age >= tick_t'(window_period[window_index]);
  assign window_pass = window_op == OP_FRAME && window_enabled && !downstream_result.discard;
  assign window_numbered = downstream_token.sequence_valid;
  assign window_inside = window_held && !window_timeout && (window_matching ? window_offset == '0 :
      !window_offset[SEQUENCE_W-1] && 32'(window_offset) < 32'(window_length[window_index]));
  assign window_bit = SHIFT_W'(32'(window_offset));
  assign window_copy = window_inside && (window_matching || window_seen[window_index][window_bit]);
  assign window_shifted = (window_seen[window_index] << window_ahead) | history_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_enable <= '0;
      window_take_any <= '1;
      window_open <= '0;
    end else if (sent_valid[LATENCY-1]) begin
      unique case (window_op)
        OP_INIT: begin
          window_enable[window_index] <= 1'b0;
          window_take_any[window_index] <= 1'b1;
          window_open[window_index] <= 1'b0;
        end
        OP_CONFIG: begin
          if (settings.enable && !window_enabled) begin
            window_take_any[window_index] <= 1'b1;
            window_restart[window_index]  <= window_tick;
          end
          window_enable[window_index] <= settings.enable;
          window_match[window_index]  <= settings.algorithm;
          window_length[window_index] <= settings.history_length;
          window_period[window_index] <= settings.reset_period;
          window_open[window_index]   <= 1'b0;
        end
        OP_RESET: begin
          window_take_any[window_index] <= 1'b1;
          window_restart[window_index] <= window_tick;
          window_open[window_index] <= 1'b0;
        end
        OP_SWEEP, OP_FRAME: begin
          if (window_timeout) begin
            window_take_any[window_index] <= 1'b1;
            window_open[window_index] <= 1'b0;
          end
          if (window_pass || (window_op == OP_FRAME && window_enabled && INDIVIDUAL)) begin
            window_restart[window_index] <= window_tick;
          end
          if (window_pass && window_numbered) begin
            window_take_any[window_index] <= 1'b0;
            window_open[window_index] <= 1'b1;
            if (!window_held || window_timeout || window_matching) begin
              window_top[window_index]  <= window_number;
              window_seen[window_index] <= history_t'(1);
            end else if (window_ahead != '0 && !window_ahead[SEQUENCE_W-1]) begin
              window_top[window_index]  <= window_number;
              window_seen[window_index] <= window_shifted;
            end else if (window_inside) begin
              window_seen[window_index][window_bit] <= 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // No number passes twice while it is in its function's window
  window_no_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sent_valid[LATENCY-1] && window_pass && window_numbered && window_copy))
  else $error("nat_frer_recover: sequence number passed twice within its window");

  // Tokens retired in the last four cycles, for the covers
  logic frame_here;
  logic [BEHIND:1] behind_frame;
  logic [2:1] behind_any;
  index_t behind_index[1:BEHIND];

  assign frame_here = retire && w_op == OP_FRAME && start_w.settings.enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_frame <= '0;
      behind_any   <= '0;
    end else begin
      behind_frame <= {behind_frame[BEHIND-1:1], frame_here};
      behind_any   <= {behind_any[1], retire};
    end
    behind_index[1] <= w_index;
    for (int k = 2; k <= BEHIND; k++) behind_index[k] <= behind_index[k-1];
  end

  logic frame_two_ahead;
  logic frame_four_ahead;

  assign frame_two_ahead = behind_frame[2] && behind_index[2] == w_index;
  assign frame_four_ahead = behind_frame[4] && behind_index[4] == w_index
      && !(behind_any[2] && behind_index[2] == w_index);

  // Forwarding sources and the deferred write
  near_alone :
  cover property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_near && !c1_far);

  near_and_far :
  cover property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_near && c1_far);

  middle_alone :
  cover property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_middle && !c1_far);

  middle_and_far :
  cover property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_middle && c1_far);

  far_alone :
  cover property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_far && !c1_near && !c1_middle);

  write_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) defer);

  far_after_defer :
  cover property (@(posedge clk) disable iff (!rst_n) defer_last && c1_valid && c1_far);

  // Frames of one enabled function two and four cycles apart, a timeout and a
  // latent test right behind a frame, and a copy inside the window
  frames_two_apart :
  cover property (@(posedge clk) disable iff (!rst_n) frame_here && frame_two_ahead);

  frames_four_apart :
  cover property (@(posedge clk) disable iff (!rst_n) frame_here && frame_four_ahead);

  timeout_behind_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      retire && (w_op == OP_FRAME || w_op == OP_SWEEP) && frame_two_ahead
      && w_row.counters.resets != start_w.counters.resets);

  if (!INDIVIDUAL) begin : g_latent_covers
    latent_test_behind_frame :
    cover property (@(posedge clk) disable iff (!rst_n)
        retire && (w_op == OP_FRAME || w_op == OP_SWEEP) && frame_two_ahead
        && w_row.state.test_deadline != start_w.state.test_deadline);

    latent_error_behind_frame :
    cover property (@(posedge clk) disable iff (!rst_n) event_valid && frame_two_ahead);
  end

  copy_in_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      sent_valid[LATENCY-1] && window_op == OP_FRAME && window_enabled && window_numbered
      && window_copy && downstream_result.discard);

endmodule

bind nat_frer_recover nat_frer_recover_checker #(
    .INDIVIDUAL(INDIVIDUAL),
    .NUM_FUNCTIONS(NUM_FUNCTIONS),
    .SEQUENCE_W(SEQUENCE_W)
) u_recover_checker (
    .clk(clk),
    .rst_n(rst_n),
    .upstream_valid(upstream.valid),
    .upstream_token(upstream.token),
    .upstream_result(upstream.result),
    .downstream_valid(downstream.valid),
    .downstream_token(downstream.token),
    .downstream_result(downstream.result),
    .settings(functions.settings),
    .done(functions.done),
    .done_row(functions.row),
    .event_valid(events.valid),
    .latent_event(events.latent_event),
    .ram_read(read),
    .ram_write(write),
    .defer(defer),
    .ram_select(u_ram.select),
    .ram_write_enable(u_ram.write),
    .ram_address(u_ram.address),
    .ram_write_data(u_ram.write_data),
    .c1_valid(c1_valid),
    .c1_near(c1_near),
    .c1_middle(c1_middle),
    .c1_far(c1_far),
    .read_row(read_row),
    .c2_valid(c2_valid),
    .standing_row(standing_row),
    .c3_valid(c3_valid),
    .base_row(base_row),
    .c3_base(c3_base),
    .c4_valid(c4_valid),
    .c4_op(c4.op),
    .c4_index(c4.index),
    .w_valid(w_valid),
    .w_op(w.op),
    .w_index(w.index),
    .w_row(w_row)
);
