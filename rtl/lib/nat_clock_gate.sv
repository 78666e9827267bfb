// Clock gate wrapper: latch-based enable, forced open by the power policy
module nat_clock_gate #(
    // Flops behind this gate, read by the power monitor through the hierarchy
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned FLOPS = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic clk,
    input  logic enable,
    input  logic force_on,
    output logic gated_clk
);

`ifdef NAT_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (force_on),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable | force_on;
  end

  assign gated_clk = clk & enable_latched;
`endif

endmodule
