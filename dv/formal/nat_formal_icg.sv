// Clock gate cell for the proofs: the clock passes straight through. Every gated
// flop keeps its own load enable, so the proofs see the design with all gates open.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic ENA,
    input  logic SE,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic GCLK
);

  assign GCLK = CLK;

endmodule
