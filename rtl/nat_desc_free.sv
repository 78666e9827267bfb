// Free list of one data bank: a FIFO of released indices with a fresh-index counter.
// Indices never handed out since reset come from the counter, so reset needs no
// initialization pass. Released indices wait in a three-entry output buffer and spill
// into a RAM FIFO when it is full, so the next index is always in flops. The spill
// and refill decisions look at registered state only, not at this cycle's allocation,
// which keeps the RAM pins and pointers off the allocation path. The third buffer
// entry makes up for that, so one allocation per cycle can still be sustained.
module nat_desc_free #(
    parameter int unsigned DEPTH = 2048,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Allocation, only while available
    input  logic                 allocate,
    output logic [ADDRESS_W-1:0] allocate_address,
    output logic                 available,

    // Release of a dequeued index
    input logic                 release_valid,
    input logic [ADDRESS_W-1:0] release_address,

    // Free indices, every place counted
    output logic [COUNT_W-1:0] free_count,

    // State seen by the checker
    output logic [COUNT_W-1:0] fresh_used,
    output logic [        1:0] buffered,
    output logic               read_in_flight,
    output logic [COUNT_W-1:0] stored,
    output logic               store_push,
    output logic               store_read
);

  localparam int unsigned BUFFER_DEPTH = 3;
  localparam int unsigned ENTRIES_PER_WORD = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned WORDS = DEPTH / ENTRIES_PER_WORD;

  // Output buffer
  logic [ADDRESS_W-1:0] buffer[BUFFER_DEPTH];
  logic [ADDRESS_W-1:0] buffer_next[BUFFER_DEPTH];
  logic [1:0] buffered_after_pop;
  logic [1:0] buffered_after_fill;
  logic direct_push;
  logic buffer_pop;
  logic buffer_load;
  logic buffer_clk;

  // RAM FIFO
  logic [ADDRESS_W-1:0] write_pointer;
  logic [ADDRESS_W-1:0] read_pointer;
  logic [ENTRIES_PER_WORD*ADDRESS_W-1:0] read_word;
  logic [LANE_W-1:0] read_lane;
  logic [ADDRESS_W-1:0] read_data;

  // Allocation source
  assign available = (buffered != 2'd0) || (fresh_used != COUNT_W'(DEPTH));
  assign allocate_address = (buffered != 2'd0) ? buffer[0] : fresh_used[ADDRESS_W-1:0];
  assign buffer_pop = allocate && (buffered != 2'd0);

  // Spill and refill
  // A release goes straight to the buffer only while the RAM holds nothing, so the
  // list stays in order and a read that is in flight always lands first. Both
  // decisions ignore this cycle's pop: with three entries the buffer still holds two
  // indices, or one and a read in flight, whenever the RAM is not empty.
  assign buffered_after_pop = buffered - 2'(buffer_pop);
  assign buffered_after_fill = buffered_after_pop + 2'(read_in_flight);
  assign direct_push = release_valid && (stored == '0) &&
      ({1'b0, buffered} + 3'(read_in_flight) < 3'(BUFFER_DEPTH));
  assign store_push = release_valid && !direct_push;
  assign store_read = (stored != '0) && ({1'b0, buffered} + 3'(read_in_flight) < 3'(BUFFER_DEPTH));

  always_comb begin
    for (int slot = 0; slot < BUFFER_DEPTH; slot++) begin
      if (buffer_pop && slot + 1 < BUFFER_DEPTH) buffer_next[slot] = buffer[slot+1];
      else buffer_next[slot] = buffer[slot];
      if (read_in_flight && buffered_after_pop == 2'(slot)) buffer_next[slot] = read_data;
      if (direct_push && buffered_after_fill == 2'(slot)) buffer_next[slot] = release_address;
    end
  end

  assign buffer_load = buffer_pop || read_in_flight || direct_push;

  nat_clock_gate #(
      .FLOPS(BUFFER_DEPTH * ADDRESS_W)
  ) u_buffer_gate (
      .clk(clk),
      .enable(buffer_load),
      .force_on(gate_force),
      .gated_clk(buffer_clk)
  );

  always_ff @(posedge buffer_clk) begin
    if (buffer_load) buffer <= buffer_next;
  end

  // Counters and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_used <= '0;
      buffered <= '0;
      read_in_flight <= 1'b0;
      stored <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
    end else begin
      if (allocate && !buffer_pop) fresh_used <= fresh_used + 1'b1;
      buffered <= buffered_after_fill + 2'(direct_push);
      read_in_flight <= store_read;
      stored <= stored + COUNT_W'(store_push) - COUNT_W'(store_read);
      if (store_push) write_pointer <= write_pointer + 1'b1;
      if (store_read) read_pointer <= read_pointer + 1'b1;
    end
  end

  // RAM write, registered so the pins and lane masks come from flops
  logic write_valid;
  logic [ADDRESS_W-1:0] write_slot;
  logic [ADDRESS_W-1:0] write_value;
  logic write_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) write_valid <= 1'b0;
    else write_valid <= store_push;
  end

  nat_clock_gate #(
      .FLOPS(2 * ADDRESS_W)
  ) u_write_gate (
      .clk(clk),
      .enable(store_push),
      .force_on(gate_force),
      .gated_clk(write_clk)
  );

  always_ff @(posedge write_clk) begin
    if (store_push) begin
      write_slot  <= write_pointer;
      write_value <= release_address;
    end
  end

  // Four entries a word, written with the lane mask
  nat_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(ENTRIES_PER_WORD * ADDRESS_W),
      .LANES(ENTRIES_PER_WORD)
  ) u_list (
      .clk(clk),
      .read_enable(store_read),
      .read_address(read_pointer[ADDRESS_W-1:LANE_W]),
      .read_data(read_word),
      .write_enable(write_valid),
      .write_address(write_slot[ADDRESS_W-1:LANE_W]),
      .write_lanes(ENTRIES_PER_WORD'(1) << write_slot[LANE_W-1:0]),
      .write_data({ENTRIES_PER_WORD{write_value}})
  );

  // A read of the entry that is still in the write register gets the old word from
  // the RAM, so the entry is forwarded instead.
  logic read_bypass;
  logic [ADDRESS_W-1:0] read_bypass_value;
  logic read_clk;

  nat_clock_gate #(
      .FLOPS(LANE_W + 1 + ADDRESS_W)
  ) u_read_gate (
      .clk(clk),
      .enable(store_read),
      .force_on(gate_force),
      .gated_clk(read_clk)
  );

  always_ff @(posedge read_clk) begin
    if (store_read) begin
      read_lane <= read_pointer[LANE_W-1:0];
      read_bypass <= write_valid && (write_slot == read_pointer);
      read_bypass_value <= write_value;
    end
  end

  assign read_data = read_bypass ? read_bypass_value : read_word[read_lane*ADDRESS_W+:ADDRESS_W];

  assign free_count = COUNT_W'(DEPTH) - fresh_used + COUNT_W'(buffered) + COUNT_W'(read_in_flight)
      + stored;

endmodule
