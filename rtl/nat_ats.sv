// Nantahala-ATS top: flat ports and unit wiring only
module nat_ats #(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned NUM_OFFERS = NUM_PORTS * nat_pkg::NUM_CLASSES,
    localparam int unsigned PORT_W = nat_pkg::width_of(NUM_PORTS),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,
    input nat_pkg::timestamp_t local_time,

    // APB4
    input  logic [nat_pkg::APB_ADDR_W-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [nat_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [                    3:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [nat_pkg::APB_DATA_W-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,

    // Relay descriptors
    input  logic                               in_valid,
    output logic                               in_ready,
    input  nat_pkg::buffer_t                   in_buffer,
    input  nat_pkg::length_t                   in_length,
    input  logic                [STREAM_W-1:0] in_stream,
    input  logic                [  PORT_W-1:0] in_ingress_port,
    input  logic                [  PORT_W-1:0] in_egress_port,
    input  logic                               in_class,
    input  nat_pkg::timestamp_t                in_arrival_time,

    // Head offers, index 2 * port + class
    output logic [                  NUM_OFFERS-1:0] offer_valid,
    input  logic [                  NUM_OFFERS-1:0] offer_ready,
    output logic [NUM_OFFERS*nat_pkg::BUFFER_W-1:0] offer_buffer,
    output logic [NUM_OFFERS*nat_pkg::LENGTH_W-1:0] offer_length,
    output logic [         NUM_OFFERS*STREAM_W-1:0] offer_stream,
    output logic [  NUM_OFFERS*nat_pkg::TIME_W-1:0] offer_eligibility_time,

    // Buffer pointers of discarded frames
    output logic    release_valid,
    input  logic    release_ready,
    output nat_pkg::buffer_t release_buffer
);

  import nat_pkg::*;

  typedef relay_types#(STREAM_W, PORT_W)::descriptor_t descriptor_t;

  descriptor_t in_descriptor;

  // Relay descriptor
  assign in_descriptor = '{
          buffer: in_buffer,
          length: in_length,
          stream: in_stream,
          ingress_port: in_ingress_port,
          egress_port: in_egress_port,
          class_bit: in_class,
          arrival_time: in_arrival_time
      };

  // Unit buses
  nat_stream_cmd_if #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (NUM_GROUPS)
  ) stream_cmd_bus ();

  nat_tables_if #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_GROUPS(NUM_GROUPS)
  ) tables_bus ();

  nat_status_if #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) status_bus ();

  nat_power_if power_bus ();

  nat_sweep_if #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (NUM_GROUPS)
  ) sweep_bus ();

  nat_group_if #(.NUM_GROUPS(NUM_GROUPS)) group_bus ();

  nat_enqueue_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) enqueue_bus ();

  nat_head_if #(
      .NUM_QUEUES (NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS)
  ) head_bus ();

  nat_watch_if #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT)
  ) watch_bus ();

  // Units
  nat_regs #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .stream_cmd(stream_cmd_bus),
      .tables(tables_bus),
      .status(status_bus),
      .power(power_bus)
  );

  nat_sched #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_descriptor(in_descriptor),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer),
      .stream_cmd(stream_cmd_bus),
      .tables(tables_bus),
      .status(status_bus),
      .sweep(sweep_bus),
      .group(group_bus),
      .enqueue(enqueue_bus),
      .power(power_bus)
  );

  nat_group #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_group (
      .clk  (clk),
      .rst_n(rst_n),
      .group(group_bus),
      .power(power_bus)
  );

  nat_desc #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .enqueue(enqueue_bus),
      .head(head_bus),
      .status(status_bus),
      .power(power_bus)
  );

  nat_egress #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .offer_valid(offer_valid),
      .offer_ready(offer_ready),
      .offer_buffer(offer_buffer),
      .offer_length(offer_length),
      .offer_stream(offer_stream),
      .offer_eligibility_time(offer_eligibility_time),
      .head(head_bus),
      .tables(tables_bus),
      .watch(watch_bus),
      .power(power_bus)
  );

  nat_watch #(
      .NUM_PORTS(NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT)
  ) u_watch (
      .clk  (clk),
      .rst_n(rst_n),
      .watch(watch_bus),
      .power(power_bus)
  );

  nat_power #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .local_time(local_time),
      .power(power_bus),
      .sweep(sweep_bus)
  );

endmodule
