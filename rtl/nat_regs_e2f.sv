// Computes the empty-to-full duration floor(burst * ns_per_bit / 2^8) for a
// stream WRITE. It is a radix-2 shift-add multiplier that takes one burst bit
// per cycle, so each step holds one ns_per_bit-wide add, and the product is
// ready BURST_W cycles after start. It runs under APB wait states, where the
// latency does not matter.
module nat_regs_e2f (
    input logic clk,
    input logic rst_n,
    input logic gate_force,
    input logic start,
    input nat_pkg::burst_t burst,
    input nat_pkg::rate_t rate,
    output logic result_valid,
    output nat_pkg::e2f_t e2f,
    output logic over_range
);

  import nat_pkg::*;

  localparam int unsigned STEP_W = $clog2(BURST_W + 1);
  localparam int unsigned PRODUCT_W = BURST_W + RATE_W;
  localparam int unsigned SCALE_SHIFT = 8;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - SCALE_SHIFT;

  // Step control
  logic busy;
  logic [STEP_W-1:0] step;
  logic last_step;

  assign last_step = (step == STEP_W'(BURST_W - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      result_valid <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
      step <= '0;
      result_valid <= 1'b0;
    end else if (busy) begin
      step <= step + 1'b1;
      if (last_step) begin
        busy <= 1'b0;
        result_valid <= 1'b1;
      end
    end
  end

  // Partial product and multiplier bits
  logic datapath_clk;
  logic [RATE_W-1:0] upper;
  logic [BURST_W-1:0] lower;
  logic [RATE_W:0] sum;

  nat_clock_gate #(
      .FLOPS(RATE_W + BURST_W)
  ) u_gate (
      .clk(clk),
      .enable(start | busy),
      .force_on(gate_force),
      .gated_clk(datapath_clk)
  );

  assign sum = {1'b0, upper} + (lower[0] ? {1'b0, rate} : '0);

  always_ff @(posedge datapath_clk) begin
    if (start) begin
      upper <= '0;
      lower <= burst;
    end else if (busy) begin
      upper <= sum[RATE_W:1];
      lower <= {sum[0], lower[BURST_W-1:1]};
    end
  end

  // Scaled result and range check
  logic [QUOTIENT_W-1:0] quotient;

  assign quotient = {upper, lower[BURST_W-1:SCALE_SHIFT]};
  assign e2f = quotient[E2F_W-1:0];
  assign over_range = (QUOTIENT_W'(quotient) > QUOTIENT_W'(E2F_MAX));

endmodule
