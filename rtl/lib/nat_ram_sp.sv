// Single-port RAM wrapper: one read or write per cycle, read data the next cycle.
// Arrays over 4,096 bits map to ASAP7 macros when NAT_ASAP7_MACROS is defined,
// tiled in rows and columns; their inputs are held at zero while not selected.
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

`ifdef NAT_ASAP7_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Macro choice: 0 fakeram7_128x64, 1 fakeram7_256x256, 2 fakeram7_2048x39
    localparam int unsigned KIND = (DEPTH <= 128 && WIDTH <= 64) ? 0 : (DEPTH >= 2048) ? 2 : 1;
    localparam int unsigned MACRO_DEPTH = (KIND == 0) ? 128 : (KIND == 1) ? 256 : 2048;
    localparam int unsigned MACRO_WIDTH = (KIND == 0) ? 64 : (KIND == 1) ? 256 : 39;
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDRESS_W-1:0] macro_address;
    logic [PADDED_W-1:0] padded_write_data;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [ROWS-1:0][PADDED_W-1:0] row_read_data;

    assign macro_address = select ? MACRO_ADDRESS_W'(address) : '0;
    assign padded_write_data = select ? PADDED_W'(write_data) : '0;
    assign row = (ROWS > 1) ? ROW_W'(address >> MACRO_ADDRESS_W) : '0;

    // Row of the last read
    always_ff @(posedge clk) begin
      if (select && !write) read_row <= row;
    end

    if (ROWS > 1) begin : g_row_mux
      assign read_data = WIDTH'(row_read_data[read_row]);
    end else begin : g_single_row
      assign read_data = WIDTH'(row_read_data[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_select;
      assign row_select = select && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == 0) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_select),
              .we_in(row_select && write),
              .addr_in(macro_address),
              .wd_in(padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_select),
              .we_in(row_select && write),
              .addr_in(macro_address),
              .wd_in(padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_select),
              .we_in(row_select && write),
              .addr_in(macro_address),
              .wd_in(padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    // Read data holds until the next read
    always_ff @(posedge clk) begin
      if (select) begin
        if (write) memory[address] <= write_data;
        else read_data <= memory[address];
      end
    end
  end

endmodule
