// Ingress descriptor FIFO of the scheduler
module nat_sched_ingress
  import nat_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PORT_W = 3,
    parameter int unsigned STREAM_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    input  logic                      in_valid,
    output logic                      in_ready,
    input  buffer_t                   in_buffer,
    input  length_t                   in_length,
    input  logic       [STREAM_W-1:0] in_stream,
    input  logic       [  PORT_W-1:0] in_ingress_port,
    input  logic       [  PORT_W-1:0] in_egress_port,
    input  logic                      in_class,
    input  timestamp_t                in_arrival_time,

    output logic                      head_valid,
    input  logic                      head_pop,
    output buffer_t                   head_buffer,
    output length_t                   head_length,
    output logic       [STREAM_W-1:0] head_stream,
    output logic       [  PORT_W-1:0] head_ingress_port,
    output logic       [  PORT_W-1:0] head_egress_port,
    output logic                      head_class,
    output timestamp_t                head_arrival_time
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    buffer_t buffer;
    length_t length;
    logic [STREAM_W-1:0] stream;
    logic [PORT_W-1:0] ingress_port;
    logic [PORT_W-1:0] egress_port;
    logic class_bit;
    timestamp_t arrival_time;
  } entry_t;

  entry_t entries[DEPTH];
  entry_t in_entry;
  entry_t head_entry;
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

  assign in_entry = '{
          buffer: in_buffer,
          length: in_length,
          stream: in_stream,
          ingress_port: in_ingress_port,
          egress_port: in_egress_port,
          class_bit: in_class,
          arrival_time: in_arrival_time
      };

  // Entries
  nat_clock_gate #(
      .FLOPS(DEPTH * $bits(entry_t))
  ) u_storage_gate (
      .clk(clk),
      .enable(push),
      .force_on(gate_force),
      .gated_clk(storage_clk)
  );

  always_ff @(posedge storage_clk) begin
    if (push) begin
      entries[write_pointer] <= in_entry;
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
      .FLOPS($bits(entry_t))
  ) u_head_gate (
      .clk(clk),
      .enable(head_load),
      .force_on(gate_force),
      .gated_clk(head_clk)
  );

  always_ff @(posedge head_clk) begin
    if (head_load) begin
      if (count <= COUNT_W'(1)) begin
        head_entry <= in_entry;
      end else begin
        head_entry <= entries[next_pointer];
      end
    end
  end

  assign head_valid = count != '0;
  assign head_buffer = head_entry.buffer;
  assign head_length = head_entry.length;
  assign head_stream = head_entry.stream;
  assign head_ingress_port = head_entry.ingress_port;
  assign head_egress_port = head_entry.egress_port;
  assign head_class = head_entry.class_bit;
  assign head_arrival_time = head_entry.arrival_time;

endmodule
