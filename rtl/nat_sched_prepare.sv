// Scheduler stages S2 to S5: everything that does not depend on B or G
//
// S2 takes the stream row from the RAM and merges a command's new fields,
// S3 reads the group time, looks up the residence time and starts the
// multiply, S4 ends it and forms the deadline and a - e2f, and S5 forms the
// differences that stage A adds to B and G. A write-back in S2 or S4 of an
// older token of the same stream replaces the bucket time and counters read
// from the RAM. Write-backs fall only in those two cycles of this span.
module nat_sched_prepare
  import nat_pkg::sched_types;
#(
    parameter int unsigned NUM_STREAMS = nat_pkg::NUM_STREAMS,
    parameter int unsigned NUM_GROUPS = nat_pkg::NUM_GROUPS,
    parameter int unsigned QUEUE_W = 7,
    localparam int unsigned STREAM_W = nat_pkg::width_of(NUM_STREAMS),
    localparam int unsigned GROUP_W = nat_pkg::width_of(NUM_GROUPS),
    localparam type stream_row_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::stream_row_t,
    localparam type command_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::command_t,
    localparam type s2_token_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::s2_token_t,
    localparam type sa_token_t = sched_types#(QUEUE_W, STREAM_W, GROUP_W)::sa_token_t
) (
    input logic clk,
    input logic rst_n,
    input logic gate_force,

    // Stage S2 token and the stream row read in S1
    input logic s2_valid,
    input s2_token_t s2_token,
    input stream_row_t ram_row,

    // Command in flight
    input command_t command,

    // Row write-back in this cycle
    input logic                               snoop_write,
    input logic                [STREAM_W-1:0] snoop_stream,
    input nat_pkg::timestamp_t                snoop_bucket,
    input nat_pkg::counter_t                  snoop_pass,
    input nat_pkg::counter_t                  snoop_discard,

    // Residence time lookup and group read, stage S3
    nat_tables_if.sched tables,
    nat_group_if.sched  group,

    // Row of a READ command, valid in S2
    output logic read_response_load,
    output stream_row_t read_row,

    // Stage A token
    output logic sa_valid,
    output logic [STREAM_W-1:0] sa_stream_next,
    output sa_token_t sa_token
);

  import nat_pkg::*;

  typedef sched_types#(QUEUE_W, STREAM_W, GROUP_W)::meta_t meta_t;

  localparam int unsigned META_W = STREAM_W + GROUP_W + BUFFER_W + LENGTH_W + TIME_W + QUEUE_W + 8;
  localparam int unsigned ROW_W = 1 + GROUP_W + RATE_W + BURST_W + E2F_W + TIME_W + 2 * COUNTER_W;

  meta_t s2_meta;
  stream_row_t s2_row;
  logic s2_hit;

  logic s3_valid;
  meta_t s3_meta;
  stream_row_t s3_row;
  logic s3_clk;
  logic [LENGTH_W+2:0] s3_bits;
  logic s3_burst_ok;
  logic s3_burst_exact;

  logic s4_valid;
  meta_t s4_meta;
  stream_row_t s4_row;
  mrt_t s4_mrt;
  logic s4_burst_ok;
  logic s4_burst_exact;
  logic s4_clk;
  timestamp_t s4_recovery;
  timestamp_t s4_deadline;
  e2f_t s4_e2f;
  timestamp_t s4_arrival_less_e2f;
  logic s4_hit;

  logic s5_valid;
  meta_t s5_meta;
  stream_row_t s5_row;
  logic s5_burst_ok;
  logic s5_burst_exact;
  timestamp_t s5_recovery;
  timestamp_t s5_deadline;
  timestamp_t s5_arrival_less_e2f;
  logic s5_clk;
  e2f_t s5_e2f;
  timestamp_t s5_difference;
  timestamp_t s5_double_difference;
  timestamp_t s5_arrival_difference;

  logic sa_clk;

  // Stage S2: row merge and forwarding
  assign read_row = s2_token.row_read ? ram_row : '0;

  assign read_response_load = s2_valid & s2_token.command & (command.op == STREAM_OP_READ);

  assign s2_hit = snoop_write && snoop_stream == s2_token.stream;

  always_comb begin
    s2_row = read_row;
    if (s2_token.command) begin
      unique case (command.op)
        STREAM_OP_WRITE: begin
          s2_row.enable = command.enable;
          s2_row.group = command.group;
          s2_row.rate = command.rate;
          s2_row.burst = command.burst;
          s2_row.e2f = command.e2f;
        end
        STREAM_OP_ENABLE: s2_row.enable = 1'b1;
        STREAM_OP_DISABLE: s2_row.enable = 1'b0;
        default: ;
      endcase
    end
    if (s2_hit) begin
      s2_row.bucket = snoop_bucket;
      s2_row.pass = snoop_pass;
      s2_row.discard = snoop_discard;
    end
  end

  always_comb begin
    s2_meta = '{
        sweep: s2_token.sweep,
        command: s2_token.command,
        copy: s2_token.copy,
        active: s2_token.active,
        mapped: s2_token.mapped,
        in_window: s2_token.in_window,
        update:
        !
        s2_token.sweep
        && !
        s2_token.command
        &&
        s2_token.active
        &&
        s2_token.mapped
        &&
        s2_token.in_window,
        stream: s2_token.stream,
        access_group: s2_token.sweep ? s2_token.sweep_group : s2_row.group,
        buffer: s2_token.buffer,
        length: s2_token.length,
        arrival: s2_token.arrival,
        queue_index: s2_token.queue_index
    };
  end

  // Stage S3
  nat_clock_gate #(
      .FLOPS(META_W + ROW_W)
  ) u_s3_gate (
      .clk(clk),
      .enable(s2_valid),
      .force_on(gate_force),
      .gated_clk(s3_clk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      sa_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      sa_valid <= s5_valid;
    end
  end

  always_ff @(posedge s3_clk) begin
    if (s2_valid) begin
      s3_meta <= s2_meta;
      s3_row  <= s2_row;
    end
  end

  assign group.read_valid = s3_valid & (s3_meta.update | s3_meta.sweep);
  assign group.read_group = s3_meta.access_group;
  assign tables.mrt_group = s3_row.group;

  nat_sched_multiply u_multiply (
      .clk(clk),
      .gate_force(gate_force),
      .load(s3_valid),
      .length(s3_meta.length),
      .rate(s3_row.rate),
      .recovery(s4_recovery)
  );

  assign s3_bits = {s3_meta.length, 3'b000};
  assign s3_burst_ok = BURST_W'(s3_bits) <= s3_row.burst;
  assign s3_burst_exact = BURST_W'(s3_bits) == s3_row.burst;

  // Stage S4
  nat_clock_gate #(
      .FLOPS(META_W + ROW_W + MRT_W + 2)
  ) u_s4_gate (
      .clk(clk),
      .enable(s3_valid),
      .force_on(gate_force),
      .gated_clk(s4_clk)
  );

  always_ff @(posedge s4_clk) begin
    if (s3_valid) begin
      s4_meta <= s3_meta;
      s4_row <= s3_row;
      s4_mrt <= tables.mrt_value;
      s4_burst_ok <= s3_burst_ok | !s3_meta.update;
      s4_burst_exact <= s3_burst_exact & s3_meta.update;
    end
  end

  assign s4_deadline = time_sum(s4_meta.arrival, TIME_W'(s4_mrt) << TIME_FRAC_W, 1'b0);
  assign s4_e2f = bucket_e2f(s4_meta.sweep, s4_row.e2f);
  assign s4_arrival_less_e2f = time_sum(s4_meta.arrival, ~TIME_W'(s4_e2f), 1'b1);
  assign s4_hit = snoop_write && snoop_stream == s4_meta.stream;

  // Stage S5
  nat_clock_gate #(
      .FLOPS(META_W + ROW_W + 3 * TIME_W + 2)
  ) u_s5_gate (
      .clk(clk),
      .enable(s4_valid),
      .force_on(gate_force),
      .gated_clk(s5_clk)
  );

  always_ff @(posedge s5_clk) begin
    if (s4_valid) begin
      s5_meta <= s4_meta;
      s5_row  <= s4_row;
      if (s4_hit) begin
        s5_row.bucket <= snoop_bucket;
        s5_row.pass <= snoop_pass;
        s5_row.discard <= snoop_discard;
      end
      s5_burst_ok <= s4_burst_ok;
      s5_burst_exact <= s4_burst_exact;
      s5_recovery <= s4_recovery;
      s5_deadline <= s4_deadline;
      s5_arrival_less_e2f <= s4_arrival_less_e2f;
    end
  end

  assign s5_e2f = bucket_e2f(s5_meta.sweep, s5_row.e2f);

  // A frame exactly one burst long takes L - e2f as zero, so a kept frame
  // leaves B at its own eligibility time instead of up to two LSB later.
  always_comb begin
    if (s5_burst_exact) begin
      s5_difference = '0;
      s5_double_difference = s5_recovery;
      s5_arrival_difference = s5_meta.arrival;
    end else begin
      s5_difference = time_sum(s5_recovery, ~TIME_W'(s5_e2f), 1'b1);
      s5_double_difference = time_sum(s5_recovery << 1, ~TIME_W'(s5_e2f), 1'b1);
      s5_arrival_difference = time_sum(s5_arrival_less_e2f, s5_recovery, 1'b0);
    end
  end

  // Stage A
  nat_clock_gate #(
      .FLOPS(META_W + ROW_W + 6 * TIME_W + 2)
  ) u_sa_gate (
      .clk(clk),
      .enable(s5_valid),
      .force_on(gate_force),
      .gated_clk(sa_clk)
  );

  always_ff @(posedge sa_clk) begin
    if (s5_valid) begin
      sa_token.meta <= s5_meta;
      sa_token.row <= s5_row;
      sa_token.burst_ok <= s5_burst_ok;
      sa_token.recovery <= s5_recovery;
      sa_token.deadline <= s5_deadline;
      sa_token.arrival_less_e2f <= s5_arrival_less_e2f;
      sa_token.difference <= s5_difference;
      sa_token.double_difference <= s5_double_difference;
      sa_token.arrival_difference <= s5_arrival_difference;
      sa_token.recovery_short <= s5_difference[TIME_W-1];
    end
  end

  assign sa_stream_next = s5_valid ? s5_meta.stream : sa_token.meta.stream;

endmodule
