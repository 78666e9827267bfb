// Single-port RAM wrapper: one read or write per cycle, read data the next cycle
module nat_ram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 select,
    input  logic                 write,
    input  logic [ADDRESS_W-1:0] address,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read data holds until the next read
  always_ff @(posedge clk) begin
    if (select) begin
      if (write) memory[address] <= write_data;
      else read_data <= memory[address];
    end
  end

endmodule
