// Registers local time for every unit, counts its wraps and applies the clock
// gating policy. A sweep visit falls due every sweep_interval cycles, and we
// count the visits not yet taken, up to three, while a cursor walks every
// stream index with group s mod NUM_GROUPS. A visit turns urgent once the next
// falls due behind it, and one queued behind an urgent visit is urgent at once.
module nat_power #(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS)
) (
    input logic clk,
    input logic rst_n,
    input nat_pkg::timestamp_t local_time,

    nat_power_if.power power,
    nat_sweep_if.power sweep
);

  import nat_pkg::*;

  // Local time and epoch
  timestamp_t now;
  epoch_t now_epoch;

  // Loaded during reset as well, so the first cycle after reset already has
  // the right time
  always_ff @(posedge clk) begin
    now <= local_time;
  end

  logic wrap;
  logic epoch_clk;

  assign wrap = now[TIME_W-1] && !local_time[TIME_W-1];

  nat_clock_gate #(
      .FLOPS(EPOCH_W)
  ) u_epoch_gate (
      .clk(clk),
      .enable(wrap | !rst_n),
      .force_on(power.gate_force),
      .gated_clk(epoch_clk)
  );

  always_ff @(posedge epoch_clk) begin
    if (!rst_n) now_epoch <= '0;
    else if (wrap) now_epoch <= now_epoch + 1'b1;
  end

  assign power.now = now;
  assign power.now_epoch = now_epoch;

  // Gates are held open in reset so that gated banks see their reset
  assign power.gate_force = !power.gate_enable || power.gate_test || !rst_n;

  // Interval timer
  logic [SWEEP_INTERVAL_W-1:0] timer;
  logic running;
  logic due;

  assign running = (power.sweep_interval != '0);
  assign due = running && (timer >= power.sweep_interval - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) timer <= '0;
    else if (!running || due) timer <= '0;
    else timer <= timer + 1'b1;
  end

  // Pending visits and urgency
  localparam int unsigned PENDING_W = 2;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  logic [PENDING_W-1:0] pending;
  logic [PENDING_W-1:0] pending_next;
  logic urgent;
  logic urgent_next;
  logic accept;

  assign accept = sweep.valid && sweep.ready;

  // A visit that falls due with three pending and none taken is lost
  always_comb begin
    pending_next = pending;
    if (due && !accept && (pending != PENDING_MAX)) pending_next = pending + 1'b1;
    else if (accept && !due) pending_next = pending - 1'b1;
  end

  assign urgent_next = (pending_next >= PENDING_W'(2))
      || (urgent && (pending_next == PENDING_W'(1)) && !due);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      urgent  <= 1'b0;
    end else begin
      pending <= pending_next;
      urgent  <= urgent_next;
    end
  end

  // Cursor: stream s, group s mod NUM_GROUPS
  logic [STREAM_W-1:0] cursor_stream;
  logic [GROUP_W-1:0] cursor_group;
  logic last_stream;
  logic last_group;

  assign last_stream = (cursor_stream == STREAM_W'(NUM_STREAMS - 1));
  assign last_group  = (cursor_group == GROUP_W'(NUM_GROUPS - 1));

  logic cursor_clk;

  nat_clock_gate #(
      .FLOPS(STREAM_W + GROUP_W)
  ) u_cursor_gate (
      .clk(clk),
      .enable(accept | !rst_n),
      .force_on(power.gate_force),
      .gated_clk(cursor_clk)
  );

  always_ff @(posedge cursor_clk) begin
    if (!rst_n) begin
      cursor_stream <= '0;
      cursor_group  <= '0;
    end else if (accept) begin
      cursor_stream <= last_stream ? '0 : cursor_stream + 1'b1;
      cursor_group  <= (last_stream || last_group) ? '0 : cursor_group + 1'b1;
    end
  end

  assign sweep.valid  = (pending != '0) && rst_n;
  assign sweep.urgent = urgent;
  assign sweep.stream = cursor_stream;
  assign sweep.group  = cursor_group;

endmodule
