// Two-port RAM wrapper: one read and one lane-masked write per cycle
module nat_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned LANES = 1,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LANE_W = WIDTH / LANES
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] write_address,
    input  logic [    LANES-1:0] write_lanes,
    input  logic [    WIDTH-1:0] write_data
);

  logic [WIDTH-1:0] memory[DEPTH];

  // A read of the address being written returns the old word
  always_ff @(posedge clk) begin
    if (read_enable) read_data <= memory[read_address];
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_lanes[lane]) begin
          memory[write_address][lane*LANE_W+:LANE_W] <= write_data[lane*LANE_W+:LANE_W];
        end
      end
    end
  end

endmodule
