// Scheduler pipeline: stream bucket update, group time and descriptor credit
//
// Frames from the ingress FIFO, stream commands and sweeps share one token
// slot every second cycle. Each token reads its stream row in S1 and writes
// it back in W, and the row RAM is single-ported, so the two always fall in
// cycles of opposite parity. Results of older tokens are forwarded into the
// younger ones by stream and by group, so back-to-back frames never stall.
module nat_sched
  import nat_pkg::relay_types;
#(
    parameter int unsigned NUM_PORTS = nat_pkg::NUM_PORTS,
    parameter int unsigned QUEUES_PER_PORT = nat_pkg::QUEUES_PER_PORT,
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned NUM_DESCRIPTORS = nat_pkg::NUM_DESCRIPTORS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT,
    localparam int unsigned PORT_W = nat_pkg::width_of(NUM_PORTS),
    localparam int unsigned QUEUE_W = nat_pkg::width_of(NUM_QUEUES),
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam int unsigned COUNT_W = $clog2(NUM_DESCRIPTORS + 1),
    localparam type descriptor_t = relay_types#(STREAM_W, PORT_W)::descriptor_t
) (
    input logic clk,
    input logic rst_n,

    // Relay descriptors
    input  logic        in_valid,
    output logic        in_ready,
    input  descriptor_t in_descriptor,

    // Buffer pointers of discarded frames
    output logic    release_valid,
    input  logic    release_ready,
    output nat_pkg::buffer_t release_buffer,

    nat_stream_cmd_if.sched stream_cmd,
    nat_tables_if.sched tables,
    nat_status_if.sched status,
    nat_sweep_if.sched sweep,
    nat_group_if.sched group,
    nat_enqueue_if.sched enqueue,
    nat_power_if.unit power
);

  import nat_pkg::*;

  localparam int unsigned INGRESS_DEPTH = 8;
  localparam int unsigned RELEASE_DEPTH = 16;
  localparam int unsigned ROW_W = 256;

  // S0 lookup to enqueue valid, in cycles
  localparam int unsigned LOOKUP_LATENCY = 9;

  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::stream_row_t stream_row_t;
  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::command_t command_t;
  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::s2_token_t s2_token_t;
  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sa_token_t sa_token_t;
  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sw_token_t sw_token_t;

  // Stream RAM word
  typedef struct packed {
    logic [ROW_W-$bits(stream_row_t)-2:0] spare;
    stream_row_t row;
    logic configured;
  } ram_word_t;

  // Ingress FIFO head
  logic head_valid;
  logic head_pop;
  descriptor_t head;

  // Command held in flight
  command_t command;

  // Release slots
  logic slot_available;
  logic slot_reserve;
  logic slot_return;
  logic release_push;
  buffer_t release_push_buffer;

  // Flags and stream RAM
  logic flag_write;
  logic [STREAM_W-1:0] flag_stream;
  logic flag_configured;
  logic flag_enable;
  logic ram_read;
  logic [STREAM_W-1:0] ram_read_address;
  logic ram_write;
  logic ram_select;
  logic [STREAM_W-1:0] ram_address;
  // The spare bits and the configured bit are never read back, because
  // the configured flags in flops decide whether a row is valid.
  /* verilator lint_off UNUSEDSIGNAL */
  ram_word_t ram_read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  ram_word_t ram_write_word;

  // Stage tokens
  logic s2_valid;
  s2_token_t s2_token;
  logic read_response_load;
  stream_row_t read_row;
  logic sa_valid;
  logic [STREAM_W-1:0] sa_stream_next;
  sa_token_t sa_token;
  logic sw_valid;
  sw_token_t sw_token;
  logic snoop_write;

  logic [COUNT_W-1:0] credit_count;
  logic command_done;

  // Ingress FIFO
  nat_sched_ingress #(
      .DEPTH(INGRESS_DEPTH),
      .PORT_W(PORT_W),
      .STREAM_W(STREAM_W)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_descriptor(in_descriptor),
      .head_valid(head_valid),
      .head_pop(head_pop),
      .head(head)
  );

  // Stages S0 and S1
  nat_sched_issue #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .PORT_W(PORT_W),
      .QUEUE_W(QUEUE_W)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .now(power.now),
      .head_valid(head_valid),
      .head_pop(head_pop),
      .head(head),
      .tables(tables),
      .stream_cmd(stream_cmd),
      .sweep(sweep),
      .command_done(command_done),
      .command(command),
      .slot_available(slot_available),
      .slot_reserve(slot_reserve),
      .flag_write(flag_write),
      .flag_stream(flag_stream),
      .flag_configured(flag_configured),
      .flag_enable(flag_enable),
      .ram_read(ram_read),
      .ram_read_address(ram_read_address),
      .s2_valid(s2_valid),
      .s2_token(s2_token)
  );

  // Stream RAM, read in S1 and written in W
  assign ram_select  = ram_read | ram_write;
  assign ram_address = ram_write ? sw_token.stream : ram_read_address;

  always_comb begin
    ram_write_word = '{spare: '0, row: sw_token.row, configured: 1'b1};
  end

  nat_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(ROW_W)
  ) u_stream_ram (
      .clk(clk),
      .select(ram_select),
      .write(ram_write),
      .address(ram_address),
      .write_data(ram_write_word),
      .read_data(ram_read_word)
  );

  // Stages S2 to S5
  assign snoop_write = sw_valid & sw_token.row_write;

  nat_sched_prepare #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .QUEUE_W(QUEUE_W)
  ) u_prepare (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .s2_valid(s2_valid),
      .s2_token(s2_token),
      .ram_row(ram_read_word.row),
      .command(command),
      .snoop_write(snoop_write),
      .snoop_stream(sw_token.stream),
      .snoop_bucket(sw_token.row.bucket),
      .snoop_pass(sw_token.row.pass),
      .snoop_discard(sw_token.row.discard),
      .tables(tables),
      .group(group),
      .read_response_load(read_response_load),
      .read_row(read_row),
      .sa_valid(sa_valid),
      .sa_stream_next(sa_stream_next),
      .sa_token(sa_token)
  );

  // Stages A and B
  nat_sched_update #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_DESCRIPTORS(NUM_DESCRIPTORS),
      .QUEUE_W(QUEUE_W)
  ) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .sa_valid(sa_valid),
      .sa_stream_next(sa_stream_next),
      .sa_token(sa_token),
      .group(group),
      .command_op(command.op),
      .enqueue(enqueue),
      .credit_count(credit_count),
      .sw_valid(sw_valid),
      .sw_token(sw_token)
  );

  assign status.pool_free = credit_count;

  // A READ answers from S2, but its token still reads the held command until
  // B, so the next command waits until the token has left W
  assign command_done = sw_valid & sw_token.command;

  // Stage W and the registers behind it
  nat_sched_writeback #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_GROUPS(NUM_GROUPS),
      .QUEUE_W(QUEUE_W),
      .LOOKUP_LATENCY(LOOKUP_LATENCY)
  ) u_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .now(power.now),
      .now_epoch(power.now_epoch),
      .sw_valid(sw_valid),
      .sw_token(sw_token),
      .read_response_load(read_response_load),
      .read_configured(s2_token.active),
      .read_row(read_row),
      .ram_write(ram_write),
      .release_push(release_push),
      .release_buffer(release_push_buffer),
      .slot_return(slot_return),
      .flag_write(flag_write),
      .flag_stream(flag_stream),
      .flag_configured(flag_configured),
      .flag_enable(flag_enable),
      .group(group),
      .status(status),
      .enqueue(enqueue),
      .stream_cmd(stream_cmd)
  );

  // Release FIFO
  nat_sched_release #(
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(power.gate_force),
      .slot_available(slot_available),
      .slot_reserve(slot_reserve),
      .slot_return(slot_return),
      .push(release_push),
      .push_buffer(release_push_buffer),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_buffer(release_buffer)
  );

endmodule
