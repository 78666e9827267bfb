// Assertions on the FRER ingress: admission, credits and slot tokens
module nat_frer_ingress_checker #(
    parameter int unsigned NUM_COMPOUNDS = nat_frer_pkg::NUM_COMPOUNDS,
    parameter int unsigned MAINTENANCE_SHARE = nat_frer_pkg::MAINTENANCE_SHARE,
    localparam int unsigned WAITING_COUNT_W = $clog2(nat_frer_pkg::INGRESS_DEPTH + 1),
    localparam int unsigned PAYLOAD_COUNT_W = $clog2(nat_frer_pkg::PAYLOAD_DEPTH + 1),
    localparam int unsigned PASS_CREDIT_W = $clog2(nat_frer_pkg::PASS_DEPTH + 1),
    localparam int unsigned RELEASE_CREDIT_W = $clog2(nat_frer_pkg::RELEASE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Relay
    input logic in_valid,
    input logic in_ready,
    input nat_frer_pkg::payload_t in_payload,
    input logic accepted,

    // Timer
    input nat_frer_pkg::tick_t tick,
    input logic init_busy,

    // Maintenance requests
    input logic sweep_valid,
    input logic sweep_ready,
    input logic sweep_init,
    input nat_frer_pkg::member_t sweep_index,
    input logic command_valid,
    input logic command_ready,
    input nat_frer_pkg::op_e command_op,
    input nat_frer_pkg::table_e command_table,
    input nat_frer_pkg::member_t command_index,

    // Tokens
    input logic slot,
    input logic frame_pop,
    input logic token_valid,
    input nat_frer_pkg::token_t token,
    input nat_frer_pkg::result_t token_result,

    // Payload FIFO and credits
    input logic payload_valid,
    input nat_frer_pkg::payload_t payload,
    input logic payload_pop,
    input logic payload_fifo_push,
    input nat_frer_pkg::payload_t payload_fifo_entry,
    input logic payload_fifo_pop,
    input logic payload_fifo_valid,
    input nat_frer_pkg::payload_t payload_fifo_head,
    input logic [1:0] pass_return,
    input logic [1:0] release_return,
    input logic [WAITING_COUNT_W-1:0] waiting_count,
    input logic [PAYLOAD_COUNT_W-1:0] payload_count,
    input logic [PASS_CREDIT_W-1:0] pass_credits,
    input logic [RELEASE_CREDIT_W-1:0] release_credits
);

  import nat_frer_pkg::*;

  // Shadow FIFOs are deeper than the design's, so an overflow shows as a
  // failed assertion rather than as a corrupt shadow
  localparam int unsigned SHADOW_DEPTH = 64;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned HELD_W = 8;

  typedef struct packed {
    payload_t payload;
    tick_t tick;
  } accepted_t;

  logic accept;
  logic maintenance_waiting;
  logic rst_n_past;
  logic slot_past;
  logic waiting_past;
  tick_t tick_past;

  // Last cycle's handshakes and requests
  logic in_stalled;
  payload_t in_payload_past;
  logic command_stalled;
  logic taken;
  logic token_past;
  logic sweep_taken;
  logic command_taken;
  logic init_past;
  member_t sweep_index_past;
  op_e command_op_past;
  table_e command_table_past;
  member_t command_index_past;

  assign accept = in_valid && in_ready;
  assign maintenance_waiting = sweep_valid || (command_valid && !init_busy);

  always_ff @(posedge clk) begin
    rst_n_past <= rst_n;
    slot_past <= rst_n && slot;
    waiting_past <= maintenance_waiting;
    tick_past <= tick;
    in_stalled <= rst_n && in_valid && !in_ready;
    in_payload_past <= in_payload;
    command_stalled <= rst_n && command_valid && !command_ready;
    taken <= frame_pop || sweep_ready || command_ready;
    token_past <= rst_n && token_valid;
    sweep_taken <= sweep_ready;
    command_taken <= command_ready;
    init_past <= sweep_init;
    sweep_index_past <= sweep_index;
    command_op_past <= command_op;
    command_table_past <= command_table;
    command_index_past <= command_index;
  end

  // Descriptors accepted and not yet issued as tokens
  accepted_t frames[SHADOW_DEPTH];
  logic [SHADOW_W-1:0] frame_write;
  logic [SHADOW_W-1:0] frame_read;
  logic [SHADOW_W:0] frame_count;
  logic frame_issued;
  accepted_t oldest;

  assign frame_issued = token_valid && token.frame;
  assign oldest = frames[frame_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_write <= '0;
      frame_read  <= '0;
      frame_count <= '0;
    end else begin
      if (accept) begin
        frames[frame_write] <= '{payload: in_payload, tick: tick};
        frame_write <= frame_write + 1'b1;
      end
      if (frame_issued) frame_read <= frame_read + 1'b1;
      frame_count <= frame_count + (SHADOW_W + 1)'(accept) - (SHADOW_W + 1)'(frame_issued);
    end
  end

  // Reservations taken and not yet returned
  logic [HELD_W-1:0] pass_held;
  logic [HELD_W-1:0] release_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_held <= '0;
      release_held <= '0;
    end else begin
      pass_held <= pass_held + HELD_W'(accept) - HELD_W'(pass_return[0]) - HELD_W'(pass_return[1]);
      release_held <= release_held + HELD_W'(accept) - HELD_W'(release_return[0])
          - HELD_W'(release_return[1]);
    end
  end

  // Tick of the last token
  logic  token_seen;
  tick_t last_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_seen <= 1'b0;
    end else if (token_valid) begin
      token_seen <= 1'b1;
      last_tick  <= token.tick;
    end
  end

  // Kind of the last maintenance token
  logic last_command;

  always_ff @(posedge clk) begin
    if (!rst_n) last_command <= 1'b0;
    else if (sweep_ready || command_ready) last_command <= command_ready;
  end

  // Frame slots in a row while maintenance waited
  logic [7:0] frame_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_run <= '0;
    end else if (slot_past) begin
      if (token_valid && token.frame && waiting_past) frame_run <= frame_run + 1'b1;
      else frame_run <= '0;
    end
  end

  // Cycles since the last sweep request was taken, or since reset. One slot in
  // MAINTENANCE_SHARE goes to maintenance under saturated ingress, and a waiting
  // command takes every other one, so a sweep waits at most four shares of cycles.
  localparam int unsigned SWEEP_GAP = 4 * MAINTENANCE_SHARE;
  localparam int unsigned SWEEP_WAIT_W = $clog2(SWEEP_GAP + 2);

  logic [SWEEP_WAIT_W-1:0] sweep_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_wait <= '0;
    end else if (sweep_valid && sweep_ready) begin
      sweep_wait <= SWEEP_WAIT_W'(1);
    end else if (sweep_wait <= SWEEP_WAIT_W'(SWEEP_GAP)) begin
      sweep_wait <= sweep_wait + 1'b1;
    end
  end

  // Silent in reset
  assert property (@(posedge clk)
      rst_n || (!in_ready && !accepted && !sweep_ready && !command_ready))
  else $error("nat_frer_ingress: a port is not silent in reset");

  assert property (@(posedge clk) !(rst_n && !rst_n_past) || !token_valid)
  else $error("nat_frer_ingress: token in the first cycle after reset");

  // Admission
  assert property (@(posedge clk) !init_busy || !in_ready)
  else $error("nat_frer_ingress: in_ready during initialization");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (!init_busy && waiting_count < WAITING_COUNT_W'(INGRESS_DEPTH)
      && pass_credits != '0 && release_credits != '0))
  else $error("nat_frer_ingress: in_ready does not follow room, credits and initialization");

  assert property (@(posedge clk) accepted == accept)
  else $error("nat_frer_ingress: accepted count differs from the handshake");

  // Relay handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_stalled || (in_valid && in_payload == in_payload_past))
  else $error("nat_frer_ingress: relay changed a stalled descriptor");

  // Maintenance handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_ready || sweep_valid)
  else $error("nat_frer_ingress: sweep accepted without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      !command_ready || (command_valid && !init_busy))
  else $error("nat_frer_ingress: command accepted without a request or during initialization");

  assert property (@(posedge clk) disable iff (!rst_n)
      !command_stalled || (command_valid && command_op == command_op_past
      && command_table == command_table_past && command_index == command_index_past))
  else $error("nat_frer_ingress: stalled command withdrawn or changed");

  // Slots
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(frame_pop) + 32'(sweep_ready) + 32'(command_ready) <= 1)
  else $error("nat_frer_ingress: two tokens in one slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(frame_pop || sweep_ready || command_ready) || slot)
  else $error("nat_frer_ingress: token taken outside a slot");

  assert property (@(posedge clk) disable iff (!rst_n) !slot_past || token_valid == taken)
  else $error("nat_frer_ingress: token register differs from the slot decision");

  assert property (@(posedge clk) disable iff (!rst_n) !token_valid || slot_past)
  else $error("nat_frer_ingress: token loaded outside a slot");

  assert property (@(posedge clk) disable iff (!rst_n) !token_past || !token_valid)
  else $error("nat_frer_ingress: tokens closer than two cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot && sweep_valid && sweep_init) || sweep_ready)
  else $error("nat_frer_ingress: initialization request lost a slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot && !maintenance_waiting && waiting_count != '0) || frame_pop)
  else $error("nat_frer_ingress: waiting frame lost a free slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot && maintenance_waiting && waiting_count == '0) || (sweep_ready || command_ready))
  else $error("nat_frer_ingress: waiting maintenance lost a free slot");

  maintenance_within_share :
  assert property (@(posedge clk) disable iff (!rst_n) frame_run < 8'(MAINTENANCE_SHARE))
  else $error("nat_frer_ingress: maintenance waited past its share of slots");

  commands_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((sweep_ready || command_ready) && sweep_valid && command_valid && !init_busy)
      || command_ready != last_command)
  else $error("nat_frer_ingress: commands and sweeps do not alternate");

  sweep_within_gap :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_wait <= SWEEP_WAIT_W'(SWEEP_GAP))
  else $error("nat_frer_ingress: sweep request waited more than %0d cycles", SWEEP_GAP);

  assert property (@(posedge clk) disable iff (!rst_n) token_result == '0)
  else $error("nat_frer_ingress: token leaves with a result");

  // Token fields
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_issued || (frame_count != '0
      && token.member_op == (oldest.payload.member_valid ? OP_FRAME : OP_NONE)
      && token.member == oldest.payload.member
      && token.compound_op == (oldest.payload.compound_valid ? OP_FRAME : OP_NONE)
      && token.compound == oldest.payload.compound
      && token.sequence_number == oldest.payload.sequence_number
      && token.sequence_valid == oldest.payload.sequence_valid && token.tick == oldest.tick))
  else $error("nat_frer_ingress: frame token differs from the oldest accepted descriptor");

  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_taken || (token_valid && !token.frame
      && token.member_op == (init_past ? OP_INIT : OP_SWEEP)
      && token.compound_op == token.member_op && token.member == sweep_index_past
      && 32'(token.compound) == 32'(sweep_index_past) % NUM_COMPOUNDS))
  else $error("nat_frer_ingress: sweep token differs from its request");

  assert property (@(posedge clk) disable iff (!rst_n)
      !command_taken || (token_valid && !token.frame
      && token.member_op == (command_table_past == TABLE_MEMBER ? command_op_past : OP_NONE)
      && token.compound_op == (command_table_past == TABLE_COMPOUND ? command_op_past : OP_NONE)
      && (command_table_past == TABLE_COMPOUND || token.member == command_index_past)
      && (command_table_past == TABLE_MEMBER || token.compound == compound_t'(command_index_past))))
  else $error("nat_frer_ingress: command token differs from its request");

  // Ticks
  assert property (@(posedge clk) disable iff (!rst_n)
      !(token_valid && !token.frame)
      || token.tick == (frame_count != '0 ? oldest.tick : tick_past))
  else
    $error("nat_frer_ingress: maintenance tick is neither the oldest waiting nor the current tick");

  assert property (@(posedge clk) disable iff (!rst_n) !(token_valid && token_seen) || tick_reached(
      token.tick, last_tick
  ))
  else $error("nat_frer_ingress: tick decreased in token order");

  assert property (@(posedge clk) disable iff (!rst_n) !token_valid || tick_reached(
      tick, token.tick
  ))
  else $error("nat_frer_ingress: token tick ahead of the current tick");

  // Payload FIFO, whose own checker covers levels and order
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_fifo_push == accept && (!accept || payload_fifo_entry == in_payload))
  else $error("nat_frer_ingress: payload FIFO push differs from the relay transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      payload_fifo_pop == payload_pop && payload_valid == payload_fifo_valid
      && (!payload_valid || payload == payload_fifo_head))
  else $error("nat_frer_ingress: payload output differs from the payload FIFO head");

  // Credits
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_credits <= PASS_CREDIT_W'(PASS_DEPTH)
      && release_credits <= RELEASE_CREDIT_W'(RELEASE_DEPTH))
  else $error("nat_frer_ingress: credits above the FIFO depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pass_credits) + int'(pass_held) == int'(PASS_DEPTH)
      && int'(release_credits) + int'(release_held) == int'(RELEASE_DEPTH))
  else $error("nat_frer_ingress: credits and held reservations differ from the FIFO depth");

  // Every descriptor in the payload FIFO holds one reservation of each kind
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pass_held) >= int'(payload_count) && int'(release_held) >= int'(payload_count))
  else $error("nat_frer_ingress: more reservations returned than taken");

endmodule

bind nat_frer_ingress nat_frer_ingress_checker #(
    .NUM_COMPOUNDS(NUM_COMPOUNDS),
    .MAINTENANCE_SHARE(MAINTENANCE_SHARE)
) u_ingress_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_payload(in_payload),
    .accepted(counts.accepted),
    .tick(timer.tick),
    .init_busy(timer.init_busy),
    .sweep_valid(sweeps.valid),
    .sweep_ready(sweeps.ready),
    .sweep_init(sweeps.init),
    .sweep_index(sweeps.index),
    .command_valid(commands.valid),
    .command_ready(commands.ready),
    .command_op(commands.op),
    .command_table(commands.table_select),
    .command_index(commands.index),
    .slot(slot),
    .frame_pop(frame_pop),
    .token_valid(tokens.valid),
    .token(tokens.token),
    .token_result(tokens.result),
    .payload_valid(payloads.valid),
    .payload(payloads.payload),
    .payload_pop(payloads.pop),
    .payload_fifo_push(u_payload_fifo.push),
    .payload_fifo_entry(u_payload_fifo.push_data),
    .payload_fifo_pop(u_payload_fifo.pop),
    .payload_fifo_valid(u_payload_fifo.head_valid),
    .payload_fifo_head(u_payload_fifo.head_data),
    .pass_return(payloads.pass_return),
    .release_return(payloads.release_return),
    .waiting_count(waiting_count),
    .payload_count(u_payload_fifo.count),
    .pass_credits(pass_credits),
    .release_credits(release_credits)
);
