// Wrapping event counter behind its own clock gate
module nat_regs_counter (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              gate_force,
    input  logic              event_pulse,
    output nat_pkg::counter_t count
);

  import nat_pkg::*;

  logic counter_clk;

  nat_clock_gate #(
      .FLOPS(COUNTER_W)
  ) u_gate (
      .clk(clk),
      .enable(event_pulse | !rst_n),
      .force_on(gate_force),
      .gated_clk(counter_clk)
  );

  always_ff @(posedge counter_clk) begin
    if (!rst_n) count <= '0;
    else if (event_pulse) count <= count + 1'b1;
  end

endmodule
