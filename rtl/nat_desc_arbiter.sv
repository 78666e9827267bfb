// Round-robin pick of one pending dequeue per cycle. The pointer is kept as a
// thermometer mask of the positions above the last grant. One prefix OR over the
// masked requests and one over all requests give the lowest request of each and
// the next mask, so a pick needs no subtract and no compare against a pointer.
module nat_desc_arbiter #(
    parameter int unsigned REQUESTS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    input  logic [REQUESTS-1:0] request,
    input  logic                enable,
    output logic                grant_valid,
    output logic [REQUESTS-1:0] grant
);

  // OR of the bits strictly below each position
  function automatic logic [REQUESTS-1:0] or_below(input logic [REQUESTS-1:0] bits);
    logic [REQUESTS-1:0] prefix;
    prefix = bits << 1;
    for (int span = 1; span < REQUESTS; span = span * 2) prefix = prefix | (prefix << span);
    return prefix;
  endfunction

  logic [REQUESTS-1:0] above;
  logic [REQUESTS-1:0] masked;
  logic [REQUESTS-1:0] masked_below;
  logic [REQUESTS-1:0] request_below;
  logic [REQUESTS-1:0] masked_lowest;
  logic [REQUESTS-1:0] request_lowest;
  logic masked_any;
  logic request_any;

  // Requests above the last grant first
  assign masked = request & above;
  assign masked_below = or_below(masked);
  assign request_below = or_below(request);
  assign masked_any = masked_below[REQUESTS-1] | masked[REQUESTS-1];
  assign request_any = request_below[REQUESTS-1] | request[REQUESTS-1];
  assign masked_lowest = masked & ~masked_below;
  assign request_lowest = request & ~request_below;

  // The grant stays one-hot and is encoded after the serve register
  assign grant_valid = enable && request_any;
  assign grant = !grant_valid ? '0 : masked_any ? masked_lowest : request_lowest;

  // Next mask: every position above the one granted
  logic mask_clk;

  nat_clock_gate #(
      .FLOPS(REQUESTS)
  ) u_mask_gate (
      .clk(clk),
      .enable(grant_valid || !rst_n),
      .force_on(gate_force),
      .gated_clk(mask_clk)
  );

  always_ff @(posedge mask_clk) begin
    if (!rst_n) above <= '1;
    else if (grant_valid) above <= masked_any ? masked_below : request_below;
  end

endmodule
