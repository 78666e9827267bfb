// Recovery duration ceil(8 * length * ns_per_bit / 2^8) over two stages
//
// Stage S3 reduces the fourteen partial products and the rounding constant
// to a sum and a carry word. Stage S4 adds them and drops the five fraction
// bits, so the result rounds up.
module nat_sched_multiply
  import nat_pkg::*;
(
    input logic clk,
    input logic gate_force,

    // Stage S3
    input logic    load,
    input length_t length,
    input rate_t   rate,

    // Stage S4
    output timestamp_t recovery
);

  localparam int unsigned PRODUCT_W = LENGTH_W + RATE_W;
  localparam int unsigned SHIFT = 8 - 3;
  localparam logic [PRODUCT_W-1:0] ROUND_UP = PRODUCT_W'((1 << SHIFT) - 1);

  logic [PRODUCT_W-1:0] partial_sum;
  logic [PRODUCT_W-1:0] partial_carry;
  logic [PRODUCT_W-1:0] sum_word;
  logic [PRODUCT_W-1:0] carry_word;
  // The fraction bits below the shift only feed the rounding carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage_clk;

  // Sum by a Kogge-Stone carry tree, because synthesis makes a ripple chain of
  // a plain add
  function automatic logic [PRODUCT_W-1:0] product_sum(logic [PRODUCT_W-1:0] a,
                                                       logic [PRODUCT_W-1:0] b, logic carry_in);
    logic [PRODUCT_W-1:0] propagate_bits;
    logic [PRODUCT_W-1:0] group_generate;
    logic [PRODUCT_W-1:0] group_propagate;
    propagate_bits = a ^ b;
    group_generate = a & b;
    group_generate[0] = group_generate[0] | (propagate_bits[0] & carry_in);
    group_propagate = propagate_bits;
    for (int unsigned span = 1; span < PRODUCT_W; span = 2 * span) begin
      for (int index = PRODUCT_W - 1; index >= int'(span); index--) begin
        group_generate[index] = group_generate[index]
            | (group_propagate[index] & group_generate[index-span]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-span];
      end
    end
    return propagate_bits ^ {group_generate[PRODUCT_W-2:0], carry_in};
  endfunction

  // Carry-save reduction
  always_comb begin
    logic [PRODUCT_W-1:0] row;
    logic [PRODUCT_W-1:0] next_sum;
    partial_sum   = ROUND_UP;
    partial_carry = '0;
    for (int bit_index = 0; bit_index < LENGTH_W; bit_index++) begin
      row = length[bit_index] ? (PRODUCT_W'(rate) << bit_index) : '0;
      next_sum = partial_sum ^ partial_carry ^ row;
      partial_carry = ((partial_sum & partial_carry) | (partial_sum & row) | (partial_carry & row)) << 1;
      partial_sum = next_sum;
    end
  end

  nat_clock_gate #(
      .FLOPS(2 * PRODUCT_W)
  ) u_stage_gate (
      .clk(clk),
      .enable(load),
      .force_on(gate_force),
      .gated_clk(stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    if (load) begin
      sum_word   <= partial_sum;
      carry_word <= partial_carry;
    end
  end

  // Final carry-propagate add
  assign product  = product_sum(sum_word, carry_word, 1'b0);
  assign recovery = TIME_W'(product[PRODUCT_W-1:SHIFT]);

endmodule
