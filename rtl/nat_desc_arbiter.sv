// Round-robin pick of one pending dequeue per cycle
module nat_desc_arbiter #(
    parameter  int unsigned REQUESTS = 128,
    localparam int unsigned INDEX_W  = (REQUESTS > 1) ? $clog2(REQUESTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [REQUESTS-1:0] request,
    input  logic                enable,
    output logic                grant_valid,
    output logic [ INDEX_W-1:0] grant_index,
    output logic [REQUESTS-1:0] grant
);

  logic [ INDEX_W-1:0] pointer;
  logic [REQUESTS-1:0] at_or_above;
  logic [REQUESTS-1:0] masked;
  logic [REQUESTS-1:0] candidates;
  logic [REQUESTS-1:0] lowest;

  // Requests from the pointer upwards first
  always_comb begin
    for (int position = 0; position < REQUESTS; position++) begin
      at_or_above[position] = INDEX_W'(position) >= pointer;
    end
  end

  assign masked = request & at_or_above;
  assign candidates = (masked != '0) ? masked : request;
  assign lowest = candidates & ~(candidates - 1'b1);

  assign grant_valid = enable && (request != '0);
  assign grant = grant_valid ? lowest : '0;

  // One-hot to index
  always_comb begin
    grant_index = '0;
    for (int position = 0; position < REQUESTS; position++) begin
      if (lowest[position]) grant_index = grant_index | INDEX_W'(position);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pointer <= '0;
    else if (grant_valid) pointer <= grant_index + 1'b1;
  end

endmodule
