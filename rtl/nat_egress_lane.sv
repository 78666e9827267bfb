// Head install lane of one port: staging copy, pending test and insertion compares
//
// Every port keeps its own registered copy of each install lane, loaded only for
// installs into its own queues, so the compares below see the port's heads without
// a mux across ports and each copy of the install time drives only its own port.
// In the cycle after the install the head is classified as pending or due by the
// extended time difference, and its time is compared with every head of the port,
// which gives its row of the port's age matrix.
module nat_egress_lane
  import nat_pkg::EPOCH_W;
  import nat_pkg::PENDING_WINDOW;
  import nat_pkg::TIME_W;
  import nat_pkg::epoch_t;
  import nat_pkg::timestamp_t;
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

    // Staged and classified install
    output logic lane_valid,
    output logic [LOCAL_W-1:0] lane_local,
    output logic lane_class,
    output logic lane_pending,
    output timestamp_t lane_time,
    output logic [QUEUES_PER_PORT-1:0] lane_ahead,
    output logic lane_earliest
);

  localparam int unsigned STAGE_FLOPS = LOCAL_W + 1 + TIME_W + EPOCH_W;

  // Staging register
  epoch_t stage_epoch;
  logic   stage_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) lane_valid <= 1'b0;
    else lane_valid <= install_valid;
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
      lane_local  <= install_local;
      lane_class  <= install_class;
      lane_time   <= install_time;
      stage_epoch <= install_epoch;
    end
  end

  // Pending test on {epoch, time}. The epoch difference is only checked for zero, so
  // the 64-bit subtract reduces to the 48-bit one and two epoch equalities.
  logic time_borrow;
  timestamp_t time_ahead;
  logic epoch_match;

  assign {time_borrow, time_ahead} = time_difference(lane_time, now);
  assign epoch_match = time_borrow ? (stage_epoch == epoch_t'(now_epoch + 1'b1))
      : (stage_epoch == now_epoch);
  assign lane_pending = epoch_match && (time_ahead != '0) && (time_ahead <= PENDING_WINDOW);

  // Insertion compares against the port's heads. Pending times all lie within 2^45 of
  // local time, so the modular order is exact among them.
  logic [QUEUES_PER_PORT-1:0] blocked;

  for (genvar slot = 0; slot < QUEUES_PER_PORT; slot++) begin : g_slot
    logic earlier;
    logic equal;
    logic tie_won;
    logic lower_queue;

    assign earlier = time_before(lane_time, head_time[slot]);
    assign equal   = head_time[slot] == lane_time;

    // Ties go to class 1, then to the lower queue
    if (slot == 0) begin : g_first
      assign lower_queue = 1'b0;
    end else begin : g_other
      assign lower_queue = lane_local < LOCAL_W'(slot);
    end

    assign tie_won = (lane_class && !head_class[slot])
        || ((lane_class == head_class[slot]) && lower_queue);
    assign lane_ahead[slot] = earlier || (equal && tie_won);

    assign blocked[slot] = head_pending[slot] && (head_class[slot] == lane_class)
        && !lane_ahead[slot] && (lane_local != LOCAL_W'(slot));
  end

  assign lane_earliest = !(|blocked);

endmodule
