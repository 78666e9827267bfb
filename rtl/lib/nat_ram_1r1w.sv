// Two-port RAM wrapper: one read and one lane-masked write per cycle, read data
// the next cycle. A read of the address being written returns the old word.
// Arrays over 4,096 bits map to fakeregfile_128x64 macros when NAT_ASAP7_MACROS
// is defined; their inputs are held at zero while not enabled.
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

`ifdef NAT_ASAP7_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH-1:0] write_mask;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mask
    assign write_mask[lane*LANE_W+:LANE_W] = {LANE_W{write_lanes[lane]}};
  end

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDRESS_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDRESS_W-1:0] macro_read_address;
    logic [MACRO_ADDRESS_W-1:0] macro_write_address;
    logic [PADDED_W-1:0] padded_write_data;
    logic [PADDED_W-1:0] padded_write_mask;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] last_read_row;
    logic [ROWS-1:0][PADDED_W-1:0] row_read_data;

    assign macro_read_address = read_enable ? MACRO_ADDRESS_W'(read_address) : '0;
    assign macro_write_address = write_enable ? MACRO_ADDRESS_W'(write_address) : '0;
    assign padded_write_data = write_enable ? PADDED_W'(write_data) : '0;
    assign padded_write_mask = write_enable ? PADDED_W'(write_mask) : '0;
    assign read_row = (ROWS > 1) ? ROW_W'(read_address >> MACRO_ADDRESS_W) : '0;
    assign write_row = (ROWS > 1) ? ROW_W'(write_address >> MACRO_ADDRESS_W) : '0;

    always_ff @(posedge clk) begin
      if (read_enable) last_read_row <= read_row;
    end

    if (ROWS > 1) begin : g_row_mux
      assign read_data = WIDTH'(row_read_data[last_read_row]);
    end else begin : g_single_row
      assign read_data = WIDTH'(row_read_data[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(read_enable && (read_row == ROW_W'(r))),
            .raddr_in(macro_read_address),
            .rdata_out(row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(clk),
            .wen_in(write_enable && (write_row == ROW_W'(r))),
            .waddr_in(macro_write_address),
            .wdata_in(padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in(padded_write_mask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (read_enable) read_data <= memory[read_address];
    end

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= (memory[write_address] & ~write_mask) | (write_data & write_mask);
      end
    end
  end

endmodule
