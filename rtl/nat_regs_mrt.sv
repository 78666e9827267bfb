// Maximum residence time of every group, in flops
module nat_regs_mrt #(
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS)
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    input logic                        write_valid,
    input logic          [GROUP_W-1:0] write_group,
    input nat_pkg::mrt_t               write_value,

    input  logic          [GROUP_W-1:0] read_group,
    output nat_pkg::mrt_t               read_value,

    input  logic          [GROUP_W-1:0] lookup_group,
    output nat_pkg::mrt_t               lookup_value
);

  import nat_pkg::*;

  mrt_t mrt[NUM_GROUPS];
  logic table_clk;

  nat_clock_gate #(
      .FLOPS(NUM_GROUPS * MRT_W)
  ) u_gate (
      .clk(clk),
      .enable(write_valid | !rst_n),
      .force_on(gate_force),
      .gated_clk(table_clk)
  );

  always_ff @(posedge table_clk) begin
    if (!rst_n) begin
      for (int group = 0; group < NUM_GROUPS; group++) mrt[group] <= '0;
    end else if (write_valid) begin
      mrt[write_group] <= write_value;
    end
  end

  // Indices past the table read zero; only a non-power-of-two size has them
  always_comb begin
    read_value   = '0;
    lookup_value = '0;
    if (32'(read_group) < NUM_GROUPS) read_value = mrt[read_group];
    if (32'(lookup_group) < NUM_GROUPS) lookup_value = mrt[lookup_group];
  end

endmodule
