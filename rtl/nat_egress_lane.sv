// Head install lane of one port: staging copy, registered classification and late test
//
// Every port keeps its own copy of each install lane, loaded only for installs into its
// own queues. In the cycle after the install (C) the head is classified as pending or
// due and its time is compared with every head of the port, and all of it is registered.
// In the cycle after that (U) the port writes the flags and the age matrix from those
// registers, and a class 1 head found pending is tested against local time once more.
module nat_egress_lane
  import nat_pkg::EPOCH_W;
  import nat_pkg::PENDING_WINDOW;
  import nat_pkg::TIME_W;
  import nat_pkg::epoch_t;
  import nat_pkg::timestamp_t;
  import nat_pkg::time_at_or_before;
  import nat_pkg::time_before;
  import nat_pkg::time_difference;
  import nat_pkg::width_of;
#(
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    localparam int unsigned LOCAL_W = width_of(QUEUES_PER_PORT)
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,
    input timestamp_t now,
    input epoch_t now_epoch,

    // Install from the head bus, already matched to this port
    input logic install_valid,
    input logic [LOCAL_W-1:0] install_local,
    input logic install_class,
    input timestamp_t install_time,
    input epoch_t install_epoch,

    // Heads held in the port
    input timestamp_t [QUEUES_PER_PORT-1:0] head_time,
    input logic [QUEUES_PER_PORT-1:0] head_pending,
    input logic [QUEUES_PER_PORT-1:0] head_class,
    input logic [QUEUES_PER_PORT-1:0] mark,

    // Staged install (cycle C)
    output logic stage_valid,
    output logic [LOCAL_W-1:0] stage_local,
    output logic stage_class,
    output timestamp_t stage_time,
    output logic stage_pending,

    // Classified install (cycle U)
    output logic result_valid,
    output logic [LOCAL_W-1:0] result_local,
    output logic result_class,
    output logic result_pending,
    output logic [QUEUES_PER_PORT-1:0] result_ahead,
    output timestamp_t result_time,
    output logic result_first,

    // Class 1 head found pending in C and reached by the local time of U
    output logic late
);

  localparam int unsigned STAGE_FLOPS = LOCAL_W + 1 + TIME_W + EPOCH_W;
  localparam int unsigned RESULT_FLOPS = LOCAL_W + 2 + QUEUES_PER_PORT;

  // Staging register
  epoch_t stage_epoch;
  logic   stage_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= 1'b0;
    else stage_valid <= install_valid;
  end

  nat_clock_gate #(
      .FLOPS(STAGE_FLOPS)
  ) u_stage_gate (
      .clk(clk),
      .enable(install_valid),
      .force_on(gate_force),
      .gated_clk(stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    if (install_valid) begin
      stage_local <= install_local;
      stage_class <= install_class;
      stage_time  <= install_time;
      stage_epoch <= install_epoch;
    end
  end

  // Pending test on {epoch, time}. The epoch difference is only checked for zero, so
  // the 64-bit subtract reduces to the 48-bit one and two epoch equalities.
  logic time_borrow;
  timestamp_t time_ahead;
  logic epoch_match;
  logic pending;

  assign {time_borrow, time_ahead} = time_difference(stage_time, now);
  assign epoch_match = time_borrow ? (stage_epoch == epoch_t'(now_epoch + 1'b1))
      : (stage_epoch == now_epoch);
  assign pending = epoch_match && (time_ahead != '0) && (time_ahead <= PENDING_WINDOW);
  assign stage_pending = pending;

  // Insertion compares against the port's heads. Pending times all lie within 2^45 of
  // local time, so the modular order is exact among them. Heads of the other class are
  // never ranked against ours, so their bits are set, like the bit of our own queue.
  // That takes the class out of the displacement test in U.
  logic [QUEUES_PER_PORT-1:0] ahead;

  for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_slot
    logic earlier;
    logic equal;
    logic lower_queue;
    logic passed;

    assign earlier = time_before(stage_time, head_time[slot]);
    assign equal   = head_time[slot] == stage_time;

    // Ties go to the lower queue
    if (slot == 0) begin : g_first
      assign lower_queue = 1'b0;
    end else begin : g_other
      assign lower_queue = stage_local < LOCAL_W'(slot);
    end

    assign passed = (head_class[slot] != stage_class) || (stage_local == LOCAL_W'(slot));
    assign ahead[slot] = passed || earlier || (equal && lower_queue);
  end

  // Result register
  logic result_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) result_valid <= 1'b0;
    else result_valid <= stage_valid;
  end

  nat_clock_gate #(
      .FLOPS(RESULT_FLOPS)
  ) u_result_gate (
      .clk(clk),
      .enable(stage_valid),
      .force_on(gate_force),
      .gated_clk(result_clk)
  );

  always_ff @(posedge result_clk) begin
    if (stage_valid) begin
      result_local   <= stage_local;
      result_class   <= stage_class;
      result_pending <= pending;
      result_ahead   <= ahead;
    end
  end

  // The head register has held the time since the end of C, so we read it there
  // instead of keeping a copy of our own
  assign result_time  = head_time[result_local];

  // Ahead of every pending head of our class, leaving out a head marked this cycle
  assign result_first = !(|(head_pending & ~mark & ~result_ahead));

  // Late test. Our pending test used the local time of the cycle before C, and the
  // first watch check can come two cycles after U, which is one cycle too late for
  // strict priority. At or before is needed: a head reached exactly by the input of
  // C would otherwise let a class 0 transfer through four cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) late <= 1'b0;
    else
      late <= result_valid && result_pending && result_class && time_at_or_before(result_time, now);
  end

endmodule
