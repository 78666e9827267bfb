// Holds the queue map, which takes a key {egress, ingress, class} to a queue,
// and the owner table, which holds the key of every owned queue. A write is
// checked against both tables in one cycle and commits at the end of it, so
// the two always agree. Lookups for the datapath are combinational.
module nat_regs_qmap #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned PORT_W = nat_pkg::width_of(NUM_PORTS),
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned KEY_W = 2 * PORT_W + nat_pkg::CLASS_W,
    localparam int unsigned NUM_KEYS = 1 << KEY_W,
    localparam int unsigned QUEUE_FIELD_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Write, checked and committed in the cycle it is valid
    input  logic                                     write_valid,
    input  logic                 [        KEY_W-1:0] write_key,
    input  logic                                     write_entry_valid,
    input  logic                 [QUEUE_FIELD_W-1:0] write_queue,
    output nat_pkg::error_code_e                     write_error,

    // Datapath lookup
    input  logic [ PORT_W-1:0] lookup_egress,
    input  logic [ PORT_W-1:0] lookup_ingress,
    input  logic               lookup_class,
    output logic               lookup_hit,
    output logic [QUEUE_W-1:0] lookup_queue,

    // Table contents
    output logic                  qmap_valid   [  NUM_KEYS],
    output logic [   QUEUE_W-1:0] qmap_queue   [  NUM_KEYS],
    output logic                  owner_valid  [NUM_QUEUES],
    output logic [    PORT_W-1:0] owner_egress [NUM_QUEUES],
    output logic [    PORT_W-1:0] owner_ingress[NUM_QUEUES],
    output logic                  owner_class  [NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] queue_class
);

  import nat_pkg::*;

  // Key fields
  logic [PORT_W-1:0] key_egress;
  logic [PORT_W-1:0] key_ingress;
  logic key_class;

  assign {key_egress, key_ingress, key_class} = write_key;

  // Port of every queue, a constant
  logic [PORT_W-1:0] queue_port[NUM_QUEUES];

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_port
    assign queue_port[queue]   = PORT_W'(queue / QUEUES_PER_PORT);
    assign owner_egress[queue] = queue_port[queue];
  end

  // Rule checks
  logic queue_in_range;
  logic [QUEUE_W-1:0] new_queue;
  logic queue_on_port;
  logic queue_taken;
  logic [QUEUE_W-1:0] old_queue;
  logic old_valid;
  logic write_accept;

  assign queue_in_range = (32'(write_queue) < NUM_QUEUES);
  assign new_queue = QUEUE_W'(write_queue);
  assign old_valid = qmap_valid[write_key];
  assign old_queue = qmap_queue[write_key];

  always_comb begin
    queue_on_port = 1'b0;
    queue_taken   = 1'b0;
    if (queue_in_range) begin
      queue_on_port = (queue_port[new_queue] == key_egress);
      queue_taken = owner_valid[new_queue] &&
          ((owner_ingress[new_queue] != key_ingress) || (owner_class[new_queue] != key_class));
    end
  end

  always_comb begin
    write_error = ERROR_NONE;
    if (write_entry_valid) begin
      if (!queue_in_range) write_error = ERROR_QUEUE_RANGE;
      else if (!queue_on_port) write_error = ERROR_QMAP_PORT;
      else if (queue_taken) write_error = ERROR_QMAP_OWNED;
    end
  end

  assign write_accept = write_valid && (write_error == ERROR_NONE);

  // Queue map
  logic qmap_clk;

  nat_clock_gate #(
      .FLOPS(NUM_KEYS * (1 + QUEUE_W))
  ) u_qmap_gate (
      .clk(clk),
      .enable(write_accept | !rst_n),
      .force_on(gate_force),
      .gated_clk(qmap_clk)
  );

  always_ff @(posedge qmap_clk) begin
    if (!rst_n) begin
      for (int key = 0; key < NUM_KEYS; key++) begin
        qmap_valid[key] <= 1'b0;
        qmap_queue[key] <= '0;
      end
    end else if (write_accept) begin
      qmap_valid[write_key] <= write_entry_valid;
      qmap_queue[write_key] <= write_entry_valid ? new_queue : '0;
    end
  end

  // Owner table: release the old queue, then claim the new one
  logic owner_clk;

  nat_clock_gate #(
      .FLOPS(NUM_QUEUES * (1 + PORT_W + 1))
  ) u_owner_gate (
      .clk(clk),
      .enable(write_accept | !rst_n),
      .force_on(gate_force),
      .gated_clk(owner_clk)
  );

  always_ff @(posedge owner_clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        owner_valid[queue]   <= 1'b0;
        owner_ingress[queue] <= '0;
        owner_class[queue]   <= 1'b0;
      end
    end else if (write_accept) begin
      // A released queue keeps its class, so frames left in it stay in their class
      if (old_valid) begin
        owner_valid[old_queue]   <= 1'b0;
        owner_ingress[old_queue] <= '0;
      end
      if (write_entry_valid) begin
        owner_valid[new_queue]   <= 1'b1;
        owner_ingress[new_queue] <= key_ingress;
        owner_class[new_queue]   <= key_class;
      end
    end
  end

  // Datapath lookups
  logic [KEY_W-1:0] lookup_key;

  assign lookup_key   = {lookup_egress, lookup_ingress, lookup_class};
  assign lookup_hit   = qmap_valid[lookup_key];
  assign lookup_queue = qmap_queue[lookup_key];

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_class
    assign queue_class[queue] = owner_class[queue];
  end

endmodule
