// Ingress and slot arbiter of the FRER engine. A descriptor is accepted when
// the ingress FIFO has room and it can reserve one pass and one release entry
// at the output. Its token fields and acceptance tick wait in the ingress FIFO
// and its payload goes to the payload FIFO, which the output pops at the
// verdict. Every second cycle is a slot, which carries a frame when one waits,
// otherwise a sweep, initialization or command token, and under saturated
// ingress we give one slot in 64 to maintenance.
module nat_frer_ingress #(
    parameter int unsigned NUM_COMPOUNDS = nat_frer_pkg::NUM_COMPOUNDS,
    // Smaller only in the proofs, so that a sweep under saturated ingress fits
    // in their depth
    parameter int unsigned MAINTENANCE_SHARE = nat_frer_pkg::MAINTENANCE_SHARE
) (
    input logic clk,
    input logic rst_n,

    input  logic                   in_valid,
    output logic                   in_ready,
    input  nat_frer_pkg::payload_t in_payload,

    nat_frer_sweep_if.ingress sweeps,
    nat_frer_command_if.ingress commands,
    nat_frer_timer_if.user timer,
    nat_frer_token_if.source tokens,
    nat_frer_payload_if.ingress payloads,
    nat_frer_count_if.ingress counts
);

  import nat_frer_pkg::*;

  localparam int unsigned WAITING_COUNT_W = $clog2(INGRESS_DEPTH + 1);
  localparam int unsigned PASS_CREDIT_W = $clog2(PASS_DEPTH + 1);
  localparam int unsigned RELEASE_CREDIT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int unsigned RUN_W = $clog2(MAINTENANCE_SHARE);
  localparam logic [RUN_W-1:0] RUN_LIMIT = RUN_W'(MAINTENANCE_SHARE - 1);
  localparam compound_t COMPOUND_MASK = compound_t'(NUM_COMPOUNDS - 1);

  // Sweeps take the compound index from the low bits of the member index
  if ((NUM_COMPOUNDS & (NUM_COMPOUNDS - 1)) != 0) begin : g_compounds_check
    $error("nat_frer_ingress: NUM_COMPOUNDS must be a power of two");
  end

  // Token fields of a waiting descriptor
  typedef struct packed {
    member_t member;
    logic member_valid;
    compound_t compound;
    logic compound_valid;
    sequence_t sequence_number;
    logic sequence_valid;
    tick_t tick;
  } waiting_t;

  // Admission
  logic [WAITING_COUNT_W-1:0] waiting_count;
  logic [PASS_CREDIT_W-1:0] pass_credits;
  logic [RELEASE_CREDIT_W-1:0] release_credits;
  logic accept;

  assign in_ready = rst_n && !timer.init_busy && waiting_count < WAITING_COUNT_W'(INGRESS_DEPTH)
      && pass_credits != '0 && release_credits != '0;
  assign accept = in_valid && in_ready;
  assign counts.accepted = accept;

  // Output credits, one of each reserved per descriptor. Each return bit gives
  // one entry back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_credits <= PASS_CREDIT_W'(PASS_DEPTH);
      release_credits <= RELEASE_CREDIT_W'(RELEASE_DEPTH);
    end else begin
      pass_credits <= pass_credits - PASS_CREDIT_W'(accept)
          + PASS_CREDIT_W'(payloads.pass_return[0]) + PASS_CREDIT_W'(payloads.pass_return[1]);
      release_credits <= release_credits - RELEASE_CREDIT_W'(accept)
          + RELEASE_CREDIT_W'(payloads.release_return[0])
          + RELEASE_CREDIT_W'(payloads.release_return[1]);
    end
  end

  // Ingress FIFO
  waiting_t arriving;
  waiting_t head;
  logic frame_waiting;
  logic frame_pop;

  assign arriving.member = in_payload.member;
  assign arriving.member_valid = in_payload.member_valid;
  assign arriving.compound = in_payload.compound;
  assign arriving.compound_valid = in_payload.compound_valid;
  assign arriving.sequence_number = in_payload.sequence_number;
  assign arriving.sequence_valid = in_payload.sequence_valid;
  assign arriving.tick = timer.tick;

  nat_fifo #(
      .DEPTH(INGRESS_DEPTH),
      .WIDTH($bits(waiting_t))
  ) u_waiting_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(accept),
      .push_data(arriving),
      .pop(frame_pop),
      .head_valid(frame_waiting),
      .head_data(head),
      .count(waiting_count)
  );

  // Payload FIFO
  nat_fifo #(
      .DEPTH(PAYLOAD_DEPTH),
      .WIDTH($bits(payload_t))
  ) u_payload_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(accept),
      .push_data(in_payload),
      .pop(payloads.pop),
      .head_valid(payloads.valid),
      .head_data(payloads.payload),
      // The output pops at the verdict and needs no level
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Slot phase
  logic slot;
  logic slot_open;

  always_ff @(posedge clk) begin
    if (!rst_n) slot <= 1'b0;
    else slot <= !slot;
  end

  assign slot_open = rst_n && slot;

  // Slot arbiter. Commands wait for initialization to finish.
  logic [RUN_W-1:0] frame_run;
  logic last_command;
  logic sweep_waiting;
  logic command_waiting;
  logic init_waiting;
  logic take_maintenance;
  logic take_frame;
  logic take_command;
  logic take_sweep;

  assign sweep_waiting = sweeps.valid;
  assign command_waiting = commands.valid && !timer.init_busy;
  assign init_waiting = sweeps.valid && sweeps.init;

  assign take_maintenance = slot_open && (sweep_waiting || command_waiting)
      && (init_waiting || !frame_waiting || frame_run == RUN_LIMIT);
  assign take_frame = slot_open && frame_waiting && !take_maintenance;
  assign take_command = take_maintenance && command_waiting && !init_waiting
      && (!sweep_waiting || !last_command);
  assign take_sweep = take_maintenance && !take_command;

  assign frame_pop = take_frame;
  assign sweeps.ready = take_sweep;
  assign commands.ready = take_command;

  // Frame run since the last slot without a frame, and the kind of the last
  // maintenance token
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_run <= '0;
      last_command <= 1'b0;
    end else if (slot_open) begin
      if (!take_frame) frame_run <= '0;
      else if (frame_run != RUN_LIMIT) frame_run <= frame_run + 1'b1;
      if (take_maintenance) last_command <= take_command;
    end
  end

  // Token of this slot
  token_t frame_token;
  token_t sweep_token;
  token_t command_token;
  token_t next_token;
  op_e sweep_op;
  tick_t maintenance_tick;

  // Maintenance runs at the tick of the oldest waiting frame, so ticks never
  // decrease in token order
  assign maintenance_tick = frame_waiting ? head.tick : timer.tick;

  assign frame_token.frame = 1'b1;
  assign frame_token.member_op = head.member_valid ? OP_FRAME : OP_NONE;
  assign frame_token.member = head.member;
  assign frame_token.compound_op = head.compound_valid ? OP_FRAME : OP_NONE;
  assign frame_token.compound = head.compound;
  assign frame_token.tick = head.tick;
  assign frame_token.sequence_number = head.sequence_number;
  assign frame_token.sequence_valid = head.sequence_valid;

  assign sweep_op = sweeps.init ? OP_INIT : OP_SWEEP;

  assign sweep_token.frame = 1'b0;
  assign sweep_token.member_op = sweep_op;
  assign sweep_token.member = sweeps.index;
  assign sweep_token.compound_op = sweep_op;
  assign sweep_token.compound = compound_t'(sweeps.index) & COMPOUND_MASK;
  assign sweep_token.tick = maintenance_tick;
  assign sweep_token.sequence_number = '0;
  assign sweep_token.sequence_valid = 1'b0;

  assign command_token.frame = 1'b0;
  assign command_token.member_op = (commands.table_select == TABLE_MEMBER) ? commands.op : OP_NONE;
  assign command_token.member = commands.index;
  assign command_token.compound_op =
      (commands.table_select == TABLE_COMPOUND) ? commands.op : OP_NONE;
  assign command_token.compound = compound_t'(commands.index);
  assign command_token.tick = maintenance_tick;
  assign command_token.sequence_number = '0;
  assign command_token.sequence_valid = 1'b0;

  always_comb begin
    next_token = frame_token;
    if (take_sweep) next_token = sweep_token;
    if (take_command) next_token = command_token;
  end

  // Token register, loaded in slot cycles only
  logic   token_valid;
  token_t token;

  always_ff @(posedge clk) begin
    if (!rst_n) token_valid <= 1'b0;
    else token_valid <= take_frame || take_maintenance;
  end

  always_ff @(posedge clk) begin
    if (take_frame || take_maintenance) token <= next_token;
  end

  assign tokens.valid  = token_valid;
  assign tokens.token  = token;
  assign tokens.result = '0;

endmodule
