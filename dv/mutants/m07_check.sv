// The writeback drives the configured flag high on every flag write, so the
// mutant's constant in its place changes nothing
module m07_check (
    input logic clk,
    input logic flag_write,
    input logic flag_configured
);

  always @(posedge clk) begin
    if (flag_write) assert (flag_configured);
  end

endmodule

bind nat_sched_issue m07_check u_m07_check (
    .clk(clk),
    .flag_write(flag_write),
    .flag_configured(flag_configured)
);
