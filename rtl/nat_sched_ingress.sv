// Ingress descriptor FIFO of the scheduler
module nat_sched_ingress
  import nat_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PORT_W = 3,
    parameter int unsigned STREAM_W = 10,
    localparam type descriptor_t = relay_types#(STREAM_W, PORT_W)::descriptor_t
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    input  logic        in_valid,
    output logic        in_ready,
    input  descriptor_t in_descriptor,

    output logic        head_valid,
    input  logic        head_pop,
    output descriptor_t head
);

  localparam int unsigned ENTRY_W = BUFFER_W + LENGTH_W + STREAM_W + 2 * PORT_W + 1 + TIME_W;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  descriptor_t entries[DEPTH];
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [COUNT_W-1:0] count;
  logic push;
  logic pop;
  logic storage_clk;

  assign in_ready = rst_n && count < COUNT_W'(DEPTH);
  assign push = in_valid & in_ready;
  assign pop = head_pop & head_valid;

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
      .FLOPS(DEPTH * ENTRY_W)
  ) u_storage_gate (
      .clk(clk),
      .enable(push),
      .force_on(gate_force),
      .gated_clk(storage_clk)
  );

  always_ff @(posedge storage_clk) begin
    if (push) begin
      entries[write_pointer] <= in_descriptor;
    end
  end

  // Head register, loaded on a pop or on a push into an empty FIFO, so the S0
  // lookup starts from flops. Its next value never waits on the pop.
  logic [POINTER_W-1:0] next_pointer;
  logic head_load;
  logic head_clk;

  assign next_pointer = read_pointer + 1'b1;
  assign head_load = pop || (push && count == '0);

  nat_clock_gate #(
      .FLOPS(ENTRY_W)
  ) u_head_gate (
      .clk(clk),
      .enable(head_load),
      .force_on(gate_force),
      .gated_clk(head_clk)
  );

  always_ff @(posedge head_clk) begin
    if (head_load) begin
      if (count <= COUNT_W'(1)) begin
        head <= in_descriptor;
      end else begin
        head <= entries[next_pointer];
      end
    end
  end

  assign head_valid = count != '0;

endmodule
