// Computes the empty-to-full duration floor(burst * ns_per_bit / 2^8) for a
// stream WRITE. It is a radix-2 shift-add multiplier that takes one burst bit
// per cycle and keeps the partial product in carry-save form, so a step is one
// full-adder row with no carry chain. Two more cycles resolve the carries, the
// lower half first. The product is ready BURST_W + 2 cycles after start, under
// APB wait states, where the latency does not matter.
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
  localparam int unsigned LOW_W = RATE_W / 2;
  localparam int unsigned HIGH_W = RATE_W - LOW_W;

  typedef enum logic [1:0] {
    E2F_IDLE,
    E2F_STEP,
    E2F_RESOLVE_LOW,
    E2F_RESOLVE_HIGH
  } e2f_state_e;

  // Step control
  e2f_state_e state;
  logic [STEP_W-1:0] step;
  logic last_step;

  assign last_step = (step == STEP_W'(BURST_W - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= E2F_IDLE;
      step <= '0;
      result_valid <= 1'b0;
    end else if (start) begin
      state <= E2F_STEP;
      step <= '0;
      result_valid <= 1'b0;
    end else begin
      unique case (state)
        E2F_STEP: begin
          step <= step + 1'b1;
          if (last_step) state <= E2F_RESOLVE_LOW;
        end
        E2F_RESOLVE_LOW: state <= E2F_RESOLVE_HIGH;
        E2F_RESOLVE_HIGH: begin
          state <= E2F_IDLE;
          result_valid <= 1'b1;
        end
        default: state <= E2F_IDLE;
      endcase
    end
  end

  // Partial product as sum and carry vectors, multiplier bits below
  logic datapath_clk;
  logic [RATE_W-1:0] upper_sum;
  logic [RATE_W-1:0] upper_carry;
  logic [BURST_W-1:0] lower;
  logic [RATE_W-1:0] addend;
  logic [RATE_W-1:0] row_sum;
  logic [RATE_W-1:0] row_carry;
  logic [LOW_W:0] low_total;
  logic [HIGH_W-1:0] high_total;
  logic low_carry;

  nat_clock_gate #(
      .FLOPS(2 * RATE_W + BURST_W + 1)
  ) u_gate (
      .clk(clk),
      .enable(start | (state != E2F_IDLE)),
      .force_on(gate_force),
      .gated_clk(datapath_clk)
  );

  // One full-adder row. Bit 0 of the row sum is exact and leaves for the lower
  // bits; every carry already sits one place up, so it stays where it is after
  // the shift.
  assign addend = lower[0] ? rate : '0;
  assign row_sum = upper_sum ^ upper_carry ^ addend;
  assign row_carry = (upper_sum & upper_carry) | (upper_sum & addend) | (upper_carry & addend);

  // Carry resolution
  assign low_total = {1'b0, upper_sum[LOW_W-1:0]} + {1'b0, upper_carry[LOW_W-1:0]};
  assign high_total = upper_sum[RATE_W-1:LOW_W] + upper_carry[RATE_W-1:LOW_W] + HIGH_W'(low_carry);

  always_ff @(posedge datapath_clk) begin
    if (start) begin
      upper_sum <= '0;
      upper_carry <= '0;
      lower <= burst;
      low_carry <= 1'b0;
    end else begin
      unique case (state)
        E2F_STEP: begin
          upper_sum <= {1'b0, row_sum[RATE_W-1:1]};
          upper_carry <= row_carry;
          lower <= {row_sum[0], lower[BURST_W-1:1]};
        end
        E2F_RESOLVE_LOW: begin
          upper_sum[LOW_W-1:0] <= low_total[LOW_W-1:0];
          upper_carry[LOW_W-1:0] <= '0;
          low_carry <= low_total[LOW_W];
        end
        E2F_RESOLVE_HIGH: begin
          upper_sum[RATE_W-1:LOW_W] <= high_total;
          upper_carry[RATE_W-1:LOW_W] <= '0;
          low_carry <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Scaled result and range check
  logic [QUOTIENT_W-1:0] quotient;

  assign quotient = {upper_sum, lower[BURST_W-1:SCALE_SHIFT]};
  assign e2f = quotient[E2F_W-1:0];
  assign over_range = (QUOTIENT_W'(quotient) > QUOTIENT_W'(E2F_MAX));

endmodule
