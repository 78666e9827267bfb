// Release FIFO of discarded buffer pointers, with slots reserved at issue
//
// Every frame takes a slot when it leaves stage S0 and gives it back either
// when it is kept at write-back or when its pointer leaves on the release
// port. The FIFO therefore never fills behind stage S0, so the pipeline does
// not need to stall after issue.
module nat_sched_release
  import nat_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Slot accounting
    output logic slot_available,
    input  logic slot_reserve,
    input  logic slot_return,

    // Discarded frames from write-back
    input logic    push,
    input buffer_t push_buffer,

    output logic    release_valid,
    input  logic    release_ready,
    output buffer_t release_buffer
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  buffer_t entries[DEPTH];
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] free_slots;
  logic pop;
  logic storage_clk;

  assign pop = release_valid & release_ready;

  // Free slots, reserved ahead of the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_slots <= COUNT_W'(DEPTH);
    end else begin
      free_slots <= free_slots - COUNT_W'(slot_reserve) + COUNT_W'(slot_return) + COUNT_W'(pop);
    end
  end

  assign slot_available = free_slots != '0;

  // Pointers and fill level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
    end else begin
      if (push) write_pointer <= write_pointer + 1'b1;
      if (pop) read_pointer <= read_pointer + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Entries
  nat_clock_gate #(
      .FLOPS(DEPTH * BUFFER_W)
  ) u_storage_gate (
      .clk(clk),
      .enable(push),
      .force_on(gate_force),
      .gated_clk(storage_clk)
  );

  always_ff @(posedge storage_clk) begin
    if (push) entries[write_pointer] <= push_buffer;
  end

  assign release_valid  = rst_n && count != '0;
  assign release_buffer = entries[read_pointer];

endmodule
